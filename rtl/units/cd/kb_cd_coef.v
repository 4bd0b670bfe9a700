module kb_cd_coef (
    clk,
    rst_n,
    cfg_cd_psnm,
    seq_cd_neg,
    coef_live,
    coef_loaded,
    coef_ready
);

  parameter integer SYMS_PER_CLK = 32;

  `include "kb_build.vh"
  `include "kb_widths.vh"
  `include "kb_regs.vh"

  localparam integer PSNM_W = F_CD_PSNM_W;
  localparam integer BANK_W = NFFT * 2 * COEF_W;
  localparam integer COUNT_W = LOG2_NFFT + 1;
  localparam integer FLIGHT_W = 8;
  localparam [COUNT_W-1:0] BINS = NFFT[COUNT_W-1:0];
  localparam [LOG2_NFFT-1:0] HALF_BIN = BINS[LOG2_NFFT:1];

  // two guard bits on the rotator, rounded off before the bank
  localparam integer ROT_W = COEF_W + 2;
  localparam integer ROT_PW = 18;
  localparam integer ROT_DROP = CD_PHASE_W - ROT_PW;
  localparam signed [ROT_W-1:0] ROT_ONE = 1 <<< (ROT_W - 2);

  localparam signed [CD_PHASE_W-1:0] BETA = {{(CD_PHASE_W - 32) {1'b0}}, CD_BETA};
  localparam [1:0] SETTLE_CLOCKS = 2'd2;

  localparam [1:0] GEN_IDLE = 2'd0;
  localparam [1:0] GEN_SETTLE = 2'd1;
  localparam [1:0] GEN_RUN = 2'd2;
  localparam [1:0] GEN_WAIT = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire [PSNM_W-1:0] cfg_cd_psnm;
  input wire seq_cd_neg;
  output reg [BANK_W-1:0] coef_live;
  output reg coef_loaded;
  output reg coef_ready;

  reg [PSNM_W-1:0] cd_coef_psnm_q;
  reg cd_coef_neg_q;
  reg signed [PSNM_W:0] cd_coef_eff_s1;
  reg signed [CD_PHASE_W-1:0] cd_coef_db_s2;

  reg [1:0] cd_coef_state;
  reg [1:0] cd_coef_settle;
  reg [COUNT_W-1:0] cd_coef_issued;
  reg [COUNT_W-1:0] cd_coef_written;
  reg [FLIGHT_W-1:0] cd_coef_flight;
  reg [CD_PHASE_W-1:0] cd_coef_phase;
  reg [CD_PHASE_W-1:0] cd_coef_delta;
  reg cd_coef_rot_valid;
  reg [ROT_PW-1:0] cd_coef_rot_z;
  reg [BANK_W-1:0] cd_coef_back;

  wire cd_coef_change;
  wire [CD_PHASE_W-1:0] cd_coef_phase_init;
  wire [CD_PHASE_W-1:0] cd_coef_delta_init;
  wire [CD_PHASE_W-1:0] cd_coef_step;
  wire cd_coef_out_valid;
  wire signed [ROT_W-1:0] cd_coef_out_re;
  wire signed [ROT_W-1:0] cd_coef_out_im;
  wire [COEF_W-1:0] cd_coef_re;
  wire [COEF_W-1:0] cd_coef_im;
  // the input is 1.0 on the real axis, which leaves the angle and the rounding flags unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROT_PW-1:0] cd_coef_out_z;
  wire cd_coef_re_sat;
  wire cd_coef_im_sat;
  /* verilator lint_on UNUSEDSIGNAL */
  wire cd_coef_accept;
  wire cd_coef_swap;
  wire [LOG2_NFFT-1:0] cd_coef_waddr;

  // value in use, negated for the sign trial
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cd_coef_psnm_q <= {PSNM_W{1'b0}};
      cd_coef_neg_q  <= 1'b0;
    end else begin
      cd_coef_psnm_q <= cfg_cd_psnm;
      cd_coef_neg_q  <= seq_cd_neg;
    end
  end

  assign cd_coef_change = (cfg_cd_psnm != cd_coef_psnm_q) | (seq_cd_neg != cd_coef_neg_q);

  always @(posedge clk) begin
    cd_coef_eff_s1 <= seq_cd_neg ? -{cfg_cd_psnm[PSNM_W-1], cfg_cd_psnm}
                                 : {cfg_cd_psnm[PSNM_W-1], cfg_cd_psnm};
    cd_coef_db_s2 <= {{(CD_PHASE_W - PSNM_W - 1) {cd_coef_eff_s1[PSNM_W]}}, cd_coef_eff_s1} * BETA;
  end

  // walk ks from -N/2 upward to keep the second difference constant
  assign cd_coef_phase_init = cd_coef_db_s2 << (2 * LOG2_NFFT - 2);
  assign cd_coef_delta_init = cd_coef_db_s2 - (cd_coef_db_s2 << LOG2_NFFT);
  assign cd_coef_step = cd_coef_db_s2 << 1;

  // generation control
  assign cd_coef_accept = cd_coef_out_valid & ((cd_coef_state == GEN_RUN) | (cd_coef_state == GEN_WAIT));
  assign cd_coef_swap = (cd_coef_state == GEN_WAIT) & (cd_coef_written == BINS) & ~cd_coef_change;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cd_coef_state <= GEN_SETTLE;
      cd_coef_settle <= SETTLE_CLOCKS;
      cd_coef_issued <= {COUNT_W{1'b0}};
      cd_coef_written <= {COUNT_W{1'b0}};
      cd_coef_phase <= {CD_PHASE_W{1'b0}};
      cd_coef_delta <= {CD_PHASE_W{1'b0}};
      cd_coef_rot_valid <= 1'b0;
      cd_coef_rot_z <= {ROT_PW{1'b0}};
      coef_loaded <= 1'b0;
      coef_ready <= 1'b0;
    end else begin
      cd_coef_rot_valid <= 1'b0;

      if (cd_coef_accept) begin
        cd_coef_written <= cd_coef_written + 1'b1;
      end

      if (cd_coef_change) begin
        cd_coef_state <= GEN_SETTLE;
        cd_coef_settle <= SETTLE_CLOCKS;
        coef_ready <= 1'b0;
      end else begin
        case (cd_coef_state)
          GEN_SETTLE: begin
            if (cd_coef_settle != 2'd0) begin
              cd_coef_settle <= cd_coef_settle - 1'b1;
            end else if (cd_coef_flight == {FLIGHT_W{1'b0}}) begin
              cd_coef_phase   <= cd_coef_phase_init;
              cd_coef_delta   <= cd_coef_delta_init;
              cd_coef_issued  <= {COUNT_W{1'b0}};
              cd_coef_written <= {COUNT_W{1'b0}};
              cd_coef_state   <= GEN_RUN;
            end
          end
          GEN_RUN: begin
            // z is the rounded phase, negated
            cd_coef_rot_valid <= 1'b1;
            cd_coef_rot_z <= ~cd_coef_phase[CD_PHASE_W-1-:ROT_PW] +
                {{(ROT_PW - 1) {1'b0}}, ~cd_coef_phase[ROT_DROP-1]};
            cd_coef_phase <= cd_coef_phase + cd_coef_delta;
            cd_coef_delta <= cd_coef_delta + cd_coef_step;
            cd_coef_issued <= cd_coef_issued + 1'b1;
            if (cd_coef_issued == BINS - 1'b1) begin
              cd_coef_state <= GEN_WAIT;
            end
          end
          GEN_WAIT: begin
            if (cd_coef_swap) begin
              coef_loaded <= 1'b1;
              coef_ready <= 1'b1;
              cd_coef_state <= GEN_IDLE;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // count rotations in flight to drop those of an abandoned generation
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cd_coef_flight <= {FLIGHT_W{1'b0}};
    end else if (cd_coef_rot_valid & ~cd_coef_out_valid) begin
      cd_coef_flight <= cd_coef_flight + 1'b1;
    end else if (~cd_coef_rot_valid & cd_coef_out_valid) begin
      cd_coef_flight <= cd_coef_flight - 1'b1;
    end
  end

  kb_cordic #(
      .W(ROT_W),
      .PW(ROT_PW),
      .VECTORING(0)
  ) u_rot (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cd_coef_rot_valid),
      .x_in(ROT_ONE),
      .y_in({ROT_W{1'b0}}),
      .z_in(cd_coef_rot_z),
      .out_valid(cd_coef_out_valid),
      .x_out(cd_coef_out_re),
      .y_out(cd_coef_out_im),
      .z_out(cd_coef_out_z)
  );

  kb_round_sat #(
      .IN_W (ROT_W),
      .OUT_W(COEF_W),
      .SHIFT(ROT_W - COEF_W)
  ) u_round_re (
      .din (cd_coef_out_re),
      .dout(cd_coef_re),
      .sat (cd_coef_re_sat)
  );

  kb_round_sat #(
      .IN_W (ROT_W),
      .OUT_W(COEF_W),
      .SHIFT(ROT_W - COEF_W)
  ) u_round_im (
      .din (cd_coef_out_im),
      .dout(cd_coef_im),
      .sat (cd_coef_im_sat)
  );

  // banks, bin N/2 first
  assign cd_coef_waddr = cd_coef_written[LOG2_NFFT-1:0] ^ HALF_BIN;

  always @(posedge clk) begin
    if (cd_coef_accept) begin
      cd_coef_back[2*COEF_W*cd_coef_waddr+:2*COEF_W] <= {cd_coef_im, cd_coef_re};
    end
    if (cd_coef_swap) begin
      coef_live <= cd_coef_back;
    end
  end

endmodule
