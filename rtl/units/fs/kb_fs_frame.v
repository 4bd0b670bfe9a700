module kb_fs_frame #(
    parameter integer SYMS_PER_CLK = 32,
    parameter integer TAG_WORD_W   = 12
) (
    input wire clk,
    input wire rst_n,
    input wire [8:0] cfg_pilot_k,
    input wire [6:0] cfg_train_words,
    input wire in_valid,
    input wire [TAG_WORD_W-1:0] in_pos,
    output reg [SYMS_PER_CLK*2-1:0] out_tag,
    output reg [SYMS_PER_CLK*2-1:0] out_ref_x,
    output reg [SYMS_PER_CLK*2-1:0] out_ref_y,
    output reg out_sof
);

  // shared definitions, each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "kb_build.vh"
  `include "kb_widths.vh"
  `include "kb_enums.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer MAX_PILOTS = S / 16;
  localparam integer MAX_MULT = MAX_PILOTS + 1;
  localparam integer PH_K_W = 9;
  localparam integer MULT_W = 13;
  localparam [14:0] LFSR_SEED = 15'h7fff;

  integer k;
  integer m;

  // multiples of the pilot spacing
  reg [MULT_W*(MAX_MULT+1)-1:0] frame_mult;

  always @(posedge clk) begin
    for (m = 0; m <= MAX_MULT; m = m + 1) begin
      frame_mult[MULT_W*m+:MULT_W] <= m[MULT_W-1:0] * {{(MULT_W - 9) {1'b0}}, cfg_pilot_k};
    end
  end

  // word state
  reg [14:0] frame_lfsr_x;
  reg [14:0] frame_lfsr_y;
  reg [PH_K_W-1:0] frame_phase;

  wire frame_start = (in_pos == {TAG_WORD_W{1'b0}});
  wire frame_train = (in_pos < {{(TAG_WORD_W - 7) {1'b0}}, cfg_train_words});
  wire frame_first_payload = (in_pos == {{(TAG_WORD_W - 7) {1'b0}}, cfg_train_words});
  wire [14:0] frame_state_x = frame_start ? LFSR_SEED : frame_lfsr_x;
  wire [14:0] frame_state_y = frame_start ? LFSR_SEED : frame_lfsr_y;
  wire [MULT_W-1:0] frame_phase_now = frame_first_payload ? {MULT_W{1'b0}}
      : {{(MULT_W - PH_K_W) {1'b0}}, frame_phase};

  wire [2*S-1:0] frame_bits_x;
  wire [2*S-1:0] frame_bits_y;
  wire [14:0] frame_after_x;
  wire [14:0] frame_after_y;
  wire [15*(MAX_PILOTS+1)-1:0] frame_pairs_x;
  wire [15*(MAX_PILOTS+1)-1:0] frame_pairs_y;

  kb_fs_lfsr #(
      .TAP(13),
      .NBITS(2 * S),
      .NPAIRS(MAX_PILOTS)
  ) u_lfsr_x (
      .state(frame_state_x),
      .bits(frame_bits_x),
      .state_after(frame_after_x),
      .state_pairs(frame_pairs_x)
  );

  kb_fs_lfsr #(
      .TAP(3),
      .NBITS(2 * S),
      .NPAIRS(MAX_PILOTS)
  ) u_lfsr_y (
      .state(frame_state_y),
      .bits(frame_bits_y),
      .state_after(frame_after_y),
      .state_pairs(frame_pairs_y)
  );

  // pilot lanes, their order in the word, and the next phase
  reg [S-1:0] frame_pilot;
  reg [4*S-1:0] frame_slot;
  reg [3:0] frame_count;
  reg [PH_K_W-1:0] frame_phase_next;
  reg [MULT_W-1:0] lane_pos;
  reg [MULT_W-1:0] word_end;

  always @* begin
    frame_pilot = {S{1'b0}};
    frame_slot = {4 * S{1'b0}};
    frame_count = 4'd0;
    frame_phase_next = {PH_K_W{1'b0}};
    word_end = frame_phase_now + S[MULT_W-1:0];
    for (k = 0; k < S; k = k + 1) begin
      lane_pos = frame_phase_now + k[MULT_W-1:0];
      for (m = 0; m <= MAX_MULT; m = m + 1) begin
        if (lane_pos == frame_mult[MULT_W*m+:MULT_W]) begin
          frame_pilot[k] = 1'b1;
          frame_slot[4*k+:4] = m[3:0] - {3'd0, |frame_phase_now};
        end
      end
    end
    for (m = 0; m <= MAX_MULT; m = m + 1) begin
      if (frame_mult[MULT_W*m+:MULT_W] >= frame_phase_now && frame_mult[MULT_W*m+:MULT_W] < word_end)
        frame_count = frame_count + 4'd1;
      if (frame_mult[MULT_W*m+:MULT_W] <= word_end)
        frame_phase_next = word_end[PH_K_W-1:0] - frame_mult[MULT_W*m+:PH_K_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_lfsr_x <= LFSR_SEED;
      frame_lfsr_y <= LFSR_SEED;
      frame_phase  <= {PH_K_W{1'b0}};
    end else if (in_valid) begin
      if (frame_train) begin
        frame_lfsr_x <= frame_after_x;
        frame_lfsr_y <= frame_after_y;
      end else begin
        frame_lfsr_x <= frame_pairs_x[15*frame_count+:15];
        frame_lfsr_y <= frame_pairs_y[15*frame_count+:15];
        frame_phase  <= frame_phase_next;
      end
    end
  end

  // tags and known values
  always @(posedge clk) begin
    out_sof <= frame_start;
    for (k = 0; k < S; k = k + 1) begin
      if (frame_train) begin
        out_tag[TAG_W*k+:TAG_W]   <= TAG_TRAIN;
        out_ref_x[REF_W*k+:REF_W] <= frame_bits_x[2*k+:2];
        out_ref_y[REF_W*k+:REF_W] <= frame_bits_y[2*k+:2];
      end else if (frame_pilot[k]) begin
        out_tag[TAG_W*k+:TAG_W]   <= TAG_PILOT;
        out_ref_x[REF_W*k+:REF_W] <= frame_bits_x[2*frame_slot[4*k+:4]+:2];
        out_ref_y[REF_W*k+:REF_W] <= frame_bits_y[2*frame_slot[4*k+:4]+:2];
      end else begin
        out_tag[TAG_W*k+:TAG_W]   <= TAG_PAYLOAD;
        out_ref_x[REF_W*k+:REF_W] <= 2'd0;
        out_ref_y[REF_W*k+:REF_W] <= 2'd0;
      end
    end
  end

endmodule
