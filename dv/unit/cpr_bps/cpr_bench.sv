module cpr_bench #(
    parameter int S = 32,
    parameter int CASES = 1,
    parameter int MAXW = 8192,
    parameter int HELD = 15
);
  localparam int SYM_BUS = S * 24;

  logic clk = 0;
  logic rst_n = 0;
  logic seq_cpr_en = 1;
  logic [1:0] cfg_format;
  logic [5:0] cfg_angles;
  logic [5:0] cfg_bps_win;
  logic [3:0] cfg_slip_m;
  logic [15:0] cfg_pherr_bound;
  logic fr_valid = 0;
  logic fr_sof = 0;
  logic fr_epoch = 0;
  logic [SYM_BUS-1:0] fr_x, fr_y;
  logic [S*2-1:0] fr_tag, fr_ref_x, fr_ref_y;
  logic [S*16-1:0] fr_nco_x, fr_nco_y;
  wire cpr_valid, cpr_sof, cpr_epoch, cpr_dd_valid, cpr_lock, cpr_slip_x, cpr_slip_y;
  wire [4:0] cpr_pherr_num;
  wire [SYM_BUS-1:0] cpr_x, cpr_y, cpr_dd_x, cpr_dd_y;
  wire [S*2-1:0] cpr_tag, cpr_ref_x, cpr_ref_y;

  always #1 clk = ~clk;

  kb_cpr #(
      .SYMS_PER_CLK(S)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .seq_cpr_en(seq_cpr_en),
      .cfg_format(cfg_format),
      .cfg_angles(cfg_angles),
      .cfg_bps_win(cfg_bps_win),
      .cfg_slip_m(cfg_slip_m),
      .cfg_pherr_bound(cfg_pherr_bound),
      .fr_valid(fr_valid),
      .fr_sof(fr_sof),
      .fr_epoch(fr_epoch),
      .fr_x(fr_x),
      .fr_y(fr_y),
      .fr_tag(fr_tag),
      .fr_ref_x(fr_ref_x),
      .fr_ref_y(fr_ref_y),
      .fr_nco_x(fr_nco_x),
      .fr_nco_y(fr_nco_y),
      .cpr_valid(cpr_valid),
      .cpr_sof(cpr_sof),
      .cpr_epoch(cpr_epoch),
      .cpr_x(cpr_x),
      .cpr_y(cpr_y),
      .cpr_tag(cpr_tag),
      .cpr_ref_x(cpr_ref_x),
      .cpr_ref_y(cpr_ref_y),
      .cpr_dd_valid(cpr_dd_valid),
      .cpr_dd_x(cpr_dd_x),
      .cpr_dd_y(cpr_dd_y),
      .cpr_lock(cpr_lock),
      .cpr_slip_x(cpr_slip_x),
      .cpr_slip_y(cpr_slip_y),
      .cpr_pherr_num(cpr_pherr_num)
  );

  logic [SYM_BUS-1:0] in_x[MAXW], in_y[MAXW], exp_x[MAXW], exp_y[MAXW];
  logic [S*2-1:0] in_tag[MAXW], in_ref_x[MAXW], in_ref_y[MAXW];
  logic [S*16-1:0] in_nco_x[MAXW], in_nco_y[MAXW];
  logic [7:0] in_gap[MAXW];
  logic [3:0] in_ctl[MAXW];
  logic [0:0] in_sof[MAXW];

  int words, fmt, angles, win, slip_m, bound, check_from;
  int out_count, errors, slips, slips_x, slips_y, slips_both, pherrs, lock_seen, dd_count, first_valid_clock, clock;
  int dd_fd, out_fd, pherr_fd;
  int cases;
  bit checking;
  string dir, cdir;

  always @(posedge clk) clock <= clock + 1;

  // output check
  always @(posedge clk) begin
    if (checking && cpr_valid) begin
      if (out_count >= check_from && out_count < words - HELD) begin
        if (cpr_x !== exp_x[out_count] || cpr_y !== exp_y[out_count]) begin
          if (errors < 5) $display("mismatch word %0d", out_count);
          errors++;
        end
        if (cpr_tag !== in_tag[out_count] || cpr_ref_x !== in_ref_x[out_count] ||
            cpr_ref_y !== in_ref_y[out_count] || cpr_sof !== in_sof[out_count][0]) begin
          if (errors < 5) $display("side mismatch word %0d", out_count);
          errors++;
        end
      end
      if (out_count == 0) $fdisplay(out_fd, "latency %0d", clock - first_valid_clock);
      $fdisplay(out_fd, "%h %h", cpr_x, cpr_y);
      out_count++;
    end
    if (checking && cpr_dd_valid) begin
      if (dd_count == 0) $fdisplay(out_fd, "dd_latency %0d", clock - first_valid_clock);
      $fdisplay(dd_fd, "%h %h", cpr_dd_x, cpr_dd_y);
      dd_count++;
    end
    if (checking && dut.cpr_event_x_valid) $fdisplay(out_fd, "event x %0d %0d", dut.cpr_event_x_start, dut.cpr_event_x_quadrant);
    if (checking && dut.cpr_event_y_valid) $fdisplay(out_fd, "event y %0d %0d", dut.cpr_event_y_start, dut.cpr_event_y_quadrant);
    if (checking) slips += int'(cpr_slip_x) + int'(cpr_slip_y);
    if (checking && cpr_slip_x) slips_x++;
    if (checking && cpr_slip_y) slips_y++;
    if (checking && cpr_slip_x && cpr_slip_y) slips_both++;
    if (checking) pherrs += int'(cpr_pherr_num);
    if (checking && cpr_pherr_num != 0) $fdisplay(pherr_fd, "%0d %0d", clock - first_valid_clock, cpr_pherr_num);
    if (checking && cpr_lock) lock_seen = 1;
  end

  task automatic drive_word(int w);
    fr_valid <= 1;
    fr_x <= in_x[w];
    fr_y <= in_y[w];
    fr_tag <= in_tag[w];
    fr_ref_x <= in_ref_x[w];
    fr_ref_y <= in_ref_y[w];
    fr_nco_x <= in_nco_x[w];
    fr_nco_y <= in_nco_y[w];
    fr_sof <= in_sof[w][0];
    fr_epoch <= in_ctl[w][2];
    cfg_format <= in_ctl[w][1:0];
    @(posedge clk);
  endtask

  task automatic idle(int n);
    fr_valid <= 0;
    fr_x <= {SYM_BUS{1'bx}};
    fr_sof <= 0;
    repeat (n) @(posedge clk);
  endtask

  task automatic run_case(int c);
    int fd, lock_end;
    cdir = $sformatf("%s/case%0d", dir, c);
    fd = $fopen({cdir, "/cfg.txt"}, "r");
    void'($fscanf(fd, "%d %d %d %d %d %d %d", words, fmt, angles, win, slip_m, bound, check_from));
    $fclose(fd);
    $readmemh({cdir, "/x.hex"}, in_x);
    $readmemh({cdir, "/y.hex"}, in_y);
    $readmemh({cdir, "/tag.hex"}, in_tag);
    $readmemh({cdir, "/refx.hex"}, in_ref_x);
    $readmemh({cdir, "/refy.hex"}, in_ref_y);
    $readmemh({cdir, "/ncox.hex"}, in_nco_x);
    $readmemh({cdir, "/ncoy.hex"}, in_nco_y);
    $readmemh({cdir, "/sof.hex"}, in_sof);
    $readmemh({cdir, "/gap.hex"}, in_gap);
    $readmemh({cdir, "/ctl.hex"}, in_ctl);
    $readmemh({cdir, "/expx.hex"}, exp_x);
    $readmemh({cdir, "/expy.hex"}, exp_y);
    cfg_format = fmt[1:0];
    cfg_angles = angles[5:0];
    cfg_bps_win = win[5:0];
    cfg_slip_m = slip_m[3:0];
    cfg_pherr_bound = bound[15:0];

    // traffic, then a reset in the middle of it
    checking = 0;
    rst_n <= 1;
    for (int w = 0; w < 40; w++) drive_word(w);
    rst_n <= 0;
    repeat (3) @(posedge clk);
    rst_n <= 1;
    idle(2);

    dd_fd = $fopen({cdir, "/dd_out.hex"}, "w");
    out_fd = $fopen({cdir, "/cpr_out.hex"}, "w");
    pherr_fd = $fopen({cdir, "/pherr.txt"}, "w");
    out_count = 0;
    dd_count = 0;
    slips = 0;
    slips_x = 0;
    slips_y = 0;
    slips_both = 0;
    pherrs = 0;
    lock_seen = 0;
    checking = 1;
    first_valid_clock = clock + 1;
    for (int w = 0; w < words; w++) begin
      drive_word(w);
      if (in_gap[w] != 0) idle(in_gap[w]);
    end
    idle(300);
    lock_end = cpr_lock;
    checking = 0;
    $fclose(dd_fd);
    $fclose(out_fd);
    $fclose(pherr_fd);
    fd = $fopen({cdir, "/summary.txt"}, "w");
    $fdisplay(fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", out_count, dd_count, slips, pherrs, lock_seen,
              lock_end, errors, slips_x, slips_y, slips_both);
    $fclose(fd);
    // the last words stay in the stalled search until more input arrives
    if (out_count != words - HELD) begin
      $display("case %0d: %0d output words, expected %0d", c, out_count, words - HELD);
      errors++;
    end
    $display("case %0d: words %0d slips %0d pherr %0d lock %0d errors %0d", c, out_count, slips, pherrs,
             lock_end, errors);
  endtask

  initial begin
    errors = 0;
    clock = 0;
    if (!$value$plusargs("vecdir=%s", dir)) dir = ".";
    if (!$value$plusargs("cases=%d", cases)) cases = CASES;
    repeat (3) @(posedge clk);
    for (int c = 0; c < cases; c++) run_case(c);
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
