module kb_ctl_apb_chk #(
    parameter int SYMS = 32,
    parameter int CD_MAX = 12000,
    parameter int CFG_W = 768,
    parameter bit WATCH_ALL = 1'b1
) (
    input logic pclk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic pready,
    input logic [31:0] prdata,
    input logic pslverr,
    input logic [CFG_W-1:0] reg_committed,
    input logic reg_cfg_start,
    input logic reg_cfg_busy,
    input logic reg_cfg_done,
    input logic reg_cfg_link,
    input logic reg_enable,
    input logic [4:0] watch
);

  `include "kb_regs.vh"

  localparam [11:0] CTRL = 12'h008;
  localparam [11:0] IRQ_ENABLE = 12'h014;

  wire done = psel && penable && pready;
  wire staging = paddr >= 12'h100 && paddr <= 12'h15C && paddr[1:0] == 2'd0 && paddr != 12'h13C;
  wire [4:0] index = paddr[6:2];
  wire [31:0] lanes = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  function automatic [31:0] word_mask(input [4:0] i);
    case (i)
      5'd0: word_mask = REG_MODE_MASK;
      5'd1: word_mask = REG_CD_MASK;
      5'd2: word_mask = REG_FRAME_MASK;
      5'd3: word_mask = REG_TRAIN_MASK;
      5'd4: word_mask = REG_IC_SKEW_INT_MASK;
      5'd5: word_mask = REG_IC_SKEW_FRAC_MASK;
      5'd6: word_mask = REG_IC_GAIN_MASK;
      5'd7: word_mask = REG_TR_GAIN_MASK;
      5'd8: word_mask = REG_EQ_MASK;
      5'd9: word_mask = REG_EQ_CONS_MASK;
      5'd10: word_mask = REG_FR_MASK;
      5'd11: word_mask = REG_CPR_MASK;
      5'd12: word_mask = REG_LOSS_MASK;
      5'd13: word_mask = REG_TONE_MASK;
      5'd14: word_mask = REG_SETTLE_MASK;
      5'd16, 5'd17, 5'd18: word_mask = REG_TIMEOUT_MASK;
      5'd19: word_mask = REG_TIMEOUT3_MASK;
      5'd20, 5'd21: word_mask = REG_FFT_SCALE_MASK;
      5'd22: word_mask = REG_EQ_ADAPT_MASK;
      5'd23: word_mask = REG_TR_ACQ_MASK;
      default: word_mask = 32'd0;
    endcase
  endfunction

  function automatic [31:0] word_reset(input [4:0] i);
    case (i)
      5'd0: word_reset = REG_MODE_RESET;
      5'd1: word_reset = REG_CD_RESET;
      5'd2: word_reset = REG_FRAME_RESET;
      5'd3: word_reset = REG_TRAIN_RESET;
      5'd4: word_reset = REG_IC_SKEW_INT_RESET;
      5'd5: word_reset = REG_IC_SKEW_FRAC_RESET;
      5'd6: word_reset = REG_IC_GAIN_RESET;
      5'd7: word_reset = REG_TR_GAIN_RESET;
      5'd8: word_reset = (SYMS > 32) ? REG_EQ_RESET_S128 : REG_EQ_RESET_S32;
      5'd9: word_reset = REG_EQ_CONS_RESET;
      5'd10: word_reset = REG_FR_RESET;
      5'd11: word_reset = REG_CPR_RESET;
      5'd12: word_reset = REG_LOSS_RESET;
      5'd13: word_reset = REG_TONE_RESET;
      5'd14: word_reset = REG_SETTLE_RESET;
      5'd16, 5'd17, 5'd18: word_reset = REG_TIMEOUT_RESET;
      5'd19: word_reset = REG_TIMEOUT3_RESET;
      5'd20: word_reset = REG_FFT_SCALE0_RESET;
      5'd21: word_reset = REG_FFT_SCALE1_RESET;
      5'd22: word_reset = REG_EQ_ADAPT_RESET;
      5'd23: word_reset = REG_TR_ACQ_RESET;
      default: word_reset = 32'd0;
    endcase
  endfunction

  function automatic field_in(input [31:0] value, input integer low, input integer high);
    field_in = $signed({1'b0, value}) >= low && $signed({1'b0, value}) <= high;
  endfunction

  // field ranges of the register map
  function automatic word_legal(input [4:0] i, input [31:0] v);
    case (i)
      5'd0: word_legal = field_in(v[1:0], 0, 2);
      5'd1: word_legal = $signed(v[17:0]) >= -CD_MAX && $signed(v[17:0]) <= CD_MAX;
      5'd2: word_legal = field_in(v[8:0], 16, 256) && field_in(v[23:12], 64, 4095);
      5'd3: word_legal = field_in(v[6:0], 2, 64) && field_in(v[11:8], 1, 15) && field_in(v[15:12], 2, 15) && field_in(v[23:16], 16, 255);
      5'd6: word_legal = field_in(v[3:0], 4, 15) && field_in(v[11:8], 4, 15) && field_in(v[19:16], 4, 15);
      5'd7: word_legal = field_in(v[4:0], 2, 17) && field_in(v[12:8], 2, 24) && field_in(v[20:16], 2, 13) && field_in(v[28:24], 2, 24);
      5'd8:
      word_legal = field_in(v[5:0], 8, 32) && field_in(v[12:8], 7, 24) && (v[20:16] == 5'd0 || field_in(v[20:16], 7, 24)) &&
          field_in(v[28:24], 7, 24);
      5'd9: word_legal = field_in(v[7:0], 1, 255) && field_in(v[15:8], 1, 255);
      5'd10: word_legal = field_in(v[4:0], 3, 24) && field_in(v[12:8], 6, 24) && field_in(v[19:16], 1, 15) && field_in(v[27:20], 2, 128);
      5'd11: word_legal = field_in(v[5:0], 8, 32) && field_in(v[13:8], 4, 32) && field_in(v[19:16], 1, 8);
      5'd12: word_legal = field_in(v[23:16], 1, 255);
      5'd14, 5'd16, 5'd17, 5'd18: word_legal = v[15:0] != 16'd0 && v[31:16] != 16'd0;
      5'd19: word_legal = v[15:0] != 16'd0;
      5'd22: word_legal = field_in(v[7:0], 1, 255) && field_in(v[13:8], 1, 16);
      5'd23: word_legal = field_in(v[4:0], 1, 17) && field_in(v[20:16], 1, 13) && field_in(v[28:24], 1, 24);
      default: word_legal = 1'b1;
    endcase
  endfunction

  // Staging set and interrupt enables as software sees them. The proof
  // follows one staging word, chosen freely, to keep the model small.
  reg [31:0] model[0:31];
  reg [10:0] irq_enable;
  reg ready_seen;
  reg commit_pend;
  reg xfer_commit;

  wire [31:0] merged = ((model[index] & ~lanes) | (pwdata & lanes)) & word_mask(index);
  wire staging_write = done && pwrite && staging;
  wire ctrl_write = done && pwrite && paddr == CTRL;
  wire commit_write = ctrl_write && pstrb[0] && pwdata[2];
  wire commit_taken = commit_write && !pslverr;
  wire busy = commit_pend || reg_cfg_busy;
  wire [31:0] read_expect = staging ? model[index] : (paddr == IRQ_ENABLE) ? {21'd0, irq_enable} : 32'd0;
  wire watched = WATCH_ALL || index == watch;
  wire read_checked = done && !pwrite && ((staging && watched) || paddr == IRQ_ENABLE);

  integer i;
  always @(posedge pclk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < 32; i = i + 1) model[i] <= word_reset(i[4:0]);
      irq_enable <= 11'd0;
      ready_seen <= 1'b0;
      commit_pend <= 1'b0;
      xfer_commit <= 1'b0;
    end else begin
      ready_seen <= 1'b1;
      if (staging_write && watched && word_legal(index, merged)) model[index] <= merged;
      if (done && pwrite && paddr == IRQ_ENABLE)
        irq_enable <= ((irq_enable & ~lanes[10:0]) | (pwdata[10:0] & lanes[10:0]));
      if (reg_cfg_start && !reg_cfg_busy && reg_cfg_link) xfer_commit <= commit_pend;
      if (reg_cfg_done && xfer_commit) commit_pend <= 1'b0;
      if (commit_taken) commit_pend <= 1'b1;
    end
  end

  // a refused CTRL write and an accepted commit, checked on the next clock
  reg copy_check;
  reg ctrl_refused;
  reg [CFG_W-1:0] committed_q;
  reg enable_q;

  always @(posedge pclk or negedge rst_n) begin
    if (!rst_n) begin
      copy_check <= 1'b0;
      ctrl_refused <= 1'b0;
    end else begin
      copy_check <= commit_taken;
      ctrl_refused <= ctrl_write && pslverr;
    end
  end

  always @(posedge pclk) begin
    committed_q <= reg_committed;
    enable_q <= reg_enable;
  end

  reg copies_match;
  always @* begin
    copies_match = 1'b1;
    for (i = 0; i < 24; i = i + 1)
      if ((WATCH_ALL || i == watch) && reg_committed[32*i+:32] != model[i]) copies_match = 1'b0;
  end

`ifdef FORMAL
  always @(posedge pclk) begin
    a_ready : assert (pready == (rst_n && ready_seen));
    if (rst_n) begin
      a_error_with_ready : assert (!pslverr || (psel && penable && pready));
      a_read_data : assert (!read_checked || (prdata == read_expect && !pslverr));
      a_refuse_range : assert (!(staging_write && watched && !word_legal(index, merged)) || pslverr);
      a_accept_range : assert (!(staging_write && watched && word_legal(index, merged)) || !pslverr);
      a_refuse_unaligned : assert (!(done && paddr[1:0] != 2'd0) || pslverr);
      a_refuse_commit_busy : assert (!(commit_write && busy) || pslverr);
      a_refused_ctrl_whole : assert (!ctrl_refused || (reg_committed == committed_q && reg_enable == enable_q));
      a_commit_copies : assert (!copy_check || copies_match);
    end
  end
`else
  a_ready :
  assert property (@(posedge pclk) pready == (rst_n && ready_seen));

  a_error_with_ready :
  assert property (@(posedge pclk) disable iff (!rst_n) pslverr |-> (psel && penable && pready));

  a_read_data :
  assert property (@(posedge pclk) disable iff (!rst_n) read_checked |-> (prdata == read_expect && !pslverr));

  a_refuse_range :
  assert property (@(posedge pclk) disable iff (!rst_n)
      (staging_write && watched && !word_legal(index, merged)) |-> pslverr);

  a_accept_range :
  assert property (@(posedge pclk) disable iff (!rst_n)
      (staging_write && watched && word_legal(index, merged)) |-> !pslverr);

  a_refuse_unaligned :
  assert property (@(posedge pclk) disable iff (!rst_n) (done && paddr[1:0] != 2'd0) |-> pslverr);

  a_refuse_commit_busy :
  assert property (@(posedge pclk) disable iff (!rst_n) (commit_write && busy) |-> pslverr);

  a_refused_ctrl_whole :
  assert property (@(posedge pclk) disable iff (!rst_n)
      ctrl_refused |-> (reg_committed == committed_q && reg_enable == enable_q));

  a_commit_copies :
  assert property (@(posedge pclk) disable iff (!rst_n) copy_check |-> copies_match);
`endif

endmodule

`ifndef FORMAL
bind kb_ctl_regs kb_ctl_apb_chk #(
    .SYMS(SYMS_PER_CLK),
    .CD_MAX(CD_MAX_PSNM),
    .CFG_W(CFG_W)
) u_ctl_apb_chk (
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
    .reg_cfg_busy(reg_cfg_busy),
    .reg_cfg_done(reg_cfg_done),
    .reg_cfg_link(reg_cfg_link),
    .reg_enable(reg_enable),
    .watch(5'd0)
);
`endif
