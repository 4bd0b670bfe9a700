module cpr_slip #(
    parameter int REACH = 128,
    localparam int LANES = 16,
    localparam int LOG2_LANES = 4,
    localparam int POS_W = 13
) (
    input wire clk,
    input wire rst_n,
    input wire enable,
    input wire in_valid,
    input wire known_valid,
    input wire [3:0] known_lane,
    input wire [LANES*2-1:0] sym,
    input wire [LANES*2-1:0] ref_bits,
    input wire [LANES*2-1:0] tag,
    input wire [3:0] slip_m,
    input wire up_valid,
    input wire [POS_W-1:0] up_back,
    input wire down_valid,
    input wire [POS_W-1:0] down_back
);

  localparam int WORD_W = POS_W - LOG2_LANES;

  // the framing puts a known symbol at least every 256 symbols
  localparam int GAP_WORDS = 256 / LANES;

  reg [WORD_W-1:0] word;
  reg [4:0] gap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word <= '0;
      gap  <= '0;
    end else if (in_valid) begin
      word <= word + 1'b1;
      gap  <= known_valid ? 5'd0 : gap + 1'b1;
    end
  end

  wire [POS_W-1:0] known_pos = {word, known_lane};

  // an unwrap step lies less than 256 symbols before its known symbol
  wire [POS_W-1:0] up_pos = known_pos - up_back;
  wire [POS_W-1:0] down_pos = known_pos - down_back;

  always @* begin
    if (rst_n && in_valid && gap == GAP_WORDS - 1) assume (known_valid);
    assume (up_back < 256);
    assume (down_back < 256);
  end

  wire event_valid;
  wire [POS_W-1:0] event_start;
  wire [1:0] event_quadrant;
  wire slip;
  wire [3:0] pherr_num;
  wire locked;
  wire anchored;

  kb_cpr_anchor #(
      .LANES(LANES),
      .LOG2_LANES(LOG2_LANES),
      .SYM_W(1),
      .POS_W(POS_W),
      .PH_W(16)
  ) u_anchor (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .in_valid(in_valid),
      .sym(sym),
      .ref_bits(ref_bits),
      .tag(tag),
      .slip_m(slip_m),
      .pherr_bound(16'd0),
      .known_valid(known_valid),
      .known_lane(known_lane),
      .known_pos(known_pos),
      .up_valid(up_valid),
      .up_pos(up_pos),
      .down_valid(down_valid),
      .down_pos(down_pos),
      .event_valid(event_valid),
      .event_start(event_start),
      .event_quadrant(event_quadrant),
      .slip(slip),
      .pherr_num(pherr_num),
      .locked(locked),
      .anchored(anchored)
  );

  wire out_valid;
  wire out_sof;
  wire out_epoch;
  wire [LANES*2-1:0] out_x;
  wire [LANES*2-1:0] out_y;
  wire [LANES-1:0] out_side;

  kb_cpr_slip_buf #(
      .LANES(LANES),
      .LOG2_LANES(LOG2_LANES),
      .SYM_W(1),
      .POS_W(POS_W),
      .SIDE_W(1),
      .REACH(REACH)
  ) u_slip_buf (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .in_valid(in_valid),
      .in_sof(1'b0),
      .in_epoch(1'b0),
      .in_word(word),
      .in_x('0),
      .in_y('0),
      .in_side('0),
      .event_x_valid(event_valid),
      .event_x_start(event_start),
      .event_x_quadrant(event_quadrant),
      .event_y_valid(event_valid),
      .event_y_start(event_start),
      .event_y_quadrant(event_quadrant),
      .out_valid(out_valid),
      .out_sof(out_sof),
      .out_epoch(out_epoch),
      .out_x(out_x),
      .out_y(out_y),
      .out_side(out_side)
  );

  // both queues take the events of the one anchor
  localparam int DELAY = REACH / LANES + 8;
  localparam int BOUND = (DELAY - 3) / 3;
  localparam int COUNT_W = $clog2(BOUND + 1) + 1;

  kb_cpr_slip_checker #(
      .WORD_W (WORD_W),
      .COUNT_W(COUNT_W),
      .BOUND  (BOUND)
  ) u_checker (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_word(word),
      .hit_x(u_slip_buf.g_pol[0].hit),
      .passed_x(u_slip_buf.g_pol[0].passed),
      .push_x(u_slip_buf.g_pol[0].push),
      .full_x(u_slip_buf.g_pol[0].fifo_is_full),
      .count_x(u_slip_buf.g_pol[0].fifo_count),
      .hit_y(u_slip_buf.g_pol[1].hit),
      .passed_y(u_slip_buf.g_pol[1].passed),
      .push_y(u_slip_buf.g_pol[1].push),
      .full_y(u_slip_buf.g_pol[1].fifo_is_full),
      .count_y(u_slip_buf.g_pol[1].fifo_count)
  );

`ifdef COVER
  always @(posedge clk) if (rst_n) cover (u_slip_buf.g_pol[0].fifo_count == BOUND);
`endif

  // Start in reset and stay out of it. A later reset gives back the reset
  // state with an arbitrary buffer, which the first one already covers.
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  always @* assume (rst_n == !first);

endmodule
