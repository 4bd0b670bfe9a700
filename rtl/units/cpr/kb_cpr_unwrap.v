module kb_cpr_unwrap #(
    parameter integer LANES = 32,
    parameter integer LOG2_LANES = 5,
    parameter integer POS_W = 16,
    parameter integer ANGLE_W = 6
) (
    input wire clk,
    input wire rst_n,
    input wire advance,
    input wire in_valid,
    input wire enable,
    input wire [ANGLE_W-1:0] angles,
    input wire [LANES*5-1:0] slot,
    input wire [LANES-1:0] known,
    output reg [POS_W-LOG2_LANES-1:0] word_index,
    output reg [2*LANES-1:0] quadrant,
    output reg [LANES/16-1:0] known_valid,
    output reg [LANES/16*LOG2_LANES-1:0] known_lane,
    output reg [LANES/16*POS_W-1:0] known_pos,
    output reg [LANES/16-1:0] up_valid,
    output reg [LANES/16*POS_W-1:0] up_pos,
    output reg [LANES/16-1:0] down_valid,
    output reg [LANES/16*POS_W-1:0] down_pos
);

  localparam integer GROUPS = LANES / 16;
  localparam integer WORD_W = POS_W - LOG2_LANES;
  localparam integer N_W = 8;

  wire advance_word = advance & in_valid;

  // the first word after enable only primes the carries, because its left
  // neighbours were never seen
  reg unwrap_started;
  wire unwrap_live = enable & unwrap_started;
  wire unwrap_odd = angles[0];
  wire signed [N_W-1:0] unwrap_b = {{(N_W - ANGLE_W) {1'b0}}, angles};

  // slot index to angle index n, in steps of pi/(4B)
  function signed [N_W-1:0] slot_n;
    input [4:0] h;
    input signed [N_W-1:0] b;
    input odd;
    reg signed [N_W-1:0] pair;
    begin
      if (h < 5'd16) pair = {{(N_W - 5) {1'b0}}, 5'd16 - h};
      else pair = {{(N_W - 5) {1'b0}}, h - 5'd16};
      pair = (pair <<< 1) - {{(N_W - 1) {1'b0}}, odd};
      if (h == 5'd0) slot_n = -b;
      else if (h < 5'd16) slot_n = -pair;
      else if (h == 5'd16) slot_n = {N_W{1'b0}};
      else slot_n = pair;
    end
  endfunction

  reg signed [N_W-1:0] unwrap_last_n;
  reg [1:0] unwrap_carry;
  reg [WORD_W-1:0] unwrap_word;
  reg unwrap_up_run_valid;
  reg [POS_W-1:0] unwrap_up_run_pos;
  reg unwrap_down_run_valid;
  reg [POS_W-1:0] unwrap_down_run_pos;

  // quadrant steps between neighbours
  wire signed [N_W-1:0] unwrap_n[0:LANES-1];
  wire [1:0] unwrap_jump[0:LANES-1];
  wire [LANES-1:0] unwrap_up;
  wire [LANES-1:0] unwrap_down;

  genvar i;
  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_jump
      wire signed [N_W-1:0] neighbour;
      wire signed [N_W-1:0] diff;
      assign unwrap_n[i] = slot_n(slot[i*5+:5], unwrap_b, unwrap_odd);
      if (i == 0) begin : g_first
        assign neighbour = unwrap_last_n;
      end else begin : g_rest
        assign neighbour = unwrap_n[i-1];
      end
      assign diff = unwrap_n[i] - neighbour;
      assign unwrap_down[i] = diff >= unwrap_b;
      assign unwrap_up[i] = diff < -unwrap_b;
      assign unwrap_jump[i] = unwrap_down[i] ? 2'd3 : (unwrap_up[i] ? 2'd1 : 2'd0);
    end
  endgenerate

  // prefix sum of the steps, modulo a full turn
  genvar k;
  generate
    for (k = 0; k < LOG2_LANES; k = k + 1) begin : g_prefix
      wire [2*LANES-1:0] prior;
      wire [2*LANES-1:0] bus;
      if (k == 0) begin : g_first
        for (i = 0; i < LANES; i = i + 1) begin : g_in
          assign prior[2*i+:2] = unwrap_jump[i];
        end
      end else begin : g_later
        assign prior = g_prefix[k-1].bus;
      end
      for (i = 0; i < LANES; i = i + 1) begin : g_cell
        if (i >= (1 << k)) begin : g_add
          assign bus[2*i+:2] = prior[2*i+:2] + prior[2*(i-(1<<k))+:2];
        end else begin : g_pass
          assign bus[2*i+:2] = prior[2*i+:2];
        end
      end
    end
  endgenerate

  wire [2*LANES-1:0] unwrap_sum = g_prefix[LOG2_LANES-1].bus;
  wire [2*LANES-1:0] unwrap_total;

  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_total
      assign unwrap_total[2*i+:2] = unwrap_live ? (unwrap_carry + unwrap_sum[2*i+:2]) : 2'd0;
    end
  endgenerate

  // known symbol per group of 16 lanes and the last step of each sign up to it
  wire [GROUPS-1:0] unwrap_known_any;
  wire [GROUPS:0] unwrap_up_chain_valid;
  wire [POS_W-1:0] unwrap_up_chain_pos[0:GROUPS];
  wire [GROUPS:0] unwrap_down_chain_valid;
  wire [POS_W-1:0] unwrap_down_chain_pos[0:GROUPS];
  wire [GROUPS-1:0] unwrap_up_at_valid;
  wire [POS_W-1:0] unwrap_up_at_pos[0:GROUPS-1];
  wire [GROUPS-1:0] unwrap_down_at_valid;
  wire [POS_W-1:0] unwrap_down_at_pos[0:GROUPS-1];

  assign unwrap_up_chain_valid[0] = unwrap_up_run_valid;
  assign unwrap_up_chain_pos[0] = unwrap_up_run_pos;
  assign unwrap_down_chain_valid[0] = unwrap_down_run_valid;
  assign unwrap_down_chain_pos[0] = unwrap_down_run_pos;

  function [3:0] lowest;
    input [15:0] bits;
    integer b;
    begin
      lowest = 4'd0;
      for (b = 15; b >= 0; b = b - 1) begin
        if (bits[b]) lowest = b[3:0];
      end
    end
  endfunction

  function [3:0] highest;
    input [15:0] bits;
    integer b;
    begin
      highest = 4'd0;
      for (b = 0; b < 16; b = b + 1) begin
        if (bits[b]) highest = b[3:0];
      end
    end
  endfunction

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire [15:0] mask_known = known[16*g+:16];
      wire [15:0] ups = unwrap_up[16*g+:16];
      wire [15:0] downs = unwrap_down[16*g+:16];
      wire [ 3:0] idx = lowest(mask_known);
      wire [15:0] upto;
      wire [15:0] after;
      for (i = 0; i < 16; i = i + 1) begin : g_lane
        if (i == 0) begin : g_zero
          assign upto[i]  = 1'b1;
          assign after[i] = ~unwrap_known_any[g];
        end else if (i == 15) begin : g_top
          assign upto[i]  = &idx;
          assign after[i] = ~unwrap_known_any[g] | (idx < i[3:0]);
        end else begin : g_other
          assign upto[i]  = (i[3:0] <= idx);
          assign after[i] = ~unwrap_known_any[g] | (idx < i[3:0]);
        end
      end
      wire [15:0] up_in = ups & upto;
      wire [15:0] up_tail = ups & after;
      wire [15:0] down_in = downs & upto;
      wire [15:0] down_tail = downs & after;
      wire [LOG2_LANES-1:0] base = g * 16;
      assign unwrap_known_any[g] = |mask_known;

      // a known symbol restarts the search for the next one
      assign unwrap_up_at_valid[g] = (|up_in) | unwrap_up_chain_valid[g];
      assign unwrap_up_at_pos[g] = (|up_in) ? {unwrap_word, base + {{(LOG2_LANES - 4) {1'b0}}, highest(
          up_in
      )}} : unwrap_up_chain_pos[g];
      assign unwrap_down_at_valid[g] = (|down_in) | unwrap_down_chain_valid[g];
      assign unwrap_down_at_pos[g] = (|down_in) ? {unwrap_word, base + {{(LOG2_LANES - 4) {1'b0}}, highest(
          down_in
      )}} : unwrap_down_chain_pos[g];

      assign unwrap_up_chain_valid[g+1] = (|up_tail) | (~unwrap_known_any[g] & unwrap_up_chain_valid[g]);
      assign unwrap_up_chain_pos[g+1] = (|up_tail) ? {unwrap_word, base + {{(LOG2_LANES - 4) {1'b0}}, highest(
          up_tail
      )}} : unwrap_up_chain_pos[g];
      assign unwrap_down_chain_valid[g+1] = (|down_tail) | (~unwrap_known_any[g] & unwrap_down_chain_valid[g]);
      assign unwrap_down_chain_pos[g+1] = (|down_tail) ? {unwrap_word, base + {{(LOG2_LANES - 4) {1'b0}}, highest(
          down_tail
      )}} : unwrap_down_chain_pos[g];

      always @(posedge clk) begin
        if (advance) begin
          known_lane[g*LOG2_LANES+:LOG2_LANES] <= base + {{(LOG2_LANES - 4) {1'b0}}, idx};
          known_pos[g*POS_W+:POS_W] <= {unwrap_word, base + {{(LOG2_LANES - 4) {1'b0}}, idx}};
          up_pos[g*POS_W+:POS_W] <= unwrap_up_at_pos[g];
          down_pos[g*POS_W+:POS_W] <= unwrap_down_at_pos[g];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          known_valid[g] <= 1'b0;
          up_valid[g] <= 1'b0;
          down_valid[g] <= 1'b0;
        end else if (advance) begin
          known_valid[g] <= in_valid & unwrap_known_any[g];
          up_valid[g] <= unwrap_up_at_valid[g] & unwrap_live;
          down_valid[g] <= unwrap_down_at_valid[g] & unwrap_live;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (advance) begin
      quadrant   <= unwrap_total;
      word_index <= unwrap_word;
    end
  end

  // carries between words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unwrap_last_n <= {N_W{1'b0}};
      unwrap_carry <= 2'd0;
      unwrap_word <= {WORD_W{1'b0}};
      unwrap_started <= 1'b0;
      unwrap_up_run_valid <= 1'b0;
      unwrap_up_run_pos <= {POS_W{1'b0}};
      unwrap_down_run_valid <= 1'b0;
      unwrap_down_run_pos <= {POS_W{1'b0}};
    end else if (advance_word) begin
      unwrap_started <= enable;
      unwrap_last_n <= unwrap_n[LANES-1];
      unwrap_carry <= unwrap_total[2*LANES-1-:2];
      unwrap_word <= unwrap_word + 1'b1;
      unwrap_up_run_valid <= unwrap_up_chain_valid[GROUPS] & unwrap_live;
      unwrap_up_run_pos <= unwrap_up_chain_pos[GROUPS];
      unwrap_down_run_valid <= unwrap_down_chain_valid[GROUPS] & unwrap_live;
      unwrap_down_run_pos <= unwrap_down_chain_pos[GROUPS];
    end
  end

endmodule
