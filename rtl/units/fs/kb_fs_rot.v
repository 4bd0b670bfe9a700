module kb_fs_rot #(
    parameter integer LANES   = 32,
    parameter integer ELEM_W  = 24,
    parameter integer SHIFT_W = 7
) (
    input wire clk,
    input wire in_valid,
    input wire [SHIFT_W-1:0] in_delay,
    input wire [LANES*ELEM_W-1:0] in_data,
    output reg [LANES*ELEM_W-1:0] out_data
);

  localparam integer WORD_W = LANES * ELEM_W;

  reg [WORD_W-1:0] rot_prev1;
  reg [WORD_W-1:0] rot_prev2;
  wire [3*WORD_W-1:0] rot_buffer = {in_data, rot_prev1, rot_prev2};
  wire [SHIFT_W:0] rot_start = 2 * LANES[SHIFT_W:0] - {1'b0, in_delay};

  // lane i takes the symbol in_delay places before lane i of the current word
  // only the lowest word of the shifted buffer is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] rot_amount = {{(31 - SHIFT_W) {1'b0}}, rot_start} * ELEM_W;
  wire [3*WORD_W-1:0] rot_shifted = rot_buffer >> rot_amount;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (in_valid) begin
      rot_prev1 <= in_data;
      rot_prev2 <= rot_prev1;
      out_data  <= rot_shifted[WORD_W-1:0];
    end
  end

endmodule
