module kb_dm #(
    parameter integer SYMS_PER_CLK = 32
) (
    input wire clk,
    input wire rst_n,
    input wire seq_dm_en,
    input wire [1:0] cfg_format,
    input wire cpr_valid,
    input wire cpr_sof,
    input wire cpr_epoch,
    input wire [SYMS_PER_CLK*2*12-1:0] cpr_x,
    input wire [SYMS_PER_CLK*2*12-1:0] cpr_y,
    input wire [SYMS_PER_CLK*2-1:0] cpr_tag,
    input wire [SYMS_PER_CLK*2-1:0] cpr_ref_x,
    input wire [SYMS_PER_CLK*2-1:0] cpr_ref_y,
    output wire llr_valid,
    output wire llr_sof,
    output wire [SYMS_PER_CLK*12*8-1:0] llr_data,
    output wire [15:0] dm_snr,
    output wire [7:0] dm_pilot_bits,
    output wire [7:0] dm_pilot_errs
);

  `include "kb_build.vh"
  `include "kb_widths.vh"
  `include "kb_enums.vh"

  localparam integer GAIN_W = 16;
  localparam integer KINV_W = 14;
  localparam integer SYMS_W = S * 2 * SYM_W;
  localparam integer LLR_DELAY = 3;

  // format latched on a new epoch
  reg dm_cfg_seen;
  reg dm_cfg_epoch;
  reg [1:0] dm_cfg_format;
  wire dm_cfg_change = cpr_valid & (~dm_cfg_seen | (cpr_epoch != dm_cfg_epoch));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_cfg_seen   <= 1'b0;
      dm_cfg_epoch  <= 1'b0;
      dm_cfg_format <= FMT_QPSK;
    end else if (dm_cfg_change) begin
      dm_cfg_seen   <= 1'b1;
      dm_cfg_epoch  <= cpr_epoch;
      dm_cfg_format <= (cfg_format > FMT_QAM64) ? FMT_QAM64 : cfg_format;
    end
  end

  // input register
  reg dm_s1_valid;
  // Pilot bits are counted only while the enable is high, which is in tracking.
  // Before the phase anchor the symbols sit in an arbitrary quadrant, and their
  // errors would enter the pre-FEC count.
  reg dm_s1_count;
  reg dm_s1_sof;
  reg [1:0] dm_s1_format;
  reg [SYMS_W-1:0] dm_s1_x;
  reg [SYMS_W-1:0] dm_s1_y;
  reg [S*TAG_W-1:0] dm_s1_tag;
  reg [S*REF_W-1:0] dm_s1_ref_x;
  reg [S*REF_W-1:0] dm_s1_ref_y;
  wire [1:0] dm_format_now = dm_cfg_change ? ((cfg_format > FMT_QAM64) ? FMT_QAM64 : cfg_format) :
      dm_cfg_format;

  always @(posedge clk) begin
    dm_s1_sof <= cpr_sof;
    dm_s1_format <= dm_format_now;
    dm_s1_x <= cpr_x;
    dm_s1_y <= cpr_y;
    dm_s1_tag <= cpr_tag;
    dm_s1_ref_x <= cpr_ref_x;
    dm_s1_ref_y <= cpr_ref_y;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_s1_valid <= 1'b0;
      dm_s1_count <= 1'b0;
    end else begin
      dm_s1_valid <= cpr_valid;
      dm_s1_count <= seq_dm_en;
    end
  end

  // pilot statistics and the gain
  wire [3*GAIN_W-1:0] dm_gain;
  wire [3*KINV_W-1:0] dm_level_scale;

  kb_dm_snr #(
      .LANES (S),
      .SYM_W (SYM_W),
      .GAIN_W(GAIN_W),
      .KINV_W(KINV_W)
  ) u_snr (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dm_s1_valid),
      .in_count(dm_s1_count),
      .in_x(dm_s1_x),
      .in_y(dm_s1_y),
      .in_tag(dm_s1_tag),
      .in_ref_x(dm_s1_ref_x),
      .in_ref_y(dm_s1_ref_y),
      .noise(dm_snr),
      .pilot_bits(dm_pilot_bits),
      .pilot_errs(dm_pilot_errs),
      .gain(dm_gain),
      .level_scale(dm_level_scale)
  );

  // soft bits
  wire [S*12*LLR_W-1:0] dm_llr;

  kb_dm_llr #(
      .LANES (S),
      .SYM_W (SYM_W),
      .LLR_W (LLR_W),
      .GAIN_W(GAIN_W),
      .KINV_W(KINV_W)
  ) u_llr (
      .clk(clk),
      .in_x(dm_s1_x),
      .in_y(dm_s1_y),
      .in_format(dm_s1_format),
      .gain(dm_gain),
      .level_scale(dm_level_scale),
      .llr(dm_llr)
  );

  // word fields beside the soft bits
  reg [LLR_DELAY-1:0] dm_valid_q;
  reg [LLR_DELAY-1:0] dm_sof_q;
  reg [2*LLR_DELAY-1:0] dm_format_q;
  reg [LLR_DELAY*S-1:0] dm_payload_q;
  wire [S-1:0] dm_s1_payload;

  genvar i;
  generate
    for (i = 0; i < S; i = i + 1) begin : g_payload
      assign dm_s1_payload[i] = dm_s1_tag[i*TAG_W+:TAG_W] == TAG_PAYLOAD;
    end
  endgenerate

  always @(posedge clk) begin
    dm_sof_q <= {dm_sof_q[LLR_DELAY-2:0], dm_s1_sof};
    dm_format_q <= {dm_format_q[2*LLR_DELAY-3:0], dm_s1_format};
    dm_payload_q <= {dm_payload_q[(LLR_DELAY-1)*S-1:0], dm_s1_payload};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_valid_q <= {LLR_DELAY{1'b0}};
    end else begin
      dm_valid_q <= {dm_valid_q[LLR_DELAY-2:0], dm_s1_valid};
    end
  end

  // payload packing
  kb_dm_pack #(
      .LANES(S),
      .LLR_W(LLR_W)
  ) u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .enable(seq_dm_en),
      .in_valid(dm_valid_q[LLR_DELAY-1]),
      .in_sof(dm_sof_q[LLR_DELAY-1]),
      .in_format(dm_format_q[2*LLR_DELAY-1-:2]),
      .in_payload(dm_payload_q[LLR_DELAY*S-1-:S]),
      .in_llr(dm_llr),
      .llr_valid(llr_valid),
      .llr_sof(llr_sof),
      .llr_data(llr_data)
  );

endmodule
