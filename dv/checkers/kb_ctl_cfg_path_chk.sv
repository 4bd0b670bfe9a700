module kb_ctl_cfg_path_chk (
    input logic pclk,
    input logic presetn,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic pready,
    input logic pslverr,
    input logic clk,
    input logic core_rst_n,
    input logic ctl_epoch,
    input logic [15:0] cfg_tone_min,
    input logic [8:0] cfg_fft_err,
    input logic [8:0] cfg_fft_cons
);

  // TONE and FFT_SCALE1, two words of the shadowed set, as software wrote them
  localparam [33:0] RESET_SET = {16'd256, 9'h055, 9'h0AA};

  wire done = psel && penable && pready && pwrite && !pslverr;
  wire [31:0] lanes = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  reg [15:0] tone;
  reg [8:0] fft_err;
  reg [8:0] fft_cons;
  reg [33:0] committed;
  reg [33:0] last_commit = RESET_SET;

  wire [31:0] tone_word = ({16'd0, tone} & ~lanes) | (pwdata & lanes);
  wire [31:0] fft_word = ({7'd0, fft_cons, 7'd0, fft_err} & ~lanes) | (pwdata & lanes);
  wire commit = done && paddr == 12'h008 && pstrb[0] && pwdata[2];

  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      tone <= 16'd256;
      fft_err <= 9'h055;
      fft_cons <= 9'h0AA;
      committed <= RESET_SET;
    end else begin
      if (done && paddr == 12'h134) tone <= tone_word[15:0];
      if (done && paddr == 12'h154) begin
        fft_err <= fft_word[8:0];
        fft_cons <= fft_word[24:16];
      end
      if (commit) committed <= {tone, fft_err, fft_cons};
    end
  end

  // A re-send can start on the edge of a commit and carry the set before it,
  // and a register-side reset can meet a promotion, so the set before the
  // last commit and the set in flight stay legal outcomes.
  reg [33:0] before_commit = RESET_SET;
  always @(posedge pclk) begin
    if (commit && presetn) begin
      last_commit <= {tone, fft_err, fft_cons};
      before_commit <= committed;
    end
  end

  // the active set changes only with the epoch, or to its reset value
  wire [33:0] active = {cfg_tone_min, cfg_fft_err, cfg_fft_cons};
  reg [33:0] active_q;
  reg epoch_q;
  reg core_q;

  // the legal sets as they stood at the promotion edge, before a later
  // commit on the register side can replace them
  reg [33:0] committed_q;
  reg [33:0] last_commit_q;
  reg [33:0] before_commit_q;
  always @(posedge clk) begin
    active_q <= active;
    epoch_q <= ctl_epoch;
    core_q <= core_rst_n;
    committed_q <= committed;
    last_commit_q <= last_commit;
    before_commit_q <= before_commit;
  end

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  wire promoted = started && core_q && core_rst_n && ctl_epoch != epoch_q;
  wire held = started && core_q && core_rst_n && ctl_epoch == epoch_q;
  wire whole = active == committed_q || active == last_commit_q || active == before_commit_q;

`ifdef FORMAL
  always @(posedge clk) begin
    a_reset_set : assert (core_rst_n || active == RESET_SET);
    a_held : assert (!held || active == active_q);
    a_promoted_whole : assert (!promoted || whole);
  end
`else
  // From a random initial state the reset can read low before any edge of it, so the flops
  // behind it hold random values until the first clock; the check starts one clock into a reset.
  a_reset_set :
  assert property (@(posedge clk) started && !core_q && !core_rst_n |-> active == RESET_SET);

  a_held :
  assert property (@(posedge clk) held |-> active == active_q);

  a_promoted_whole :
  assert property (@(posedge clk) promoted |-> whole);
`endif

endmodule

`ifndef FORMAL
bind kb_ctl kb_ctl_cfg_path_chk u_cfg_path_chk (
    .pclk(pclk),
    .presetn(presetn),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pready(pready),
    .pslverr(pslverr),
    .clk(clk),
    .core_rst_n(core_rst_n),
    .ctl_epoch(ctl_epoch),
    .cfg_tone_min(cfg_tone_min),
    .cfg_fft_err(cfg_fft_err),
    .cfg_fft_cons(cfg_fft_cons)
);
`endif
