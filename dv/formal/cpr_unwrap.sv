module cpr_unwrap #(
    parameter int LANES = 16,
    parameter int LOG2_LANES = 4,
    parameter int ANGLES = 8
) (
    input wire clk,
    input wire rst_n,
    input wire advance,
    input wire in_valid,
    input wire enable,
    input wire [LANES*5-1:0] slot,
    input wire [LANES-1:0] known
);

  localparam int POS_W = 16;

  wire [5:0] angles = ANGLES;

  wire [POS_W-LOG2_LANES-1:0] word_index;
  wire [2*LANES-1:0] quadrant;
  wire [LANES/16-1:0] known_valid;
  wire [LANES/16*LOG2_LANES-1:0] known_lane;
  wire [LANES/16*POS_W-1:0] known_pos;
  wire [LANES/16-1:0] up_valid;
  wire [LANES/16*POS_W-1:0] up_pos;
  wire [LANES/16-1:0] down_valid;
  wire [LANES/16*POS_W-1:0] down_pos;

  kb_cpr_unwrap #(
      .LANES(LANES),
      .LOG2_LANES(LOG2_LANES),
      .POS_W(POS_W),
      .ANGLE_W(6)
  ) u_unwrap (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance),
      .in_valid(in_valid),
      .enable(enable),
      .angles(angles),
      .slot(slot),
      .known(known),
      .word_index(word_index),
      .quadrant(quadrant),
      .known_valid(known_valid),
      .known_lane(known_lane),
      .known_pos(known_pos),
      .up_valid(up_valid),
      .up_pos(up_pos),
      .down_valid(down_valid),
      .down_pos(down_pos)
  );

  kb_cpr_unwrap_chk #(
      .LANES(LANES),
      .ANGLE_W(6)
  ) u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance),
      .in_valid(in_valid),
      .enable(enable),
      .angles(angles),
      .slot(slot),
      .quadrant(quadrant)
  );

  // one angle count per task, and only the slots it uses, since the search
  // never picks another
  integer i;
  reg slots_used;
  always @* begin
    slots_used = 1'b1;
    for (i = 0; i < LANES; i = i + 1)
      if (!(slot[5*i+:5] == 5'd0 || (slot[5*i+:5] == 5'd16 && !angles[0]) ||
            (slot[5*i+:5] > 5'd16 && slot[5*i+:5] - 5'd16 <= (angles - 6'd1) / 6'd2) ||
            (slot[5*i+:5] < 5'd16 && slot[5*i+:5] != 5'd0 && 5'd16 - slot[5*i+:5] <= (angles - 6'd1) / 6'd2)))
        slots_used = 1'b0;
  end

  always @* begin
    assume (slots_used);
  end

  // the front end holds real words from its first valid one until reset
  reg filled;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) filled <= 1'b0;
    else if (in_valid) filled <= 1'b1;
  end

  always @* if (filled) assume (in_valid);

  initial assume (!rst_n);

endmodule
