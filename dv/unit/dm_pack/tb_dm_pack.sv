module tb_dm_pack;
  localparam int S = 32;
  localparam int MAXC = 4096;
  localparam int SYM_BUS = S * 24;

  logic clk = 0;
  logic rst_n = 0;
  logic seq_dm_en = 0;
  logic [1:0] cfg_format = 0;
  logic cpr_valid = 0;
  logic cpr_sof = 0;
  logic cpr_epoch = 0;
  logic [SYM_BUS-1:0] cpr_x, cpr_y;
  logic [S*2-1:0] cpr_tag, cpr_ref_x, cpr_ref_y;
  wire llr_valid, llr_sof;
  wire [S*96-1:0] llr_data;
  wire [15:0] dm_snr;
  wire [7:0] dm_pilot_bits, dm_pilot_errs;

  always #1 clk = ~clk;

  kb_dm #(
      .SYMS_PER_CLK(S)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .seq_dm_en(seq_dm_en),
      .cfg_format(cfg_format),
      .cpr_valid(cpr_valid),
      .cpr_sof(cpr_sof),
      .cpr_epoch(cpr_epoch),
      .cpr_x(cpr_x),
      .cpr_y(cpr_y),
      .cpr_tag(cpr_tag),
      .cpr_ref_x(cpr_ref_x),
      .cpr_ref_y(cpr_ref_y),
      .llr_valid(llr_valid),
      .llr_sof(llr_sof),
      .llr_data(llr_data),
      .dm_snr(dm_snr),
      .dm_pilot_bits(dm_pilot_bits),
      .dm_pilot_errs(dm_pilot_errs)
  );

  logic [SYM_BUS-1:0] in_x[MAXC], in_y[MAXC];
  logic [S*2-1:0] in_tag[MAXC], in_ref_x[MAXC], in_ref_y[MAXC];
  logic [7:0] in_ctl[MAXC];
  logic [S*96-1:0] exp_word[MAXC];
  logic [0:0] exp_sof[MAXC];
  int clocks, expected, got, errors, fd, mon_fd, llr_fd, clock;
  bit running;
  string dir;

  // sampled mid-cycle, so that entry c and clock c line up
  always @(negedge clk) begin
    if (running) begin
      $fdisplay(mon_fd, "%0d %0d %0d", dm_snr, dm_pilot_bits, dm_pilot_errs);
      if (llr_valid) begin
        $fdisplay(llr_fd, "%0d %h", llr_sof, llr_data);
        if (got >= expected) begin
          if (errors < 5) $display("extra word at clock %0d", clock);
          errors++;
        end else if (llr_data !== exp_word[got] || llr_sof !== exp_sof[got][0]) begin
          if (errors < 5) $display("word %0d differs (sof %0d, expected %0d)", got, llr_sof, exp_sof[got][0]);
          errors++;
        end
        got++;
      end
      if (llr_sof && !llr_valid) begin
        $display("llr_sof without llr_valid");
        errors++;
      end
      clock++;
    end
  end

  task automatic drive(int c);
    cpr_valid <= in_ctl[c][0];
    cpr_sof <= in_ctl[c][1];
    cpr_epoch <= in_ctl[c][2];
    cfg_format <= in_ctl[c][4:3];
    seq_dm_en <= in_ctl[c][5];
    cpr_x <= in_x[c];
    cpr_y <= in_y[c];
    cpr_tag <= in_tag[c];
    cpr_ref_x <= in_ref_x[c];
    cpr_ref_y <= in_ref_y[c];
  endtask

  initial begin
    errors = 0;
    if (!$value$plusargs("vecdir=%s", dir)) dir = ".";
    fd = $fopen({dir, "/cfg.txt"}, "r");
    void'($fscanf(fd, "%d %d", clocks, expected));
    $fclose(fd);
    $readmemh({dir, "/x.hex"}, in_x);
    $readmemh({dir, "/y.hex"}, in_y);
    $readmemh({dir, "/tag.hex"}, in_tag);
    $readmemh({dir, "/refx.hex"}, in_ref_x);
    $readmemh({dir, "/refy.hex"}, in_ref_y);
    $readmemh({dir, "/ctl.hex"}, in_ctl);
    $readmemh({dir, "/expword.hex"}, exp_word);
    $readmemh({dir, "/expsof.hex"}, exp_sof);
    mon_fd = $fopen({dir, "/monitor.txt"}, "w");
    llr_fd = $fopen({dir, "/llr_out.hex"}, "w");

    // traffic with the packer running, then a reset in the middle of it
    repeat (3) @(posedge clk);
    rst_n <= 1;
    for (int c = 0; c < 300; c++) begin
      drive(c);
      seq_dm_en <= 1;
      @(posedge clk);
    end
    rst_n <= 0;
    cpr_valid <= 0;
    repeat (3) @(posedge clk);

    // the checked stream starts on the clock that leaves reset
    got = 0;
    clock = 0;
    rst_n <= 1;
    drive(0);
    running = 1;
    for (int c = 1; c < clocks; c++) begin
      @(posedge clk);
      drive(c);
    end
    @(posedge clk);
    cpr_valid <= 0;
    repeat (20) @(posedge clk);
    running = 0;
    $fclose(mon_fd);
    $fclose(llr_fd);
    if (got != expected) begin
      $display("%0d words, expected %0d", got, expected);
      errors++;
    end
    if (errors == 0) $display("PASS %0d words", got);
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
