`timescale 1ns / 1ps
module tb_fr_acq;

  localparam int S = 32;
  localparam int SYM_W = 12;
  localparam int WORD_W = S * 2 * SYM_W;
  localparam int SF_WORDS = 64;
  localparam int MAX_WORDS = 1024;
  localparam int FR_LAT = 9;
  localparam real TWO_PI = 6.283185307179586;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  logic seq_fr_en;
  logic [4:0] cfg_fine_kp;
  logic [4:0] cfg_fine_ki;
  logic [3:0] cfg_coarse_avg;
  logic [7:0] cfg_long_lag;
  logic fs_valid, fs_sof, fs_epoch;
  logic [WORD_W-1:0] fs_x, fs_y;
  logic [S*2-1:0] fs_tag, fs_ref_x, fs_ref_y;
  logic fs_conj_x, fs_conj_y;
  wire fr_valid, fr_sof, fr_epoch, fr_lock;
  wire [WORD_W-1:0] fr_x, fr_y;
  wire [S*2-1:0] fr_tag, fr_ref_x, fr_ref_y;
  wire [S*16-1:0] fr_nco_x, fr_nco_y;
  wire signed [31:0] fr_freq;

  kb_fr #(.SYMS_PER_CLK(S)) dut (.*);

  logic [WORD_W-1:0] x_mem[MAX_WORDS];
  logic [WORD_W-1:0] y_mem[MAX_WORDS];
  logic [7:0] tag_mem[SF_WORDS * S];
  logic [31:0] param[18];
  logic [31:0] ntrials[1];
  string vecdir;
  int errors = 0;
  int derot_checked = 0;
  int derot_worst = 0;
  int cycle = 0;
  int steps_checked = 0;
  int step_faults = 0;

  // input history for the derotation check
  localparam int HIST = 32;
  logic [WORD_W-1:0] hist_x[HIST];
  logic [WORD_W-1:0] hist_y[HIST];
  logic [S*6-1:0] hist_side[HIST];
  always @(posedge clk) begin
    hist_x[cycle%HIST] <= fs_x;
    hist_y[cycle%HIST] <= fs_y;
    hist_side[cycle%HIST] <= {fs_ref_y, fs_ref_x, fs_tag};
    cycle <= cycle + 1;
  end

  function automatic int signed comp(input logic [WORD_W-1:0] w, input int i, input int part);
    logic signed [SYM_W-1:0] v;
    v = w[2*SYM_W*i+SYM_W*part+:SYM_W];
    return int'(v);
  endfunction

  // fr_x must be fs_x turned by minus the reported phase
  task automatic check_derot(input logic [WORD_W-1:0] din, input logic [WORD_W-1:0] dout,
                             input logic [S*16-1:0] nco);
    for (int i = 0; i < S; i++) begin
      real ph, re, im, er, ei;
      int dr, di;
      ph = TWO_PI * real'(nco[16*i+:16]) / 65536.0;
      re = real'(comp(din, i, 0));
      im = real'(comp(din, i, 1));
      er = re * $cos(ph) + im * $sin(ph);
      ei = im * $cos(ph) - re * $sin(ph);
      dr = comp(dout, i, 0) - int'(er);
      di = comp(dout, i, 1) - int'(ei);
      if (dr < 0) dr = -dr;
      if (di < 0) di = -di;
      if (dr > derot_worst) derot_worst = dr;
      if (di > derot_worst) derot_worst = di;
    end
    derot_checked++;
  endtask

  // the phase step between neighbours is the same inside a word and across
  // the boundary to the next word, on every lane, within the truncation
  logic [S*16-1:0] last_nco[2];
  logic last_ok = 0;

  function automatic int signed phase_step(input logic [15:0] a, input logic [15:0] b);
    logic signed [15:0] d;
    d = a - b;
    return d;
  endfunction

  task automatic check_steps(input int pol, input logic [S*16-1:0] nco);
    int signed first_step, step, carry_step;
    first_step = phase_step(nco[16+:16], nco[0+:16]);
    for (int i = 1; i < S; i++) begin
      step = phase_step(nco[16*i+:16], nco[16*(i-1)+:16]);
      if (step - first_step > 1 || first_step - step > 1) step_faults++;
    end
    if (last_ok) begin
      carry_step = phase_step(nco[0+:16], last_nco[pol][16*(S-1)+:16]);
      step = phase_step(last_nco[pol][16*(S-1)+:16], last_nco[pol][16*(S-2)+:16]);
      if (carry_step - step > 1 || step - carry_step > 1) begin
        if (step_faults < 5) $display("phase step %0d across a word boundary after %0d", carry_step, step);
        step_faults++;
      end
    end
    steps_checked++;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_ok <= 0;
    else if (!seq_fr_en) last_ok <= 0;
    else if (fr_valid) begin
      check_steps(0, fr_nco_x);
      check_steps(1, fr_nco_y);
      last_nco[0] <= fr_nco_x;
      last_nco[1] <= fr_nco_y;
      last_ok <= 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && fr_valid) begin
      int back;
      back = (cycle - FR_LAT + HIST) % HIST;
      check_derot(hist_x[back], fr_x, fr_nco_x);
      check_derot(hist_y[back], fr_y, fr_nco_y);
      if ({fr_ref_y, fr_ref_x, fr_tag} !== hist_side[back]) begin
        if (errors < 10) $display("side information out of step at cycle %0d", cycle);
        errors++;
      end
    end
  end

  // the first lag-1 estimate of a trial against the NumPy sum over its training
  localparam int COARSE_TOLERANCE = 512;
  int coarse_seen = 0;
  int coarse_checked = 0;
  int coarse_worst = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_est.done && dut.fr_est_lag == 8'd1 && !coarse_seen && param[15] != 32'hffffffff) begin
      logic signed [23:0] miss;
      int distance;
      miss = dut.u_est.angle - param[15][23:0];
      distance = miss < 0 ? -int'(miss) : int'(miss);
      if (distance > coarse_worst) coarse_worst = distance;
      if (distance > COARSE_TOLERANCE) begin
        $display("coarse angle %0d, expected %0d", $signed(dut.u_est.angle), $signed(param[15][23:0]));
        errors++;
      end
      coarse_seen = 1;
      coarse_checked++;
    end
  end

  task automatic run_trial(input int n);
    string name;
    int words, first, reset_word, lock_word, pos, epoch_word;
    real fo, got, miss, bound;
    name = $sformatf("%s/trial%0d", vecdir, n);
    $readmemh({name, "_param.hex"}, param);
    $readmemh({name, "_x.hex"}, x_mem);
    $readmemh({name, "_y.hex"}, y_mem);
    $readmemh({name, "_tag.hex"}, tag_mem);
    words = param[0];
    first = param[1];
    cfg_fine_kp = param[3];
    cfg_fine_ki = param[4];
    cfg_coarse_avg = param[5];
    cfg_long_lag = param[6];
    fs_conj_x = param[7][0];
    fs_conj_y = param[8][0];
    seq_fr_en = param[10][0];
    reset_word = param[11];
    epoch_word = param[13];
    fo = real'($signed(param[9])) / 4294967296.0;
    bound = real'(param[12]) / 4294967296.0;
    fs_valid = 0;
    rst_n = 0;
    coarse_seen = 0;
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1;
    lock_word = -1;

    // training words of an older superframe, then a pause before the first superframe start
    if (param[17] != 0) begin
      for (int w = 0; w < 3; w++) begin
        @(posedge clk);
        #0.2;
        fs_valid = 1;
        fs_sof = 0;
        fs_epoch = 0;
        for (int i = 0; i < S; i++) begin
          fs_x[2*SYM_W*i+:2*SYM_W] = {12'sd1400, -12'sd1400};
          fs_y[2*SYM_W*i+:2*SYM_W] = {-12'sd1400, 12'sd1400};
        end
        fs_tag = {S{2'b10}};
        fs_ref_x = '0;
        fs_ref_y = '0;
      end
      @(posedge clk);
      #0.2 fs_valid = 0;
      repeat (20) @(posedge clk);
    end

    for (int w = 0; w < words; w++) begin
      @(posedge clk);
      #0.2;
      if (reset_word != 0 && w == reset_word) begin
        rst_n = 0;
        #0.3 rst_n = 1;
        lock_word = -1;
      end
      if (param[16] != 0 && w % param[16] == 1) begin
        fs_valid = 0;
        fs_x = '1;
        fs_tag = {S{2'b10}};
        @(posedge clk);
        #0.2;
      end
      pos = (first + w) % SF_WORDS;
      fs_valid = 1;
      fs_sof = (pos == 0);
      // a new gain is presented early and belongs to the data from the epoch switch on
      if (epoch_word != 0 && w == epoch_word - 200) cfg_fine_ki = param[14];
      if (epoch_word != 0 && w == epoch_word && dut.fr_cfg_ki != param[4]) begin
        $display("trial %0d: gain taken before its epoch", n);
        errors++;
      end
      fs_epoch = (epoch_word != 0 && w >= epoch_word);
      if (epoch_word != 0 && w == epoch_word + 1 && dut.fr_cfg_ki != param[14]) begin
        $display("trial %0d: gain not taken with its epoch", n);
        errors++;
      end
      fs_x = x_mem[w];
      fs_y = y_mem[w];
      for (int i = 0; i < S; i++) begin
        logic [7:0] t;
        t = tag_mem[pos*S+i];
        fs_tag[2*i+:2] = t[1:0];
        fs_ref_x[2*i+:2] = t[3:2];
        fs_ref_y[2*i+:2] = t[5:4];
      end
      if (fr_lock && lock_word < 0) lock_word = w;
    end
    @(posedge clk);
    #0.2 fs_valid = 0;
    repeat (FR_LAT + 2) @(posedge clk);
    got = real'(fr_freq) / 4294967296.0;
    miss = got - fo;
    if (param[10] == 0) begin
      if (fr_lock || fr_freq != 0) begin
        $display("trial %0d: active while disabled", n);
        errors++;
      end
      $display("trial %0d: disabled, lock %0d freq %0d", n, fr_lock, fr_freq);
    end else begin
      if (!fr_lock || miss > bound || miss < -bound) begin
        $display("trial %0d: FAIL lock %0d, offset %f, estimate %f turn per symbol", n, fr_lock,
                 fo, got);
        errors++;
      end
      $display("trial %0d: K %0d offset %f estimate %f error %e locked at word %0d", n, param[2],
               fo, got, miss, lock_word);
    end
  endtask

  initial begin
    fs_epoch = 0;
    fs_sof = 0;
    fs_valid = 0;
    if (!$value$plusargs("vecdir=%s", vecdir)) vecdir = ".";
    $readmemh({vecdir, "/trials.hex"}, ntrials);
    for (int n = 0; n < ntrials[0]; n++) run_trial(n);
    $display("lag-1 estimate: %0d trials checked, worst error %0d in 2^-24 turn", coarse_checked,
             coarse_worst);
    if (coarse_checked == 0) errors++;
    $display("derotation: %0d words checked, worst error %0d LSB", derot_checked, derot_worst);
    if (derot_worst > 2) errors++;
    $display("phase continuity: %0d words checked on every lane and word boundary, %0d faults",
             steps_checked, step_faults);
    if (step_faults != 0 || steps_checked == 0) errors++;
    if (errors == 0) $display("PASS fr_acq");
    else $display("FAIL fr_acq: %0d errors", errors);
    $finish;
  end

endmodule
