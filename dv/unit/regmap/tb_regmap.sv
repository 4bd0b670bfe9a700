module tb_regmap;

  logic clk = 0;
  logic pclk = 0;
  logic rst_n = 1;
  logic presetn = 1;
  logic psel = 0;
  logic penable = 0;
  logic pwrite = 0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  int errors = 0;
  int checked = 0;

  always #1302 clk = ~clk;
  always #5000 pclk = ~pclk;

  // the core side is idle, only the register file is read
  kb_ctl #(
      .SYMS_PER_CLK(32)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .pclk(pclk),
      .presetn(presetn),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(3'b000),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(),
      .core_rst_n(),
      .ctl_epoch(),
      .cfg_format(),
      .cfg_pilot_k(),
      .cfg_sf_words(),
      .cfg_train_words(),
      .cfg_fs_miss(),
      .cfg_fs_hits(),
      .cfg_fs_thresh(),
      .cfg_skew_int(),
      .cfg_skew_frac(),
      .cfg_dc_shift(),
      .cfg_agc_shift(),
      .cfg_gs_shift(),
      .cfg_tr_kp(),
      .cfg_tr_ki(),
      .cfg_syn_kp(),
      .cfg_syn_ki(),
      .cfg_tr_acq_en(),
      .cfg_tr_kp_acq(),
      .cfg_syn_kp_acq(),
      .cfg_syn_ki_acq(),
      .cfg_eq_taps(),
      .cfg_mu(),
      .cfg_nu(),
      .cfg_mu_dd(),
      .cfg_cons_period(),
      .cfg_cma_conv(),
      .cfg_fine_kp(),
      .cfg_fine_ki(),
      .cfg_coarse_avg(),
      .cfg_long_lag(),
      .cfg_angles(),
      .cfg_bps_win(),
      .cfg_slip_m(),
      .cfg_pherr_bound(),
      .cfg_tone_min(),
      .cfg_fft_fwd(),
      .cfg_fft_inv(),
      .cfg_fft_err(),
      .cfg_sing_thresh(),
      .cfg_center_win(),
      .seq_run(),
      .seq_cd_neg(),
      .seq_cd_psnm(),
      .seq_tr_en(),
      .seq_ea_mode(),
      .seq_ea_seed(),
      .seq_fs_en(),
      .seq_fr_en(),
      .seq_cpr_en(),
      .seq_dm_en(),
      .ic_underrun(1'b0),
      .ic_sat(1'b0),
      .cd_ready(1'b0),
      .cd_sat(1'b0),
      .tr_tone(16'd0),
      .tr_slope_re(32'sd0),
      .tr_slope_im(32'sd0),
      .tr_lock(1'b0),
      .tr_farrow_sat(1'b0),
      .tr_farrow_mu(16'd0),
      .tr_synth_word(24'd0),
      .eq_sat(1'b0),
      .ea_conv(1'b0),
      .ea_singular(1'b0),
      .ea_center_fault(1'b0),
      .ea_dgd(16'd0),
      .ea_sat(1'b0),
      .fs_lock(1'b0),
      .fs_train_word(1'b0),
      .fs_swap(1'b0),
      .fs_conj_x(1'b0),
      .fs_conj_y(1'b0),
      .fr_lock(1'b0),
      .fr_freq(32'd0),
      .cpr_lock(1'b0),
      .cpr_slip_x(1'b0),
      .cpr_slip_y(1'b0),
      .cpr_pherr_num(5'd0),
      .dm_snr(16'd0),
      .dm_pilot_bits(8'd0),
      .dm_pilot_errs(8'd0)
  );

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output bit err);
    @(negedge pclk);
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? 4'hF : 4'h0;
    @(negedge pclk);
    penable = 1;
    @(posedge pclk);
    while (!pready) @(posedge pclk);
    rdata = prdata;
    err = pslverr;
    @(negedge pclk);
    psel = 0;
    penable = 0;
  endtask

  initial begin
    string vecdir;
    int fd;
    int offset;
    int reset_value;
    int mask;
    logic [31:0] rdata;
    bit err;
    if (!$value$plusargs("vecdir=%s", vecdir)) vecdir = ".";
    #1;
    rst_n = 0;
    presetn = 0;
    #20000;
    rst_n = 1;
    @(negedge pclk);
    presetn = 1;

    // reset value and write mask of every shadowed register, as the C header gives them
    fd = $fopen({vecdir, "/regs.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL regmap: no regs.txt in %s", vecdir);
      $finish;
    end
    while ($fscanf(fd, "%h %h %h\n", offset, reset_value, mask) == 3) begin
      apb(0, 12'(offset), 0, rdata, err);
      checked++;
      if (err || rdata !== 32'(reset_value)) begin
        errors++;
        $display("register 0x%03h reads 0x%08h (error %0b), header reset 0x%08h", offset, rdata, err,
                 reset_value);
      end
      // the bits outside the mask ignore writes of the reset value with them set
      apb(1, 12'(offset), 32'(reset_value) | ~32'(mask), rdata, err);
      apb(0, 12'(offset), 0, rdata, err);
      if (err || rdata !== 32'(reset_value)) begin
        errors++;
        $display("register 0x%03h keeps bits outside the header mask: 0x%08h", offset, rdata);
      end
    end
    $fclose(fd);

    if (errors == 0 && checked == 23) $display("PASS regmap: %0d registers match the C header", checked);
    else $display("FAIL regmap: %0d errors, %0d registers checked", errors, checked);
    $finish;
  end

endmodule
