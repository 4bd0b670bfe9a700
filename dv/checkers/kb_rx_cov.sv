module kb_cov_cfg (
    input logic       clk,
    input logic       rst_n,
    input logic       ctl_epoch,
    input logic [1:0] cfg_format,
    input logic [8:0] cfg_pilot_k,
    input logic [5:0] cfg_eq_taps,
    input logic [5:0] cfg_angles,
    input logic [4:0] cfg_nu,
    input logic       seq_run,
    input logic [1:0] seq_ea_mode,
    input logic       seq_dm_en,
    input logic       seq_cd_neg,
    input logic       fs_swap,
    input logic       fs_conj_x,
    input logic       fs_conj_y,
    input logic       cpr_slip_x,
    input logic       cpr_slip_y
);

  localparam int K_OTHER = 0;
  localparam int K_16 = 1;
  localparam int K_32 = 2;
  localparam int K_48 = 3;
  localparam int K_256 = 4;
  localparam int K_NOT_POW2 = 5;

  localparam int PHASE_IDLE = 0;
  localparam int PHASE_ACQ = 1;
  localparam int PHASE_TRACK = 2;

  localparam int MODE_RDE = 0;
  localparam int MODE_DD = 1;
  localparam int MODE_DD_RATE = 2;
  localparam int MODE_OTHER = 3;

  int pilot_class;
  int span_class;
  int commit_phase;
  int track_mode;
  logic epoch_q;
  logic tracking_q;
  logic [1:0] slip;

  always_comb begin
    case (cfg_pilot_k)
      9'd16: pilot_class = K_16;
      9'd32: pilot_class = K_32;
      9'd48: pilot_class = K_48;
      9'd256: pilot_class = K_256;
      default: pilot_class = $onehot(cfg_pilot_k) ? K_OTHER : K_NOT_POW2;
    endcase
    span_class = cfg_eq_taps[0] ? 1 : int'(cfg_eq_taps);
    commit_phase = seq_dm_en ? PHASE_TRACK : seq_run ? PHASE_ACQ : PHASE_IDLE;
    if (seq_ea_mode == 2'd2) track_mode = MODE_RDE;
    else if (seq_ea_mode == 2'd3) track_mode = (cfg_nu == 5'd0) ? MODE_DD : MODE_DD_RATE;
    else track_mode = MODE_OTHER;
    slip = {cpr_slip_y, cpr_slip_x};
  end

  // settings in use, taken on each entry into tracking and each promotion in tracking
  covergroup cg_setting;
    cp_format: coverpoint cfg_format {bins qpsk = {0}; bins qam16 = {1}; bins qam64 = {2};}
    cp_pilot_k: coverpoint pilot_class {
      bins k16 = {K_16}; bins k32 = {K_32}; bins k48 = {K_48}; bins k256 = {K_256};
      bins not_pow2 = {K_NOT_POW2};
    }
    cp_span: coverpoint span_class {bins taps8 = {8}; bins taps16 = {16}; bins taps32 = {32}; bins odd = {1};}
    cp_angles: coverpoint cfg_angles {bins angles8 = {8}; bins angles16 = {16}; bins angles32 = {32};}
    cp_track_mode: coverpoint track_mode {bins rde = {MODE_RDE}; bins dd = {MODE_DD}; bins dd_rate = {MODE_DD_RATE};}
  endgroup

  covergroup cg_polarity;
    cp_cd_neg: coverpoint seq_cd_neg {bins programmed = {0}; bins negated = {1};}
    cp_swap: coverpoint fs_swap {bins straight = {0}; bins swapped = {1};}
    cp_conj_x: coverpoint fs_conj_x {bins straight = {0}; bins conjugated = {1};}
    cp_conj_y: coverpoint fs_conj_y {bins straight = {0}; bins conjugated = {1};}
  endgroup

  covergroup cg_commit;
    cp_phase: coverpoint commit_phase {
      bins idle = {PHASE_IDLE}; bins acquisition = {PHASE_ACQ}; bins tracking = {PHASE_TRACK};
    }
  endgroup

  covergroup cg_slip;
    cp_slip: coverpoint slip {bins x = {2'b01}; bins y = {2'b10}; bins both = {2'b11};}
  endgroup

  cg_setting setting_cov = new;
  cg_polarity polarity_cov = new;
  cg_commit commit_cov = new;
  cg_slip slip_cov = new;

  // the epoch toggles on the clock of promotion, with the new set in place
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= 1'b0;
      tracking_q <= 1'b0;
    end else begin
      epoch_q <= ctl_epoch;
      tracking_q <= seq_dm_en;
      if (ctl_epoch != epoch_q) commit_cov.sample();
      if ((seq_dm_en && !tracking_q) || (seq_dm_en && ctl_epoch != epoch_q)) setting_cov.sample();
      if (seq_dm_en && !tracking_q) polarity_cov.sample();
      if (cpr_slip_x || cpr_slip_y) slip_cov.sample();
    end
  end

endmodule

module kb_cov_seq (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] seq_state,
    input logic        seq_ev_timeout,
    input logic        seq_ev_loss,
    input logic        fs_lock,
    input logic        tr_lock,
    input logic        ic_underrun,
    input logic        ea_singular,
    input logic        ea_center_fault,
    input logic [ 4:0] cpr_pherr_num,
    input logic [15:0] tr_tone,
    input logic [15:0] cfg_tone_min
);

  localparam logic [3:0] ST_CD_POS = 4'd2;
  localparam logic [3:0] ST_CD_NEG = 4'd3;
  localparam logic [3:0] ST_CMA = 4'd5;
  localparam logic [3:0] ST_SWITCH = 4'd9;
  localparam logic [3:0] ST_TRACK = 4'd10;

  localparam int STEP_CD = 0;
  localparam int STEP_SWITCH = 6;

  localparam int LOSS_UNDERRUN = 0;
  localparam int LOSS_FRAME = 1;
  localparam int LOSS_TIMING = 2;
  localparam int LOSS_CENTER = 3;
  localparam int LOSS_SINGULAR = 4;
  localparam int LOSS_TONE = 5;
  localparam int LOSS_PILOT = 6;
  localparam int LOSS_UNKNOWN = 7;

  logic [3:0] state_q;
  logic [3:0] state_qq;
  logic [3:0] underrun_h;
  logic [3:0] frame_h;
  logic [3:0] timing_h;
  logic [3:0] center_h;
  logic [3:0] singular_h;
  logic [3:0] tone_h;
  logic [3:0] pilot_h;
  int step;
  int loss_cause;
  logic progress;
  logic restart_target;
  logic track_loss;
  logic tracking;
  bit trace_loss;

  initial trace_loss = $test$plusargs("cov_trace");

  function automatic int step_of(input logic [3:0] state);
    return (state <= ST_CD_NEG) ? STEP_CD : int'(state) - 3;
  endfunction

  // The timeout event may come with the restart or one clock after it, and a
  // restart goes to state 2 or returns to CMA, so the step that timed out is
  // the last state other than the target. A timeout of CD_POS or of CMA can
  // leave the state unchanged.
  always_comb begin
    progress = (state_q >= ST_CD_POS) && (state_q <= ST_SWITCH) && (seq_state > state_q) &&
        !(state_q == ST_CD_POS && seq_state == ST_CD_NEG);
    restart_target = seq_state == ST_CD_POS || seq_state == ST_CMA;
    if (seq_ev_timeout) begin
      if (restart_target && state_q != seq_state && state_q >= ST_CD_POS && state_q <= ST_SWITCH)
        step = step_of(state_q);
      else if (restart_target && state_q == seq_state && state_qq != state_q && state_qq >= ST_CD_POS &&
               state_qq <= ST_SWITCH)
        step = step_of(state_qq);
      else step = step_of(seq_state);
    end else begin
      step = step_of(state_q);
    end

    // a condition seen in any of the last four tracking clocks names the cause, in this order
    // each one ends tracking in the clock it is seen, so one clock of a low tone is enough
    if (|underrun_h) loss_cause = LOSS_UNDERRUN;
    else if (|frame_h) loss_cause = LOSS_FRAME;
    else if (|timing_h) loss_cause = LOSS_TIMING;
    else if (|center_h) loss_cause = LOSS_CENTER;
    else if (|singular_h) loss_cause = LOSS_SINGULAR;
    else if (|tone_h) loss_cause = LOSS_TONE;
    else if (|pilot_h) loss_cause = LOSS_PILOT;
    else loss_cause = LOSS_UNKNOWN;
    track_loss = seq_ev_loss && (seq_state == ST_TRACK || state_q == ST_TRACK || state_qq == ST_TRACK);
    tracking = seq_state == ST_TRACK;
  end

  covergroup cg_state;
    cp_state: coverpoint seq_state {
      bins idle = {0}; bins wait_cfg = {1}; bins cd_pos = {2}; bins cd_neg = {3}; bins timing = {4};
      bins cma = {5}; bins frame = {6}; bins frequency = {7}; bins phase = {8}; bins switch_step = {9};
      bins tracking = {10};
    }
  endgroup

  covergroup cg_step_done;
    cp_step: coverpoint step {
      bins dispersion = {STEP_CD}; bins timing = {1}; bins cma = {2}; bins frame = {3};
      bins frequency = {4}; bins phase = {5}; bins switch_step = {STEP_SWITCH};
    }
  endgroup

  covergroup cg_step_timeout;
    cp_step: coverpoint step {
      bins dispersion = {STEP_CD}; bins timing = {1}; bins cma = {2}; bins frame = {3};
      bins frequency = {4}; bins phase = {5}; bins switch_step = {STEP_SWITCH};
    }
  endgroup

  covergroup cg_track_loss;
    cp_cause: coverpoint loss_cause {
      bins underrun = {LOSS_UNDERRUN}; bins frame = {LOSS_FRAME}; bins timing = {LOSS_TIMING};
      bins center = {LOSS_CENTER}; bins singular = {LOSS_SINGULAR}; bins tone = {LOSS_TONE};
      bins pilot_error = {LOSS_PILOT}; bins unknown = {LOSS_UNKNOWN};
    }
  endgroup

  cg_state state_cov = new;
  cg_step_done step_done_cov = new;
  cg_step_timeout step_timeout_cov = new;
  cg_track_loss track_loss_cov = new;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= 4'd0;
      state_qq <= 4'd0;
      underrun_h <= 4'd0;
      frame_h <= 4'd0;
      timing_h <= 4'd0;
      center_h <= 4'd0;
      singular_h <= 4'd0;
      tone_h <= 4'd0;
      pilot_h <= 4'd0;
    end else begin
      state_q <= seq_state;
      state_qq <= state_q;
      underrun_h <= {underrun_h[2:0], tracking && ic_underrun};
      frame_h <= {frame_h[2:0], tracking && !fs_lock};
      timing_h <= {timing_h[2:0], tracking && !tr_lock};
      center_h <= {center_h[2:0], tracking && ea_center_fault};
      singular_h <= {singular_h[2:0], tracking && ea_singular};
      tone_h <= {tone_h[2:0], tracking && tr_tone < cfg_tone_min};
      pilot_h <= {pilot_h[2:0], tracking && cpr_pherr_num != 5'd0};
      if (seq_state != state_q) state_cov.sample();
      if (progress && !seq_ev_timeout) step_done_cov.sample();
      if (seq_ev_timeout) step_timeout_cov.sample();
      if (track_loss) track_loss_cov.sample();
      if (track_loss && trace_loss)
        $display("cov: tracking lost, cause %0d, last clocks underrun %b frame %b timing %b centre %b singular %b tone %b pilot %b",
                 loss_cause, underrun_h, frame_h, timing_h, center_h, singular_h, tone_h, pilot_h);
    end
  end

endmodule

module kb_cov_regs #(
    parameter int CAUSE_W = 11
) (
    input logic               pclk,
    input logic               rst_n,
    input logic               psel,
    input logic               penable,
    input logic               pwrite,
    input logic [       11:0] paddr,
    input logic [       31:0] pwdata,
    input logic [        3:0] pstrb,
    input logic               pready,
    input logic               pslverr,
    input logic               reg_cfg_start,
    input logic               reg_cfg_busy,
    input logic               reg_cfg_done,
    input logic               reg_cfg_link,
    input logic [CAUSE_W-1:0] reg_cause
);

  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_SHADOW_FIRST = 12'h100;
  localparam logic [11:0] ADDR_SHADOW_LAST = 12'h158;
  localparam logic [11:0] ADDR_UNMAPPED = 12'h13C;
  localparam int CAUSE_COMMIT = 4;

  logic write_done;
  logic commit_write;
  logic field_write;
  logic commit_pend;
  logic xfer_commit;
  logic commit_raised;
  logic [CAUSE_W-1:0] cause;

  always_comb begin
    write_done = psel && penable && pready && pwrite;
    commit_write = write_done && paddr == ADDR_CTRL && pstrb[0] && pwdata[2];
    field_write = write_done && paddr >= ADDR_SHADOW_FIRST && paddr <= ADDR_SHADOW_LAST &&
        paddr != ADDR_UNMAPPED && paddr[1:0] == 2'b00;

    // COMMIT is set in the register file, not carried by the core events
    commit_raised = reg_cfg_done && xfer_commit;
    cause = reg_cause;
    cause[CAUSE_COMMIT] = reg_cause[CAUSE_COMMIT] | commit_raised;
  end

  // a transfer that starts with a commit pending carries it, and its completion raises COMMIT
  always @(posedge pclk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pend <= 1'b0;
      xfer_commit <= 1'b0;
    end else begin
      if (reg_cfg_start && !reg_cfg_busy && reg_cfg_link) xfer_commit <= commit_pend;
      if (commit_raised) commit_pend <= 1'b0;
      if (commit_write && !pslverr) commit_pend <= 1'b1;
    end
  end

  covergroup cg_cause;
    cp_lock: coverpoint cause[0] {bins raised = {1};}
    cp_loss: coverpoint cause[1] {bins raised = {1};}
    cp_timeout: coverpoint cause[2] {bins raised = {1};}
    cp_underrun: coverpoint cause[3] {bins raised = {1};}
    cp_commit: coverpoint cause[4] {bins raised = {1};}
    cp_slip: coverpoint cause[5] {bins raised = {1};}
    cp_singular: coverpoint cause[6] {bins raised = {1};}
    cp_farrow_sat: coverpoint cause[7] {bins raised = {1};}
    cp_sat: coverpoint cause[8] {bins raised = {1};}
    cp_cd_neg: coverpoint cause[9] {bins raised = {1};}
    cp_center: coverpoint cause[10] {bins raised = {1};}
  endgroup

  covergroup cg_strobe;
    cp_pstrb: coverpoint pstrb {bins pattern[] = {[0:15]};}
  endgroup

  covergroup cg_commit_write;
    cp_result: coverpoint pslverr {bins accepted = {0}; bins refused = {1};}
  endgroup

  covergroup cg_field_write;
    cp_result: coverpoint pslverr {bins accepted = {0}; bins refused = {1};}
  endgroup

  cg_cause cause_cov = new;
  cg_strobe strobe_cov = new;
  cg_commit_write commit_write_cov = new;
  cg_field_write field_write_cov = new;

  always @(posedge pclk) begin
    if (rst_n) begin
      if (|cause) cause_cov.sample();
      if (write_done) strobe_cov.sample();
      if (commit_write) commit_write_cov.sample();
      if (field_write) field_write_cov.sample();
    end
  end

endmodule

bind kb_ctl kb_cov_cfg u_cov_cfg (
    .clk(clk),
    .rst_n(core_rst_n),
    .ctl_epoch(ctl_epoch),
    .cfg_format(cfg_format),
    .cfg_pilot_k(cfg_pilot_k),
    .cfg_eq_taps(cfg_eq_taps),
    .cfg_angles(cfg_angles),
    .cfg_nu(cfg_nu),
    .seq_run(seq_run),
    .seq_ea_mode(seq_ea_mode),
    .seq_dm_en(seq_dm_en),
    .seq_cd_neg(seq_cd_neg),
    .fs_swap(fs_swap),
    .fs_conj_x(fs_conj_x),
    .fs_conj_y(fs_conj_y),
    .cpr_slip_x(cpr_slip_x),
    .cpr_slip_y(cpr_slip_y)
);

bind kb_ctl_seq kb_cov_seq u_cov_seq (
    .clk(clk),
    .rst_n(rst_n),
    .seq_state(seq_state),
    .seq_ev_timeout(seq_ev_timeout),
    .seq_ev_loss(seq_ev_loss),
    .fs_lock(fs_lock),
    .tr_lock(tr_lock),
    .ic_underrun(ic_underrun),
    .ea_singular(ea_singular),
    .ea_center_fault(ea_center_fault),
    .cpr_pherr_num(cpr_pherr_num),
    .tr_tone(tr_tone),
    .cfg_tone_min(cfg_tone_min)
);

bind kb_ctl_regs kb_cov_regs #(
    .CAUSE_W(CAUSE_W)
) u_cov_regs (
    .pclk(pclk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pready(pready),
    .pslverr(pslverr),
    .reg_cfg_start(reg_cfg_start),
    .reg_cfg_busy(reg_cfg_busy),
    .reg_cfg_done(reg_cfg_done),
    .reg_cfg_link(reg_cfg_link),
    .reg_cause(reg_cause)
);
