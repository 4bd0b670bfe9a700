module tb_cd_coef;

  parameter int SYMS_PER_CLK = 32;
  `include "kb_build.vh"
  `include "kb_widths.vh"

  localparam int BANK_W = NFFT * 2 * COEF_W;
  localparam int MAX_STEPS = 64;
  // bins issued, rotator, settle and drain, swap
  localparam int GEN_BOUND = NFFT + 40;
  localparam real TOL = 2.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [17:0] cfg_cd_psnm = '0;
  logic seq_cd_neg = 1'b0;
  wire [BANK_W-1:0] coef_live;
  wire coef_loaded;
  wire coef_ready;

  always #1 clk = ~clk;

  kb_cd_coef #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_cd_psnm(cfg_cd_psnm),
      .seq_cd_neg(seq_cd_neg),
      .coef_live(coef_live),
      .coef_loaded(coef_loaded),
      .coef_ready(coef_ready)
  );

  real exp_re[MAX_STEPS][NFFT];
  real exp_im[MAX_STEPS][NFFT];
  int errors = 0;
  int swaps = 0;
  int readies = 0;
  int gen_max = 0;
  int gen_min = 1 << 30;
  real err_max = 0.0;

  task automatic fail(string msg);
    if (errors < 20) $display("ERROR %0t: %s", $time, msg);
    errors++;
  endtask

  function automatic real coef(int k, int part);
    logic signed [COEF_W-1:0] v;
    v = coef_live[(2*k+part)*COEF_W+:COEF_W];
    return $itor(v);
  endfunction

  function automatic real bank_error(int step);
    real worst;
    real re;
    real im;
    real d;
    worst = 0.0;
    for (int k = 0; k < NFFT; k++) begin
      re = coef(k, 0);
      im = coef(k, 1);
      d  = (re - exp_re[step][k] < 0) ? exp_re[step][k] - re : re - exp_re[step][k];
      if (d > worst) worst = d;
      d = (im - exp_im[step][k] < 0) ? exp_im[step][k] - im : im - exp_im[step][k];
      if (d > worst) worst = d;
    end
    return worst;
  endfunction

  initial begin
    string vecdir;
    int fd;
    int nsteps = 0;
    int psnm[MAX_STEPS];
    int neg[MAX_STEPS];
    int hold[MAX_STEPS];
    int rst[MAX_STEPS];
    logic [BANK_W-1:0] last;

    if (!$value$plusargs("vecdir=%s", vecdir)) vecdir = ".";
    fd = $fopen({vecdir, "/steps.txt"}, "r");
    while ($fscanf(
        fd, "%d %d %d %d\n", psnm[nsteps], neg[nsteps], hold[nsteps], rst[nsteps]
    ) == 4)
    nsteps++;
    $fclose(fd);
    fd = $fopen({vecdir, "/banks.txt"}, "r");
    for (int s = 0; s < nsteps; s++)
    for (int k = 0; k < NFFT; k++) void'($fscanf(fd, "%f %f\n", exp_re[s][k], exp_im[s][k]));
    $fclose(fd);
    if (nsteps == 0) begin
      $display("FAIL no steps");
      $finish;
    end

    cfg_cd_psnm = psnm[0][17:0];
    seq_cd_neg  = neg[0][0];
    repeat (3) @(negedge clk);
    if (coef_ready || coef_loaded) fail("ready or loaded in reset");
    @(negedge clk);
    rst_n = 1'b1;
    last  = coef_live;

    for (int s = 0; s < nsteps; s++) begin
      int age;
      bit rose;
      age = 0;
      rose = 1'b0;
      cfg_cd_psnm = psnm[s][17:0];
      seq_cd_neg = neg[s][0];
      if (rst[s] != 0) begin
        rst_n = 1'b0;
        @(negedge clk);
        if (coef_ready || coef_loaded) fail("ready or loaded in reset");
        rst_n = 1'b1;
      end

      // every check below sees the state left by the last rising edge
      for (int t = 0; t < hold[s]; t++) begin
        @(negedge clk);
        age++;

        // a new live bank is complete and belongs to the value in force
        if (coef_live !== last) begin
          real e;
          e = bank_error(s);
          swaps++;
          if (e > err_max) err_max = e;
          if (e > TOL) fail($sformatf("step %0d: swapped bank off by %f lsb", s, e));
          if (e > TOL && errors < 3)
            for (int k = 0; k < NFFT; k++)
            if ((coef(k, 0) - exp_re[s][k]) ** 2 + (coef(k, 1) - exp_im[s][k]) ** 2 > TOL * TOL)
              $display(
                  "  bin %0d: %f %f expected %f %f",
                  k,
                  coef(
                      k, 0
                  ),
                  coef(
                      k, 1
                  ),
                  exp_re[s][k],
                  exp_im[s][k]
              );
          last = coef_live;
        end

        if (coef_ready) begin
          if (!rose) begin
            rose = 1'b1;
            readies++;
            if (age > gen_max) gen_max = age;
            if (age < gen_min) gen_min = age;
          end
          if (bank_error(s) > TOL) fail($sformatf("step %0d: ready with a stale bank", s));
        end
        if (t == 0 && (s == 0 || psnm[s] != psnm[s-1] || neg[s] != neg[s-1]) && coef_ready)
          fail($sformatf("step %0d: ready did not fall on the change", s));
      end

      if (hold[s] >= GEN_BOUND && !rose)
        fail($sformatf("step %0d: no bank within %0d clocks", s, GEN_BOUND));
    end

    $display(
        "swaps %0d, ready rises %0d, generation %0d to %0d clocks, worst coefficient error %f lsb",
        swaps, readies, gen_min, gen_max, err_max);
    if (errors == 0) $display("PASS tb_cd_coef: %0d steps", nsteps);
    else $display("FAIL tb_cd_coef: %0d errors", errors);
    $finish;
  end

endmodule
