`timescale 1ns / 1ps
module tb_ea_dgd;

  localparam int S = 32;
  localparam int CW = 16;
  localparam int NEAR = 32;
  localparam int SKEW_W = 7;
  // fixed-point error against the floating-point rule, and the accuracy of MON_DGD, in T/256
  localparam real MODEL_TOL = 2.0;
  localparam real ACCURACY = 32.0;
  // clocks from moments_valid to the new estimate, exactly and with margin
  localparam int LATENCY = 249;
  localparam int SETTLE = 260;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  logic signed [SKEW_W-1:0] skew = '0;
  logic taps_valid = 0;
  logic taps_last = 0;
  logic [NEAR*2*CW-1:0] taps_near = '0;
  logic [5:0] span_low = '0;
  logic [5:0] span_high = '0;
  logic moments_valid = 0;
  wire [15:0] dgd;

  kb_ea_pmd #(
      .SYMS_PER_CLK(S)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .skew(skew),
      .taps_valid(taps_valid),
      .taps_last(taps_last),
      .taps_near(taps_near),
      .span_low(span_low),
      .span_high(span_high),
      .moments_valid(moments_valid),
      .dgd(dgd)
  );

  logic [2*CW-1:0] load[4*NEAR];
  string dir;
  int errors = 0;

  // four sets on consecutive clocks, then the qualifier four clocks after the last, as kb_ea_center
  task automatic pass(input bit valid);
    for (int s = 0; s < 4; s++) begin
      for (int i = 0; i < NEAR; i++) taps_near[2*CW*i+:2*CW] = load[s*NEAR+i];
      taps_valid <= 1'b1;
      taps_last  <= (s == 3);
      @(negedge clk);
    end
    taps_valid <= 1'b0;
    taps_last  <= 1'b0;
    taps_near  <= '0;
    repeat (3) @(negedge clk);
    moments_valid <= valid;
    @(negedge clk);
    moments_valid <= 1'b0;
  endtask

  // latency of every estimate that changes dgd
  longint clock_count = 0;
  longint moments_clock = -1;
  logic [15:0] dgd_seen = '0;

  always @(posedge clk) begin
    clock_count++;
    if (moments_valid && moments_clock < 0) moments_clock = clock_count;
    if (dgd != dgd_seen && moments_clock >= 0 && clock_count - moments_clock != LATENCY) begin
      $display("FAIL: dgd changed %0d clocks after moments_valid, expected %0d", clock_count - moments_clock,
               LATENCY);
      errors++;
    end
    if (dgd != dgd_seen || clock_count - moments_clock > SETTLE) moments_clock = -1;
    dgd_seen = dgd;
  end

  initial begin
    integer fd;
    string name;
    int span, case_skew, valid, busy;
    real truth, model, previous, wanted;

    if (!$value$plusargs("vecdir=%s", dir)) $fatal(1, "no +vecdir");
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    repeat (4) @(negedge clk);

    fd = $fopen({dir, "/cases.txt"}, "r");
    while ($fscanf(fd, "%s %d %d %d %d %f %f", name, span, case_skew, valid, busy, truth, model) == 7)
    begin
      $readmemh({dir, "/taps_", name, ".hex"}, load);
      span_low  <= 6'(-(span / 2));
      span_high <= 6'(span - span / 2 - 1);
      skew <= SKEW_W'(case_skew);
      previous = dgd;
      pass(valid != 0);

      // a second pass with another skew while the first is still being worked on must be dropped
      if (busy != 0) begin
        repeat (20) @(negedge clk);
        skew <= SKEW_W'(5);
        pass(1'b1);
      end
      repeat (SETTLE) @(negedge clk);

      wanted = (valid != 0) ? model : previous;
      $display("%s: dgd %0d, model %.1f, channel %.1f (T/256)", name, dgd, wanted, truth);
      if ((dgd > wanted ? dgd - wanted : wanted - dgd) > MODEL_TOL) begin
        $display("FAIL: %s differs from the model of the rule", name);
        errors++;
      end
      if (valid != 0 && (dgd > truth ? dgd - truth : truth - dgd) > ACCURACY) begin
        $display("FAIL: %s outside T/8 of the channel DGD", name);
        errors++;
      end
    end
    $fclose(fd);
    if (errors == 0) $display("PASS");
    $finish;
  end

endmodule
