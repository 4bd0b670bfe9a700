module kb_ea_cons (
    clk,
    rst_n,
    cfg_eq_taps,
    cfg_cons_period,
    cfg_fft_cons,
    block,
    run,
    shift,
    generation,
    read_set,
    read_data,
    taps_valid,
    taps_last,
    taps_near,
    span_low,
    span_high,
    apply_valid,
    apply_set,
    apply_shift,
    apply_generation,
    apply_data,
    pass_start,
    pass_shifted,
    sat
);

  parameter integer SYMS_PER_CLK = 32;
  parameter integer GEN_W = 4;

  `include "kb_build.vh"
  `include "kb_widths.vh"
  `include "kb_regs.vh"

  localparam integer CW = FFT_W;
  localparam integer VEC_W = NFFT * 2 * CW;
  localparam integer TWIDDLES = (LOG2_NFFT - 1) / 2;
  localparam integer FFT_LATENCY = LOG2_NFFT + 2 * TWIDDLES;
  localparam integer PASS_LEN = 2 * FFT_LATENCY + 12;
  localparam integer STEP_W = 7;
  localparam integer NEAR = 32;
  localparam integer NEAR_W = NEAR * 2 * CW;
  localparam integer SHIFT_W = 5;
  localparam integer SPAN_W = 6;
  localparam integer SETTLE = 7;
  localparam signed [FFT_W-1:0] SETTLE_HIGH = SETTLE[FFT_W-1:0];
  localparam signed [FFT_W-1:0] SETTLE_LOW = -SETTLE_HIGH;
  localparam integer W_GAIN = WST_W - (WM_W - WM_FRAC) - WM_FRAC;
  localparam integer V_GAIN = V_FRAC;
  localparam [LOG2_NFFT-1:0] ALL_HALVE = {LOG2_NFFT{1'b1}};
  localparam integer LAST_STEP_I = PASS_LEN - 1;
  localparam [STEP_W-1:0] LAST_STEP = LAST_STEP_I[STEP_W-1:0];
  localparam [F_EQ_TAPS_W-1:0] SPAN_MIN = F_EQ_TAPS_MIN[F_EQ_TAPS_W-1:0];
  localparam [F_EQ_TAPS_W-1:0] SPAN_MAX = F_EQ_TAPS_MAX[F_EQ_TAPS_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [F_EQ_TAPS_W-1:0] cfg_eq_taps;
  input wire [F_CONS_PERIOD_W-1:0] cfg_cons_period;
  input wire [LOG2_NFFT-1:0] cfg_fft_cons;
  input wire block;
  input wire run;
  input wire [1:0] shift;
  input wire [GEN_W-1:0] generation;
  output reg [2:0] read_set;
  input wire [VEC_W-1:0] read_data;
  output reg taps_valid;
  output reg taps_last;
  output reg [NEAR_W-1:0] taps_near;
  output reg signed [SPAN_W-1:0] span_low;
  output reg signed [SPAN_W-1:0] span_high;
  output reg apply_valid;
  output reg [2:0] apply_set;
  output reg [SHIFT_W-1:0] apply_shift;
  output reg [GEN_W-1:0] apply_generation;
  output reg [VEC_W-1:0] apply_data;
  output wire pass_start;
  output reg pass_shifted;
  output reg sat;

  function automatic [2*CW-1:0] swap;
    input [2*CW-1:0] word;
    begin
      swap = {word[CW-1:0], word[2*CW-1:CW]};
    end
  endfunction

  function automatic [CW-1:0] clip;
    input [CW:0] value;
    begin
      if (value[CW] != value[CW-1]) begin
        clip = {value[CW], {(CW - 1) {~value[CW]}}};
      end else begin
        clip = value[CW-1:0];
      end
    end
  endfunction

  // A difference of SETTLE LSB or less is the rounding of the inverse, not a tap. It is dropped,
  // because rounding added on every pass builds up in W wherever the gradient is too weak to
  // remove it, which is outside the signal band at high SNR.
  function automatic [CW-1:0] settle;
    input [CW-1:0] value;
    begin
      if ($signed(value) >= SETTLE_LOW && $signed(value) <= SETTLE_HIGH) begin
        settle = {CW{1'b0}};
      end else begin
        settle = value;
      end
    end
  endfunction

  function automatic [SHIFT_W-1:0] popcount;
    input [LOG2_NFFT-1:0] bits;
    integer b;
    begin
      popcount = {SHIFT_W{1'b0}};
      for (b = 0; b < LOG2_NFFT; b = b + 1) begin
        popcount = popcount + {{(SHIFT_W - 1) {1'b0}}, bits[b]};
      end
    end
  endfunction

  // pass timing
  reg [F_CONS_PERIOD_W-1:0] ea_cons_blocks;
  reg [STEP_W-1:0] ea_cons_step;
  reg ea_cons_busy;

  wire ea_cons_due = (ea_cons_blocks >= cfg_cons_period) && (cfg_cons_period != 0);
  assign pass_start = run & ~ea_cons_busy & ea_cons_due;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_cons_blocks <= {F_CONS_PERIOD_W{1'b0}};
      ea_cons_step   <= {STEP_W{1'b0}};
      ea_cons_busy   <= 1'b0;
    end else begin
      if (pass_start) begin
        ea_cons_blocks <= {F_CONS_PERIOD_W{1'b0}};
      end else if (block && !ea_cons_due) begin
        ea_cons_blocks <= ea_cons_blocks + 1'b1;
      end

      if (pass_start) begin
        ea_cons_busy <= 1'b1;
        ea_cons_step <= {STEP_W{1'b0}};
      end else if (ea_cons_busy) begin
        ea_cons_busy <= (ea_cons_step != LAST_STEP);
        ea_cons_step <= ea_cons_step + 1'b1;
      end
    end
  end

  // settings held for the whole pass
  reg [GEN_W-1:0] ea_cons_generation;
  reg [LOG2_NFFT-1:0] ea_cons_scale;
  reg [1:0] ea_cons_shift;

  wire [F_EQ_TAPS_W-1:0] ea_cons_span = (cfg_eq_taps < SPAN_MIN) ? SPAN_MIN :
      (cfg_eq_taps > SPAN_MAX) ? SPAN_MAX : cfg_eq_taps;
  wire [SPAN_W-1:0] ea_cons_half = {1'b0, ea_cons_span[SPAN_W-1:1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_cons_generation <= {GEN_W{1'b0}};
      ea_cons_scale <= {LOG2_NFFT{1'b0}};
      ea_cons_shift <= 2'b00;
      span_low <= {SPAN_W{1'b0}};
      span_high <= {SPAN_W{1'b0}};
      pass_shifted <= 1'b0;
    end else if (pass_start) begin
      ea_cons_generation <= generation;
      ea_cons_scale <= cfg_fft_cons;
      ea_cons_shift <= shift;
      span_low <= -$signed(ea_cons_half);
      span_high <= $signed(ea_cons_span - ea_cons_half - 1'b1);
      pass_shifted <= (shift != 2'b00);
    end
  end

  // read the eight sets, W then V
  reg ea_cons_read;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_set <= 3'd0;
      ea_cons_read <= 1'b0;
    end else begin
      read_set <= ea_cons_step[2:0];
      ea_cons_read <= ea_cons_busy && (ea_cons_step < 8);
    end
  end

  // one engine, the inverse is the forward transform between two re/im swaps
  reg ea_cons_in_valid;
  reg [VEC_W-1:0] ea_cons_in_data;
  reg [LOG2_NFFT-1:0] ea_cons_in_scale;
  reg ea_cons_in_inverse;
  reg [2:0] ea_cons_in_set;
  wire ea_cons_out_valid;
  wire [VEC_W-1:0] ea_cons_out_data;
  wire ea_cons_fft_sat;

  kb_fft #(
      .NPTS(NFFT),
      .W(CW),
      .INVERSE(0)
  ) u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ea_cons_in_valid),
      .scale(ea_cons_in_scale),
      .in_data(ea_cons_in_data),
      .out_valid(ea_cons_out_valid),
      .out_data(ea_cons_out_data),
      .sat(ea_cons_fft_sat)
  );

  reg [  FFT_LATENCY-1:0] ea_cons_tag_inverse;
  reg [3*FFT_LATENCY-1:0] ea_cons_tag_set;

  always @(posedge clk) begin
    ea_cons_tag_inverse <= {ea_cons_tag_inverse[FFT_LATENCY-2:0], ea_cons_in_inverse};
    ea_cons_tag_set <= {ea_cons_tag_set[3*(FFT_LATENCY-1)-1:0], ea_cons_in_set};
  end

  wire ea_cons_out_inverse = ea_cons_tag_inverse[FFT_LATENCY-1];
  wire [2:0] ea_cons_out_set = ea_cons_tag_set[3*(FFT_LATENCY-1)+:3];

  // taps out of the inverse, shifted by whole symbols and cut to the span
  wire [VEC_W-1:0] ea_cons_taps;
  wire [VEC_W-1:0] ea_cons_diff;
  wire [NFFT-1:0] ea_cons_diff_sat;
  wire signed [31:0] ea_cons_low32 = {{26{span_low[SPAN_W-1]}}, span_low};
  wire signed [31:0] ea_cons_high32 = {{26{span_high[SPAN_W-1]}}, span_high};

  genvar bin;
  generate
    for (bin = 0; bin < NFFT; bin = bin + 1) begin : g_bin
      localparam integer POSITION = (bin < NFFT / 2) ? bin : bin - NFFT;
      localparam integer LATER = (bin + 2) % NFFT;
      localparam integer EARLIER = (bin + NFFT - 2) % NFFT;

      wire [2*CW-1:0] moved;
      wire in_span;
      wire [CW-1:0] keep_re;
      wire [CW-1:0] keep_im;
      wire [CW:0] diff_re;
      wire [CW:0] diff_im;
      wire [CW-1:0] clipped_re;
      wire [CW-1:0] clipped_im;

      assign ea_cons_taps[2*CW*bin+:2*CW] = swap(ea_cons_out_data[2*CW*bin+:2*CW]);

      assign moved = (ea_cons_shift == 2'b01) ? ea_cons_taps[2*CW*LATER+:2*CW] :
          (ea_cons_shift == 2'b11) ? ea_cons_taps[2*CW*EARLIER+:2*CW] :
          ea_cons_taps[2*CW*bin+:2*CW];
      assign in_span = (POSITION >= ea_cons_low32) && (POSITION <= ea_cons_high32);
      assign keep_re = in_span ? moved[CW-1:0] : {CW{1'b0}};
      assign keep_im = in_span ? moved[2*CW-1:CW] : {CW{1'b0}};
      assign diff_re = {keep_re[CW-1], keep_re} -
          {ea_cons_taps[2*CW*bin+CW-1], ea_cons_taps[2*CW*bin+:CW]};
      assign diff_im = {keep_im[CW-1], keep_im} -
          {ea_cons_taps[2*CW*bin+2*CW-1], ea_cons_taps[2*CW*bin+CW+:CW]};
      assign clipped_re = clip(diff_re);
      assign clipped_im = clip(diff_im);
      assign ea_cons_diff[2*CW*bin+:2*CW] = {settle(clipped_im), settle(clipped_re)};
      assign ea_cons_diff_sat[bin] = (clipped_re != diff_re[CW-1:0]) ||
          (clipped_im != diff_im[CW-1:0]);
    end
  endgenerate

  // engine input, the read sets first and the differences one transform later
  wire ea_cons_back = ea_cons_out_valid & ea_cons_out_inverse;
  integer m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_cons_in_valid   <= 1'b0;
      ea_cons_in_inverse <= 1'b0;
    end else begin
      ea_cons_in_valid   <= ea_cons_read | ea_cons_back;
      ea_cons_in_inverse <= ea_cons_read;
    end
  end

  always @(posedge clk) begin
    ea_cons_in_set   <= ea_cons_read ? read_set : ea_cons_out_set;
    ea_cons_in_scale <= ea_cons_read ? ALL_HALVE : ea_cons_scale;
    for (m = 0; m < NFFT; m = m + 1) begin
      ea_cons_in_data[2*CW*m+:2*CW] <= ea_cons_read ? swap(read_data[2*CW*m+:2*CW]) :
          ea_cons_diff[2*CW*m+:2*CW];
    end
  end

  // taps near the centre for the centroid, W sets only
  integer t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_valid <= 1'b0;
      taps_last  <= 1'b0;
    end else begin
      taps_valid <= ea_cons_back & ~ea_cons_out_set[2];
      taps_last  <= ea_cons_back & (ea_cons_out_set == 3'd3);
    end
  end

  always @(posedge clk) begin
    for (t = 0; t < NEAR; t = t + 1) begin
      taps_near[2*CW*t+:2*CW] <= ea_cons_taps[2*CW*((t-NEAR/2+NFFT)%NFFT)+:2*CW];
    end
  end

  // differences back in the frequency domain
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_valid <= 1'b0;
      apply_set <= 3'd0;
      apply_generation <= {GEN_W{1'b0}};
      apply_shift <= {SHIFT_W{1'b0}};
      sat <= 1'b0;
    end else begin
      apply_valid <= ea_cons_out_valid & ~ea_cons_out_inverse;
      apply_set <= ea_cons_out_set;
      apply_generation <= ea_cons_generation;
      apply_shift <= (ea_cons_out_set[2] ? V_GAIN[SHIFT_W-1:0] : W_GAIN[SHIFT_W-1:0]) + popcount(
          ea_cons_scale
      );
      sat <= ea_cons_fft_sat | (ea_cons_back & (|ea_cons_diff_sat));
    end
  end

  always @(posedge clk) begin
    apply_data <= ea_cons_out_data;
  end

endmodule
