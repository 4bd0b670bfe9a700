module kb_ctl_mon #(
    parameter integer SYMS_PER_CLK = 32,
    parameter integer SNAP_W = 480
) (
    input wire clk,
    input wire rst_n,
    input wire mon_clear,

    input wire [ 3:0] seq_state,
    input wire        seq_cd_neg,
    input wire [ 1:0] seq_ea_mode,
    input wire        seq_ev_lock,
    input wire        seq_ev_restart,
    input wire [17:0] seq_cd_psnm,
    input wire        seq_center_fault,

    input wire        ic_sat,
    input wire        cd_sat,
    input wire [15:0] tr_tone,
    input wire        tr_lock,
    input wire        tr_farrow_sat,
    input wire [15:0] tr_farrow_mu,
    input wire [23:0] tr_synth_word,
    input wire        eq_sat,
    input wire        ea_conv,
    input wire        ea_sat,
    input wire [15:0] ea_dgd,
    input wire        fs_lock,
    input wire        fs_swap,
    input wire        fs_conj_x,
    input wire        fs_conj_y,
    input wire        fr_lock,
    input wire [31:0] fr_freq,
    input wire        cpr_lock,
    input wire        cpr_slip_x,
    input wire        cpr_slip_y,
    input wire [15:0] dm_snr,
    input wire [ 7:0] dm_pilot_bits,
    input wire [ 7:0] dm_pilot_errs,

    output wire [SNAP_W-1:0] mon_snapshot
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "kb_build.vh"
  `include "kb_enums.vh"
  `include "kb_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_W = 32;
  localparam integer CNT_W = 32;
  localparam integer FO_SHIFT = 25 - LOG2_S;
  localparam integer FO_PROD_W = 32 + 12;

  reg [CNT_W-1:0] pilot_err_q;
  reg [CNT_W-1:0] pilot_bits_q;
  reg [CNT_W-1:0] slips_q;
  reg [CNT_W-1:0] slips_x_q;
  reg [CNT_W-1:0] slips_y_q;
  reg signed [FO_PROD_W-1:0] fo_high_q;
  reg signed [FO_PROD_W-1:0] fo_low_q;
  reg signed [FO_PROD_W-1:0] fo_prod_q;
  reg [CNT_W-1:0] sat_q;
  reg [MON_ACQ_W-1:0] acq_done_q;
  reg [MON_ACQ_W-1:0] acq_restart_q;

  wire [CNT_W:0] pilot_err_sum;
  wire [CNT_W:0] pilot_bits_sum;
  wire sat_any;
  wire [CNT_W:0] slips_sum;
  wire signed [17:0] cd_in_use;
  wire signed [FO_PROD_W-1:0] fo_word;
  wire signed [FO_PROD_W-1:0] fo_khz;
  // the kHz value of a 32-bit word needs 23 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FO_PROD_W-1:0] fo_khz_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [WORD_W-1:0] status_word;

  // pilot error ratio counters stop together so the ratio stays valid
  assign pilot_err_sum = {1'b0, pilot_err_q} + {{(CNT_W - 7) {1'b0}}, dm_pilot_errs};
  assign pilot_bits_sum = {1'b0, pilot_bits_q} + {{(CNT_W - 7) {1'b0}}, dm_pilot_bits};
  assign sat_any = ic_sat | cd_sat | tr_farrow_sat | eq_sat | ea_sat;
  assign slips_sum = {1'b0, slips_q} + {{(CNT_W - 1) {1'b0}}, cpr_slip_x} +
      {{(CNT_W - 1) {1'b0}}, cpr_slip_y};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_err_q <= {CNT_W{1'b0}};
      pilot_bits_q <= {CNT_W{1'b0}};
      slips_q <= {CNT_W{1'b0}};
      slips_x_q <= {CNT_W{1'b0}};
      slips_y_q <= {CNT_W{1'b0}};
      sat_q <= {CNT_W{1'b0}};
      acq_done_q <= {MON_ACQ_W{1'b0}};
      acq_restart_q <= {MON_ACQ_W{1'b0}};
    end else if (mon_clear) begin
      pilot_err_q <= {CNT_W{1'b0}};
      pilot_bits_q <= {CNT_W{1'b0}};
      slips_q <= {CNT_W{1'b0}};
      slips_x_q <= {CNT_W{1'b0}};
      slips_y_q <= {CNT_W{1'b0}};
      sat_q <= {CNT_W{1'b0}};
      acq_done_q <= {MON_ACQ_W{1'b0}};
      acq_restart_q <= {MON_ACQ_W{1'b0}};
    end else begin
      if (!pilot_err_sum[CNT_W] && !pilot_bits_sum[CNT_W]) begin
        pilot_err_q  <= pilot_err_sum[CNT_W-1:0];
        pilot_bits_q <= pilot_bits_sum[CNT_W-1:0];
      end
      slips_q <= slips_sum[CNT_W] ? {CNT_W{1'b1}} : slips_sum[CNT_W-1:0];
      if (cpr_slip_x && (slips_x_q != {CNT_W{1'b1}})) begin
        slips_x_q <= slips_x_q + 1'b1;
      end
      if (cpr_slip_y && (slips_y_q != {CNT_W{1'b1}})) begin
        slips_y_q <= slips_y_q + 1'b1;
      end
      if (sat_any && (sat_q != {CNT_W{1'b1}})) begin
        sat_q <= sat_q + 1'b1;
      end
      if (seq_ev_lock && (acq_done_q != {MON_ACQ_W{1'b1}})) begin
        acq_done_q <= acq_done_q + 1'b1;
      end
      if (seq_ev_restart && (acq_restart_q != {MON_ACQ_W{1'b1}})) begin
        acq_restart_q <= acq_restart_q + 1'b1;
      end
    end
  end

  // status flags
  always @(*) begin
    status_word = {WORD_W{1'b0}};
    status_word[STATUS_TRACKING] = (seq_state == SEQ_TRACK);
    status_word[STATUS_SEQ_LSB+:STATUS_SEQ_W] = seq_state;
    status_word[STATUS_CD_NEG] = seq_cd_neg;
    status_word[STATUS_TR_LOCK] = tr_lock;
    status_word[STATUS_EA_CONV] = ea_conv;
    status_word[STATUS_FS_LOCK] = fs_lock;
    status_word[STATUS_FR_LOCK] = fr_lock;
    status_word[STATUS_CPR_LOCK] = cpr_lock;
    status_word[STATUS_FS_SWAP] = fs_swap;
    status_word[STATUS_FS_CONJ_X] = fs_conj_x;
    status_word[STATUS_FS_CONJ_Y] = fs_conj_y;
    status_word[STATUS_CENTER_FAULT] = seq_center_fault;
    status_word[STATUS_EA_MODE_LSB+:STATUS_EA_MODE_W] = seq_ea_mode;
  end

  // the programmed range keeps the negation away from the most negative value
  assign cd_in_use = seq_cd_neg ? -$signed(seq_cd_psnm) : $signed(seq_cd_psnm);

  // frequency word to kHz, 3000 = 3072 - 72 as two shifted pairs
  assign fo_word   = {{(FO_PROD_W - 32) {fr_freq[31]}}, fr_freq};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fo_high_q <= {FO_PROD_W{1'b0}};
      fo_low_q  <= {FO_PROD_W{1'b0}};
      fo_prod_q <= {FO_PROD_W{1'b0}};
    end else begin
      fo_high_q <= (fo_word <<< 11) + (fo_word <<< 10);
      fo_low_q  <= (fo_word <<< 6) + (fo_word <<< 3);
      fo_prod_q <= fo_high_q - fo_low_q;
    end
  end

  assign fo_khz = fo_prod_q >>> FO_SHIFT;
  assign fo_khz_bits = fo_khz;

  assign mon_snapshot = {
    slips_y_q,
    slips_x_q,
    acq_restart_q,
    acq_done_q,
    sat_q,
    slips_q,
    pilot_bits_q,
    pilot_err_q,
    {16'd0, ea_dgd},
    {16'd0, dm_snr},
    fo_khz_bits[WORD_W-1:0],
    {{(WORD_W - 16) {tr_farrow_mu[15]}}, tr_farrow_mu},
    {{(WORD_W - 24) {tr_synth_word[23]}}, tr_synth_word},
    {16'd0, tr_tone},
    {{(WORD_W - 18) {cd_in_use[17]}}, cd_in_use},
    status_word
  };

endmodule
