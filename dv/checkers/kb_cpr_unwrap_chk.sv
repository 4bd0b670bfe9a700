module kb_cpr_unwrap_chk #(
    parameter int LANES = 32,
    parameter int ANGLE_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic advance,
    input logic in_valid,
    input logic enable,
    input logic [ANGLE_W-1:0] angles,
    input logic [LANES*5-1:0] slot,
    input logic [2*LANES-1:0] quadrant
);

  wire take = advance && in_valid && enable;
  wire signed [7:0] b = $signed({2'b00, angles});

  // test angle of a slot, in units of pi / (4B)
  function automatic signed [7:0] slot_angle(input [4:0] s, input [ANGLE_W-1:0] count);
    if (s == 5'd0) slot_angle = -$signed({2'b00, count});
    else if (count[0]) slot_angle = (s > 5'd16) ? 8'sd2 * ($signed({3'b000, s}) - 8'sd16) - 8'sd1
                                               : 8'sd1 - 8'sd2 * (8'sd16 - $signed({3'b000, s}));
    else slot_angle = 8'sd2 * ($signed({3'b000, s}) - 8'sd16);
  endfunction

  // reference state: primed by the first word of a run, resynchronized from
  // the design after a change of the angle count
  reg primed;
  reg known;
  reg [1:0] carry;
  reg signed [7:0] last_angle;
  reg [ANGLE_W-1:0] angles_q;
  reg check;
  reg resync;
  reg [2*LANES-1:0] expect_q;

  reg [2*LANES-1:0] ref_q;
  reg [1:0] ref_carry;
  reg signed [7:0] ref_prev;
  reg signed [7:0] step;
  integer i;

  wire [1:0] quadrant_last = quadrant[2*LANES-1-:2];
  wire changed = primed && angles != angles_q;

  // sequential unwrap, one lane after the other
  always @* begin
    ref_carry = known ? carry : quadrant_last;
    ref_prev = last_angle;
    ref_q = '0;
    for (i = 0; i < LANES; i = i + 1) begin
      step = slot_angle(slot[5*i+:5], angles) - ref_prev;
      if (step >= b) ref_carry = ref_carry - 2'd1;
      else if (step < -b) ref_carry = ref_carry + 2'd1;
      ref_q[2*i+:2] = ref_carry;
      ref_prev = slot_angle(slot[5*i+:5], angles);
    end
    if (!primed) ref_q = '0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primed <= 1'b0;
      known <= 1'b1;
      carry <= 2'd0;
      last_angle <= 8'sd0;
      angles_q <= '0;
      check <= 1'b0;
      resync <= 1'b0;
      expect_q <= '0;
    end else begin
      if (advance) check <= 1'b0;
      resync <= 1'b0;
      if (resync) begin
        carry <= quadrant_last;
        known <= 1'b1;
      end
      // the enable is sampled with the words, so a low enable that falls
      // wholly inside a stall does not restart the priming
      if (advance && !enable) begin
        primed <= 1'b0;
        known <= 1'b1;
      end else if (take) begin
        primed <= 1'b1;
        angles_q <= angles;
        carry <= ref_q[2*LANES-1-:2];
        last_angle <= slot_angle(slot[5*(LANES-1)+:5], angles);
        expect_q <= ref_q;
        check <= !changed;
        if (changed) begin
          known <= 1'b0;
          resync <= 1'b1;
        end
      end
    end
  end

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) a_quadrant : assert (!check || quadrant == expect_q);
  end
`else
  a_quadrant :
  assert property (@(posedge clk) disable iff (!rst_n) check |-> quadrant == expect_q);
`endif

endmodule

`ifndef FORMAL
bind kb_cpr_unwrap kb_cpr_unwrap_chk #(
    .LANES(LANES),
    .ANGLE_W(ANGLE_W)
) u_unwrap_chk (
    .clk(clk),
    .rst_n(rst_n),
    .advance(advance),
    .in_valid(in_valid),
    .enable(enable),
    .angles(angles),
    .slot(slot),
    .quadrant(quadrant)
);
`endif
