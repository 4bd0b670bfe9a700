module kb_cpr_slip_buf #(
    parameter integer LANES = 32,
    parameter integer LOG2_LANES = 5,
    parameter integer SYM_W = 12,
    parameter integer POS_W = 16,
    parameter integer SIDE_W = 6,
    parameter integer REACH = 2048
) (
    input wire clk,
    input wire rst_n,
    input wire enable,
    input wire in_valid,
    input wire in_sof,
    input wire in_epoch,
    input wire [POS_W-LOG2_LANES-1:0] in_word,
    input wire [LANES*2*SYM_W-1:0] in_x,
    input wire [LANES*2*SYM_W-1:0] in_y,
    input wire [LANES*SIDE_W-1:0] in_side,
    input wire event_x_valid,
    input wire [POS_W-1:0] event_x_start,
    input wire [1:0] event_x_quadrant,
    input wire event_y_valid,
    input wire [POS_W-1:0] event_y_start,
    input wire [1:0] event_y_quadrant,
    output reg out_valid,
    output reg out_sof,
    output reg out_epoch,
    output reg [LANES*2*SYM_W-1:0] out_x,
    output reg [LANES*2*SYM_W-1:0] out_y,
    output reg [LANES*SIDE_W-1:0] out_side
);

  localparam integer WORD_W = POS_W - LOG2_LANES;
  localparam integer SYMS_W = LANES * 2 * SYM_W;

  // long enough for eight pilot intervals of 256 symbols and the detection pipeline
  localparam integer DELAY = REACH / LANES + 8;
  localparam integer AW = (DELAY <= 32) ? 5 : (DELAY <= 64) ? 6 : (DELAY <= 128) ? 7 : 8;
  localparam integer DW = 2 * SYMS_W + LANES * SIDE_W + WORD_W + 3;

  // An entry waits at most DELAY - 5 clocks, from its event to the exit of the
  // word that holds the newest known symbol behind it, and the anchor declares
  // at most one event in three clocks per polarization.
  localparam integer QUEUE_BOUND = (DELAY - 5 + 2) / 3;
  localparam integer FIFO_AW = $clog2(QUEUE_BOUND + 1);
  localparam integer FIFO_DEPTH = 1 << FIFO_AW;

  // delay line
  reg [AW-1:0] slip_wr_addr;
  reg [AW:0] slip_fill;
  wire slip_full = slip_fill[AW] | (slip_fill >= DELAY[AW:0]);
  wire [AW-1:0] slip_rd_addr = slip_wr_addr - DELAY[AW-1:0] + 1'b1;
  wire [DW-1:0] slip_rd_data;
  reg slip_rd_ok;

  kb_ram_1r1w #(
      .AW(AW),
      .DW(DW)
  ) u_ram (
      .clk(clk),
      .we(1'b1),
      .waddr(slip_wr_addr),
      .wdata({in_word, in_side, in_y, in_x, in_epoch, in_sof, in_valid}),
      .re(1'b1),
      .raddr(slip_rd_addr),
      .rdata(slip_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_wr_addr <= {AW{1'b0}};
      slip_fill <= {(AW + 1) {1'b0}};
      slip_rd_ok <= 1'b0;
    end else begin
      slip_wr_addr <= slip_wr_addr + 1'b1;
      if (!slip_full) begin
        slip_fill <= slip_fill + 1'b1;
      end
      slip_rd_ok <= slip_full | (slip_fill == DELAY[AW:0] - 1'b1);
    end
  end

  wire slip_rd_valid = slip_rd_ok & slip_rd_data[0];
  wire slip_rd_sof = slip_rd_data[1];
  wire slip_rd_epoch = slip_rd_data[2];
  wire [SYMS_W-1:0] slip_rd_x = slip_rd_data[3+:SYMS_W];
  wire [SYMS_W-1:0] slip_rd_y = slip_rd_data[3+SYMS_W+:SYMS_W];
  wire [LANES*SIDE_W-1:0] slip_rd_side = slip_rd_data[3+2*SYMS_W+:LANES*SIDE_W];
  wire [WORD_W-1:0] slip_rd_word = slip_rd_data[3+2*SYMS_W+LANES*SIDE_W+:WORD_W];

  // pending corrections per polarization, oldest first
  wire [2*LANES-1:0] slip_quadrant_x;
  wire [2*LANES-1:0] slip_quadrant_y;

  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_pol
      wire push = (p == 0) ? event_x_valid : event_y_valid;
      wire [POS_W-1:0] start = (p == 0) ? event_x_start : event_y_start;
      wire [1:0] turn = (p == 0) ? event_x_quadrant : event_y_quadrant;
      reg [POS_W-1:0] fifo_start[0:FIFO_DEPTH-1];
      reg [1:0] fifo_turn[0:FIFO_DEPTH-1];
      reg [FIFO_AW:0] fifo_count;
      reg [FIFO_AW-1:0] fifo_rd;
      reg [FIFO_AW-1:0] fifo_wr;
      reg [1:0] applied;

      wire fifo_any = fifo_count != {(FIFO_AW + 1) {1'b0}};
      // read only by the bound checker
      /* verilator lint_off UNUSEDSIGNAL */
      wire fifo_is_full = fifo_count[FIFO_AW];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [WORD_W-1:0] head_word = fifo_start[fifo_rd][POS_W-1:LOG2_LANES];
      wire [LOG2_LANES-1:0] head_lane = fifo_start[fifo_rd][LOG2_LANES-1:0];
      wire [WORD_W-1:0] ahead = head_word - slip_rd_word;
      wire same_word = ahead == {WORD_W{1'b0}};
      wire passed = ahead[WORD_W-1];
      wire hit = slip_rd_valid & fifo_any & (same_word | passed);
      wire pop = hit;

      genvar i;
      for (i = 0; i < LANES; i = i + 1) begin : g_lane
        wire from_here = hit & (passed | (i >= head_lane));
        wire [1:0] total = applied + (from_here ? fifo_turn[fifo_rd] : 2'd0);
        if (p == 0) begin : g_x
          assign slip_quadrant_x[2*i+:2] = total;
        end else begin : g_y
          assign slip_quadrant_y[2*i+:2] = total;
        end
      end

      always @(posedge clk) begin
        if (push) begin
          fifo_start[fifo_wr] <= start;
          fifo_turn[fifo_wr]  <= turn;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fifo_count <= {(FIFO_AW + 1) {1'b0}};
          fifo_rd <= {FIFO_AW{1'b0}};
          fifo_wr <= {FIFO_AW{1'b0}};
          applied <= 2'd0;
        end else if (!enable) begin
          fifo_count <= {(FIFO_AW + 1) {1'b0}};
          fifo_rd <= {FIFO_AW{1'b0}};
          fifo_wr <= {FIFO_AW{1'b0}};
          applied <= 2'd0;
        end else begin
          if (pop) begin
            fifo_rd <= fifo_rd + 1'b1;
            applied <= applied + fifo_turn[fifo_rd];
          end
          if (push) begin
            fifo_wr <= fifo_wr + 1'b1;
          end
          if (push && !pop) begin
            fifo_count <= fifo_count + 1'b1;
          end else if (!push && pop) begin
            fifo_count <= fifo_count - 1'b1;
          end
        end
      end
    end
  endgenerate

  genvar j;
  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_out
      wire [2*SYM_W-1:0] turned_x;
      wire [2*SYM_W-1:0] turned_y;

      kb_cpr_turn #(
          .SYM_W(SYM_W)
      ) u_turn_x (
          .value(slip_rd_x[j*2*SYM_W+:2*SYM_W]),
          .quadrant(slip_quadrant_x[2*j+:2]),
          .turned(turned_x)
      );

      kb_cpr_turn #(
          .SYM_W(SYM_W)
      ) u_turn_y (
          .value(slip_rd_y[j*2*SYM_W+:2*SYM_W]),
          .quadrant(slip_quadrant_y[2*j+:2]),
          .turned(turned_y)
      );

      always @(posedge clk) begin
        out_x[j*2*SYM_W+:2*SYM_W] <= turned_x;
        out_y[j*2*SYM_W+:2*SYM_W] <= turned_y;
      end
    end
  endgenerate

  always @(posedge clk) begin
    out_side  <= slip_rd_side;
    out_sof   <= slip_rd_sof;
    out_epoch <= slip_rd_epoch;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= slip_rd_valid;
    end
  end

endmodule
