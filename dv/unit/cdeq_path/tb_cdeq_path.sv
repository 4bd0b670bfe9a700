module tb_cdeq_path;

  parameter int SYMS_PER_CLK = 32;
  `include "kb_build.vh"
  `include "kb_widths.vh"

  localparam int SAMP_BUS_W = SPC * 2 * SAMP_W;
  localparam int SPEC_BUS_W = NFFT * 2 * FFT_W;
  localparam int SYM_BUS_W = S * 2 * SYM_W;
  localparam int W_BUS_W = 4 * NFFT * 2 * WM_W;
  localparam int READY_TIMEOUT = 4 * NFFT + 200;
  localparam int DRAIN_TIMEOUT = 200;
  localparam int MAX_WORDS = 1024;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [17:0] cfg_cd_psnm = '0;
  logic [8:0] cfg_fft_fwd = 9'h0AA;
  logic [8:0] cfg_fft_inv = 9'h055;
  logic seq_cd_neg = 1'b0;
  logic tr_valid = 1'b0;
  logic [SAMP_BUS_W-1:0] tr_x = '0;
  logic [SAMP_BUS_W-1:0] tr_y = '0;
  logic [W_BUS_W-1:0] ea_w;
  wire cd_valid;
  wire [SPEC_BUS_W-1:0] cd_x;
  wire [SPEC_BUS_W-1:0] cd_y;
  wire cd_ready;
  wire cd_sat;
  wire eq_valid;
  wire [SYM_BUS_W-1:0] eq_x;
  wire [SYM_BUS_W-1:0] eq_y;
  wire eq_sat;

  always #1 clk = ~clk;

  kb_cd #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_cd (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_cd_psnm(cfg_cd_psnm),
      .cfg_fft_fwd(cfg_fft_fwd),
      .seq_cd_neg(seq_cd_neg),
      .tr_valid(tr_valid),
      .tr_x(tr_x),
      .tr_y(tr_y),
      .cd_valid(cd_valid),
      .cd_x(cd_x),
      .cd_y(cd_y),
      .cd_ready(cd_ready),
      .cd_sat(cd_sat)
  );

  kb_eq #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_eq (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_fft_inv(cfg_fft_inv),
      .cd_valid(cd_valid),
      .cd_x(cd_x),
      .cd_y(cd_y),
      .ea_w(ea_w),
      .eq_valid(eq_valid),
      .eq_x(eq_x),
      .eq_y(eq_y),
      .eq_sat(eq_sat)
  );

  string vecdir;
  int errors = 0;
  int cycle = 0;
  int out_fd = 0;
  int out_count = 0;
  int cd_count = 0;
  int sat_count = 0;
  int first_block_cycle = -1;
  int first_cd_cycle = -1;
  int first_eq_cycle = -1;
  int cd_latency = -1;
  int eq_latency = -1;
  bit collecting = 1'b0;
  bit primed = 1'b0;
  bit skip_cd = 1'b0;
  bit skip_eq = 1'b0;
  int change_block = -1;
  int ready_block = -1;
  logic [SAMP_BUS_W-1:0] in_x[MAX_WORDS];
  logic [SAMP_BUS_W-1:0] in_y[MAX_WORDS];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && collecting) begin
      // the first block of a run that follows traffic holds the old run's last word
      if (cd_valid && skip_cd) begin
        skip_cd = 1'b0;
      end else if (cd_valid) begin
        cd_count <= cd_count + 1;
        if (first_cd_cycle < 0) first_cd_cycle <= cycle;
      end
      if (eq_valid && skip_eq) begin
        skip_eq = 1'b0;
      end else if (eq_valid) begin
        $fdisplay(out_fd, "%h %h", eq_x, eq_y);
        out_count <= out_count + 1;
        if (first_eq_cycle < 0) first_eq_cycle <= cycle;
      end
    end
    // every run is at the nominal level, so a pulse outside a run also counts
    if (rst_n && (cd_sat || eq_sat)) sat_count <= sat_count + 1;
  end

  task automatic fail(string msg);
    $display("ERROR %0t: %s", $time, msg);
    errors++;
  endtask

  task automatic wait_ready();
    int n = 0;
    while (!cd_ready) begin
      @(posedge clk);
      n++;
      if (n > READY_TIMEOUT) begin
        fail("cd_ready did not rise");
        return;
      end
    end
  endtask

  // one pass over the stored words, optionally cut short by a reset
  task automatic stream(int words, int reset_word, int switch_word, output bit was_reset);
    was_reset = 1'b0;
    skip_cd   = primed;
    skip_eq   = primed;
    for (int m = 0; m < words; m++) begin
      @(negedge clk);
      tr_valid = 1'b1;
      tr_x = in_x[m];
      tr_y = in_y[m];
      if (m == 1) first_block_cycle = cycle;
      primed = 1'b1;
      if (m == switch_word) begin
        seq_cd_neg   = ~seq_cd_neg;
        change_block = out_count;
      end
      if (change_block >= 0 && ready_block < 0 && m > switch_word + 1 && cd_ready)
        ready_block = out_count;
      if (m == reset_word) begin
        rst_n = 1'b0;
        was_reset = 1'b1;
        repeat (3) begin
          @(negedge clk);
          if (cd_valid || eq_valid || cd_ready || cd_sat || eq_sat) fail("outputs active in reset");
        end
        // a word in the first clock after reset primes the block former and nothing else
        rst_n = 1'b1;
        @(negedge clk);
        tr_valid = 1'b0;
        if (cd_valid || eq_valid || cd_ready) fail("outputs active right after reset");
        return;
      end
    end
    @(negedge clk);
    tr_valid = 1'b0;
    for (int n = 0; n < DRAIN_TIMEOUT && out_count < words - 1; n++) @(posedge clk);
    repeat (8) @(posedge clk);
  endtask

  initial begin
    int runs_fd;
    int prog;
    int neg;
    int words;
    int reset_word;
    int switch_word;
    int run = 0;
    bit was_reset;
    logic [W_BUS_W-1:0] w_bus;

    if (!$value$plusargs("vecdir=%s", vecdir)) vecdir = ".";
    runs_fd = $fopen({vecdir, "/runs.txt"}, "r");
    if (runs_fd == 0) begin
      $display("FAIL cannot open runs.txt");
      $finish;
    end

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    while ($fscanf(
        runs_fd, "%d %d %d %d %d\n", prog, neg, words, reset_word, switch_word
    ) == 5) begin
      int fd;
      fd = $fopen($sformatf("%s/in%0d.hex", vecdir, run), "r");
      for (int m = 0; m < words; m++) void'($fscanf(fd, "%h %h\n", in_x[m], in_y[m]));
      $fclose(fd);
      fd = $fopen($sformatf("%s/w%0d.hex", vecdir, run), "r");
      void'($fscanf(fd, "%h\n", w_bus));
      $fclose(fd);

      @(negedge clk);
      cfg_cd_psnm = prog[17:0];
      seq_cd_neg = neg[0];
      ea_w = w_bus;
      // cd_ready falls on the clock after a change
      repeat (2) @(posedge clk);

      do begin
        wait_ready();
        out_fd = $fopen($sformatf("%s/out%0d.hex", vecdir, run), "w");
        out_count = 0;
        cd_count = 0;
        first_cd_cycle = -1;
        first_eq_cycle = -1;
        collecting = 1'b1;
        change_block = -1;
        ready_block = -1;
        stream(words, reset_word, switch_word, was_reset);
        collecting = 1'b0;
        $fclose(out_fd);
        reset_word = -1;
      end while (was_reset);

      if (switch_word >= 0) begin
        fd = $fopen($sformatf("%s/switch%0d.txt", vecdir, run), "w");
        $fdisplay(fd, "%0d %0d", change_block, ready_block);
        $fclose(fd);
        if (ready_block < 0)
          fail($sformatf("run %0d: cd_ready did not return after the sign change", run));
      end
      if (out_count != words - 1)
        fail($sformatf("run %0d: %0d blocks out, %0d expected", run, out_count, words - 1));
      if (cd_count != words - 1)
        fail($sformatf("run %0d: %0d spectra out, %0d expected", run, cd_count, words - 1));
      if (run == 0) begin
        cd_latency = first_cd_cycle - first_block_cycle;
        eq_latency = first_eq_cycle - first_cd_cycle;
      end else if (first_cd_cycle - first_block_cycle != cd_latency || first_eq_cycle - first_cd_cycle != eq_latency) begin
        fail($sformatf("run %0d: latency changed", run));
      end
      run++;
    end

    if (sat_count != 0) fail($sformatf("%0d saturation pulses at the nominal level", sat_count));
    $display("LATENCY kb_cd %0d clocks, kb_eq %0d clocks", cd_latency, eq_latency);
    if (errors == 0) $display("PASS tb_cdeq_path: %0d runs", run);
    else $display("FAIL tb_cdeq_path: %0d errors", errors);
    $finish;
  end

endmodule
