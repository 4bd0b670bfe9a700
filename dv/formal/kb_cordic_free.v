module kb_cordic #(
    parameter integer W = 16,
    parameter integer PW = 16,
    parameter integer VECTORING = 0
) (
    input wire clk,
    input wire rst_n,
    input wire in_valid,
    input wire [W-1:0] x_in,
    input wire [W-1:0] y_in,
    input wire [PW-1:0] z_in,
    (* anyseq *) output wire out_valid,
    (* anyseq *) output wire [W-1:0] x_out,
    (* anyseq *) output wire [W-1:0] y_out,
    (* anyseq *) output wire [PW-1:0] z_out
);
endmodule
