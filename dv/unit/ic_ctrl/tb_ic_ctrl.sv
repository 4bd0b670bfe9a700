`timescale 1ns / 1ps
module tb_ic_ctrl;
  localparam int LATENCY = 8;
  localparam logic [17:0] GAIN_RST = 18'd2048;

  `include "ic_bench.svh"

  // reference per the specification: a word taken at edge c comes out at c + LATENCY
  // unless run was low or reset was applied in between
  bit taken[$];
  bit keep[$];
  bit armed = 0;
  bit expect_underrun = 0;
  int errors = 0;
  int valid_out = 0;
  int underruns = 0;
  int cycle = 0;

  task automatic report(string what);
    errors++;
    if (errors < 10) $display("cycle %0d: %s", cycle, what);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken.delete();
      keep.delete();
      armed = 0;
      expect_underrun = 0;
    end else begin
      cycle++;
      // compare outputs of the previous edge
      if (taken.size() == LATENCY) begin
        bit exp_valid;
        exp_valid = taken[0] && keep[0];
        if (ic_valid !== exp_valid)
          report($sformatf("ic_valid %b, expected %b", ic_valid, exp_valid));
        void'(taken.pop_front());
        void'(keep.pop_front());
      end else if (ic_valid !== 1'b0) begin
        report("ic_valid during pipeline fill after reset");
      end
      if (ic_underrun !== expect_underrun)
        report($sformatf("ic_underrun %b, expected %b", ic_underrun, expect_underrun));
      if (ic_valid) begin
        valid_out++;
        if ($isunknown({ic_x, ic_y})) report("unknown output data");
      end
      if (ic_underrun) underruns++;
      if (ic_sat) report("saturation on moderate input");

      // sample this edge
      expect_underrun = run && armed && !adc_valid;
      armed = run && (armed || adc_valid);
      if (!run) foreach (keep[i]) keep[i] = 0;
      taken.push_back(run && adc_valid);
      keep.push_back(1);
    end
  end

  task automatic drive(int clocks, bit valid, bit run_level);
    repeat (clocks) begin
      @(posedge clk);
      run <= run_level;
      adc_valid <= valid;
      for (int l = 0; l < 4; l++)
      for (int j = 0; j < SPC; j++) adc[l][8*j+:8] <= 8'($urandom_range(0, 60)) - 8'd30;
    end
  endtask

  initial begin
    cfg_skew_int = 16'h3a0f;
    cfg_skew_frac = 32'h80ff0140;
    cfg_dc_shift = 4'd8;
    cfg_agc_shift = 4'd8;
    cfg_gs_shift = 4'd8;

    drive(3, 1, 0);
    rst_n <= 1;
    // words before run are discarded
    drive(20, 1, 0);
    // run without any word yet is no underrun
    drive(5, 0, 1);
    drive(50, 1, 1);
    drive(1, 0, 1);
    drive(30, 1, 1);
    drive(2, 0, 1);
    drive(30, 1, 1);
    // run drops with words in flight
    drive(3, 1, 0);
    drive(40, 1, 1);
    // reset in mid-traffic, then a word on the first clock after it ends
    @(posedge clk);
    rst_n <= 0;
    drive(4, 1, 1);
    @(negedge clk);
    if (u_dut.u_pol_x.pol_gain !== GAIN_RST) report("agc gain not back at its reset value");
    if (u_dut.g_lane[0].u_dc.dc_acc !== 0) report("dc estimate not cleared by reset");
    rst_n <= 1;
    drive(40, 1, 1);
    drive(1, 0, 1);
    drive(20, 1, 1);
    drive(12, 0, 0);
    if (underruns != 4) report($sformatf("%0d underrun pulses, expected 4", underruns));
    if (errors == 0) $display("PASS ic_ctrl: %0d words out, %0d underruns", valid_out, underruns);
    else $display("FAIL ic_ctrl: %0d errors", errors);
    $finish;
  end
endmodule
