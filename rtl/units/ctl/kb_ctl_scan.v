module kb_ctl_scan #(
    parameter integer SYMS_PER_CLK = 32
) (
    input wire clk,
    input wire rst_n,

    input wire        scan_run,
    input wire [15:0] cfg_cd_settle,
    input wire        cd_ready,
    input wire [15:0] tr_tone,

    output reg signed [17:0] scan_psnm,
    output wire              scan_next,
    output reg               scan_done,
    output reg signed [17:0] scan_best_psnm,
    output reg        [15:0] scan_best_tone
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "kb_build.vh"
  `include "kb_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PSNM_W = 18;
  localparam integer CAND_W = PSNM_W + 1;
  localparam integer SETTLE_W = 16 + TIMEOUT_UNIT_LOG2;
  localparam integer COUNT_W = 8;

  // step sizes keep the largest offset from the tone peak within a quarter of its main lobe
  localparam integer LOG2_COARSE = (S == 32) ? 11 : 7;
  localparam integer LOG2_FINE = LOG2_COARSE - 3;
  localparam integer COARSE_SIDE = (CD_MAX_PSNM + (1 << LOG2_COARSE) - 1) >> LOG2_COARSE;
  localparam integer FINE_SIDE = 8;
  localparam integer COARSE_LAST = 2 * COARSE_SIDE;
  localparam integer FINE_LAST = 2 * FINE_SIDE;
  localparam integer COARSE_FIRST = -(COARSE_SIDE << LOG2_COARSE);
  localparam integer FINE_OFFSET = FINE_SIDE << LOG2_FINE;
  localparam integer CENTER_MAX = CD_MAX_PSNM - FINE_OFFSET;

  reg [CAND_W-1:0] cand_q;
  reg [COUNT_W-1:0] count_q;
  reg fine_q;
  reg turn_q;
  reg ended_q;
  reg [SETTLE_W-1:0] settle_q;

  wire sample;
  wire take;
  wire last;
  wire signed [31:0] best_wide;
  wire signed [31:0] cand_wide;
  wire signed [31:0] next_wide;
  wire [CAND_W-1:0] first_cand;
  wire signed [PSNM_W-1:0] first_psnm;
  wire [CAND_W-1:0] fine_first;
  reg signed [31:0] center;

  // candidates are worked in 32 bits and kept in 19, the adders trim to the kept width
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic signed [PSNM_W-1:0] clamp(input signed [31:0] value);
    reg signed [31:0] limited;
    begin
      if (value > CD_MAX_PSNM) begin
        limited = CD_MAX_PSNM;
      end else if (value < -CD_MAX_PSNM) begin
        limited = -CD_MAX_PSNM;
      end else begin
        limited = value;
      end
      clamp = limited[PSNM_W-1:0];
    end
  endfunction

  function automatic [CAND_W-1:0] narrow(input signed [31:0] value);
    begin
      narrow = value[CAND_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign first_cand = narrow(COARSE_FIRST);
  assign first_psnm = clamp(COARSE_FIRST);
  assign cand_wide = {{(32 - CAND_W) {cand_q[CAND_W-1]}}, cand_q};
  assign next_wide = cand_wide + (fine_q ? (1 << LOG2_FINE) : (1 << LOG2_COARSE));

  // tone sample at the end of the settle time
  assign sample = scan_run && !ended_q && !turn_q && cd_ready &&
      (settle_q[SETTLE_W-1:TIMEOUT_UNIT_LOG2] == cfg_cd_settle);
  assign take = (count_q == {COUNT_W{1'b0}}) || (tr_tone > scan_best_tone);
  assign last = fine_q ? ({{(32 - COUNT_W) {1'b0}}, count_q} == FINE_LAST) :
      ({{(32 - COUNT_W) {1'b0}}, count_q} == COARSE_LAST);
  assign scan_next = (sample && !last) || turn_q;

  // the fine pass is placed one clock after the coarse pass from the registered best, which keeps
  // the tone compare and the centring out of one path, and it stays inside the range
  assign best_wide = {{(32 - PSNM_W) {scan_best_psnm[PSNM_W-1]}}, scan_best_psnm};

  always @(*) begin
    if (best_wide > CENTER_MAX) begin
      center = CENTER_MAX;
    end else if (best_wide < -CENTER_MAX) begin
      center = -CENTER_MAX;
    end else begin
      center = best_wide;
    end
  end

  assign fine_first = narrow(center - FINE_OFFSET);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_q <= first_cand;
      scan_psnm <= first_psnm;
      count_q <= {COUNT_W{1'b0}};
      fine_q <= 1'b0;
      turn_q <= 1'b0;
      ended_q <= 1'b0;
      settle_q <= {SETTLE_W{1'b0}};
      scan_done <= 1'b0;
      scan_best_psnm <= {PSNM_W{1'b0}};
      scan_best_tone <= 16'd0;
    end else begin
      scan_done <= sample && last && fine_q;

      if (!scan_run) begin
        cand_q <= first_cand;
        scan_psnm <= first_psnm;
        count_q <= {COUNT_W{1'b0}};
        fine_q <= 1'b0;
        turn_q <= 1'b0;
        ended_q <= 1'b0;
      end else if (turn_q) begin
        cand_q <= fine_first;
        scan_psnm <= fine_first[PSNM_W-1:0];
        count_q <= {COUNT_W{1'b0}};
        fine_q <= 1'b1;
        turn_q <= 1'b0;
      end else if (sample) begin
        if (last && fine_q) begin
          ended_q <= 1'b1;
        end else if (last) begin
          turn_q <= 1'b1;
        end else begin
          cand_q <= narrow(next_wide);
          scan_psnm <= clamp(next_wide);
          count_q <= count_q + 1'b1;
        end
      end

      if (!scan_run || sample || turn_q || !cd_ready) begin
        settle_q <= {SETTLE_W{1'b0}};
      end else if (!ended_q) begin
        settle_q <= settle_q + 1'b1;
      end

      if (sample && take) begin
        scan_best_psnm <= scan_psnm;
        scan_best_tone <= tr_tone;
      end
    end
  end

endmodule
