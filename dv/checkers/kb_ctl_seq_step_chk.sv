module kb_ctl_seq_step_chk (
    input logic clk,
    input logic rst_n,
    input logic seq_enable,
    input logic seq_cfg_loaded,
    input logic cfg_cd_scan,
    input logic [15:0] cfg_to_cd,
    input logic [15:0] cfg_to_timing,
    input logic [15:0] cfg_to_cma,
    input logic [15:0] cfg_to_frame,
    input logic [15:0] cfg_to_freq,
    input logic [15:0] cfg_to_phase,
    input logic [15:0] cfg_to_switch,
    input logic fs_lock,
    input logic tr_lock,
    input logic [3:0] seq_state,
    input logic signed [17:0] seq_cd_psnm,
    input logic seq_ev_timeout,
    input logic seq_ev_restart
);

  localparam [3:0] IDLE = 4'd0;
  localparam [3:0] WAIT_CFG = 4'd1;
  localparam [3:0] CD_POS = 4'd2;
  localparam [3:0] CD_NEG = 4'd3;
  localparam [3:0] TIMING = 4'd4;
  localparam [3:0] CMA = 4'd5;
  localparam [3:0] SWITCH = 4'd9;
  localparam [3:0] TRACK = 4'd10;

  // timeout of the state, in clocks
  function automatic [21:0] limit(input [3:0] state, input [15:0] cd, input [15:0] timing, input [15:0] cma,
                                  input [15:0] frame, input [15:0] freq, input [15:0] phase, input [15:0] switch);
    reg [15:0] field;
    case (state)
      4'd2, 4'd3: field = cd;
      4'd4: field = timing;
      4'd5: field = cma;
      4'd6: field = frame;
      4'd7: field = freq;
      4'd8: field = phase;
      default: field = switch;
    endcase
    limit = {field, 6'd0};
  endfunction

  wire timed = seq_state >= CD_POS && seq_state <= SWITCH;
  wire [21:0] limit_now = limit(seq_state, cfg_to_cd, cfg_to_timing, cfg_to_cma, cfg_to_frame, cfg_to_freq,
                                cfg_to_phase, cfg_to_switch);

  // clocks since the first clock of the step, as the step timer counts them
  reg [3:0] state_q;
  reg [21:0] time_q;
  reg [21:0] limit_q;
  reg timed_q;
  reg scan_q;
  reg enable_q;
  reg loaded_q;
  reg fs_lock_q;
  reg tr_lock_q;
  reg [1:0] returns_q;
  reg signed [17:0] cd_q;
  reg started;

  wire trials = state_q == CD_POS && seq_state == CD_NEG;
  wire same_step = started && timed_q && (seq_state == state_q || trials) && !seq_ev_restart &&
      !(scan_q && seq_state == CD_POS && seq_cd_psnm != cd_q);
  wire [21:0] step_time = same_step ? time_q + 22'd1 : 22'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      state_q <= IDLE;
      time_q <= 22'd0;
      limit_q <= 22'd0;
      timed_q <= 1'b0;
      scan_q <= 1'b0;
      enable_q <= 1'b0;
      loaded_q <= 1'b0;
      fs_lock_q <= 1'b0;
      tr_lock_q <= 1'b0;
      returns_q <= 2'd0;
      cd_q <= 18'sd0;
    end else begin
      started <= 1'b1;
      state_q <= seq_state;
      time_q <= step_time;
      limit_q <= limit_now;
      timed_q <= timed;
      if (seq_state == CD_POS && !same_step) scan_q <= cfg_cd_scan;
      enable_q <= seq_enable;
      loaded_q <= seq_cfg_loaded;
      fs_lock_q <= fs_lock;
      tr_lock_q <= tr_lock;
      if (seq_state < CMA) returns_q <= 2'd0;
      else if (seq_ev_restart && returns_q != 2'd3) returns_q <= returns_q + 2'd1;
      cd_q <= seq_cd_psnm;
    end
  end

  // the dispersion trials are judged apart from the later steps
  wire overdue = same_step && time_q >= limit_q;
  wire overdue_cd = overdue && state_q <= CD_NEG;
  wire overdue_later = overdue && state_q >= TIMING;
  wire early_timeout = seq_ev_timeout && started && state_q >= TIMING && state_q <= SWITCH && time_q < limit_q;
  wire idle_stuck = started && state_q == IDLE && enable_q && loaded_q && seq_state == IDLE;
  wire wait_stuck = started && state_q == WAIT_CFG && enable_q && loaded_q && seq_state == WAIT_CFG;
  wire track_stuck = started && state_q == TRACK && enable_q && !fs_lock_q && seq_state == TRACK;
  wire enable_ignored = started && !enable_q && seq_state != IDLE;

  // a restart that lands in CMA needs timing lock, and comes at most twice in a row
  wire fallback = started && seq_ev_restart && seq_state == CMA;
  wire fallback_unlocked = fallback && !(tr_lock_q && state_q >= CMA);
  wire fallback_repeated = started && returns_q > 2'd2;

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      a_state_legal : assert (seq_state <= TRACK);
      a_cd_bound : assert (!overdue_cd);
      a_step_bound : assert (!overdue_later);
      a_timeout_due : assert (!early_timeout);
      a_idle_exit : assert (!idle_stuck);
      a_wait_exit : assert (!wait_stuck);
      a_track_exit : assert (!track_stuck);
      a_disable_idle : assert (!enable_ignored);
      a_fallback_lock : assert (!fallback_unlocked);
      a_fallback_limit : assert (!fallback_repeated);
    end
  end
`else
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) seq_state <= TRACK);

  a_cd_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (same_step && state_q <= CD_NEG) |-> time_q < limit_q);

  a_step_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (same_step && state_q >= TIMING) |-> time_q < limit_q);

  a_timeout_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_ev_timeout && started && state_q >= TIMING && state_q <= SWITCH) |-> time_q >= limit_q);

  a_idle_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (started && state_q == IDLE && enable_q && loaded_q) |-> seq_state != IDLE);

  a_wait_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (started && state_q == WAIT_CFG && enable_q && loaded_q) |-> seq_state != WAIT_CFG);

  a_track_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (started && state_q == TRACK && enable_q && !fs_lock_q) |-> seq_state != TRACK);

  a_disable_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (started && !enable_q) |-> seq_state == IDLE);

  a_fallback_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      (started && seq_ev_restart && seq_state == CMA) |-> (tr_lock_q && state_q >= CMA));

  a_fallback_limit :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> returns_q <= 2'd2);
`endif

endmodule

`ifndef FORMAL
bind kb_ctl_seq kb_ctl_seq_step_chk u_seq_step_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_enable(seq_enable),
    .seq_cfg_loaded(seq_cfg_loaded),
    .cfg_cd_scan(cfg_cd_scan),
    .cfg_to_cd(cfg_to_cd),
    .cfg_to_timing(cfg_to_timing),
    .cfg_to_cma(cfg_to_cma),
    .cfg_to_frame(cfg_to_frame),
    .cfg_to_freq(cfg_to_freq),
    .cfg_to_phase(cfg_to_phase),
    .cfg_to_switch(cfg_to_switch),
    .fs_lock(fs_lock),
    .tr_lock(tr_lock),
    .seq_state(seq_state),
    .seq_cd_psnm(seq_cd_psnm),
    .seq_ev_timeout(seq_ev_timeout),
    .seq_ev_restart(seq_ev_restart)
);
`endif
