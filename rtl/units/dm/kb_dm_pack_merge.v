module kb_dm_pack_merge #(
    parameter integer UNITS   = 96,
    parameter integer UNIT_W  = 8,
    parameter integer COUNT_W = 9
) (
    input wire clk,
    input wire [COUNT_W-1:0] fill,
    input wire [UNITS*UNIT_W-1:0] dense,
    input wire clear,
    input wire flush,
    input wire emit,
    input wire add,
    output reg [UNITS*UNIT_W-1:0] data
);

  localparam integer WORD_W = UNITS * UNIT_W;
  integer i;

  // Place the new units after those already held, one bit of the fill per
  // level. Level k holds units up to UNITS + 2^k - 2, and the rest are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*WORD_W-1:0] pack_step[0:COUNT_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2*WORD_W-1:0] pack_shifted = pack_step[COUNT_W];

  assign pack_step[0][WORD_W-1:0] = dense;

  genvar step;
  genvar unit;
  generate
    for (unit = UNITS; unit < 2 * UNITS; unit = unit + 1) begin : g_shift_top
      assign pack_step[0][unit*UNIT_W+:UNIT_W] = {UNIT_W{1'b0}};
    end
    for (step = 0; step < COUNT_W; step = step + 1) begin : g_shift_level
      localparam integer STEP = 1 << step;
      localparam integer REACH_IN = (UNITS + STEP - 1 < 2 * UNITS) ? UNITS + STEP - 1 : 2 * UNITS;
      localparam integer REACH_OUT = (UNITS + 2 * STEP - 1 < 2 * UNITS) ? UNITS + 2 * STEP - 1 : 2 * UNITS;
      for (unit = 0; unit < 2 * UNITS; unit = unit + 1) begin : g_shift_unit
        if (unit < REACH_OUT) begin : g_mux
          wire [UNIT_W-1:0] stay;
          wire [UNIT_W-1:0] moved;
          if (unit < REACH_IN) begin : g_stay
            assign stay = pack_step[step][unit*UNIT_W+:UNIT_W];
          end else begin : g_stay_zero
            assign stay = {UNIT_W{1'b0}};
          end
          if (unit >= STEP && unit - STEP < REACH_IN) begin : g_moved
            assign moved = pack_step[step][(unit-STEP)*UNIT_W+:UNIT_W];
          end else begin : g_moved_zero
            assign moved = {UNIT_W{1'b0}};
          end
          assign pack_step[step+1][unit*UNIT_W+:UNIT_W] = fill[step] ? moved : stay;
        end else begin : g_zero
          assign pack_step[step+1][unit*UNIT_W+:UNIT_W] = {UNIT_W{1'b0}};
        end
      end
    end
  endgenerate

  reg [2*WORD_W-1:0] pack_p3_shifted;

  always @(posedge clk) begin
    pack_p3_shifted <= pack_shifted;
  end

  // merge, emit and keep the rest, which is zero above its fill level
  reg  [WORD_W-1:0] pack_hold;
  wire [WORD_W-1:0] pack_merged = pack_hold | pack_p3_shifted[WORD_W-1:0];

  always @(posedge clk) begin
    if (clear || flush) begin
      for (i = 0; i < UNITS; i = i + 1) begin
        pack_hold[i*UNIT_W+:UNIT_W] <= {UNIT_W{1'b0}};
      end
    end else if (emit) begin
      pack_hold <= pack_p3_shifted[2*WORD_W-1:WORD_W];
    end else if (add) begin
      pack_hold <= pack_merged;
    end
    if (flush) begin
      data <= pack_hold;
    end else if (emit) begin
      data <= pack_merged;
    end
  end

endmodule
