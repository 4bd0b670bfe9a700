module kb_fs_inv #(
    parameter integer SYMS_PER_CLK = 32,
    parameter integer DELAY_W = 7
) (
    input wire clk,
    input wire rst_n,
    input wire set_lock,
    input wire set_swap,
    input wire set_conj_x,
    input wire set_conj_y,
    input wire [DELAY_W-1:0] set_delay_x,
    input wire [DELAY_W-1:0] set_delay_y,
    input wire cpr_dd_valid,
    input wire [SYMS_PER_CLK*2*12-1:0] cpr_dd_x,
    input wire [SYMS_PER_CLK*2*12-1:0] cpr_dd_y,
    output reg fs_dd_valid,
    output wire [SYMS_PER_CLK*2*12-1:0] fs_dd_x,
    output wire [SYMS_PER_CLK*2*12-1:0] fs_dd_y
);

  // shared definitions, each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "kb_build.vh"
  `include "kb_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_W = S * 2 * SYM_W;

  integer k;

  // the first two words after a lock hold symbols that were never sent
  reg [1:0] inv_fill;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_fill <= 2'd0;
      fs_dd_valid <= 1'b0;
    end else begin
      if (!set_lock) inv_fill <= 2'd0;
      else if (cpr_dd_valid && inv_fill != 2'd2) inv_fill <= inv_fill + 2'd1;
      fs_dd_valid <= cpr_dd_valid & (inv_fill == 2'd2) & set_lock;
    end
  end

  // undo conjugation, then the swap, ahead of the rotation because the settings hold under lock
  reg [WORD_W-1:0] inv_x_conj;
  reg [WORD_W-1:0] inv_y_conj;
  reg [ SYM_W-1:0] part;

  always @* begin
    inv_x_conj = cpr_dd_x;
    inv_y_conj = cpr_dd_y;
    part = {SYM_W{1'b0}};
    for (k = 0; k < S; k = k + 1) begin
      if (set_conj_x) begin
        part = cpr_dd_x[2*SYM_W*k+SYM_W+:SYM_W];
        inv_x_conj[2*SYM_W*k+SYM_W+:SYM_W] = (part == {1'b1, {(SYM_W - 1) {1'b0}}}) ?
            {1'b0, {(SYM_W - 1) {1'b1}}} : -part;
      end
      if (set_conj_y) begin
        part = cpr_dd_y[2*SYM_W*k+SYM_W+:SYM_W];
        inv_y_conj[2*SYM_W*k+SYM_W+:SYM_W] = (part == {1'b1, {(SYM_W - 1) {1'b0}}}) ?
            {1'b0, {(SYM_W - 1) {1'b1}}} : -part;
      end
    end
  end

  wire [ WORD_W-1:0] inv_a = set_swap ? inv_y_conj : inv_x_conj;
  wire [ WORD_W-1:0] inv_b = set_swap ? inv_x_conj : inv_y_conj;

  // the two rotations add up to exactly two words
  reg  [DELAY_W-1:0] inv_back_a;
  reg  [DELAY_W-1:0] inv_back_b;

  always @(posedge clk) begin
    inv_back_a <= 2 * S[DELAY_W-1:0] - (set_swap ? set_delay_y : set_delay_x);
    inv_back_b <= 2 * S[DELAY_W-1:0] - (set_swap ? set_delay_x : set_delay_y);
  end

  kb_fs_rot #(
      .LANES  (S),
      .ELEM_W (2 * SYM_W),
      .SHIFT_W(DELAY_W)
  ) u_rot_x (
      .clk(clk),
      .in_valid(cpr_dd_valid),
      .in_delay(inv_back_a),
      .in_data(inv_a),
      .out_data(fs_dd_x)
  );

  kb_fs_rot #(
      .LANES  (S),
      .ELEM_W (2 * SYM_W),
      .SHIFT_W(DELAY_W)
  ) u_rot_y (
      .clk(clk),
      .in_valid(cpr_dd_valid),
      .in_delay(inv_back_b),
      .in_data(inv_b),
      .out_data(fs_dd_y)
  );

endmodule
