module kb_dm_pack #(
    parameter integer LANES = 32,
    parameter integer LLR_W = 8
) (
    input wire clk,
    input wire rst_n,
    input wire enable,
    input wire in_valid,
    input wire in_sof,
    input wire [1:0] in_format,
    input wire [LANES-1:0] in_payload,
    input wire [LANES*12*LLR_W-1:0] in_llr,
    output reg llr_valid,
    output reg llr_sof,
    output wire [LANES*12*LLR_W-1:0] llr_data
);

  `include "kb_enums.vh"

  localparam integer DROPS = LANES / 16;
  localparam integer DROP_W = $clog2(DROPS + 2);
  localparam integer LEVELS = $clog2(LANES);
  localparam integer SYM_LLR_W = 12 * LLR_W;
  localparam integer UNIT_W = 4 * LLR_W;
  localparam integer UNITS = 3 * LANES;
  localparam integer WORD_W = UNITS * UNIT_W;
  localparam integer COUNT_W = 9;
  localparam integer RANK_W = 8;
  localparam [DROP_W-1:0] DROP_CAP = DROPS[DROP_W-1:0] + 1'b1;

  // A payload symbol moves down by the number of pilot and training symbols
  // below it, and only moves up to DROPS are taken. The counts saturate at
  // DROPS + 1 to keep the prefix narrow, because a larger count matches no move.
  function [DROP_W-1:0] drop_sum;
    input [DROP_W-1:0] low;
    input [DROP_W-1:0] high;
    reg [DROP_W:0] sum;
    begin
      sum = {1'b0, low} + {1'b0, high};
      drop_sum = (sum > {1'b0, DROP_CAP}) ? DROP_CAP : sum[DROP_W-1:0];
    end
  endfunction

  // symbols other than payload up to each lane, Sklansky prefix
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LANES*DROP_W-1:0] pack_drop_tree[0:LEVELS];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LANES*DROP_W-1:0] pack_drops;
  integer level;
  integer lane;
  integer half;
  integer base;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      pack_drop_tree[0][lane*DROP_W+:DROP_W] = {{(DROP_W - 1) {1'b0}}, ~in_payload[lane]};
    end
    for (level = 1; level <= LEVELS; level = level + 1) begin
      half = 1 << (level - 1);
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        base = (lane / (2 * half)) * 2 * half + half - 1;
        if (lane % (2 * half) >= half) begin
          pack_drop_tree[level][lane*DROP_W+:DROP_W] =
              drop_sum(pack_drop_tree[level-1][base*DROP_W+:DROP_W], pack_drop_tree[level-1][lane*DROP_W+:DROP_W]);
        end else begin
          pack_drop_tree[level][lane*DROP_W+:DROP_W] = pack_drop_tree[level-1][lane*DROP_W+:DROP_W];
        end
      end
    end
    pack_drops = {pack_drop_tree[LEVELS][(LANES-1)*DROP_W-1:0], {DROP_W{1'b0}}};
  end

  // payload count, a binary tree with leaves at LANES - 1 and up
  reg [RANK_W-1:0] pack_count[0:2*LANES-2];
  integer node;

  always @(*) begin
    for (node = 0; node < LANES; node = node + 1) begin
      pack_count[LANES-1+node] = {{(RANK_W - 1) {1'b0}}, in_payload[node]};
    end
    for (node = LANES - 2; node >= 0; node = node - 1) begin
      pack_count[node] = pack_count[2*node+1] + pack_count[2*node+2];
    end
  end

  // payload symbols to the front, in order
  reg [LANES*SYM_LLR_W-1:0] pack_compact;
  reg [LANES*(DROPS+1)-1:0] pack_take;
  integer i;
  integer j;
  integer d;

  always @(*) begin
    for (j = 0; j < LANES; j = j + 1) begin
      pack_compact[j*SYM_LLR_W+:SYM_LLR_W] = {SYM_LLR_W{1'b0}};
      for (d = 0; d <= DROPS; d = d + 1) begin
        if (j + d < LANES) begin
          pack_take[j*(DROPS+1)+d] = in_payload[j+d] && pack_drops[(j+d)*DROP_W+:DROP_W] == d[DROP_W-1:0];
          pack_compact[j*SYM_LLR_W+:SYM_LLR_W] = pack_compact[j*SYM_LLR_W+:SYM_LLR_W] |
              ({SYM_LLR_W{pack_take[j*(DROPS+1)+d]}} & in_llr[(j+d)*SYM_LLR_W+:SYM_LLR_W]);
        end else begin
          pack_take[j*(DROPS+1)+d] = 1'b0;
        end
      end
    end
  end

  reg pack_p1_valid;
  reg pack_p1_sof;
  reg [1:0] pack_p1_format;
  reg [RANK_W-1:0] pack_p1_symbols;
  reg [LANES*SYM_LLR_W-1:0] pack_p1_llr;

  always @(posedge clk) begin
    pack_p1_sof <= in_sof;
    pack_p1_format <= in_format;
    pack_p1_symbols <= pack_count[0];
    pack_p1_llr <= pack_compact;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_p1_valid <= 1'b0;
    end else begin
      pack_p1_valid <= in_valid;
    end
  end

  // dense layout: symbol j of m bits per dimension takes units m*j to m*j+m-1
  reg [WORD_W-1:0] pack_dense;
  reg [WORD_W-1:0] pack_dense_qpsk;
  reg [WORD_W-1:0] pack_dense_16;
  reg [WORD_W-1:0] pack_dense_64;

  always @(*) begin
    for (i = 0; i < UNITS; i = i + 1) begin
      pack_dense_qpsk[i*UNIT_W+:UNIT_W] = (i < LANES) ? pack_p1_llr[(i%LANES)*SYM_LLR_W+:UNIT_W] : {UNIT_W{1'b0}};
      pack_dense_16[i*UNIT_W+:UNIT_W] = (i < 2 * LANES) ?
          pack_p1_llr[((i/2)%LANES)*SYM_LLR_W+(i%2)*UNIT_W+:UNIT_W] : {UNIT_W{1'b0}};
      pack_dense_64[i*UNIT_W+:UNIT_W] = pack_p1_llr[(i/3)*SYM_LLR_W+(i%3)*UNIT_W+:UNIT_W];
    end
    case (pack_p1_format)
      FMT_QPSK:  pack_dense = pack_dense_qpsk;
      FMT_QAM16: pack_dense = pack_dense_16;
      default:   pack_dense = pack_dense_64;
    endcase
  end

  reg pack_p2_valid;
  reg pack_p2_sof;
  reg [COUNT_W-1:0] pack_p2_units;
  reg [WORD_W-1:0] pack_p2_dense;

  always @(posedge clk) begin
    pack_p2_sof <= pack_p1_sof;
    pack_p2_units <= {{(COUNT_W - RANK_W) {1'b0}}, pack_p1_symbols} * ((pack_p1_format == FMT_QPSK) ? 9'd1 :
        (pack_p1_format == FMT_QAM16) ? 9'd2 : 9'd3);
    pack_p2_dense <= pack_dense;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_p2_valid <= 1'b0;
    end else begin
      pack_p2_valid <= pack_p1_valid;
    end
  end

  // fill level in units of four LLRs, and what the merge stage does next
  reg pack_armed;
  reg [COUNT_W-1:0] pack_fill;
  wire [COUNT_W:0] pack_total = {1'b0, pack_fill} + {1'b0, pack_p2_units};
  wire pack_full = pack_total >= UNITS[COUNT_W:0];
  wire pack_word = pack_p2_valid & enable;
  wire pack_start = pack_word & pack_p2_sof;
  wire pack_flush = pack_start & pack_armed & (pack_fill != {COUNT_W{1'b0}});
  wire pack_add = pack_word & ~pack_p2_sof & pack_armed;
  wire pack_emit = pack_add & pack_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_armed <= 1'b0;
      pack_fill  <= {COUNT_W{1'b0}};
    end else if (!enable) begin
      pack_armed <= 1'b0;
      pack_fill  <= {COUNT_W{1'b0}};
    end else if (pack_start) begin
      pack_armed <= 1'b1;
      pack_fill  <= {COUNT_W{1'b0}};
    end else if (pack_add) begin
      pack_fill <= pack_emit ? (pack_total[COUNT_W-1:0] - UNITS[COUNT_W-1:0]) : pack_total[COUNT_W-1:0];
    end
  end

  reg pack_p3_flush;
  reg pack_p3_add;
  reg pack_p3_emit;
  reg pack_p3_start;
  reg pack_p3_clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_p3_flush <= 1'b0;
      pack_p3_add   <= 1'b0;
      pack_p3_emit  <= 1'b0;
      pack_p3_start <= 1'b0;
      pack_p3_clear <= 1'b0;
    end else begin
      pack_p3_flush <= pack_flush;
      pack_p3_add   <= pack_add;
      pack_p3_emit  <= pack_emit;
      pack_p3_start <= pack_start;
      pack_p3_clear <= ~enable | (pack_start & ~pack_flush);
    end
  end

  // shift and merge, one LLR of every unit per slice
  genvar slice;
  genvar unit;
  generate
    for (slice = 0; slice < 4; slice = slice + 1) begin : g_slice
      wire [UNITS*LLR_W-1:0] dense;
      wire [UNITS*LLR_W-1:0] data;

      for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_unit
        assign dense[unit*LLR_W+:LLR_W] = pack_p2_dense[unit*UNIT_W+slice*LLR_W+:LLR_W];
        assign llr_data[unit*UNIT_W+slice*LLR_W+:LLR_W] = data[unit*LLR_W+:LLR_W];
      end

      kb_dm_pack_merge #(
          .UNITS  (UNITS),
          .UNIT_W (LLR_W),
          .COUNT_W(COUNT_W)
      ) u_merge (
          .clk  (clk),
          .fill (pack_fill),
          .dense(dense),
          .clear(pack_p3_clear),
          .flush(pack_p3_flush),
          .emit (pack_p3_emit),
          .add  (pack_p3_add),
          .data (data)
      );
    end
  endgenerate

  reg pack_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid <= 1'b0;
      llr_sof <= 1'b0;
      pack_first <= 1'b0;
    end else begin
      llr_valid <= pack_p3_flush | pack_p3_emit;
      llr_sof   <= (pack_p3_flush | pack_p3_emit) & pack_first;
      if (pack_p3_start) begin
        pack_first <= 1'b1;
      end else if (pack_p3_emit) begin
        pack_first <= 1'b0;
      end
    end
  end

endmodule
