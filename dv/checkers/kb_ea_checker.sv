module kb_ea_checker #(
    parameter integer SYMS_PER_CLK = 32
) (
    input logic clk,
    input logic rst_n,
    input logic seed,
    input logic freeze,
    input logic [4*4*SYMS_PER_CLK*2*16-1:0] taps,
    input logic singular,
    input logic [3:0] generation,
    input logic queue_push,
    input logic queue_pop,
    input logic etx_sat,
    input logic sat
);

  `include "kb_build.vh"
  `include "kb_widths.vh"

  localparam integer W_BUS_W = 4 * NFFT * 2 * WM_W;
  localparam integer QUEUE_DEPTH = 32;
  localparam integer SEED_HOLD = 63;

  // the direct sets hold a half-sample delay, exp(-j pi k / N) with k signed, up to |k| = 9N/32
  function automatic bit is_seed(input logic [W_BUS_W-1:0] w);
    for (int c = 0; c < 4; c++) begin
      for (int k = 0; k < NFFT; k++) begin
        int signed_bin;
        bit direct;
        real angle;
        logic signed [WM_W-1:0] re;
        logic signed [WM_W-1:0] im;
        signed_bin = (k < NFFT / 2) ? k : k - NFFT;
        angle = 3.141592653589793 * signed_bin / NFFT;
        direct = (c == 0 || c == 3) && signed_bin <= 9 * NFFT / 32 && signed_bin >= -9 * NFFT / 32;
        re = direct ? WM_W'($rtoi($floor($cos(angle) * (2.0 ** WM_FRAC) + 0.5))) : '0;
        im = direct ? WM_W'($rtoi($floor(-$sin(angle) * (2.0 ** WM_FRAC) + 0.5))) : '0;
        if (w[((c*NFFT)+k)*2*WM_W+:WM_W] != re) return 0;
        if (w[((c*NFFT)+k)*2*WM_W+WM_W+:WM_W] != im) return 0;
      end
    end
    return 1;
  endfunction

  // blocks inside the error transform
  integer occupancy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) occupancy <= 0;
    else occupancy <= occupancy + (queue_push ? 1 : 0) - (queue_pop ? 1 : 0);
  end

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy < QUEUE_DEPTH - 1);

  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> occupancy > 0);

  bit seeded;

  assign seeded = is_seed(taps);

  a_seed_taps :
  assert property (@(posedge clk) disable iff (!rst_n) seed |=> seeded [* SEED_HOLD + 1]);

  a_hold_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) freeze && !seed |=> $stable(taps));

  // the flops see a reset that is low from time zero only at the first edge
  int reset_clocks = 0;

  always @(posedge clk) reset_clocks <= rst_n ? 0 : reset_clocks + 1;

  a_reset_taps :
  assert property (@(posedge clk) !rst_n && reset_clocks > 0 |-> seeded);

  // the transform flag is registered in kb_ea_etx and again into ea_sat
  a_etx_sat_reported :
  assert property (@(posedge clk) disable iff (!rst_n) etx_sat |-> ##2 sat);

  // a re-seed is a one-clock pulse, never in hold, and drops the passes in flight
  a_singular_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) singular |=> !singular);

  a_singular_not_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) singular |-> !freeze);

  a_singular_generation :
  assert property (@(posedge clk) disable iff (!rst_n) singular && !seed |=> generation == $past(
      generation
  ) + 1'b1);

endmodule

bind kb_ea kb_ea_checker #(
    .SYMS_PER_CLK(SYMS_PER_CLK)
) u_ea_checker (
    .clk(clk),
    .rst_n(rst_n),
    .seed(seq_ea_seed),
    .freeze(ea_freeze),
    .taps(ea_w),
    .singular(ea_singular),
    .generation(ea_generation),
    .queue_push(u_etx.in_valid),
    .queue_pop(u_etx.out_valid),
    .etx_sat(u_etx.u_fft_x.sat | u_etx.u_fft_y.sat),
    .sat(ea_sat)
);
