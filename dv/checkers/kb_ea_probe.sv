module kb_ea_probe #(
    parameter integer SYMS_PER_CLK = 32
) (
    input logic clk,
    input logic [1:0] mode /*verilator public_flat_rd*/,
    input logic [4:0] mu_dd /*verilator public_flat_rd*/,
    input logic [4:0] nu /*verilator public_flat_rd*/,
    input logic eq_valid /*verilator public_flat_rd*/,
    input logic [2*SYMS_PER_CLK*12-1:0] eq_x /*verilator public_flat_rd*/,
    input logic [2*SYMS_PER_CLK*12-1:0] eq_y /*verilator public_flat_rd*/,
    input logic dd_valid /*verilator public_flat_rd*/,
    input logic [2*SYMS_PER_CLK*12-1:0] dd_x /*verilator public_flat_rd*/,
    input logic [2*SYMS_PER_CLK*12-1:0] dd_y /*verilator public_flat_rd*/,
    input logic err_valid /*verilator public_flat_rd*/,
    input logic [2*SYMS_PER_CLK*16-1:0] err_x /*verilator public_flat_rd*/,
    input logic [2*SYMS_PER_CLK*16-1:0] err_y /*verilator public_flat_rd*/,
    input logic spec_valid /*verilator public_flat_rd*/,
    input logic [31:0] spec_x0 /*verilator public_flat_rd*/,
    input logic [31:0] spec_y0 /*verilator public_flat_rd*/,
    input logic grad_valid /*verilator public_flat_rd*/,
    input logic [47:0] grad0 /*verilator public_flat_rd*/,
    input logic [23:0] w0_re /*verilator public_flat_rd*/,
    input logic [23:0] w0_im /*verilator public_flat_rd*/,
    input logic apply_valid /*verilator public_flat_rd*/,
    input logic singular /*verilator public_flat_rd*/,
    input logic [15:0] dgd /*verilator public_flat_rd*/
);
endmodule

bind kb_ea kb_ea_probe #(
    .SYMS_PER_CLK(SYMS_PER_CLK)
) u_probe_ea (
    .clk(clk),
    .mode(ea_mode),
    .mu_dd(cfg_mu_dd),
    .nu(cfg_nu),
    .eq_valid(eq_valid),
    .eq_x(eq_x),
    .eq_y(eq_y),
    .dd_valid(fs_dd_valid),
    .dd_x(fs_dd_x),
    .dd_y(fs_dd_y),
    .err_valid(ea_err_valid),
    .err_x(ea_err_x),
    .err_y(ea_err_y),
    .spec_valid(ea_spec_valid),
    .spec_x0(ea_spec_x[31:0]),
    .spec_y0(ea_spec_y[31:0]),
    .grad_valid(ea_grad_valid),
    .grad0(ea_grad[47:0]),
    .w0_re(u_coef.ea_coef_w[0]),
    .w0_im(u_coef.ea_coef_w[1]),
    .apply_valid(ea_apply_valid),
    .singular(ea_singular),
    .dgd(ea_dgd)
);
