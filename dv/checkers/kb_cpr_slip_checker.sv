module kb_cpr_slip_checker #(
    parameter int WORD_W = 11,
    parameter int COUNT_W = 6,
    parameter int BOUND = 23
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [WORD_W-1:0] in_word,
    input logic hit_x,
    input logic passed_x,
    input logic push_x,
    input logic full_x,
    input logic [COUNT_W-1:0] count_x,
    input logic hit_y,
    input logic passed_y,
    input logic push_y,
    input logic full_y,
    input logic [COUNT_W-1:0] count_y
);

`ifdef FORMAL
  // the queue properties in the form that yosys reads
  always @(posedge clk) begin
    if (rst_n) begin
      assert (!(push_x && full_x));
      assert (!(push_y && full_y));
      assert (count_x <= BOUND);
      assert (count_y <= BOUND);
    end
  end
`else
  correction_in_time_x :
  assert property (@(posedge clk) disable iff (!rst_n) hit_x |-> !passed_x);

  correction_in_time_y :
  assert property (@(posedge clk) disable iff (!rst_n) hit_y |-> !passed_y);

  queue_has_room_x :
  assert property (@(posedge clk) disable iff (!rst_n) push_x |-> !full_x);

  queue_has_room_y :
  assert property (@(posedge clk) disable iff (!rst_n) push_y |-> !full_y);

  queue_within_bound_x :
  assert property (@(posedge clk) disable iff (!rst_n) count_x <= BOUND);

  queue_within_bound_y :
  assert property (@(posedge clk) disable iff (!rst_n) count_y <= BOUND);
`endif

  // positions count valid words from reset
  logic [WORD_W-1:0] word_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) word_count <= '0;
    else if (in_valid) word_count <= word_count + 1'b1;
  end

`ifndef FORMAL
  word_position :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_word == word_count);
`endif

endmodule

module kb_cpr_lock_checker #(
    parameter int GROUPS = 2,
    parameter int PH_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic [GROUPS-1:0] known,
    input logic [PH_W-1:0] angle[GROUPS],
    input logic [15:0] bound,
    input logic anchored,
    input logic locked
);

  localparam int BLOCK = 16;

  // lock blocks rebuilt from the measured angles
  int block_sum;
  int block_count;
  int done_sum;
  int done_count;
  logic done;
  logic expect_locked;

  always_ff @(posedge clk or negedge rst_n) begin
    int sum;
    int count;
    if (!rst_n) begin
      block_sum <= 0;
      block_count <= 0;
      done <= 1'b0;
      expect_locked <= 1'b0;
    end else if (!enable) begin
      block_sum <= 0;
      block_count <= 0;
      done <= 1'b0;
      expect_locked <= 1'b0;
    end else begin
      sum = block_sum;
      count = block_count;
      for (int g = 0; g < GROUPS; g++) begin
        if (known[g]) begin
          sum += angle[g][PH_W-1] ? int'(PH_W'(-angle[g])) : int'(angle[g]);
          count++;
        end
      end
      done <= count >= BLOCK;
      if (count >= BLOCK) begin
        done_sum <= sum;
        done_count <= count;
        block_sum <= 0;
        block_count <= 0;
      end else begin
        block_sum <= sum;
        block_count <= count;
      end
      if (done) expect_locked <= anchored && done_sum <= done_count * int'(bound);
    end
  end

  // lock follows the bound check of the last complete block
  lock_on_block_end :
  assert property (@(posedge clk) disable iff (!rst_n) anchored |-> locked == expect_locked);

endmodule

`ifndef FORMAL
bind kb_cpr_slip_buf kb_cpr_slip_checker #(
    .WORD_W(POS_W - LOG2_LANES),
    .COUNT_W(FIFO_AW + 1),
    .BOUND(QUEUE_BOUND)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_word(in_word),
    .hit_x(g_pol[0].hit),
    .passed_x(g_pol[0].passed),
    .push_x(g_pol[0].push),
    .full_x(g_pol[0].fifo_is_full),
    .count_x(g_pol[0].fifo_count),
    .hit_y(g_pol[1].hit),
    .passed_y(g_pol[1].passed),
    .push_y(g_pol[1].push),
    .full_y(g_pol[1].fifo_is_full),
    .count_y(g_pol[1].fifo_count)
);

bind kb_cpr_anchor kb_cpr_lock_checker #(
    .GROUPS(LANES / 16),
    .PH_W(PH_W)
) u_lock_checker (
    .clk(clk),
    .rst_n(rst_n),
    .enable(enable),
    .known(anchor_err_known),
    .angle(anchor_err_angle),
    .bound(anchor_m3_bound),
    .anchored(anchored),
    .locked(locked)
);
`endif
