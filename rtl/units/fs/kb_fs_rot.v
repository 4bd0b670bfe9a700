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
  localparam integer BUF_N = 3 * LANES;
  localparam integer START_W = SHIFT_W + 1;

  reg [WORD_W-1:0] rot_prev1;
  reg [WORD_W-1:0] rot_prev2;
  wire [3*WORD_W-1:0] rot_buffer = {in_data, rot_prev1, rot_prev2};
  wire [SHIFT_W:0] rot_start = 2 * LANES[SHIFT_W:0] - {1'b0, in_delay};

  // Lane i takes buffer element i + rot_start, which is i - in_delay of the
  // current word, and zero past the buffer. One step per bit of rot_start,
  // largest first, and a level keeps only the elements that the smaller
  // steps can still bring down to a lane.
  genvar level;
  genvar element;
  generate
    for (level = 0; level < START_W; level = level + 1) begin : g_level
      localparam integer STEP = START_W - 1 - level;
      localparam integer DIST = 1 << STEP;
      localparam integer REACH = LANES + DIST - 1;
      localparam integer OUT_N = (REACH < BUF_N) ? REACH : BUF_N;
      localparam integer PRIOR_REACH = LANES + 2 * DIST - 1;
      localparam integer IN_N = (level == 0 || PRIOR_REACH > BUF_N) ? BUF_N : PRIOR_REACH;

      wire [IN_N*ELEM_W-1:0] prior;
      wire [OUT_N*ELEM_W-1:0] sel;

      if (level == 0) begin : g_first
        assign prior = rot_buffer;
      end else begin : g_later
        assign prior = g_level[level-1].sel;
      end

      for (element = 0; element < OUT_N; element = element + 1) begin : g_elem
        if (element + DIST < IN_N) begin : g_move
          assign sel[element*ELEM_W+:ELEM_W] = rot_start[STEP] ?
              prior[(element+DIST)*ELEM_W+:ELEM_W] : prior[element*ELEM_W+:ELEM_W];
        end else begin : g_clear
          assign sel[element*ELEM_W+:ELEM_W] = rot_start[STEP] ?
              {ELEM_W{1'b0}} : prior[element*ELEM_W+:ELEM_W];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (in_valid) begin
      rot_prev1 <= in_data;
      rot_prev2 <= rot_prev1;
      out_data  <= g_level[START_W-1].sel;
    end
  end

endmodule
