module kb_ctl_regs #(
    parameter integer SYMS_PER_CLK = 32,
    parameter integer CFG_W = 704,
    parameter integer SNAP_W = 416,
    parameter integer CAUSE_W = 11,
    parameter [CFG_W-1:0] CFG_MASK = {CFG_W{1'b1}},
    parameter [CFG_W-1:0] CFG_RESET = {CFG_W{1'b0}}
) (
    input wire pclk,
    input wire rst_n,
    input wire enable_rst_n,

    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    output wire        pready,
    output reg  [31:0] prdata,
    output reg         pslverr,
    output wire        irq,

    output wire [CFG_W-1:0] reg_committed,
    output wire             reg_cfg_start,
    input  wire             reg_cfg_busy,
    input  wire             reg_cfg_done,
    input  wire             reg_cfg_link,
    input  wire             reg_cfg_valid,

    output wire reg_enable,
    output wire reg_restart,
    output wire reg_mon_clear,

    input wire               reg_snap_valid,
    input wire [ SNAP_W-1:0] reg_snap_data,
    input wire [CAUSE_W-1:0] reg_cause
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "kb_build.vh"
  `include "kb_enums.vh"
  `include "kb_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_W = 32;
  localparam integer SNAP_WORDS = SNAP_W / WORD_W;

  // the DD loop of the large build is nine clocks longer, so its rate term needs one more step
  localparam integer NU_ABOVE_MU_DD = (SYMS_PER_CLK > 32) ? RULE_NU_ABOVE_MU_DD_S128 : RULE_NU_ABOVE_MU_DD_S32;

  localparam [31:0] BUILD_VALUE = (SYMS_PER_CLK << BUILD_SYMS_LSB) |
      (LOG2_NFFT << BUILD_LOG2_NFFT_LSB) | (CD_MAX_PSNM << BUILD_CD_MAX_LSB);

  // register groups by paddr[11:8]
  localparam [3:0] GROUP_CTRL = 4'h0;
  localparam [3:0] GROUP_CFG = 4'h1;
  localparam [3:0] GROUP_MON = 4'h2;

  localparam [5:0] IDX_ID = REG_ID[7:2];
  localparam [5:0] IDX_BUILD = REG_BUILD[7:2];
  localparam [5:0] IDX_CTRL = REG_CTRL[7:2];
  localparam [5:0] IDX_STATUS = REG_STATUS[7:2];
  localparam [5:0] IDX_IRQ_STATUS = REG_IRQ_STATUS[7:2];
  localparam [5:0] IDX_IRQ_ENABLE = REG_IRQ_ENABLE[7:2];
  localparam [4:0] IDX_MODE = REG_MODE[6:2];
  localparam [4:0] IDX_CD = REG_CD[6:2];
  localparam [4:0] IDX_TR_GAIN = REG_TR_GAIN[6:2];
  localparam [4:0] IDX_EQ = REG_EQ[6:2];
  localparam [4:0] IDX_EQ_ADAPT = REG_EQ_ADAPT[6:2];
  localparam [4:0] IDX_TR_ACQ = REG_TR_ACQ[6:2];

  reg [WORD_W-1:0] stage_q[0:CFG_REGS-1];
  reg [WORD_W-1:0] commit_q[0:CFG_REGS-1];
  reg [WORD_W-1:0] snap_q[0:SNAP_WORDS-1];
  reg enable_q;
  reg restart_q;
  reg mon_clear_q;
  reg commit_pend_q;
  reg xfer_commit_q;
  reg [NUM_CAUSES-1:0] irq_status_q;
  reg [NUM_CAUSES-1:0] irq_enable_q;
  reg irq_q;
  reg ready_q;

  wire access;
  wire wr_access;
  wire [3:0] group;
  wire [5:0] index;
  wire aligned;
  wire [31:0] byte_mask;
  wire cfg_hit;
  wire [WORD_W-1:0] cfg_mask;
  wire [WORD_W-1:0] cfg_old;
  wire [WORD_W-1:0] cfg_new;
  wire cfg_ok;
  wire [WORD_W-1:0] ctrl_new;
  wire commit_req;
  wire commit_busy;
  wire commit_refused;
  wire [4:0] stage_tr_kp;
  wire [4:0] stage_syn_kp;
  wire [4:0] stage_syn_ki;
  wire [4:0] stage_tr_kp_acq;
  wire [4:0] stage_syn_kp_acq;
  wire [4:0] stage_syn_ki_acq;
  wire [4:0] stage_mu;
  wire [4:0] stage_nu;
  wire [4:0] stage_mu_dd;
  wire stage_track_rde;
  wire stage_rules_ok;
  reg mapped;
  reg writable;
  reg [WORD_W-1:0] read_data;
  wire wr_ctrl;
  wire wr_cfg;
  wire wr_irq_status;
  wire wr_irq_enable;
  wire [NUM_CAUSES-1:0] commit_cause;
  integer i;

  // field range checks of one shadowed register
  function automatic field_in(input [31:0] value, input integer lsb, input integer width,
                              input integer min, input integer max);
    reg [31:0] field;
    begin
      field = (value >> lsb) & ((32'd1 << width) - 32'd1);
      field_in = (field >= min) && (field <= max);
    end
  endfunction

  function automatic cfg_value_ok(input [4:0] idx, input [31:0] value);
    reg signed [31:0] psnm;
    begin
      psnm = {{(32 - F_CD_PSNM_W) {value[F_CD_PSNM_W-1]}}, value[F_CD_PSNM_W-1:0]};
      case (idx)
        5'd0: cfg_value_ok = field_in(value, F_FORMAT_LSB, F_FORMAT_W, F_FORMAT_MIN, F_FORMAT_MAX);
        IDX_CD: cfg_value_ok = (psnm >= -CD_MAX_PSNM) && (psnm <= CD_MAX_PSNM);
        5'd2:
        cfg_value_ok = field_in(value, F_PILOT_K_LSB, F_PILOT_K_W, F_PILOT_K_MIN, F_PILOT_K_MAX) &&
            field_in(value, F_SF_WORDS_LSB, F_SF_WORDS_W, F_SF_WORDS_MIN, F_SF_WORDS_MAX);
        5'd3:
        cfg_value_ok = field_in(value, F_TRAIN_WORDS_LSB, F_TRAIN_WORDS_W, F_TRAIN_WORDS_MIN,
                                F_TRAIN_WORDS_MAX) &&
            field_in(value, F_FS_MISS_LSB, F_FS_MISS_W, F_FS_MISS_MIN, F_FS_MISS_MAX) &&
            field_in(value, F_FS_HITS_LSB, F_FS_HITS_W, F_FS_HITS_MIN, F_FS_HITS_MAX) &&
            field_in(value, F_FS_THRESH_LSB, F_FS_THRESH_W, F_FS_THRESH_MIN, F_FS_THRESH_MAX);
        5'd6:
        cfg_value_ok = field_in(value, F_DC_SHIFT_LSB, F_IC_SHIFT_W, F_IC_SHIFT_MIN, F_IC_SHIFT_MAX)
            && field_in(value, F_AGC_SHIFT_LSB, F_IC_SHIFT_W, F_IC_SHIFT_MIN, F_IC_SHIFT_MAX) &&
            field_in(value, F_GS_SHIFT_LSB, F_IC_SHIFT_W, F_IC_SHIFT_MIN, F_IC_SHIFT_MAX);
        5'd7:
        cfg_value_ok = field_in(value, F_TR_KP_LSB, F_TR_SHIFT_W, F_TR_SHIFT_MIN, F_TR_KP_MAX) &&
            field_in(value, F_TR_KI_LSB, F_TR_SHIFT_W, F_TR_SHIFT_MIN, F_TR_SHIFT_MAX) &&
            field_in(value, F_SYN_KP_LSB, F_TR_SHIFT_W, F_TR_SHIFT_MIN, F_SYN_KP_MAX) &&
            field_in(value, F_SYN_KI_LSB, F_TR_SHIFT_W, F_TR_SHIFT_MIN, F_TR_SHIFT_MAX);
        5'd8:
        cfg_value_ok = field_in(value, F_EQ_TAPS_LSB, F_EQ_TAPS_W, F_EQ_TAPS_MIN, F_EQ_TAPS_MAX) &&
            field_in(value, F_MU_LSB, F_EQ_SHIFT_W, F_EQ_SHIFT_MIN, F_EQ_SHIFT_MAX) &&
            (field_in(value, F_NU_LSB, F_EQ_SHIFT_W, F_EQ_SHIFT_MIN, F_EQ_SHIFT_MAX) ||
             field_in(value, F_NU_LSB, F_EQ_SHIFT_W, F_NU_OFF, F_NU_OFF)) &&
            field_in(value, F_MU_DD_LSB, F_EQ_SHIFT_W, F_EQ_SHIFT_MIN, F_EQ_SHIFT_MAX);
        5'd9:
        cfg_value_ok = field_in(value, F_CONS_PERIOD_LSB, F_CONS_PERIOD_W, F_CONS_PERIOD_MIN,
                                F_CONS_PERIOD_MAX) &&
            field_in(value, F_SING_COUNT_LSB, F_SING_COUNT_W, F_SING_COUNT_MIN, F_SING_COUNT_MAX);
        5'd10:
        cfg_value_ok = field_in(value, F_FINE_KP_LSB, F_FR_SHIFT_W, F_FINE_KP_MIN, F_FR_SHIFT_MAX)
            && field_in(value, F_FINE_KI_LSB, F_FR_SHIFT_W, F_FINE_KI_MIN, F_FR_SHIFT_MAX) &&
            field_in(value, F_COARSE_AVG_LSB, F_COARSE_AVG_W, F_COARSE_AVG_MIN, F_COARSE_AVG_MAX) &&
            field_in(value, F_LONG_LAG_LSB, F_LONG_LAG_W, F_LONG_LAG_MIN, F_LONG_LAG_MAX);
        5'd11:
        cfg_value_ok = field_in(value, F_ANGLES_LSB, F_ANGLES_W, F_ANGLES_MIN, F_ANGLES_MAX) &&
            field_in(value, F_BPS_WIN_LSB, F_BPS_WIN_W, F_BPS_WIN_MIN, F_BPS_WIN_MAX) &&
            field_in(value, F_SLIP_M_LSB, F_SLIP_M_W, F_SLIP_M_MIN, F_SLIP_M_MAX);
        5'd12:
        cfg_value_ok = field_in(value, F_PHERR_COUNT_LSB, F_PHERR_COUNT_W, F_PHERR_COUNT_MIN,
                                F_PHERR_COUNT_MAX);
        5'd14:
        cfg_value_ok = field_in(value, F_CD_SETTLE_LSB, F_SETTLE_W, F_SETTLE_MIN, F_SETTLE_MAX) &&
            field_in(value, F_SWITCH_SETTLE_LSB, F_SETTLE_W, F_SETTLE_MIN, F_SETTLE_MAX);
        5'd16, 5'd17, 5'd18:
        cfg_value_ok = field_in(value, 0, F_TIMEOUT_W, F_TIMEOUT_MIN, F_TIMEOUT_MAX) &&
            field_in(value, F_TIMEOUT_W, F_TIMEOUT_W, F_TIMEOUT_MIN, F_TIMEOUT_MAX);
        5'd19:
        cfg_value_ok = field_in(value, F_TO_SWITCH_LSB, F_TIMEOUT_W, F_TIMEOUT_MIN, F_TIMEOUT_MAX);
        IDX_EQ_ADAPT:
        cfg_value_ok = field_in(value, F_SING_THRESH_LSB, F_SING_THRESH_W, F_SING_THRESH_MIN,
                                F_SING_THRESH_MAX) &&
            field_in(value, F_CENTER_WIN_LSB, F_CENTER_WIN_W, F_CENTER_WIN_MIN, F_CENTER_WIN_MAX);
        IDX_TR_ACQ:
        cfg_value_ok =
            field_in(value, F_TR_KP_ACQ_LSB, F_TR_SHIFT_W, F_TR_ACQ_SHIFT_MIN, F_TR_KP_MAX) &&
            field_in(value, F_SYN_KP_ACQ_LSB, F_TR_SHIFT_W, F_TR_ACQ_SHIFT_MIN, F_SYN_KP_MAX) &&
            field_in(value, F_SYN_KI_ACQ_LSB, F_TR_SHIFT_W, F_TR_ACQ_SHIFT_MIN, F_TR_SHIFT_MAX);
        default: cfg_value_ok = 1'b1;
      endcase
    end
  endfunction

  // no transfer completes in reset, nor in the first cycle after it
  always @(posedge pclk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // address decode
  assign pready = ready_q;
  assign access = psel & penable & ready_q;
  assign wr_access = access & pwrite;
  assign group = paddr[11:8];
  assign index = paddr[7:2];
  assign aligned = (paddr[1:0] == 2'b00);
  assign byte_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  assign cfg_hit = (group == GROUP_CFG) && ({26'd0, index} < CFG_REGS);
  assign cfg_mask = cfg_hit ? CFG_MASK[index[4:0]*WORD_W+:WORD_W] : {WORD_W{1'b0}};
  assign cfg_old = stage_q[index[4:0]];
  assign cfg_new = ((cfg_old & ~byte_mask) | (pwdata & byte_mask)) & cfg_mask;
  assign cfg_ok = cfg_value_ok(index[4:0], cfg_new);

  always @(*) begin
    mapped = 1'b0;
    writable = 1'b0;
    read_data = {WORD_W{1'b0}};
    if (aligned) begin
      case (group)
        GROUP_CTRL: begin
          case (index)
            IDX_ID: begin
              mapped = 1'b1;
              read_data = KB_ID_VALUE;
            end
            IDX_BUILD: begin
              mapped = 1'b1;
              read_data = BUILD_VALUE;
            end
            IDX_CTRL: begin
              mapped = 1'b1;
              writable = 1'b1;
              read_data[CTRL_ENABLE] = enable_q;
            end
            IDX_STATUS: begin
              mapped = 1'b1;
              read_data = snap_q[0];
              read_data[STATUS_COMMIT_BUSY] = commit_busy;
              read_data[STATUS_CFG_VALID] = reg_cfg_valid;
            end
            IDX_IRQ_STATUS: begin
              mapped = 1'b1;
              writable = 1'b1;
              read_data[NUM_CAUSES-1:0] = irq_status_q;
            end
            IDX_IRQ_ENABLE: begin
              mapped = 1'b1;
              writable = 1'b1;
              read_data[NUM_CAUSES-1:0] = irq_enable_q;
            end
            default: begin
              mapped = 1'b0;
            end
          endcase
        end
        GROUP_CFG: begin
          if (cfg_mask != {WORD_W{1'b0}}) begin
            mapped = 1'b1;
            writable = 1'b1;
            read_data = cfg_old;
          end
        end
        GROUP_MON: begin
          if ({26'd0, index} < MON_REGS) begin
            mapped = 1'b1;
            read_data = snap_q[index[3:0]+4'd1];
          end
        end
        default: begin
          mapped = 1'b0;
        end
      endcase
    end
  end

  // loop stability rules across fields of the staged set
  assign stage_tr_kp = stage_q[IDX_TR_GAIN][F_TR_KP_LSB+:F_TR_SHIFT_W];
  assign stage_syn_kp = stage_q[IDX_TR_GAIN][F_SYN_KP_LSB+:F_TR_SHIFT_W];
  assign stage_syn_ki = stage_q[IDX_TR_GAIN][F_SYN_KI_LSB+:F_TR_SHIFT_W];
  assign stage_tr_kp_acq = stage_q[IDX_TR_ACQ][F_TR_KP_ACQ_LSB+:F_TR_SHIFT_W];
  assign stage_syn_kp_acq = stage_q[IDX_TR_ACQ][F_SYN_KP_ACQ_LSB+:F_TR_SHIFT_W];
  assign stage_syn_ki_acq = stage_q[IDX_TR_ACQ][F_SYN_KI_ACQ_LSB+:F_TR_SHIFT_W];
  assign stage_mu = stage_q[IDX_EQ][F_MU_LSB+:F_EQ_SHIFT_W];
  assign stage_nu = stage_q[IDX_EQ][F_NU_LSB+:F_EQ_SHIFT_W];
  assign stage_mu_dd = stage_q[IDX_EQ][F_MU_DD_LSB+:F_EQ_SHIFT_W];
  assign stage_track_rde = stage_q[IDX_MODE][F_TRACK_RDE_LSB];
  assign stage_rules_ok = ({27'd0, stage_syn_kp} + RULE_SYN_KP_BELOW_TR_KP >= {27'd0, stage_tr_kp}) &&
      ({27'd0, stage_syn_ki} + RULE_SYN_KI_OFFSET >= {26'd0, stage_syn_kp, 1'b0}) &&
      ({27'd0, stage_syn_kp_acq} + RULE_SYN_KP_BELOW_TR_KP >= {27'd0, stage_tr_kp_acq}) &&
      ({27'd0, stage_syn_ki_acq} + RULE_SYN_KI_OFFSET >= {26'd0, stage_syn_kp_acq, 1'b0}) &&
      (({27'd0, stage_nu} == F_NU_OFF) ||
       (({27'd0, stage_nu} >= {27'd0, stage_mu} + RULE_NU_ABOVE_MU) &&
        (stage_track_rde || (({27'd0, stage_mu_dd} >= RULE_MU_DD_RATE_MIN) &&
                             ({27'd0, stage_nu} >= {27'd0, stage_mu_dd} + NU_ABOVE_MU_DD)))));

  // CTRL write with a commit that meets one in flight or breaks a rule is refused whole
  assign ctrl_new = pwdata & byte_mask;
  assign commit_busy = commit_pend_q | reg_cfg_busy;
  assign wr_ctrl = wr_access && mapped && (group == GROUP_CTRL) && (index == IDX_CTRL);
  assign commit_req = wr_ctrl & ctrl_new[CTRL_COMMIT];
  assign commit_refused = commit_req & (commit_busy | ~stage_rules_ok);

  always @(*) begin
    prdata  = {WORD_W{1'b0}};
    pslverr = 1'b0;
    if (access) begin
      prdata = pwrite ? {WORD_W{1'b0}} : read_data;
      if (!mapped) begin
        pslverr = 1'b1;
      end else if (pwrite && !writable) begin
        pslverr = 1'b1;
      end else if (pwrite && (group == GROUP_CFG) && !cfg_ok) begin
        pslverr = 1'b1;
      end else if (commit_refused) begin
        pslverr = 1'b1;
      end
    end
  end

  assign wr_cfg = wr_access && mapped && (group == GROUP_CFG) && cfg_ok;
  assign wr_irq_status = wr_access && mapped && (group == GROUP_CTRL) && (index == IDX_IRQ_STATUS);
  assign wr_irq_enable = wr_access && mapped && (group == GROUP_CTRL) && (index == IDX_IRQ_ENABLE);

  // staging and committed sets
  always @(posedge pclk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < CFG_REGS; i = i + 1) begin
        stage_q[i]  <= CFG_RESET[i*WORD_W+:WORD_W];
        commit_q[i] <= CFG_RESET[i*WORD_W+:WORD_W];
      end
    end else begin
      if (wr_cfg) begin
        stage_q[index[4:0]] <= cfg_new;
      end
      if (commit_req && !commit_refused) begin
        for (i = 0; i < CFG_REGS; i = i + 1) begin
          commit_q[i] <= stage_q[i];
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < CFG_REGS; g = g + 1) begin : g_committed
      assign reg_committed[g*WORD_W+:WORD_W] = commit_q[g];
    end
  endgenerate

  // transfer to the core, for a commit or when the core has lost its set
  // after a register reset CFG_VALID settles before the link rises, which keeps the default set away from a running core
  assign reg_cfg_start = reg_cfg_link & ~reg_cfg_busy & (commit_pend_q | ~reg_cfg_valid);

  always @(posedge pclk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pend_q <= 1'b0;
      xfer_commit_q <= 1'b0;
    end else begin
      if (reg_cfg_start) begin
        xfer_commit_q <= commit_pend_q;
      end
      if (commit_req && !commit_refused) begin
        commit_pend_q <= 1'b1;
      end else if (reg_cfg_done && xfer_commit_q) begin
        commit_pend_q <= 1'b0;
      end
    end
  end

  assign commit_cause = (reg_cfg_done && xfer_commit_q) ? (1 << CAUSE_COMMIT) : {NUM_CAUSES{1'b0}};

  // control bits
  always @(posedge pclk or negedge enable_rst_n) begin
    if (!enable_rst_n) begin
      enable_q <= 1'b0;
    end else if (wr_ctrl && !commit_refused && pstrb[0]) begin
      enable_q <= pwdata[CTRL_ENABLE];
    end
  end

  always @(posedge pclk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q   <= 1'b0;
      mon_clear_q <= 1'b0;
    end else begin
      restart_q   <= wr_ctrl && !commit_refused && ctrl_new[CTRL_RESTART];
      mon_clear_q <= wr_ctrl && !commit_refused && ctrl_new[CTRL_MON_CLEAR];
    end
  end

  assign reg_enable = enable_q;
  assign reg_restart = restart_q;
  assign reg_mon_clear = mon_clear_q;

  // status snapshot copies
  always @(posedge pclk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < SNAP_WORDS; i = i + 1) begin
        snap_q[i] <= {WORD_W{1'b0}};
      end
    end else if (reg_snap_valid) begin
      for (i = 0; i < SNAP_WORDS; i = i + 1) begin
        snap_q[i] <= reg_snap_data[i*WORD_W+:WORD_W];
      end
    end
  end

  // sticky causes, a new event wins over a clear in the same cycle
  always @(posedge pclk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {NUM_CAUSES{1'b0}};
      irq_enable_q <= {NUM_CAUSES{1'b0}};
      irq_q <= 1'b0;
    end else begin
      if (wr_irq_status) begin
        irq_status_q <= (irq_status_q & ~ctrl_new[NUM_CAUSES-1:0]) | reg_cause | commit_cause;
      end else begin
        irq_status_q <= irq_status_q | reg_cause | commit_cause;
      end
      if (wr_irq_enable) begin
        irq_enable_q <= (irq_enable_q & ~byte_mask[NUM_CAUSES-1:0]) | ctrl_new[NUM_CAUSES-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

endmodule
