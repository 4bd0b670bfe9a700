module ctl_apb (
    input wire pclk,
    input wire rst_n,
    input wire enable_rst_n,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire [3:0] pstrb,
    input wire cfg_done_any,
    input wire cfg_link,
    input wire cfg_valid,
    input wire snap_valid,
    input wire [479:0] snap_data,
    input wire [10:0] cause
);

  `include "kb_regs.vh"

  localparam int CFG_W = 768;
  localparam [CFG_W-1:0] CFG_MASK = {
    REG_TR_ACQ_MASK, REG_EQ_ADAPT_MASK, REG_FFT_SCALE_MASK, REG_FFT_SCALE_MASK, REG_TIMEOUT3_MASK,
    REG_TIMEOUT_MASK, REG_TIMEOUT_MASK, REG_TIMEOUT_MASK, 32'd0, REG_SETTLE_MASK, REG_TONE_MASK,
    REG_LOSS_MASK, REG_CPR_MASK, REG_FR_MASK, REG_EQ_CONS_MASK, REG_EQ_MASK, REG_TR_GAIN_MASK,
    REG_IC_GAIN_MASK, REG_IC_SKEW_FRAC_MASK, REG_IC_SKEW_INT_MASK, REG_TRAIN_MASK, REG_FRAME_MASK,
    REG_CD_MASK, REG_MODE_MASK
  };
  localparam [CFG_W-1:0] CFG_RESET = {
    REG_TR_ACQ_RESET, REG_EQ_ADAPT_RESET, REG_FFT_SCALE1_RESET, REG_FFT_SCALE0_RESET, REG_TIMEOUT3_RESET,
    REG_TIMEOUT_RESET, REG_TIMEOUT_RESET, REG_TIMEOUT_RESET, 32'd0, REG_SETTLE_RESET, REG_TONE_RESET,
    REG_LOSS_RESET, REG_CPR_RESET, REG_FR_RESET, REG_EQ_CONS_RESET, REG_EQ_RESET_S32, REG_TR_GAIN_RESET,
    REG_IC_GAIN_RESET, REG_IC_SKEW_FRAC_RESET, REG_IC_SKEW_INT_RESET, REG_TRAIN_RESET, REG_FRAME_RESET,
    REG_CD_RESET, REG_MODE_RESET
  };

  wire pready;
  wire [31:0] prdata;
  wire pslverr;
  wire irq;
  wire [CFG_W-1:0] reg_committed;
  wire reg_cfg_start;
  wire reg_enable;
  wire reg_restart;
  wire reg_mon_clear;

  // source side of the configuration crossing: busy from a start to the
  // clock of its completion, and a dropped link loses the transfer
  reg cfg_busy;
  wire cfg_done = cfg_busy && cfg_done_any && cfg_link;
  always @(posedge pclk or negedge rst_n) begin
    if (!rst_n) cfg_busy <= 1'b0;
    else if (!cfg_link || cfg_done) cfg_busy <= 1'b0;
    else if (reg_cfg_start) cfg_busy <= 1'b1;
  end

  kb_ctl_regs #(
      .SYMS_PER_CLK(32),
      .CFG_W(CFG_W),
      .SNAP_W(480),
      .CAUSE_W(11),
      .CFG_MASK(CFG_MASK),
      .CFG_RESET(CFG_RESET)
  ) u_regs (
      .pclk(pclk),
      .rst_n(rst_n),
      .enable_rst_n(enable_rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq),
      .reg_committed(reg_committed),
      .reg_cfg_start(reg_cfg_start),
      .reg_cfg_busy(cfg_busy),
      .reg_cfg_done(cfg_done),
      .reg_cfg_link(cfg_link),
      .reg_cfg_valid(cfg_valid),
      .reg_enable(reg_enable),
      .reg_restart(reg_restart),
      .reg_mon_clear(reg_mon_clear),
      .reg_snap_valid(snap_valid),
      .reg_snap_data(snap_data),
      .reg_cause(cause)
  );

  (* anyconst *) reg [4:0] watch;

  kb_ctl_apb_chk #(
      .CD_MAX(12000),
      .CFG_W(CFG_W),
      .WATCH_ALL(1'b0)
  ) u_chk (
      .pclk(pclk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .reg_committed(reg_committed),
      .reg_cfg_start(reg_cfg_start),
      .reg_cfg_busy(cfg_busy),
      .reg_cfg_done(cfg_done),
      .reg_cfg_link(cfg_link),
      .reg_enable(reg_enable),
      .watch(watch)
  );

  // requester rules of APB4
  reg psel_q, penable_q, pready_q, pwrite_q;
  reg [11:0] paddr_q;
  reg [31:0] pwdata_q;
  reg [3:0] pstrb_q;
  reg started = 1'b0;
  always @(posedge pclk) begin
    started <= 1'b1;
    psel_q <= psel;
    penable_q <= penable;
    pready_q <= pready;
    pwrite_q <= pwrite;
    paddr_q <= paddr;
    pwdata_q <= pwdata;
    pstrb_q <= pstrb;
  end

  wire in_transfer = started && psel_q && !(penable_q && pready_q);
  always @* begin
    if (!started) assume (!rst_n && !enable_rst_n && !psel);
    // the enable reset is asserted only while both domains are in reset
    if (!enable_rst_n) assume (!rst_n);
    if (penable) assume (psel);
    if (!pwrite) assume (pstrb == 4'd0);
    if (in_transfer) assume (psel && penable && pwrite == pwrite_q && paddr == paddr_q && pwdata == pwdata_q
                             && pstrb == pstrb_q);
    if (started && !in_transfer && psel) assume (!penable);
  end

endmodule
