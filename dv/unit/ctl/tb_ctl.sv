module tb_ctl #(
    parameter int S = 32,
    parameter int LOG2_S = 5,
    parameter int CD_MAX = 12000,
    parameter int SLOPE_LIMIT = 4000
);

  localparam int FINE = (S == 32) ? 256 : 16;
  localparam int NREG = 24;
  localparam int NCAUSE = 11;
  localparam int UNIT = 64;

  // phase slope rule of the sign trial
  localparam int SKIP = 64;
  localparam int GUARD = 8;
  localparam longint SLOPE_SUM_MAX = 64'sd140737488355327;
  localparam longint SLOPE_SUM_MIN = -64'sd140737488355328;
  localparam longint SLOPE_COS = 64230;
  localparam longint SLOPE_SIN = 13020;

  // sequencer states
  localparam int ST_IDLE = 0;
  localparam int ST_WAIT = 1;
  localparam int ST_CD_POS = 2;
  localparam int ST_CD_NEG = 3;
  localparam int ST_TIMING = 4;
  localparam int ST_CMA = 5;
  localparam int ST_FRAME = 6;
  localparam int ST_FREQ = 7;
  localparam int ST_PHASE = 8;
  localparam int ST_SWITCH = 9;
  localparam int ST_TRACK = 10;

  // cause bits
  localparam int C_LOCK = 0;
  localparam int C_LOSS = 1;
  localparam int C_TIMEOUT = 2;
  localparam int C_UNDERRUN = 3;
  localparam int C_COMMIT = 4;
  localparam int C_SLIP = 5;
  localparam int C_SINGULAR = 6;
  localparam int C_FARROW_SAT = 7;
  localparam int C_SAT = 8;
  localparam int C_CD_NEG = 9;
  localparam int C_CENTER = 10;

  // register words
  localparam int R_MODE = 0;
  localparam int R_CD = 1;
  localparam int R_FRAME = 2;
  localparam int R_TRAIN = 3;
  localparam int R_SKEW_INT = 4;
  localparam int R_SKEW_FRAC = 5;
  localparam int R_IC_GAIN = 6;
  localparam int R_TR_GAIN = 7;
  localparam int R_EQ = 8;
  localparam int R_EQ_CONS = 9;
  localparam int R_FR = 10;
  localparam int R_CPR = 11;
  localparam int R_LOSS = 12;
  localparam int R_TONE = 13;
  localparam int R_SETTLE = 14;
  localparam int R_TO0 = 16;
  localparam int R_TO1 = 17;
  localparam int R_TO2 = 18;
  localparam int R_TO3 = 19;
  localparam int R_FFT0 = 20;
  localparam int R_FFT1 = 21;
  localparam int R_EQ_ADAPT = 22;
  localparam int R_TR_ACQ = 23;

  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_BUILD = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_IRQ_STATUS = 12'h010;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] A_MON = 12'h200;

  // clocks in ps
  int clk_half = 1302;
  int pclk_half = 5000;
  logic clk = 0;
  logic pclk = 0;
  initial forever #(clk_half) clk = ~clk;
  initial forever #(pclk_half) pclk = ~pclk;

  logic rst_n = 1;
  logic presetn = 1;

  logic psel = 0;
  logic penable = 0;
  logic pwrite = 0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  logic core_rst_n;
  logic ctl_epoch;
  logic [1:0] cfg_format;
  logic signed [17:0] seq_cd_psnm;
  logic [8:0] cfg_pilot_k;
  logic [11:0] cfg_sf_words;
  logic [6:0] cfg_train_words;
  logic [3:0] cfg_fs_miss;
  logic [3:0] cfg_fs_hits;
  logic [7:0] cfg_fs_thresh;
  logic [15:0] cfg_skew_int;
  logic [31:0] cfg_skew_frac;
  logic [3:0] cfg_dc_shift;
  logic [3:0] cfg_agc_shift;
  logic [3:0] cfg_gs_shift;
  logic [4:0] cfg_tr_kp;
  logic [4:0] cfg_tr_ki;
  logic [4:0] cfg_syn_kp;
  logic [4:0] cfg_syn_ki;
  logic cfg_tr_acq_en;
  logic [4:0] cfg_tr_kp_acq;
  logic [4:0] cfg_syn_kp_acq;
  logic [4:0] cfg_syn_ki_acq;
  logic [5:0] cfg_eq_taps;
  logic [4:0] cfg_mu;
  logic [4:0] cfg_nu;
  logic [4:0] cfg_mu_dd;
  logic [7:0] cfg_cons_period;
  logic [15:0] cfg_cma_conv;
  logic [4:0] cfg_fine_kp;
  logic [4:0] cfg_fine_ki;
  logic [3:0] cfg_coarse_avg;
  logic [7:0] cfg_long_lag;
  logic [5:0] cfg_angles;
  logic [5:0] cfg_bps_win;
  logic [3:0] cfg_slip_m;
  logic [15:0] cfg_pherr_bound;
  logic [15:0] cfg_tone_min;
  logic [8:0] cfg_fft_fwd;
  logic [8:0] cfg_fft_inv;
  logic [8:0] cfg_fft_err;
  logic [7:0] cfg_sing_thresh;
  logic [5:0] cfg_center_win;

  logic seq_run;
  logic seq_cd_neg;
  logic seq_tr_en;
  logic [1:0] seq_ea_mode;
  logic seq_ea_seed;
  logic seq_fs_en;
  logic seq_fr_en;
  logic seq_cpr_en;
  logic seq_dm_en;

  logic ic_underrun = 0;
  logic ic_sat = 0;
  logic cd_ready = 0;
  logic cd_sat = 0;
  logic [15:0] tr_tone = '0;
  logic signed [31:0] tr_slope_re = '0;
  logic signed [31:0] tr_slope_im = '0;
  logic tr_lock = 0;
  logic tr_farrow_sat = 0;
  logic signed [15:0] tr_farrow_mu = '0;
  logic [23:0] synth_word = '0;
  logic eq_sat = 0;
  logic ea_conv = 0;
  logic ea_singular = 0;
  logic ea_center_fault = 0;
  logic [15:0] ea_dgd = '0;
  logic ea_sat = 0;
  logic fs_lock = 0;
  logic fs_train_word = 0;
  logic fs_swap = 0;
  logic fs_conj_x = 0;
  logic fs_conj_y = 0;
  logic fr_lock = 0;
  logic signed [31:0] fr_freq = '0;
  logic cpr_lock = 0;
  logic cpr_slip_x = 0;
  logic cpr_slip_y = 0;
  logic [4:0] cpr_pherr_num = '0;
  logic [15:0] dm_snr = '0;
  logic [7:0] dm_pilot_bits = '0;
  logic [7:0] dm_pilot_errs = '0;

  kb_ctl #(
      .SYMS_PER_CLK(S)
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
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq),
      .core_rst_n(core_rst_n),
      .ctl_epoch(ctl_epoch),
      .cfg_format(cfg_format),
      .cfg_pilot_k(cfg_pilot_k),
      .cfg_sf_words(cfg_sf_words),
      .cfg_train_words(cfg_train_words),
      .cfg_fs_miss(cfg_fs_miss),
      .cfg_fs_hits(cfg_fs_hits),
      .cfg_fs_thresh(cfg_fs_thresh),
      .cfg_skew_int(cfg_skew_int),
      .cfg_skew_frac(cfg_skew_frac),
      .cfg_dc_shift(cfg_dc_shift),
      .cfg_agc_shift(cfg_agc_shift),
      .cfg_gs_shift(cfg_gs_shift),
      .cfg_tr_kp(cfg_tr_kp),
      .cfg_tr_ki(cfg_tr_ki),
      .cfg_syn_kp(cfg_syn_kp),
      .cfg_syn_ki(cfg_syn_ki),
      .cfg_tr_acq_en(cfg_tr_acq_en),
      .cfg_tr_kp_acq(cfg_tr_kp_acq),
      .cfg_syn_kp_acq(cfg_syn_kp_acq),
      .cfg_syn_ki_acq(cfg_syn_ki_acq),
      .cfg_eq_taps(cfg_eq_taps),
      .cfg_mu(cfg_mu),
      .cfg_nu(cfg_nu),
      .cfg_mu_dd(cfg_mu_dd),
      .cfg_cons_period(cfg_cons_period),
      .cfg_cma_conv(cfg_cma_conv),
      .cfg_fine_kp(cfg_fine_kp),
      .cfg_fine_ki(cfg_fine_ki),
      .cfg_coarse_avg(cfg_coarse_avg),
      .cfg_long_lag(cfg_long_lag),
      .cfg_angles(cfg_angles),
      .cfg_bps_win(cfg_bps_win),
      .cfg_slip_m(cfg_slip_m),
      .cfg_pherr_bound(cfg_pherr_bound),
      .cfg_tone_min(cfg_tone_min),
      .cfg_fft_fwd(cfg_fft_fwd),
      .cfg_fft_inv(cfg_fft_inv),
      .cfg_fft_err(cfg_fft_err),
      .cfg_sing_thresh(cfg_sing_thresh),
      .cfg_center_win(cfg_center_win),
      .seq_run(seq_run),
      .seq_cd_neg(seq_cd_neg),
      .seq_cd_psnm(seq_cd_psnm),
      .seq_tr_en(seq_tr_en),
      .seq_ea_mode(seq_ea_mode),
      .seq_ea_seed(seq_ea_seed),
      .seq_fs_en(seq_fs_en),
      .seq_fr_en(seq_fr_en),
      .seq_cpr_en(seq_cpr_en),
      .seq_dm_en(seq_dm_en),
      .ic_underrun(ic_underrun),
      .ic_sat(ic_sat),
      .cd_ready(cd_ready),
      .cd_sat(cd_sat),
      .tr_tone(tr_tone),
      .tr_slope_re(tr_slope_re),
      .tr_slope_im(tr_slope_im),
      .tr_lock(tr_lock),
      .tr_farrow_sat(tr_farrow_sat),
      .tr_farrow_mu(tr_farrow_mu),
      .tr_synth_word(synth_word),
      .eq_sat(eq_sat),
      .ea_conv(ea_conv),
      .ea_singular(ea_singular),
      .ea_center_fault(ea_center_fault),
      .ea_dgd(ea_dgd),
      .ea_sat(ea_sat),
      .fs_lock(fs_lock),
      .fs_train_word(fs_train_word),
      .fs_swap(fs_swap),
      .fs_conj_x(fs_conj_x),
      .fs_conj_y(fs_conj_y),
      .fr_lock(fr_lock),
      .fr_freq(fr_freq),
      .cpr_lock(cpr_lock),
      .cpr_slip_x(cpr_slip_x),
      .cpr_slip_y(cpr_slip_y),
      .cpr_pherr_num(cpr_pherr_num),
      .dm_snr(dm_snr),
      .dm_pilot_bits(dm_pilot_bits),
      .dm_pilot_errs(dm_pilot_errs)
  );

  int errors = 0;
  int checks = 0;

  // cycle watchdog, about ten times the length of a passing run
  localparam int WATCHDOG_CYCLES = 5000000;
  int watchdog_count = 0;

  always @(posedge clk) begin
    watchdog_count <= watchdog_count + 1;
    if (watchdog_count == WATCHDOG_CYCLES) begin
      $display("FAIL ctl at S = %0d: watchdog, no end after %0d clk cycles", S, WATCHDOG_CYCLES);
      $finish;
    end
  end

  task automatic fail(input string what);
    errors++;
    if (errors < 30) $display("error at %0t: %s", $time, what);
  endtask

  task automatic expect_eq(input string what, input logic [31:0] got, input logic [31:0] want);
    checks++;
    if (got != want) fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, want));
  endtask

  // field table of the register map, typed from the specification
  typedef struct {
    int word;
    int lsb;
    int width;
    int min;
    int max;
    int rst;
    bit is_signed;
    bit zero_ok;
  } field_t;

  field_t fields[$];

  function automatic void add(int word, int lsb, int width, int min, int max, int rst,
                              bit is_signed = 0, bit zero_ok = 0);
    field_t f;
    f.word = word;
    f.lsb = lsb;
    f.width = width;
    f.min = min;
    f.max = max;
    f.rst = rst;
    f.is_signed = is_signed;
    f.zero_ok = zero_ok;
    fields.push_back(f);
  endfunction

  function automatic void build_fields();
    add(R_MODE, 0, 2, 0, 2, 0);
    add(R_MODE, 4, 1, 0, 1, 0);
    add(R_CD, 0, 18, -CD_MAX, CD_MAX, 0, 1);
    add(R_CD, 31, 1, 0, 1, 0);
    add(R_FRAME, 0, 9, 16, 256, 32);
    add(R_FRAME, 12, 12, 64, 4095, 128);
    add(R_TRAIN, 0, 7, 2, 64, 4);
    add(R_TRAIN, 8, 4, 1, 15, 3);
    add(R_TRAIN, 12, 4, 2, 15, 2);
    add(R_TRAIN, 16, 8, 16, 255, 128);
    for (int i = 0; i < 4; i++) add(R_SKEW_INT, 4 * i, 4, 0, 15, 0);
    for (int i = 0; i < 4; i++) add(R_SKEW_FRAC, 8 * i, 8, 0, 255, 0);
    add(R_IC_GAIN, 0, 4, 4, 15, 10);
    add(R_IC_GAIN, 8, 4, 4, 15, 10);
    add(R_IC_GAIN, 16, 4, 4, 15, 10);
    add(R_TR_GAIN, 0, 5, 2, 17, 2);
    add(R_TR_GAIN, 8, 5, 2, 24, 24);
    add(R_TR_GAIN, 16, 5, 2, 13, 2);
    add(R_TR_GAIN, 24, 5, 2, 24, 2);
    add(R_EQ, 0, 6, 8, 32, 16);
    add(R_EQ, 8, 5, 7, 24, 7);
    add(R_EQ, 16, 5, 7, 24, (S > 32) ? 16 : 15, 0, 1);
    add(R_EQ, 24, 5, 7, 24, 8);
    add(R_EQ_CONS, 0, 8, 1, 255, 16);
    add(R_EQ_CONS, 8, 8, 1, 255, 4);
    add(R_EQ_CONS, 16, 16, 0, 65535, 32768);
    add(R_FR, 0, 5, 3, 24, 4);
    add(R_FR, 8, 5, 6, 24, 8);
    add(R_FR, 16, 4, 1, 15, 1);
    add(R_FR, 20, 8, 2, 128, 16);
    add(R_CPR, 0, 6, 8, 32, 16);
    add(R_CPR, 8, 6, 4, 32, 32);
    add(R_CPR, 16, 4, 1, 8, 4);
    add(R_LOSS, 0, 16, 0, 65535, 8192);
    add(R_LOSS, 16, 8, 1, 255, 16);
    add(R_TONE, 0, 16, 0, 65535, 256);
    add(R_SETTLE, 0, 16, 1, 65535, 8);
    add(R_SETTLE, 16, 16, 1, 65535, 4);
    for (int r = R_TO0; r <= R_TO2; r++) begin
      add(r, 0, 16, 1, 65535, 1024);
      add(r, 16, 16, 1, 65535, 1024);
    end
    add(R_TO3, 0, 16, 1, 65535, 1024);
    add(R_FFT0, 0, 9, 0, 511, 'h0AA);
    add(R_FFT0, 16, 9, 0, 511, 'h055);
    add(R_FFT1, 0, 9, 0, 511, 'h055);
    add(R_FFT1, 16, 9, 0, 511, 'h0AA);
    add(R_EQ_ADAPT, 0, 8, 1, 255, 32);
    add(R_EQ_ADAPT, 8, 6, 1, 16, 4);
    add(R_TR_ACQ, 0, 5, 1, 17, 1);
    add(R_TR_ACQ, 8, 1, 0, 1, 1);
    add(R_TR_ACQ, 16, 5, 1, 13, 1);
    add(R_TR_ACQ, 24, 5, 1, 24, 4);
  endfunction

  // a run-time bound keeps the compiler from unrolling every register loop
  int nreg = NREG;
  logic [31:0] reg_mask[NREG];
  logic [31:0] reg_reset[NREG];

  function automatic logic [31:0] field_bits(field_t f);
    return ((32'd1 << f.width) - 32'd1) << f.lsb;
  endfunction

  function automatic int field_value(field_t f, logic [31:0] word);
    logic [31:0] raw;
    raw = (word >> f.lsb) & ((32'd1 << f.width) - 32'd1);
    if (f.is_signed && raw[f.width-1]) return int'(raw) - (1 << f.width);
    return int'(raw);
  endfunction

  function automatic bit field_ok(field_t f, logic [31:0] word);
    int v;
    v = field_value(f, word);
    return (v >= f.min && v <= f.max) || (f.zero_ok && v == 0);
  endfunction

  function automatic bit word_ok(int word, logic [31:0] value);
    foreach (fields[i]) if (fields[i].word == word && !field_ok(fields[i], value)) return 0;
    return 1;
  endfunction

  function automatic logic [31:0] put_field(field_t f, logic [31:0] word, int v);
    logic [31:0] bits;
    bits = field_bits(f);
    return (word & ~bits) | ((32'(v) << f.lsb) & bits);
  endfunction

  function automatic int field_get(int word, int lsb, logic [31:0] set[NREG]);
    foreach (fields[i]) if (fields[i].word == word && fields[i].lsb == lsb) return field_value(fields[i], set[word]);
    return -1;
  endfunction

  function automatic logic [31:0] random_word(int word);
    logic [31:0] value;
    value = reg_reset[word];
    if (word == R_CD) return 32'(18'($urandom_range(0, 2 * CD_MAX)) - 18'(CD_MAX)) & 32'h0003_FFFF;
    foreach (fields[i]) begin
      if (fields[i].word == word) begin
        int v;
        case ($urandom_range(0, 5))
          0: v = fields[i].min;
          1: v = fields[i].max;
          default: v = fields[i].min + int'($urandom_range(0, fields[i].max - fields[i].min));
        endcase
        if (fields[i].zero_ok && $urandom_range(0, 3) == 0) v = 0;
        value = put_field(fields[i], value, v);
      end
    end
    return value;
  endfunction

  // loop rules across fields, checked at a commit
  function automatic bit rules_ok(logic [31:0] set[NREG]);
    int tr_kp;
    int syn_kp;
    int syn_ki;
    int mu;
    int nu;
    int mu_dd;
    bit rde;
    int tr_kp_acq;
    int syn_kp_acq;
    int syn_ki_acq;
    tr_kp_acq = field_get(R_TR_ACQ, 0, set);
    syn_kp_acq = field_get(R_TR_ACQ, 16, set);
    syn_ki_acq = field_get(R_TR_ACQ, 24, set);
    tr_kp = field_get(R_TR_GAIN, 0, set);
    syn_kp = field_get(R_TR_GAIN, 16, set);
    syn_ki = field_get(R_TR_GAIN, 24, set);
    mu = field_get(R_EQ, 8, set);
    nu = field_get(R_EQ, 16, set);
    mu_dd = field_get(R_EQ, 24, set);
    rde = set[R_MODE][4];
    return syn_kp >= tr_kp - 4 && syn_ki >= 2 * syn_kp - 2 && syn_kp_acq >= tr_kp_acq - 4 &&
        syn_ki_acq >= 2 * syn_kp_acq - 2 && (nu == 0 || nu >= mu + 6) &&
        (nu == 0 || rde || (mu_dd >= 8 && nu >= mu_dd + (S > 32 ? 8 : 7)));
  endfunction

  // redraw the gains of a random set until the rules hold
  function automatic void fix_rules(ref logic [31:0] set[NREG]);
    int tr_kp;
    int syn_kp;
    int syn_ki;
    int mu;
    int nu;
    int mu_dd;
    if (rules_ok(set)) return;
    tr_kp = $urandom_range(2, 17);
    syn_kp = $urandom_range((tr_kp - 4 < 2) ? 2 : tr_kp - 4, 13);
    syn_ki = $urandom_range(2 * syn_kp - 2 < 2 ? 2 : 2 * syn_kp - 2, 24);
    set[R_TR_GAIN] = (32'(syn_ki) << 24) | (32'(syn_kp) << 16) | (set[R_TR_GAIN] & 32'h0000_1F00) | 32'(tr_kp);
    tr_kp = $urandom_range(1, 17);
    syn_kp = $urandom_range((tr_kp - 4 < 1) ? 1 : tr_kp - 4, 13);
    syn_ki = $urandom_range(2 * syn_kp - 2 < 1 ? 1 : 2 * syn_kp - 2, 24);
    set[R_TR_ACQ] = (32'(syn_ki) << 24) | (32'(syn_kp) << 16) | (set[R_TR_ACQ] & 32'h0000_0100) | 32'(tr_kp);
    mu = $urandom_range(7, 18);
    mu_dd = $urandom_range(8, 14);
    nu = $urandom_range(0, 1) ? 0 : $urandom_range((mu + 6 > mu_dd + 8) ? mu + 6 : mu_dd + 8, 24);
    set[R_EQ] = (set[R_EQ] & 32'h0000_003F) | (32'(mu_dd) << 24) | (32'(nu) << 16) | (32'(mu) << 8);
  endfunction

  // register-side model
  logic [31:0] m_stage[NREG];
  logic [31:0] m_commit[NREG];
  logic [31:0] m_alt[NREG];
  bit m_alt_ok = 0;
  // a set delivered to the core may still wait for its frame boundary when the next commit is accepted
  logic [31:0] m_prev[NREG];
  bit m_enable = 0;
  logic [NCAUSE-1:0] m_irq_en = '0;
  logic [NCAUSE-1:0] m_irq_status = '0;
  int m_commits_accepted = 0;

  function automatic bit is_cfg(logic [11:0] addr);
    int idx;
    idx = int'(addr[7:2]);
    return addr[11:8] == 4'h1 && idx < NREG && reg_mask[idx] != 0;
  endfunction

  function automatic bit is_mapped(logic [11:0] addr);
    if (addr[1:0] != 2'b00) return 0;
    if (addr[11:8] == 4'h0) return addr[7:0] <= 8'h14;
    if (addr[11:8] == 4'h1) return is_cfg(addr);
    if (addr[11:8] == 4'h2) return addr[7:0] <= 8'h34;
    return 0;
  endfunction

  function automatic bit is_ro(logic [11:0] addr);
    return addr == A_ID || addr == A_BUILD || addr == A_STATUS || addr[11:8] == 4'h2;
  endfunction

  // delay of MON_CLEAR from the access edge to the core edge that clears
  int pclk_edges = 0;
  int last_pulse_pclk = -1000;
  bit clear_timed = 0;
  bit clear_armed = 0;
  int clear_clk_edges = 0;
  int clear_delays_checked = 0;
  int clear_delays_six = 0;

  always @(posedge pclk) pclk_edges++;

  // A pulse written within 40 pclk cycles of the previous one can wait for its crossing,
  // so only a MON_CLEAR with a quiet crossing is timed.
  task automatic note_ctrl_pulse(input bit clear);
    clear_timed = clear && (pclk_edges - last_pulse_pclk > 40);
    clear_armed = 0;
    clear_clk_edges = 0;
    last_pulse_pclk = pclk_edges;
    if (clear_timed) begin
      fork
        begin
          repeat (2) @(posedge pclk);
          clear_armed = 1;
        end
      join_none
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n || !presetn) begin
      clear_timed = 0;
      clear_armed = 0;
    end else if (clear_timed) begin
      if (clear_armed) clear_clk_edges++;
      if (dut.core_mon_clear) begin
        if (clear_clk_edges < 5 || clear_clk_edges > 6)
          fail($sformatf("MON_CLEAR took effect %0d clk edges after the second pclk edge", clear_clk_edges));
        clear_delays_checked++;
        if (clear_clk_edges == 6) clear_delays_six++;
        clear_timed = 0;
        clear_armed = 0;
      end else if (clear_clk_edges > 6) begin
        fail("MON_CLEAR did not reach the core within 6 clk edges after the second pclk edge");
        clear_timed = 0;
        clear_armed = 0;
      end
    end
  end

  // one process drives every access, so the access code exists once
  int wait_states = 0;
  bit req_pending = 0;
  logic [NCAUSE-1:0] irq_status_at_access;
  bit req_wr;
  logic [11:0] req_addr;
  logic [31:0] req_wdata;
  logic [3:0] req_strb;
  logic [31:0] rsp_rdata;
  bit rsp_err;

  task automatic apb(input bit wr, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    wait (!req_pending);
    req_wr = wr;
    req_addr = addr;
    req_wdata = wdata;
    req_strb = strb;
    req_pending = 1;
    wait (!req_pending);
    rdata = rsp_rdata;
    err = rsp_err;
  endtask

  initial begin
    forever begin
      wait (req_pending);
      apb_access(req_wr, req_addr, req_wdata, req_strb, rsp_rdata, rsp_err);
      req_pending = 0;
    end
  end

  // APB access with the model update at the access edge
  task automatic apb_access(input bit wr, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    logic [31:0] bm;
    bit busy;
    bit want_err;
    @(negedge pclk);
    psel = 1;
    penable = 0;
    pwrite = wr;
    paddr = addr;
    pwdata = wr ? wdata : 32'($urandom());
    pstrb = wr ? strb : 4'b0000;
    @(negedge pclk);
    penable = 1;
    @(posedge pclk);
    while (!pready) begin
      wait_states++;
      @(posedge pclk);
    end
    rdata = prdata;
    err = pslverr;
    busy = dut.u_regs.commit_busy;
    irq_status_at_access = m_irq_status;
    bm = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    want_err = !is_mapped(addr) || (wr && is_ro(addr));
    if (!want_err && wr) begin
      if (addr == A_CTRL) begin
        if ((wdata & bm & 32'h4) != 0 && (busy || !rules_ok(m_stage))) want_err = 1;
        else begin
          if (strb[0]) m_enable = wdata[0];
          if ((wdata & bm & 32'h4) != 0) begin
            m_prev = m_commit;
            m_commit = m_stage;
            m_commits_accepted++;
          end
        end
      end else if (addr == A_IRQ_ENABLE) begin
        m_irq_en <= NCAUSE'(((m_irq_en & ~bm) | (wdata & bm)));
      end else if (is_cfg(addr)) begin
        int idx;
        logic [31:0] merged;
        idx = int'(addr[7:2]);
        merged = ((m_stage[idx] & ~bm) | (wdata & bm)) & reg_mask[idx];
        if (!word_ok(idx, merged)) want_err = 1;
        else m_stage[idx] = merged;
      end
    end
    if (!want_err && wr && addr == A_CTRL && strb[0] && (wdata[1] || wdata[3])) note_ctrl_pulse(wdata[3]);
    if (err !== want_err) fail($sformatf("pslverr %0b for %s 0x%03h, expected %0b", err, wr ? "write" : "read", addr, want_err));
    if (!wr && want_err && rdata !== 32'h0) fail($sformatf("read of unmapped 0x%03h returned 0x%08h", addr, rdata));
    checks++;
    @(negedge pclk);
    psel = 0;
    penable = 0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit err;
    apb(1, addr, data, strb, rdata, err);
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb(0, addr, 32'h0, 4'h0, data, err);
  endtask

  function automatic logic [11:0] cfg_addr(int idx);
    return 12'h100 + 12'(4 * idx);
  endfunction

  // expected read value of a register the model knows exactly
  function automatic bit model_read(logic [11:0] addr, output logic [31:0] value);
    value = 32'h0;
    if (addr == A_ID) value = 32'h4B42_0100;
    else if (addr == A_BUILD) value = (32'(CD_MAX) << 16) | (32'(LOG2_S + 2) << 8) | 32'(S);
    else if (addr == A_CTRL) value = {31'd0, m_enable};
    else if (addr == A_IRQ_ENABLE) value = 32'(m_irq_en);
    else if (is_cfg(addr)) value = m_stage[int'(addr[7:2])];
    else return 0;
    return 1;
  endfunction

  task automatic check_read(input logic [11:0] addr);
    logic [31:0] got;
    logic [31:0] want;
    rd(addr, got);
    if (model_read(addr, want)) expect_eq($sformatf("read 0x%03h", addr), got, want);
  endtask

  // cause bits follow the events that reach the register side
  always @(posedge pclk) begin
    if (!presetn) begin
      m_irq_status <= '0;
    end else begin
      logic [NCAUSE-1:0] set;
      logic [NCAUSE-1:0] clr;
      set = dut.reg_cause;
      if (dut.u_regs.reg_cfg_done && dut.u_regs.xfer_commit_q) set[C_COMMIT] = 1;
      clr = '0;
      if (psel && penable && pwrite && paddr == A_IRQ_STATUS)
        clr = NCAUSE'(pwdata & {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}});
      m_irq_status <= (m_irq_status & ~clr) | set;
    end
  end

  // irq is the registered OR of enabled causes
  logic irq_expect = 0;
  always @(posedge pclk) begin
    if (presetn) begin
      if (irq !== irq_expect) fail("irq differs from the enabled cause bits");
      irq_expect <= |(m_irq_status & m_irq_en);
    end else begin
      irq_expect <= 0;
    end
  end

  task automatic check_irq_status();
    logic [31:0] got;
    rd(A_IRQ_STATUS, got);
    expect_eq("IRQ_STATUS", got, 32'(irq_status_at_access));
  endtask

  // core-side model: active set, promotion, sequencer
  logic [31:0] e_active[NREG];
  bit e_loaded = 0;
  bit e_pend = 0;
  bit e_epoch = 0;
  int promotions = 0;
  int promote_cycle_hits = 0;

  int ms = ST_IDLE;
  int mt = 0;
  bit m_cma_armed = 0;
  int msc = 0;
  longint m_tone_sum = 0;
  longint m_tone_floor = 0;
  longint m_tone_margin = 0;
  bit m_pos_found = 0;
  longint m_slope_re = 0;
  longint m_slope_im = 0;
  longint m_pos_re = 0;
  longint m_pos_mag = 0;
  int slope_saturations = 0;
  int slope_decisions = 0;
  bit m_cd_neg = 0;
  bit m_seed = 0;
  int m_pherr_cnt = 0;
  int m_pherr_gap = 0;
  int m_sing_cnt = 0;
  int m_sing_gap = 0;
  bit mev_lock, mev_loss, mev_timeout, mev_underrun, mev_cd_neg, mev_restart, mev_center;
  bit m_scan_mode = 0;
  int m_scan_best = 0;
  bit m_center_fault = 0;
  int scan_failures = 0;
  int scans_done = 0;
  int m_acq_done = 0;
  int m_acq_restart = 0;
  int restart_timeout_hits = 0;
  int m_fallback_cnt = 0;
  int fallbacks_seen = 0;
  int fallback_limit_hits = 0;
  int sign_trials = 0;
  int resets_in_transfer = 0;
  int release_accesses[5] = '{0, 0, 0, 0, 0};
  int power_ons = 0;
  longint m_pilot_err = 0;
  longint m_pilot_bits = 0;
  longint m_slips = 0;
  longint m_slips_x = 0;
  longint m_slips_y = 0;
  longint m_sat = 0;

  function automatic int step_timeout(int st);
    case (st)
      ST_CD_POS, ST_CD_NEG: return field_get(R_TO0, 0, e_active);
      ST_TIMING: return field_get(R_TO0, 16, e_active);
      ST_CMA: return field_get(R_TO1, 0, e_active);
      ST_FRAME: return field_get(R_TO1, 16, e_active);
      ST_FREQ: return field_get(R_TO2, 0, e_active);
      ST_PHASE: return field_get(R_TO2, 16, e_active);
      ST_SWITCH: return field_get(R_TO3, 0, e_active);
      default: return -1;
    endcase
  endfunction

  function automatic longint slope_add(longint sum, longint value);
    longint total;
    total = sum + value;
    if (total > SLOPE_SUM_MAX) return SLOPE_SUM_MAX;
    if (total < SLOPE_SUM_MIN) return SLOPE_SUM_MIN;
    return total;
  endfunction

  // both sums shifted right by the smallest amount that brings them into 18-bit signed range,
  // then the imaginary part folded to the upper half plane
  function automatic void slope_scale(input longint re, input longint im, output longint re_scaled,
                                      output longint magnitude);
    int shift;
    shift = 0;
    while ((re >>> shift) >= 131072 || (re >>> shift) < -131072 || (im >>> shift) >= 131072 ||
           (im >>> shift) < -131072)
      shift++;
    re_scaled = re >>> shift;
    magnitude = (im >>> shift) < 0 ? -(im >>> shift) : (im >>> shift);
  endfunction

  // the negative vector turned by plus the margin, in Q0.16 and rounded toward minus infinity
  function automatic bit slope_neg_wins(longint re, longint im);
    longint re_scaled;
    longint magnitude;
    longint re_turned;
    longint im_turned;
    slope_scale(re, im, re_scaled, magnitude);
    re_turned = (re_scaled * SLOPE_COS - magnitude * SLOPE_SIN) >>> 16;
    im_turned = (re_scaled * SLOPE_SIN + magnitude * SLOPE_COS) >>> 16;
    return im_turned >= 0 && re_turned * m_pos_mag - im_turned * m_pos_re > 0;
  endfunction

  function automatic bit model_cd_neg();
    if (ms == ST_CD_NEG) return 1;
    if (ms == ST_CD_POS) return 0;
    return m_cd_neg;
  endfunction

  task automatic compare_outputs();
    int mode;
    mode = (ms >= ST_SWITCH) ? (field_get(R_MODE, 4, e_active) ? 2 : 3) : (ms >= ST_CMA) ? 1 : 0;
    checks++;
    if (dut.u_seq.seq_state !== 4'(ms)) fail($sformatf("seq_state %0d against %0d", dut.u_seq.seq_state, ms));
    if (seq_run !== (ms >= ST_CD_POS)) fail($sformatf("seq_run %b in state %0d", seq_run, ms));
    if (seq_cd_neg !== model_cd_neg()) fail($sformatf("seq_cd_neg %b in state %0d", seq_cd_neg, ms));
    if (ms < ST_CD_POS || !m_scan_mode) begin
      if (seq_cd_psnm !== 18'(field_get(R_CD, 0, e_active))) fail($sformatf("seq_cd_psnm in state %0d", ms));
    end else if (ms != ST_CD_POS) begin
      if (seq_cd_psnm !== 18'(m_scan_best)) fail($sformatf("seq_cd_psnm after a scan in state %0d", ms));
    end
    if (dut.u_seq.seq_center_fault !== m_center_fault) fail("centre fault status differs");
    if (seq_tr_en !== (ms >= ST_TIMING)) fail($sformatf("seq_tr_en in state %0d", ms));
    if (seq_ea_mode !== 2'(mode)) fail($sformatf("seq_ea_mode %0d in state %0d", seq_ea_mode, ms));
    if (seq_ea_seed !== m_seed) fail($sformatf("seq_ea_seed %b in state %0d", seq_ea_seed, ms));
    if (seq_fs_en !== (ms >= ST_FRAME)) fail($sformatf("seq_fs_en in state %0d", ms));
    if (seq_fr_en !== (ms >= ST_FREQ)) fail($sformatf("seq_fr_en in state %0d", ms));
    if (seq_cpr_en !== (ms >= ST_PHASE)) fail($sformatf("seq_cpr_en in state %0d", ms));
    if (seq_dm_en !== (ms == ST_TRACK)) fail($sformatf("seq_dm_en in state %0d", ms));
    if (dut.u_seq.seq_ev_lock !== mev_lock || dut.u_seq.seq_ev_loss !== mev_loss ||
        dut.u_seq.seq_ev_timeout !== mev_timeout || dut.u_seq.seq_ev_underrun !== mev_underrun ||
        dut.u_seq.seq_ev_cd_neg !== mev_cd_neg || dut.u_seq.seq_ev_restart !== mev_restart ||
        dut.u_seq.seq_ev_center !== mev_center)
      fail($sformatf("sequencer events differ in state %0d", ms));
    if (dut.core_loaded !== e_loaded) fail("configuration-loaded flag differs");
  endtask

  task automatic compare_active();
    checks++;
    if (cfg_format !== 2'(field_get(R_MODE, 0, e_active))) fail("cfg_format");
    if (dut.cfg_cd_psnm !== 18'(field_get(R_CD, 0, e_active))) fail("cfg_cd_psnm");
    if (cfg_pilot_k !== 9'(field_get(R_FRAME, 0, e_active))) fail("cfg_pilot_k");
    if (cfg_sf_words !== 12'(field_get(R_FRAME, 12, e_active))) fail("cfg_sf_words");
    if (cfg_train_words !== 7'(field_get(R_TRAIN, 0, e_active))) fail("cfg_train_words");
    if (cfg_fs_miss !== 4'(field_get(R_TRAIN, 8, e_active))) fail("cfg_fs_miss");
    if (cfg_fs_hits !== 4'(field_get(R_TRAIN, 12, e_active))) fail("cfg_fs_hits");
    if (cfg_fs_thresh !== 8'(field_get(R_TRAIN, 16, e_active))) fail("cfg_fs_thresh");
    if (cfg_skew_int !== e_active[R_SKEW_INT][15:0]) fail("cfg_skew_int");
    if (cfg_skew_frac !== e_active[R_SKEW_FRAC]) fail("cfg_skew_frac");
    if (cfg_dc_shift !== 4'(field_get(R_IC_GAIN, 0, e_active))) fail("cfg_dc_shift");
    if (cfg_agc_shift !== 4'(field_get(R_IC_GAIN, 8, e_active))) fail("cfg_agc_shift");
    if (cfg_gs_shift !== 4'(field_get(R_IC_GAIN, 16, e_active))) fail("cfg_gs_shift");
    if (cfg_tr_kp !== 5'(field_get(R_TR_GAIN, 0, e_active))) fail("cfg_tr_kp");
    if (cfg_tr_ki !== 5'(field_get(R_TR_GAIN, 8, e_active))) fail("cfg_tr_ki");
    if (cfg_syn_kp !== 5'(field_get(R_TR_GAIN, 16, e_active))) fail("cfg_syn_kp");
    if (cfg_syn_ki !== 5'(field_get(R_TR_GAIN, 24, e_active))) fail("cfg_syn_ki");
    if (cfg_tr_kp_acq !== 5'(field_get(R_TR_ACQ, 0, e_active))) fail("cfg_tr_kp_acq");
    if (cfg_tr_acq_en !== 1'(field_get(R_TR_ACQ, 8, e_active))) fail("cfg_tr_acq_en");
    if (cfg_syn_kp_acq !== 5'(field_get(R_TR_ACQ, 16, e_active))) fail("cfg_syn_kp_acq");
    if (cfg_syn_ki_acq !== 5'(field_get(R_TR_ACQ, 24, e_active))) fail("cfg_syn_ki_acq");
    if (cfg_eq_taps !== 6'(field_get(R_EQ, 0, e_active))) fail("cfg_eq_taps");
    if (cfg_mu !== 5'(field_get(R_EQ, 8, e_active))) fail("cfg_mu");
    if (cfg_nu !== 5'(field_get(R_EQ, 16, e_active))) fail("cfg_nu");
    if (cfg_mu_dd !== 5'(field_get(R_EQ, 24, e_active))) fail("cfg_mu_dd");
    if (cfg_cons_period !== 8'(field_get(R_EQ_CONS, 0, e_active))) fail("cfg_cons_period");
    if (cfg_cma_conv !== 16'(field_get(R_EQ_CONS, 16, e_active))) fail("cfg_cma_conv");
    if (cfg_fine_kp !== 5'(field_get(R_FR, 0, e_active))) fail("cfg_fine_kp");
    if (cfg_fine_ki !== 5'(field_get(R_FR, 8, e_active))) fail("cfg_fine_ki");
    if (cfg_coarse_avg !== 4'(field_get(R_FR, 16, e_active))) fail("cfg_coarse_avg");
    if (cfg_long_lag !== 8'(field_get(R_FR, 20, e_active))) fail("cfg_long_lag");
    if (cfg_angles !== 6'(field_get(R_CPR, 0, e_active))) fail("cfg_angles");
    if (cfg_bps_win !== 6'(field_get(R_CPR, 8, e_active))) fail("cfg_bps_win");
    if (cfg_slip_m !== 4'(field_get(R_CPR, 16, e_active))) fail("cfg_slip_m");
    if (cfg_pherr_bound !== 16'(field_get(R_LOSS, 0, e_active))) fail("cfg_pherr_bound");
    if (cfg_tone_min !== 16'(field_get(R_TONE, 0, e_active))) fail("cfg_tone_min");
    if (cfg_fft_fwd !== 9'(field_get(R_FFT0, 0, e_active))) fail("cfg_fft_fwd");
    if (cfg_fft_inv !== 9'(field_get(R_FFT0, 16, e_active))) fail("cfg_fft_inv");
    if (cfg_fft_err !== 9'(field_get(R_FFT1, 0, e_active))) fail("cfg_fft_err");
    if (cfg_sing_thresh !== 8'(field_get(R_EQ_ADAPT, 0, e_active))) fail("cfg_sing_thresh");
    if (cfg_center_win !== 6'(field_get(R_EQ_ADAPT, 8, e_active))) fail("cfg_center_win");
  endtask

  bit m_active_changed;

  // one step of the sequencer model, from the values before the clock edge
  task automatic step_sequencer(input bit en, input bit rq);
    int nxt;
    bit restart;
    bit timeout;
    bit running;
    bit tracking;
    bit in_cd;
    bit settle_done;
    bit done;
    bit loss;
    bit decided;
    bit neg_better;
    bit tone_found;
    bit slope_rule;
    int cd;
    int settle_target;
    int tone_min;
    int pilot_gap;
    int pherr_next;
    int sing_next;
    bit pherr_loss;
    bit sing_loss;
    bit scan_done;
    bit scan_next;
    bit scan_failed;
    int pherr_base;
    bit fallback_ok;
    bit fallback;
    bit full_restart;

    running = ms >= ST_CD_POS;
    tracking = ms == ST_TRACK;
    in_cd = ms == ST_CD_POS || ms == ST_CD_NEG;
    tone_min = field_get(R_TONE, 0, e_active);
    settle_target = (in_cd ? field_get(R_SETTLE, 0, e_active) : field_get(R_SETTLE, 16, e_active)) * UNIT;
    settle_done = (msc == settle_target) && (!in_cd || cd_ready);
    tone_found = m_tone_sum >= m_tone_floor;
    cd = int'(18'(field_get(R_CD, 0, e_active)));
    slope_rule = cd > -SLOPE_LIMIT && cd < SLOPE_LIMIT;
    neg_better = cd != 0 && tone_found &&
        (!m_pos_found || (slope_rule ? slope_neg_wins(m_slope_re, m_slope_im) : m_tone_sum > m_tone_margin));
    decided = ms == ST_CD_NEG && settle_done && (m_pos_found || tone_found);
    timeout = running && !tracking && mt >= step_timeout(ms) * UNIT;

    pilot_gap = (field_get(R_FRAME, 0, e_active) >> LOG2_S) + field_get(R_TRAIN, 0, e_active) + 1;
    pherr_base = (m_pherr_cnt != 0 && m_pherr_gap <= pilot_gap) ? m_pherr_cnt : 0;
    pherr_next = (pherr_base + int'(cpr_pherr_num) > 255) ? 255 : pherr_base + int'(cpr_pherr_num);
    sing_next = (m_sing_cnt != 0 && m_sing_gap <= 65536) ? ((m_sing_cnt < 255) ? m_sing_cnt + 1 : 255) : 1;
    pherr_loss = cpr_pherr_num != 0 && pherr_next >= field_get(R_LOSS, 16, e_active);
    sing_loss = ea_singular && sing_next >= field_get(R_EQ_CONS, 8, e_active);
    loss = tracking && (!fs_lock || !tr_lock || pherr_loss || sing_loss || int'(tr_tone) < tone_min ||
                        ic_underrun || ea_center_fault);

    // the scan itself has its own test, so its progress is taken from the design here
    scan_done = ms == ST_CD_POS && m_scan_mode && dut.u_seq.scan_done;
    scan_next = ms == ST_CD_POS && m_scan_mode && dut.u_seq.scan_next;
    scan_failed = scan_done && int'(dut.u_seq.scan_best_tone) < tone_min;

    // back to CMA while timing holds, except in the seed clock and after two returns
    fallback_ok = ms >= ST_CMA && tr_lock && int'(tr_tone) >= tone_min && !ic_underrun && !rq && !m_seed &&
        m_fallback_cnt != 2;

    case (ms)
      ST_CD_POS: done = m_scan_mode ? scan_done : settle_done;
      ST_CD_NEG: done = settle_done;
      ST_TIMING: done = tr_lock;
      ST_CMA: done = ea_conv && m_cma_armed;
      ST_FRAME: done = fs_lock;
      ST_FREQ: done = fr_lock;
      ST_PHASE: done = cpr_lock;
      ST_SWITCH: done = settle_done && fs_lock && cpr_lock;
      default: done = 0;
    endcase

    nxt = ms;
    restart = 0;
    mev_timeout = 0;
    if (!en) nxt = ST_IDLE;
    else if (!e_loaded) nxt = ST_WAIT;
    else if (!running) nxt = ST_CD_POS;
    else if (ic_underrun || rq || loss || ea_center_fault) begin
      nxt = fallback_ok ? ST_CMA : ST_CD_POS;
      restart = 1;
      mev_timeout = timeout && !done;
    end else if (scan_failed) begin
      nxt = ST_CD_POS;
      restart = 1;
      mev_timeout = 1;
      scan_failures++;
    end else if (done && !(timeout && ms == ST_CD_POS && !m_scan_mode)) begin
      // the first sign trial ends half the step, so it cannot complete it
      case (ms)
        ST_CD_POS: nxt = m_scan_mode ? ST_TIMING : ST_CD_NEG;
        ST_CD_NEG: nxt = decided ? ST_TIMING : ST_CD_POS;
        ST_TRACK: nxt = ST_TRACK;
        default: nxt = ms + 1;
      endcase
    end else if (timeout) begin
      nxt = fallback_ok ? ST_CMA : ST_CD_POS;
      restart = 1;
      mev_timeout = 1;
    end
    fallback = restart && fallback_ok;
    full_restart = restart && !fallback_ok;
    if (en && e_loaded && fallback) fallbacks_seen++;
    if (en && e_loaded && full_restart && ms >= ST_CMA && m_fallback_cnt == 2 && tr_lock &&
        int'(tr_tone) >= tone_min && !rq && !ic_underrun)
      fallback_limit_hits++;
    if (rq && timeout && running && en && e_loaded) restart_timeout_hits++;

    mev_lock = ms == ST_SWITCH && nxt == ST_TRACK;
    mev_loss = en && e_loaded && loss;
    mev_timeout = en && e_loaded && mev_timeout;
    mev_underrun = en && e_loaded && running && ic_underrun;
    mev_cd_neg = ms == ST_CD_NEG && nxt == ST_TIMING && neg_better;
    if (decided && slope_rule && m_pos_found && tone_found) slope_decisions++;
    mev_restart = en && e_loaded && restart;
    mev_center = en && e_loaded && running && ea_center_fault;
    if (running && ea_center_fault) m_center_fault = 1;
    else if (mev_lock) m_center_fault = 0;
    if (scan_done && !scan_failed && nxt == ST_TIMING) begin
      m_scan_best = int'(dut.u_seq.scan_best_psnm);
      scans_done++;
    end
    if (mev_lock) m_acq_done++;
    if (mev_restart) m_acq_restart++;

    m_seed = nxt == ST_CMA && (ms != ST_CMA || fallback);
    if (!running || full_restart) m_fallback_cnt = 0;
    else if (fallback) m_fallback_cnt++;
    if (ms != ST_CMA || fallback) m_cma_armed = 0;
    else if (!ea_conv && mt >= 8) m_cma_armed = 1;
    if (restart || !running || scan_next || (nxt != ms && !(nxt == ST_CD_NEG || (nxt == ST_CD_POS && ms == ST_CD_NEG)))) mt = 0;
    else if (!tracking) mt++;
    // the trial sums the tone over the second half of its settle time
    if (ms == ST_CD_POS && settle_done) begin
      m_tone_margin = m_tone_sum + m_tone_sum / 8;
      m_pos_found = tone_found;
      slope_scale(m_slope_re, m_slope_im, m_pos_re, m_pos_mag);
    end
    // the slope sums stop GUARD clocks before the end of the trial
    if (in_cd && settle_done && !m_scan_mode) begin
      checks++;
      if (dut.u_seq.slope_sum_re_q !== 48'(m_slope_re) || dut.u_seq.slope_sum_im_q !== 48'(m_slope_im))
        fail($sformatf("slope sums %0d %0d against %0d %0d in state %0d", dut.u_seq.slope_sum_re_q,
                       dut.u_seq.slope_sum_im_q, m_slope_re, m_slope_im, ms));
      if (m_slope_re == SLOPE_SUM_MAX || m_slope_re == SLOPE_SUM_MIN || m_slope_im == SLOPE_SUM_MAX ||
          m_slope_im == SLOPE_SUM_MIN)
        slope_saturations++;
    end
    if (nxt != ms || restart || (in_cd && !cd_ready)) begin
      m_tone_sum = 0;
      m_tone_floor = 0;
      m_slope_re = 0;
      m_slope_im = 0;
    end else if (in_cd && cd_ready) begin
      if (!settle_done && msc >= settle_target / 2) begin
        m_tone_sum += longint'(tr_tone);
        m_tone_floor += longint'(tone_min);
      end
      if (msc >= SKIP && msc < settle_target - GUARD) begin
        m_slope_re = slope_add(m_slope_re, longint'(tr_slope_re));
        m_slope_im = slope_add(m_slope_im, longint'(tr_slope_im));
      end
    end
    if (nxt != ms || restart || (in_cd && !cd_ready)) msc = 0;
    else if (!settle_done) msc++;
    if (nxt == ST_IDLE || nxt == ST_WAIT || full_restart) m_cd_neg = 0;
    else if (decided && !m_scan_mode) m_cd_neg = neg_better;
    if (nxt == ST_CD_POS && (ms != ST_CD_POS || restart)) m_scan_mode = field_get(R_CD, 31, e_active);

    if (!tracking) begin
      m_pherr_cnt = 0;
      m_pherr_gap = 0;
      m_sing_cnt = 0;
      m_sing_gap = 0;
    end else begin
      if (cpr_pherr_num != 0) begin
        m_pherr_cnt = pherr_next;
        m_pherr_gap = 1;
      end else if (m_pherr_gap < 511) m_pherr_gap++;
      if (ea_singular) begin
        m_sing_cnt = sing_next;
        m_sing_gap = 1;
      end else if (m_sing_gap < 131071) m_sing_gap++;
    end
    ms = nxt;
  endtask

  // pilot and event counters as the monitors define them
  task automatic step_monitors(input bit clear);
    if (clear) begin
      m_pilot_err = 0;
      m_pilot_bits = 0;
      m_slips = 0;
      m_slips_x = 0;
      m_slips_y = 0;
      m_sat = 0;
      m_acq_done = 0;
      m_acq_restart = 0;
    end else begin
      if (m_pilot_err + dm_pilot_errs <= 64'hFFFF_FFFF && m_pilot_bits + dm_pilot_bits <= 64'hFFFF_FFFF) begin
        m_pilot_err += dm_pilot_errs;
        m_pilot_bits += dm_pilot_bits;
      end
      m_slips += int'(cpr_slip_x) + int'(cpr_slip_y);
      if (cpr_slip_x) m_slips_x++;
      if (cpr_slip_y) m_slips_y++;
      if (ic_sat || cd_sat || tr_farrow_sat || eq_sat || ea_sat) m_sat++;
    end
  endtask

  // the set a promotion may carry
  function automatic bit set_matches(logic [31:0] a[NREG], logic [31:0] b[NREG]);
    for (int i = 0; i < nreg; i++) if (a[i] !== b[i]) return 0;
    return 1;
  endfunction

  function automatic bit shadow_matches(logic [31:0] a[NREG], logic [NREG*32-1:0] b);
    for (int i = 0; i < nreg; i++) if (a[i] !== b[32*i+:32]) return 0;
    return 1;
  endfunction

  bit model_armed = 0;
  int core_cycle = 0;
  int arrival_cycle = -1;
  int promote_cycle = -1;
  bit promote_expected;
  bit force_train_on_arrival = 0;
  int train_on_arrival_hits = 0;

  always @(posedge clk) begin
    core_cycle++;
    if (!core_rst_n || !model_armed) begin
      e_active = reg_reset;
      e_loaded = 0;
      e_pend = 0;
      e_epoch = ctl_epoch;
      ms = ST_IDLE;
      mt = 0;
      m_cma_armed = 0;
      msc = 0;
      m_cd_neg = 0;
      m_seed = 0;
      m_tone_sum = 0;
      m_tone_floor = 0;
      m_tone_margin = 0;
      m_pos_found = 0;
      m_slope_re = 0;
      m_slope_im = 0;
      m_pos_re = 0;
      m_pos_mag = 0;
      {mev_lock, mev_loss, mev_timeout, mev_underrun, mev_cd_neg, mev_restart, mev_center} = '0;
      m_scan_mode = 0;
      m_center_fault = 0;
      m_pilot_err = 0;
      m_pilot_bits = 0;
      m_slips = 0;
      m_slips_x = 0;
      m_slips_y = 0;
      m_sat = 0;
      m_acq_done = 0;
      m_acq_restart = 0;
    end else begin
      compare_outputs();
      if (ctl_epoch !== e_epoch) fail("ctl_epoch differs from the model");
      compare_active();
      step_sequencer(dut.core_enable, dut.core_restart);
      step_monitors(dut.core_mon_clear);

      // promotion
      promote_expected = e_pend && dut.core_cfg_link && (fs_train_word || !fs_lock);
      if (e_pend && !dut.core_cfg_link) e_pend = 0;
      if (promote_expected) begin
        if (shadow_matches(m_commit, dut.core_shadow)) e_active = m_commit;
        else if (m_alt_ok && shadow_matches(m_alt, dut.core_shadow)) e_active = m_alt;
        else if (shadow_matches(m_prev, dut.core_shadow)) e_active = m_prev;
        else fail("promoted set is neither the committed set nor the one in flight");
        e_loaded = 1;
        e_pend = 0;
        e_epoch = !e_epoch;
        promotions++;
        promote_cycle = core_cycle;
      end
      if (dut.core_shadow_valid && dut.core_cfg_link) begin
        e_pend = 1;
        arrival_cycle = core_cycle;
        if (fs_train_word && fs_lock) train_on_arrival_hits++;
      end
    end
  end

  // units driven by the testbench
  bit units_auto = 0;
  int lock_delay = 40;
  int tone_pos_value = 300;
  int tone_neg_value = 100;
  int tone_swing = 0;
  bit swing_high = 0;
  int train_period = 37;
  bit hold_tr_lock = 0;
  bit hold_fs_lock = 0;
  int cd_quiet = 0;
  int tr_count = 0;
  int ea_count = 0;
  int fs_count = 0;
  int fr_count = 0;
  int cpr_count = 0;
  int train_count = 0;
  bit last_cd_neg = 0;
  bit last_run = 0;
  int pulse_rate = 0;
  bit pilot_traffic = 0;
  int pherr_rate = 0;
  int sing_rate = 0;
  int underrun_rate = 0;
  int center_rate = 0;
  bit center_force = 0;
  int pherr_force = 0;
  bit hold_cd_ready = 0;
  bit scan_tone = 0;
  int cd_true = 0;
  logic signed [17:0] last_psnm = '0;

  // timing tone against residual dispersion d in ps/nm, for roll-off 0.2 at 12.288 GBd,
  // with the band-edge product a half sine across the roll-off band
  function automatic logic [15:0] tone_model(int d);
    real u;
    real g;
    u = real'(d) * 1.21e-3 * 0.2 * real'(S / 32) * real'(S / 32);
    if ((1.0 - 4.0 * u * u) < 1e-6 && (1.0 - 4.0 * u * u) > -1e-6) g = 0.785398 * 0.785398;
    else begin
      g = $cos(3.14159265 * u) / (1.0 - 4.0 * u * u);
      g = g * g;
    end
    return 16'($rtoi(15000.0 * g));
  endfunction
  bit train_force = 0;
  int dgd_value = 0;

  // tone phase slope seen under each sign, and a replacement value in chosen clocks of a trial
  real slope_pos_angle = 0.0;
  real slope_neg_angle = 0.0;
  real slope_magnitude = 1.0e5;
  real slope_noise = 1.0e5;
  bit slope_raw = 0;
  int raw_pos_re = 0;
  int raw_pos_im = 0;
  int raw_neg_re = 0;
  int raw_neg_im = 0;
  int spike_state = -1;
  int spike_first = 0;
  int spike_last = 0;
  int spike_re = 0;
  int spike_im = 0;

  function automatic real uniform_noise();
    return (real'($urandom_range(0, 2000000)) - 1.0e6) * 1.0e-6;
  endfunction

  task automatic drive_slope();
    real angle;
    int re;
    int im;
    int before_end;
    angle = seq_cd_neg ? slope_neg_angle : slope_pos_angle;
    re = $rtoi(slope_magnitude * $cos(angle) + slope_noise * uniform_noise());
    im = $rtoi(slope_magnitude * $sin(angle) + slope_noise * uniform_noise());
    if (slope_raw) begin
      re = seq_cd_neg ? raw_neg_re : raw_pos_re;
      im = seq_cd_neg ? raw_neg_im : raw_pos_im;
    end
    // counted back from the clock that ends the trial
    before_end = field_get(R_SETTLE, 0, e_active) * UNIT - msc;
    if (ms == spike_state && before_end >= spike_first && before_end <= spike_last) begin
      re = spike_re;
      im = spike_im;
    end
    tr_slope_re <= re;
    tr_slope_im <= im;
  endtask

  always @(negedge clk) begin
    if (units_auto) begin
      cd_quiet = (seq_cd_neg != last_cd_neg || seq_run != last_run || seq_cd_psnm != last_psnm) ? 0 : cd_quiet + 1;
      last_cd_neg = seq_cd_neg;
      last_run = seq_run;
      last_psnm = seq_cd_psnm;
      cd_ready <= seq_run && !hold_cd_ready && cd_quiet > 12;
      if (scan_tone) tr_tone <= tone_model(int'(seq_cd_psnm) - cd_true);
      else tr_tone <= 16'(seq_cd_neg ? tone_neg_value + (swing_high ? tone_swing : -tone_swing) : tone_pos_value);
      swing_high = !swing_high;
      drive_slope();
      tr_count = seq_tr_en ? tr_count + 1 : 0;
      // a seed clears the convergence flag, as in the adaptation unit
      ea_count = (seq_ea_mode != 0 && !seq_ea_seed) ? ea_count + 1 : 0;
      fs_count = seq_fs_en ? fs_count + 1 : 0;
      fr_count = seq_fr_en ? fr_count + 1 : 0;
      cpr_count = seq_cpr_en ? cpr_count + 1 : 0;
      tr_lock <= !hold_tr_lock && tr_count > lock_delay;
      ea_conv <= ea_count > lock_delay;
      fs_lock <= !hold_fs_lock && fs_count > lock_delay;
      fr_lock <= fr_count > lock_delay;
      cpr_lock <= cpr_count > lock_delay;
    end
    train_count = (train_count + 1) % train_period;
    // a training word in the very cycle a set reaches the shadow
    fs_train_word <= train_force || (fs_lock && train_count == 0) || (force_train_on_arrival && dut.core_shadow_valid);
    cpr_slip_x <= pulse_rate != 0 && $urandom_range(0, pulse_rate) == 0;
    cpr_slip_y <= pulse_rate != 0 && $urandom_range(0, pulse_rate) == 0;
    ic_sat <= pulse_rate != 0 && $urandom_range(0, 4 * pulse_rate) == 0;
    cd_sat <= pulse_rate != 0 && $urandom_range(0, 4 * pulse_rate) == 0;
    eq_sat <= pulse_rate != 0 && $urandom_range(0, 4 * pulse_rate) == 0;
    ea_sat <= pulse_rate != 0 && $urandom_range(0, 4 * pulse_rate) == 0;
    tr_farrow_sat <= pulse_rate != 0 && $urandom_range(0, 4 * pulse_rate) == 0;
    if (pherr_force != 0) cpr_pherr_num <= 5'(pherr_force);
    else cpr_pherr_num <= (pherr_rate != 0 && $urandom_range(0, pherr_rate) == 0) ? 5'($urandom_range(1, 3)) : 5'd0;
    ea_center_fault <= center_force || (center_rate != 0 && $urandom_range(0, center_rate) == 0);
    ea_dgd <= 16'(dgd_value);
    ea_singular <= sing_rate != 0 && $urandom_range(0, sing_rate) == 0;
    ic_underrun <= underrun_rate != 0 && $urandom_range(0, underrun_rate) == 0;
    dm_pilot_bits <= pilot_traffic ? 8'($urandom_range(0, 128)) : 8'd0;
    dm_pilot_errs <= pilot_traffic ? 8'($urandom_range(0, 6)) : 8'd0;
  end

  task automatic clocks(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic pclocks(input int n);
    repeat (n) @(posedge pclk);
  endtask

  // a refused commit promotes nothing, an accepted one promotes exactly once
  task automatic expect_promotion(input bit refused, input int count_before);
    if (refused) begin
      clocks(200);
      expect_eq("promotions after a refused commit", promotions - count_before, 0);
    end else begin
      wait_not_busy();
      clocks(4);
      expect_eq("promotions after an accepted commit", promotions - count_before, 1);
    end
  endtask

  task automatic wait_not_busy();
    logic [31:0] st;
    int guard;
    guard = 0;
    do begin
      rd(A_STATUS, st);
      guard++;
    end while (st[0] && guard < 5000);
    if (st[0]) fail("COMMIT_BUSY never cleared");
  endtask

  task automatic commit();
    logic [31:0] rdata;
    bit err;
    apb(1, A_CTRL, {29'd0, 1'b1, 1'b0, m_enable}, 4'h1, rdata, err);
  endtask

  task automatic program_set(input logic [31:0] set[NREG]);
    for (int i = 0; i < nreg; i++) if (reg_mask[i] != 0) wr(cfg_addr(i), set[i]);
  endtask

  task automatic random_set(output logic [31:0] set[NREG]);
    for (int i = 0; i < nreg; i++) set[i] = (reg_mask[i] != 0) ? random_word(i) : 32'h0;
    fix_rules(set);
  endtask

  // a set that lets the sequencer move quickly
  task automatic fast_set(output logic [31:0] set[NREG]);
    random_set(set);
    set[R_TONE] = 32'd200;
    set[R_SETTLE] = {16'd1, 16'd1};
    set[R_TO0] = {16'd4, 16'd4};
    set[R_TO1] = {16'd4, 16'd4};
    set[R_TO2] = {16'd4, 16'd4};
    set[R_TO3] = 32'd4;
    set[R_LOSS] = {8'd0, 8'd3, 16'd100};
    set[R_EQ_CONS] = {16'd100, 8'd2, 8'd16};
  endtask

  task automatic power_on();
    // both resets fall together with an edge, as on silicon
    #1;
    rst_n = 0;
    presetn = 0;
    model_armed = 0;
    psel = 0;
    penable = 0;
    units_auto = 0;
    {tr_lock, ea_conv, fs_lock, fr_lock, cpr_lock, cd_ready} = '0;
    for (int i = 0; i < nreg; i++) begin
      m_stage[i] = reg_reset[i];
      m_commit[i] = reg_reset[i];
    end
    m_enable = 0;
    m_irq_en = '0;
    m_alt_ok = 0;
    clocks(10);
    pclocks(4);
    @(negedge clk);
    rst_n = 1;
    // both resets end under a write whose access phase is the first cycle after the release
    write_over_release(power_ons % 3);
    m_stage[R_SKEW_FRAC] = 32'h1234_5678;
    power_ons++;
    model_armed = 1;
  endtask

  // read every register against its reset value
  task automatic test_reset_values();
    logic [31:0] v;
    check_read(A_ID);
    check_read(A_BUILD);
    check_read(A_CTRL);
    check_read(A_IRQ_ENABLE);
    check_irq_status();
    for (int i = 0; i < nreg; i++) if (reg_mask[i] != 0) begin
      rd(cfg_addr(i), v);
      expect_eq($sformatf("reset of word %0d", i), v, (i == R_SKEW_FRAC) ? 32'h1234_5678 : reg_reset[i]);
    end
    clocks(200);
    rd(A_MON + 12'h18, v);
    expect_eq("MON_DGD", v, 0);
  endtask

  // access types, unmapped addresses and read-only writes
  task automatic test_access_types();
    logic [31:0] v;
    bit err;
    logic [11:0] addr;
    for (int n = 0; n < 300; n++) begin
      addr = 12'($urandom());
      if (n % 3 == 0) addr[11:8] = 4'($urandom_range(0, 2));
      if (n % 5 == 0) addr[1:0] = 2'b00;
      if ($urandom_range(0, 1)) apb(0, addr, 0, 0, v, err);
      else if (!is_cfg(addr) && addr != A_CTRL) apb(1, addr, $urandom(), 4'($urandom()), v, err);
    end
    foreach (reg_mask[i]) if (reg_mask[i] == 0) begin
      apb(1, cfg_addr(i), 32'hFFFF_FFFF, 4'hF, v, err);
      apb(0, cfg_addr(i), 0, 0, v, err);
    end
    apb(1, A_ID, 32'h1234, 4'hF, v, err);
    apb(1, A_STATUS, 32'h0, 4'h0, v, err);
    apb(1, A_MON + 12'h1C, 32'h5, 4'hF, v, err);
    // write-only bits read as zero
    wr(A_CTRL, 32'hA, 4'h1);
    check_read(A_CTRL);
    wr(A_CTRL, 32'h0, 4'h1);
    wr(A_IRQ_ENABLE, 32'h3FF);
    check_read(A_IRQ_ENABLE);
    wr(A_IRQ_ENABLE, 32'h0, 4'h2);
    check_read(A_IRQ_ENABLE);
  endtask

  // every field at and beyond its range ends, and random words
  task automatic test_ranges();
    logic [31:0] v;
    bit err;
    foreach (fields[i]) begin
      field_t f;
      int w;
      f = fields[i];
      w = f.word;
      for (int k = 0; k < 4; k++) begin
        int value;
        logic [31:0] word;
        value = (k == 0) ? f.min - 1 : (k == 1) ? f.min : (k == 2) ? f.max : f.max + 1;
        if (!f.is_signed && (value < 0 || value >= (1 << f.width))) continue;
        word = put_field(f, m_stage[w], value);
        apb(1, cfg_addr(w), word, 4'hF, v, err);
        check_read(cfg_addr(w));
      end
    end
    for (int n = 0; n < 400; n++) begin
      int w;
      w = $urandom_range(0, NREG - 1);
      if (reg_mask[w] == 0) continue;
      apb(1, cfg_addr(w), ($urandom_range(0, 1) ? random_word(w) : $urandom()), 4'hF, v, err);
      if (n % 4 == 0) check_read(cfg_addr(w));
    end
  endtask

  // byte strobes merge with the old value before the range check
  task automatic test_strobes();
    logic [31:0] v;
    bit err;
    for (int n = 0; n < 300; n++) begin
      int w;
      w = $urandom_range(0, NREG - 1);
      if (reg_mask[w] == 0) continue;
      apb(1, cfg_addr(w), random_word(w), 4'($urandom()), v, err);
      check_read(cfg_addr(w));
    end
    wr(A_IRQ_ENABLE, 32'h2AA, 4'h1);
    check_read(A_IRQ_ENABLE);
    wr(A_IRQ_ENABLE, 32'h0, 4'h0);
    check_read(A_IRQ_ENABLE);
  endtask

  // commit while unlocked and while locked, and a commit in flight
  task automatic test_commit();
    logic [31:0] set[NREG];
    logic [31:0] v;
    bit err;
    int count_before;
    for (int n = 0; n < 6; n++) begin
      random_set(set);
      program_set(set);
      count_before = promotions;
      commit();
      // a second commit right behind the first is refused
      apb(1, A_CTRL, 32'h4, 4'h1, v, err);
      if (!err) fail("second commit in flight was accepted");
      wait_not_busy();
      clocks(4);
      expect_eq("promotions per commit", promotions - count_before, 1);
      check_irq_status();
      wr(A_IRQ_STATUS, 32'h3FF);
    end

    // promotion waits for a training word while locked
    fs_lock = 1;
    train_period = 53;
    for (int n = 0; n < 6; n++) begin
      random_set(set);
      program_set(set);
      count_before = promotions;
      commit();
      wait_not_busy();
      clocks(4);
      expect_eq("promotions per locked commit", promotions - count_before, 1);
    end

    // a training word in the arrival cycle does not promote
    force_train_on_arrival = 1;
    train_period = 97;
    for (int n = 0; n < 4; n++) begin
      random_set(set);
      program_set(set);
      commit();
      wait_not_busy();
    end
    force_train_on_arrival = 0;
    if (train_on_arrival_hits == 0) fail("no training word met an arrival");
    fs_lock = 0;

    // staging writes during a promotion change staging only
    fs_lock = 1;
    train_period = 400;
    random_set(set);
    program_set(set);
    commit();
    for (int i = 0; i < nreg; i++) if (reg_mask[i] != 0) wr(cfg_addr(i), random_word(i));
    wait_not_busy();
    for (int i = 0; i < nreg; i++) if (reg_mask[i] != 0) check_read(cfg_addr(i));
    fs_lock = 0;
    train_period = 37;
  endtask

  // W1C and a new event in the same cycle
  task automatic test_w1c();
    int meets;
    int guard;
    meets = 0;
    guard = 0;
    wr(A_IRQ_ENABLE, 32'h3FF);
    pulse_rate = 3;
    // A random gap before each write keeps the writes from locking to the period of the crossing.
    while (meets < 5 && guard < 3000) begin
      logic [31:0] v;
      bit err;
      repeat ($urandom_range(0, 5)) @(negedge pclk);
      fork
        apb(1, A_IRQ_STATUS, 32'h3FF, 4'($urandom_range(1, 3)), v, err);
        begin
          @(negedge pclk);
          @(negedge pclk);
          @(posedge pclk);
          if (dut.reg_cause != 0) meets++;
        end
      join
      guard++;
    end
    pulse_rate = 0;
    clocks(200);
    check_irq_status();
    if (meets < 5) fail("W1C never met an event");
    wr(A_IRQ_STATUS, 32'h3FF);
    check_irq_status();
  endtask

  task automatic wait_state(input int st, input int limit);
    int n;
    n = 0;
    while (ms != st && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (ms != st)
      fail($sformatf("state %0d not reached, in %0d (cd_ready %b tone %0d settle %0d timer %0d en %b)", st, ms,
                     cd_ready, tr_tone, msc, mt, dut.core_enable));
  endtask

  task automatic read_cause_and_clear(output logic [31:0] v);
    rd(A_IRQ_STATUS, v);
    expect_eq("IRQ_STATUS", v, 32'(irq_status_at_access));
    wr(A_IRQ_STATUS, v);
  endtask

  // restart from tracking with the given tones and check the sign the trial keeps
  task automatic sign_trial(input int pos, input int neg, input bit want_neg, input int limit = 20000);
    logic [31:0] v;
    tone_pos_value = pos;
    tone_neg_value = neg;
    wr(A_IRQ_STATUS, 32'h3FF);
    wr(A_CTRL, 32'h3, 4'h1);
    wait_state(ST_CD_POS, 200);
    wait_state(ST_TRACK, limit);
    clocks(100);
    if (seq_cd_neg !== want_neg) fail($sformatf("sign trial at tones %0d and %0d kept cd_neg %b", pos, neg, seq_cd_neg));
    read_cause_and_clear(v);
    if (v[C_CD_NEG] !== want_neg) fail($sformatf("CD_NEG cause %b at tones %0d and %0d", v[C_CD_NEG], pos, neg));
    sign_trials++;
  endtask

  // acquisition, losses, timeouts and restarts with the unit locks from the testbench
  task automatic test_sequencer();
    logic [31:0] set[NREG];
    logic [31:0] v;
    logic [31:0] cd_saved;
    int hits_before;
    fast_set(set);
    // at the slope limit, where the tones decide
    set[R_CD] = 32'(SLOPE_LIMIT);
    program_set(set);
    commit();
    wait_not_busy();
    wr(A_IRQ_STATUS, 32'h3FF);
    units_auto = 1;
    tone_pos_value = 150;
    tone_neg_value = 400;
    wr(A_CTRL, 32'h1, 4'h1);
    wait_state(ST_TRACK, 20000);
    clocks(100);
    read_cause_and_clear(v);
    if (!v[C_LOCK] || !v[C_CD_NEG]) fail("LOCK and CD_NEG not raised on the way to tracking");
    rd(A_STATUS, v);
    if (!v[1] || v[7:4] != 4'(ST_TRACK)) fail("STATUS does not show tracking");

    // pilot phase errors
    pherr_rate = 3;
    wait_state(ST_CD_POS, 20000);
    pherr_rate = 0;
    wait_state(ST_TRACK, 20000);

    // repeated singularity
    sing_rate = 20;
    wait_state(ST_CD_POS, 20000);
    sing_rate = 0;
    wait_state(ST_TRACK, 20000);

    // loss of the tone picks the positive sign next time
    tone_neg_value = 100;
    tone_pos_value = 250;
    wait_state(ST_CD_POS, 20000);
    wait_state(ST_TRACK, 20000);

    // the negative sign needs a tone more than an eighth above the programmed one
    sign_trial(400, 450, 0);
    sign_trial(400, 451, 1);
    sign_trial(190, 205, 1);

    // neither sign finds the tone, so the trials start again from the programmed sign
    tone_pos_value = 100;
    tone_neg_value = 100;
    wr(A_CTRL, 32'h3, 4'h1);
    wait_state(ST_CD_POS, 200);
    wait_state(ST_CD_NEG, 20000);
    wait_state(ST_CD_POS, 20000);
    tone_pos_value = 300;
    wait_state(ST_TRACK, 20000);
    clocks(100);
    read_cause_and_clear(v);

    // a negative tone that swings around its mean is judged on the mean
    tone_swing = 400;
    sign_trial(450, 500, 0);
    sign_trial(440, 500, 1);
    tone_swing = 0;

    // zero dispersion keeps the programmed sign
    cd_saved = set[R_CD];
    set[R_CD] = 32'd0;
    program_set(set);
    commit();
    wait_not_busy();
    sign_trial(300, 2000, 0);
    set[R_CD] = cd_saved;
    program_set(set);
    commit();
    wait_not_busy();
    sign_trial(250, 100, 0);

    // loss of frame
    hold_fs_lock = 1;
    wait_state(ST_CD_POS, 20000);
    clocks(5000);
    hold_fs_lock = 0;
    wait_state(ST_TRACK, 40000);

    // underruns in tracking and during acquisition
    underrun_rate = 3000;
    clocks(30000);
    underrun_rate = 0;
    wait_state(ST_TRACK, 40000);
    clocks(100);
    read_cause_and_clear(v);
    if (!v[C_LOSS] || !v[C_UNDERRUN] || !v[C_TIMEOUT]) fail("LOSS, UNDERRUN and TIMEOUT not all raised");

    // loss of timing lock
    hold_tr_lock = 1;
    wait_state(ST_CD_POS, 200);
    hold_tr_lock = 0;
    clocks(100);
    read_cause_and_clear(v);
    if (!v[C_LOSS] || v[C_TIMEOUT]) fail("loss of timing lock in tracking did not raise LOSS alone");
    wait_state(ST_TRACK, 40000);

    // timeouts, and restarts that meet them
    // Commit the short timeouts in tracking and only then drop timing lock, so that the
    // timeout in use never changes under a running step timer.
    set[R_TO0] = {16'd1, 16'd4};
    program_set(set);
    commit();
    wait_not_busy();
    hold_tr_lock = 1;
    hits_before = restart_timeout_hits;
    // The write starts a set number of clocks before the timing step expires, swept over the
    // crossing latency, because random start times met the expiry clock only rarely at this ratio.
    for (int n = 0; n < 300 && restart_timeout_hits < hits_before + 3; n++) begin
      clocks($urandom_range(0, 100));
      for (int k = 0; k < 2000 && !(ms == ST_TIMING && mt == UNIT - 4 - n % 48); k++) @(posedge clk);
      wr(A_CTRL, 32'h3, 4'h1);
    end
    if (restart_timeout_hits == hits_before) fail("no restart met a timeout");
    hold_tr_lock = 0;
    wait_state(ST_TRACK, 40000);

    // RDE tracking mode follows the active set
    set[R_MODE] = 32'h10;
    program_set(set);
    commit();
    wait_not_busy();
    clocks(50);

    // disable
    wr(A_CTRL, 32'h0, 4'h1);
    wait_state(ST_IDLE, 100);
    clocks(100);
    check_irq_status();
    wr(A_IRQ_STATUS, 32'h3FF);
  endtask

  // sign trials decided on the tone phase slopes, and at the slope limit on the tones
  logic [31:0] slope_set[NREG];
  int slope_trials = 0;

  task automatic slope_trial(input int cd, input real pos_angle, input real neg_angle, input bit want_neg);
    if (int'(18'(slope_set[R_CD])) != cd) begin
      slope_set[R_CD] = 32'(cd) & 32'h0003_FFFF;
      program_set(slope_set);
      commit();
      wait_not_busy();
    end
    slope_pos_angle = pos_angle;
    slope_neg_angle = neg_angle;
    sign_trial(tone_pos_value, tone_neg_value, want_neg, 200000);
    sign_trials--;
    slope_trials++;
  endtask

  task automatic test_slope_sign();
    localparam real MARGIN = 0.2;
    int below;
    int slope_decisions_before;
    int saturations_before;
    below = SLOPE_LIMIT - 1;
    fast_set(slope_set);
    slope_set[R_CD] = 32'(below);
    slope_set[R_SETTLE] = {16'd1, 16'd4};
    slope_set[R_TO0] = {16'd4, 16'd64};
    program_set(slope_set);
    commit();
    wait_not_busy();
    units_auto = 1;
    slope_decisions_before = slope_decisions;
    saturations_before = slope_saturations;

    // the right sign near angle 0 in noise of 30 %, against tones that favour the wrong one
    tone_pos_value = 300;
    tone_neg_value = 400;
    slope_magnitude = 1.0e6;
    slope_noise = 3.0e5;
    wr(A_CTRL, 32'h3, 4'h1);
    wait_state(ST_CD_POS, 200);
    wait_state(ST_TRACK, 20000);
    slope_trial(below, 0.0, 0.6, 0);
    slope_trial(-SLOPE_LIMIT / 2, 0.0, -0.6, 0);
    tone_neg_value = 300;
    slope_trial(-SLOPE_LIMIT / 2, 0.6, 0.0, 1);
    slope_trial(below, -0.6, 0.05, 1);

    // just under and just over the margin, at both ends of the angle range
    slope_noise = 0.0;
    slope_trial(below, 0.5 + MARGIN - 0.002, 0.5, 0);
    slope_trial(below, 0.5 + MARGIN + 0.002, 0.5, 1);
    slope_trial(below, MARGIN - 0.002, 0.0, 0);
    slope_trial(below, MARGIN + 0.002, 0.0, 1);
    slope_trial(below, 3.0, 3.0 - MARGIN - 0.002, 1);
    slope_trial(below, 3.0, 3.0 - MARGIN + 0.002, 0);
    slope_trial(below, 0.1, 3.1, 0);

    // at the limit the tones decide, one below it the slopes
    tone_neg_value = 400;
    slope_noise = 3.0e5;
    slope_trial(SLOPE_LIMIT, 0.0, 0.6, 1);
    slope_trial(-SLOPE_LIMIT, 0.0, 0.6, 1);
    slope_trial(below, 0.0, 0.6, 0);
    slope_trial(-below, 0.0, 0.6, 0);
    tone_neg_value = 300;
    slope_trial(SLOPE_LIMIT, 0.6, 0.0, 0);
    slope_trial(-SLOPE_LIMIT, 0.6, 0.0, 0);
    slope_trial(-below, 0.6, 0.0, 1);

    // TONE_MIN of 200 as in the tone rule
    tone_pos_value = 100;
    tone_neg_value = 300;
    slope_trial(below, 0.0, 0.6, 1);
    tone_pos_value = 300;
    tone_neg_value = 100;
    slope_trial(below, 0.6, 0.0, 0);
    tone_pos_value = 100;
    tone_neg_value = 100;
    wr(A_CTRL, 32'h3, 4'h1);
    wait_state(ST_CD_POS, 200);
    wait_state(ST_CD_NEG, 20000);
    wait_state(ST_CD_POS, 20000);
    tone_pos_value = 300;
    tone_neg_value = 300;
    wait_state(ST_TRACK, 20000);

    // values in the guard clocks are not summed, the last clock before them is
    slope_magnitude = 1000.0;
    slope_noise = 0.0;
    spike_state = ST_CD_NEG;
    spike_first = 0;
    spike_last = GUARD;
    spike_re = -32'sh8000_0000;
    spike_im = 0;
    slope_trial(below, 0.6, 0.0, 1);
    spike_state = ST_CD_POS;
    spike_re = 32'sh7FFF_FFFF;
    slope_trial(below, 0.6, 0.0, 1);
    spike_state = ST_CD_NEG;
    spike_first = GUARD + 1;
    spike_last = GUARD + 1;
    spike_re = -32'sh8000_0000;
    slope_trial(below, 0.6, 0.0, 0);
    spike_state = ST_CD_POS;
    spike_re = 32'sh7FFF_FFFF;
    slope_trial(below, 0.6, 0.0, 0);
    spike_state = -1;

    // full-scale slopes into saturated sums, with |im| at its largest
    slope_set[R_SETTLE] = {16'd1, 16'd1026};
    slope_set[R_TO0] = {16'd4, 16'd2200};
    program_set(slope_set);
    commit();
    wait_not_busy();
    slope_raw = 1;
    raw_pos_re = -32'sh8000_0000;
    raw_pos_im = 32'sh7FFF_FFFF;
    raw_neg_re = 32'sh7FFF_FFFF;
    raw_neg_im = -32'sh8000_0000;
    slope_trial(below, 0.0, 0.0, 1);
    raw_pos_re = 32'sh7FFF_FFFF;
    slope_trial(below, 0.0, 0.0, 0);
    slope_raw = 0;
    if (slope_saturations - saturations_before < 4) fail("the slope sums did not saturate");

    if (slope_decisions - slope_decisions_before < 20) fail("too few sign decisions on the slopes");

    // at CD_SETTLE = 1 the slope window is empty and the programmed sign stays
    slope_set[R_SETTLE] = {16'd1, 16'd1};
    slope_set[R_TO0] = {16'd4, 16'd64};
    program_set(slope_set);
    commit();
    wait_not_busy();
    slope_magnitude = 1.0e6;
    slope_trial(below, 0.6, 0.0, 0);
    slope_magnitude = 1.0e5;
    slope_noise = 1.0e5;
    slope_pos_angle = 0.0;
    slope_neg_angle = 0.0;
    tone_pos_value = 300;
    tone_neg_value = 100;
    wr(A_CTRL, 32'h0, 4'h1);
    wait_state(ST_IDLE, 100);
    wr(A_IRQ_STATUS, 32'h7FF);
  endtask

  // returns to CMA while timing holds, and the restart after two of them
  task automatic test_fallback();
    logic [31:0] set[NREG];
    logic [31:0] v;
    bit neg_before;
    int seen_before;
    int hits_before;
    fast_set(set);
    set[R_LOSS] = {8'd0, 8'd1, 16'd100};
    program_set(set);
    commit();
    wait_not_busy();
    units_auto = 1;
    tone_pos_value = 300;
    tone_neg_value = 100;
    wr(A_CTRL, 32'h3, 4'h1);
    wait_state(ST_CD_POS, 200);
    wait_state(ST_TRACK, 20000);
    clocks(50);
    wr(A_IRQ_STATUS, 32'h7FF);
    seen_before = fallbacks_seen;
    hits_before = fallback_limit_hits;

    // a pilot error in tracking goes back to CMA and keeps the sign
    for (int n = 0; n < 2; n++) begin
      neg_before = seq_cd_neg;
      @(posedge clk);
      pherr_force = 1;
      @(posedge clk);
      pherr_force = 0;
      wait_state(ST_CMA, 10);
      clocks(2);
      if (!seq_tr_en || seq_cd_neg !== neg_before) fail("a loss in tracking did not go back to CMA alone");
      wait_state(ST_TRACK, 20000);
      clocks(50);
    end

    // the third failure restarts from the dispersion trials
    @(posedge clk);
    pherr_force = 1;
    @(posedge clk);
    pherr_force = 0;
    wait_state(ST_CD_POS, 10);
    wait_state(ST_TRACK, 20000);
    clocks(50);
    read_cause_and_clear(v);
    if (!v[C_LOSS] || v[C_TIMEOUT]) fail("LOSS alone not raised by the returns from tracking");

    // a frame timeout goes back to CMA twice, then restarts
    hold_fs_lock = 1;
    wait_state(ST_CMA, 20000);
    wait_state(ST_FRAME, 2000);
    wait_state(ST_CMA, 2000);
    wait_state(ST_FRAME, 2000);
    wait_state(ST_CD_POS, 2000);
    hold_fs_lock = 0;
    wait_state(ST_TRACK, 20000);
    clocks(50);
    read_cause_and_clear(v);
    if (!v[C_TIMEOUT] || !v[C_LOSS]) fail("TIMEOUT and LOSS not raised by the frame timeouts");

    // with the tone below TONE_MIN a timeout restarts from the dispersion trials
    wr(A_CTRL, 32'h3, 4'h1);
    wait_state(ST_CD_POS, 200);
    wait_state(ST_FRAME, 20000);
    hold_fs_lock = 1;
    tone_pos_value = 100;
    wait_state(ST_CD_POS, 2000);
    hold_fs_lock = 0;
    tone_pos_value = 300;
    wait_state(ST_TRACK, 20000);

    // a centre fault during acquisition with timing lock goes back to CMA
    wr(A_CTRL, 32'h3, 4'h1);
    wait_state(ST_CD_POS, 200);
    wait_state(ST_PHASE, 20000);
    @(posedge clk);
    center_force = 1;
    @(posedge clk);
    center_force = 0;
    wait_state(ST_CMA, 10);
    wait_state(ST_TRACK, 20000);
    clocks(50);
    wr(A_IRQ_STATUS, 32'h7FF);
    if (fallbacks_seen - seen_before != 5) fail($sformatf("%0d returns to CMA instead of 5", fallbacks_seen - seen_before));
    if (fallback_limit_hits - hits_before != 2)
      fail($sformatf("%0d restarts after two returns instead of 2", fallback_limit_hits - hits_before));
  endtask

  // monitor registers against the model and the static inputs
  task automatic test_monitors();
    logic [31:0] v;
    int cd;
    wr(A_CTRL, 32'h1, 4'h1);
    wait_state(ST_TRACK, 40000);
    wr(A_CTRL, 32'h9, 4'h1);
    clocks(50);
    pilot_traffic = 1;
    pulse_rate = 7;
    tr_farrow_mu = -16'sd1234;
    synth_word = 24'hF12345;
    fr_freq = -32'sd987654;
    dm_snr = 16'h3456;
    dgd_value = 16'hA5C3;
    fs_swap = 1;
    fs_conj_y = 1;
    clocks(3000);
    pilot_traffic = 0;
    pulse_rate = 0;
    clocks(400);
    rd(A_MON + 12'h00, v);
    cd = field_get(R_CD, 0, e_active);
    expect_eq("MON_CD", v, 32'(m_cd_neg ? -cd : cd));
    rd(A_MON + 12'h04, v);
    expect_eq("MON_TONE", v, 32'(tr_tone));
    rd(A_MON + 12'h08, v);
    expect_eq("MON_SYNTH", v, 32'hFFF1_2345);
    rd(A_MON + 12'h0C, v);
    expect_eq("MON_FARROW", v, 32'(-1234));
    rd(A_MON + 12'h10, v);
    expect_eq("MON_FO", v, 32'((longint'(fr_freq) * 3000) >>> (25 - LOG2_S)));
    fr_freq = 32'sh7FFF_FFFF;
    clocks(50);
    rd(A_MON + 12'h10, v);
    expect_eq("MON_FO at the top of the range", v, (S == 32) ? 32'(6143999) : 32'(24575999));
    fr_freq = -32'sh8000_0000;
    clocks(50);
    rd(A_MON + 12'h10, v);
    expect_eq("MON_FO at the bottom of the range", v, (S == 32) ? 32'(-6144000) : 32'(-24576000));
    rd(A_MON + 12'h14, v);
    expect_eq("MON_SNR", v, 32'h3456);
    rd(A_MON + 12'h18, v);
    expect_eq("MON_DGD", v, 32'hA5C3);
    rd(A_MON + 12'h1C, v);
    expect_eq("MON_PILOT_ERR", v, m_pilot_err);
    rd(A_MON + 12'h20, v);
    expect_eq("MON_PILOT_CNT", v, m_pilot_bits);
    rd(A_MON + 12'h24, v);
    expect_eq("MON_SLIPS", v, m_slips);
    rd(A_MON + 12'h28, v);
    expect_eq("MON_SAT", v, m_sat);
    rd(A_MON + 12'h2C, v);
    expect_eq("MON_ACQ", v, {16'(m_acq_restart), 16'(m_acq_done)});
    rd(A_MON + 12'h30, v);
    expect_eq("MON_SLIPS_X", v, m_slips_x);
    rd(A_MON + 12'h34, v);
    expect_eq("MON_SLIPS_Y", v, m_slips_y);
    if (m_slips <= m_slips_x || m_slips <= m_slips_y) fail("no slips on both polarizations");
    rd(A_STATUS, v);
    expect_eq("STATUS flags", v & 32'h0031_C000, 32'h0001_4000 | (32'(seq_ea_mode) << 20));
    read_cause_and_clear(v);
    if (!v[C_SLIP] || !v[C_SAT] || !v[C_FARROW_SAT]) fail("SLIP, SAT and FARROW_SAT not raised");
    fs_swap = 0;
    fs_conj_y = 0;
    dgd_value = 0;

    // clear delay at several phases of the two clocks
    for (int n = 0; n < 4; n++) begin
      pclocks(45 + n);
      clocks(n);
      wr(A_CTRL, 32'h9, 4'h1);
    end
    pclocks(10);
  endtask

  // resets of one domain alone, in mid-traffic and during transfers
  task automatic test_resets();
    logic [31:0] set[NREG];
    logic [31:0] v;
    logic [31:0] before_active[NREG];
    int before_state;
    int before_waits;
    bit err;
    fast_set(set);
    program_set(set);
    commit();
    wait_not_busy();
    wr(A_CTRL, 32'h1, 4'h1);
    wr(A_IRQ_ENABLE, 32'h3FF);
    wait_state(ST_TRACK, 40000);
    clocks(200);
    wr(A_IRQ_STATUS, 32'h3FF);

    for (int n = 0; n < 8; n++) begin
      int commits_before;
      commits_before = n % 3;
      // one or two commits ahead of the reset, the last one possibly in flight
      for (int c = 0; c < commits_before; c++) begin
        set[R_SKEW_FRAC] = $urandom();
        set[R_FFT0] = random_word(R_FFT0);
        program_set(set);
        commit();
        if (c + 1 < commits_before) wait_not_busy();
      end
      pclocks($urandom_range(0, 6));
      if (dut.u_regs.commit_busy) resets_in_transfer++;

      if (n % 2 == 0) begin
        // register side alone: the core keeps its set and state
        before_active = e_active;
        before_state = ms;
        m_alt = m_commit;
        m_alt_ok = 1;
        if ((n / 2) % 4 == 3) begin
          write_over_release(3);
        end else begin
          @(negedge pclk);
          presetn = 0;
          #($urandom_range(1000, 80000));
          write_over_release((n / 2) % 4);
        end
        for (int i = 0; i < nreg; i++) begin
          m_stage[i] = reg_reset[i];
          m_commit[i] = reg_reset[i];
        end
        m_stage[R_SKEW_FRAC] = 32'h1234_5678;
        m_irq_en = '0;
        check_read(cfg_addr(R_SKEW_FRAC));
        check_read(A_CTRL);
        if (!m_enable) fail("ENABLE lost by a register-side reset");
        clocks(300);
        if (!set_matches(e_active, before_active) && !set_matches(e_active, m_alt))
          fail("active set changed by a register-side reset");
        if (before_state == ST_TRACK && ms != ST_TRACK) fail("register-side reset stopped tracking");
        check_irq_status();
        expect_eq("no cause from a register-side reset", m_irq_status, 0);
        for (int i = 0; i < nreg; i++) if (reg_mask[i] != 0 && i != R_SKEW_FRAC) check_read(cfg_addr(i));
        m_alt_ok = 0;
        // bring the committed set back to the test set
        program_set(set);
        commit();
        wait_not_busy();
        wr(A_IRQ_ENABLE, 32'h3FF);
      end else begin
        // core alone: the committed set comes back and acquisition restarts
        logic [31:0] status_before;
        rd(A_IRQ_STATUS, status_before);
        @(negedge clk);
        rst_n = 0;
        #($urandom_range(1000, 80000));
        if (seq_run || cfg_tone_min !== 16'd256) fail("core reset does not clear the sequencer and active set");
        // the first access after the reset is served at once, and a commit right after it goes through
        read_at_core_release(status_before);
        v = status_before;
        if (n % 4 == 1) begin
          set[R_SKEW_FRAC] = $urandom();
          wr(cfg_addr(R_SKEW_FRAC), set[R_SKEW_FRAC]);
          commit();
        end
        expect_eq("no cause from a core reset", v, status_before);
        wait_not_busy();
        clocks(20);
        if (!set_matches(e_active, m_commit)) fail("committed set not re-sent after a core reset");
        wait_state(ST_TRACK, 40000);
        clocks(200);
        rd(A_IRQ_STATUS, v);
        if ((v & ~status_before & 32'h0E) != 0) fail($sformatf("loss, timeout or underrun after a core reset: 0x%0h", v));
        wr(A_IRQ_STATUS, 32'h3FF);
      end
      wait_not_busy();
    end

    // a commit written while the core is in reset goes when it leaves
    @(negedge clk);
    rst_n = 0;
    set[R_SKEW_FRAC] = 32'hCAFE_F00D;
    before_waits = wait_states;
    program_set(set);
    commit();
    if (wait_states != before_waits) fail("wait states during a core reset");
    clocks(100);
    @(negedge clk);
    rst_n = 1;
    wait_not_busy();
    clocks(20);
    expect_eq("commit during core reset", e_active[R_SKEW_FRAC], 32'hCAFE_F00D);
    wait_state(ST_TRACK, 40000);
  endtask

  // random register traffic mixed with commits, events and both resets
  task automatic test_random_mix();
    logic [31:0] v;
    bit err;
    pulse_rate = 20;
    for (int n = 0; n < 400; n++) begin
      int w;
      w = $urandom_range(0, NREG - 1);
      case ($urandom_range(0, 9))
        0: commit();
        1: apb(0, A_STATUS, 0, 0, v, err);
        2: check_irq_status();
        3: wr(A_IRQ_STATUS, $urandom());
        default: if (reg_mask[w] != 0) apb(1, cfg_addr(w), random_word(w), 4'($urandom()), v, err);
      endcase
    end
    pulse_rate = 0;
    wait_not_busy();
    clocks(300);
    check_irq_status();
  endtask

  // each loop rule one step past its edge is refused, at the edge accepted
  task automatic test_rules();
    logic [31:0] set[NREG];
    logic [31:0] v;
    bit err;
    int count_before;
    int refusals;
    logic [31:0] saved_tr_gain;
    logic [31:0] saved_mode;
    logic [31:0] saved_eq;
    refusals = 0;
    random_set(set);
    program_set(set);
    commit();
    wait_not_busy();
    for (int n = 0; n < 24; n++) begin
      int rule;
      bit broken;
      int tr_kp;
      int syn_kp;
      int syn_ki;
      int mu;
      int nu;
      rule = n % 4;
      broken = (n / 4) % 2 == 0;
      tr_kp = field_get(R_TR_GAIN, 0, m_stage);
      syn_kp = field_get(R_TR_GAIN, 16, m_stage);
      syn_ki = field_get(R_TR_GAIN, 24, m_stage);
      mu = field_get(R_EQ, 8, m_stage);
      nu = 0;
      case (rule)
        0: begin
          tr_kp = $urandom_range(7, 17);
          syn_kp = tr_kp - 4 - int'(broken);
          syn_ki = 24;
        end
        1: begin
          syn_kp = $urandom_range(3, 13);
          tr_kp = syn_kp;
          syn_ki = 2 * syn_kp - 2 - int'(broken);
        end
        2: begin
          tr_kp = 2;
          syn_kp = 2;
          syn_ki = 3;
          mu = $urandom_range(7, 18);
          nu = mu + 6 - int'(broken);
        end
        default: begin
          // NU at 0 turns the rate term off and passes with any MU, a value below 7 fails its range
          tr_kp = 2;
          syn_kp = 2;
          syn_ki = 3;
          mu = $urandom_range(7, 24);
          nu = broken ? 24 : 0;
          if (broken && mu <= 18) nu = mu + 5;
        end
      endcase
      wr(cfg_addr(R_TR_GAIN), (32'(syn_ki) << 24) | (32'(syn_kp) << 16) | (32'(field_get(R_TR_GAIN, 8, m_stage)) << 8) |
                              32'(tr_kp));
      wr(cfg_addr(R_EQ), (m_stage[R_EQ] & 32'h1F00_003F) | (32'(nu) << 16) | (32'(mu) << 8));
      count_before = promotions;
      // the refused write must not change ENABLE either
      apb(1, A_CTRL, {29'd0, 1'b1, 1'b0, !m_enable}, 4'h1, v, err);
      if (err != !rules_ok(m_stage)) fail($sformatf("rule %0d: pslverr %0b", rule, err));
      if (err) begin
        refusals++;
        rd(A_STATUS, v);
        if (v[0]) fail("COMMIT_BUSY set by a refused commit");
      end
      expect_promotion(err, count_before);
      check_read(A_CTRL);
    end
    if (refusals < 9) fail("too few refused commits");

    // the DD rule on fixed sets, so that the random stream of the later tests is kept
    saved_tr_gain = m_stage[R_TR_GAIN];
    saved_mode = m_stage[R_MODE];
    saved_eq = m_stage[R_EQ];
    refusals = 0;
    wr(cfg_addr(R_TR_GAIN), (32'd3 << 24) | (32'd2 << 16) | (32'(field_get(R_TR_GAIN, 8, m_stage)) << 8) | 32'd2);
    wr(cfg_addr(R_MODE), m_stage[R_MODE] & ~32'h10);
    for (int n = 0; n < 7; n++) begin
      int mu_dd;
      int nu;
      mu_dd = (n == 6) ? 7 : 8 + 4 * (n / 2);
      nu = (n == 6) ? 24 : mu_dd + (S > 32 ? 8 : 7) - n % 2;
      wr(cfg_addr(R_EQ), (m_stage[R_EQ] & 32'h0000_003F) | (32'(mu_dd) << 24) | (32'(nu) << 16) | (32'd7 << 8));
      count_before = promotions;
      apb(1, A_CTRL, {29'd0, 1'b1, 1'b0, m_enable}, 4'h1, v, err);
      if (err != !rules_ok(m_stage)) fail($sformatf("DD rule at MU_DD %0d, NU %0d: pslverr %0b", mu_dd, nu, err));
      if (err) refusals++;
      expect_promotion(err, count_before);
    end
    if (refusals != 4) fail($sformatf("%0d refused commits at the DD rule, 4 expected", refusals));
    wr(cfg_addr(R_TR_GAIN), saved_tr_gain);
    wr(cfg_addr(R_MODE), saved_mode);
    wr(cfg_addr(R_EQ), saved_eq);
    wr(A_CTRL, 32'h0, 4'h1);
    wr(A_IRQ_STATUS, 32'h7FF);
  endtask

  // an APB write of SKEW_FRAC around the release of presetn: variant 0 starts its setup phase with the
  // release, 1 has its access phase in the first cycle after it, 2 starts in reset and spans the release,
  // and 3 starts before the reset, which asserts in its access phase
  task automatic write_over_release(input int variant);
    int waits;
    int want_waits;
    @(negedge pclk);
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = cfg_addr(R_SKEW_FRAC);
    pwdata = 32'h1234_5678;
    pstrb = 4'hF;
    if (variant == 0) begin
      presetn = 1;
      @(negedge pclk);
      penable = 1;
      want_waits = 0;
    end else if (variant == 1) begin
      @(negedge pclk);
      presetn = 1;
      penable = 1;
      want_waits = 1;
    end else begin
      @(negedge pclk);
      penable = 1;
      if (variant == 3) begin
        #1;
        presetn = 0;
      end
      repeat ($urandom_range(1, 4)) begin
        @(posedge pclk);
        if (pready) fail("pready high while presetn is asserted");
      end
      @(negedge pclk);
      presetn = 1;
      want_waits = 1;
    end
    waits = 0;
    @(posedge pclk);
    while (!pready && waits < 10) begin
      waits++;
      @(posedge pclk);
    end
    if (pslverr) fail("write over the end of a register reset refused");
    if (waits != want_waits) fail($sformatf("write over a register reset release (variant %0d): %0d wait states", variant, waits));
    @(negedge pclk);
    psel = 0;
    penable = 0;
    release_accesses[variant]++;
  endtask

  // a read of IRQ_STATUS whose access phase is the first pclk cycle after rst_n rises
  task automatic read_at_core_release(input logic [31:0] want);
    @(negedge pclk);
    psel = 1;
    penable = 0;
    pwrite = 0;
    paddr = A_IRQ_STATUS;
    pstrb = 4'h0;
    if (pready !== 1'b1) fail("pready low during a core reset");
    @(negedge pclk);
    rst_n = 1;
    penable = 1;
    @(posedge pclk);
    if (pready !== 1'b1 || pslverr) fail("read in the first cycle after a core reset not completed at once");
    expect_eq("read in the first cycle after a core reset", prdata, want);
    @(negedge pclk);
    psel = 0;
    penable = 0;
    release_accesses[4]++;
  endtask

  // centre faults and per-pilot phase errors in tracking and during acquisition
  task automatic test_center_pherr();
    logic [31:0] set[NREG];
    logic [31:0] v;
    fast_set(set);
    program_set(set);
    commit();
    wait_not_busy();
    wr(A_CTRL, 32'h1, 4'h1);
    wait_state(ST_TRACK, 40000);
    clocks(100);
    wr(A_IRQ_STATUS, 32'h7FF);

    // one word with two pilots over the bound stays below a count of three, a word with three does not
    @(posedge clk);
    pherr_force = 2;
    @(posedge clk);
    pherr_force = 0;
    clocks(20);
    if (ms != ST_TRACK) fail("two pilot errors against a count of three lost tracking");
    clocks(600);
    @(posedge clk);
    pherr_force = 3;
    @(posedge clk);
    pherr_force = 0;
    clocks(5);
    if (ms == ST_TRACK) fail("three pilot errors in one word kept tracking");
    wait_state(ST_TRACK, 40000);
    clocks(100);
    read_cause_and_clear(v);
    if (!v[C_LOSS]) fail("LOSS not raised by pilot errors");

    // a centre fault in tracking is a loss, and its status bit stays until the next lock
    @(posedge clk);
    center_force = 1;
    hold_tr_lock = 1;
    @(posedge clk);
    center_force = 0;
    clocks(5);
    if (ms == ST_TRACK) fail("centre fault kept tracking");
    clocks(200);
    rd(A_STATUS, v);
    if (!v[17]) fail("STATUS.CENTER_FAULT not set");
    hold_tr_lock = 0;
    clocks(100);
    read_cause_and_clear(v);
    if (!v[C_LOSS] || !v[C_CENTER]) fail("LOSS and CENTER not raised by a centre fault in tracking");
    wait_state(ST_TRACK, 40000);
    clocks(100);
    rd(A_STATUS, v);
    if (v[17]) fail("STATUS.CENTER_FAULT not cleared by the next lock");

    // and restarts acquisition without a loss
    wr(A_CTRL, 32'h3, 4'h1);
    wait_state(ST_FREQ, 40000);
    @(posedge clk);
    center_force = 1;
    @(posedge clk);
    center_force = 0;
    clocks(5);
    if (ms >= ST_FREQ) fail("centre fault during acquisition did not restart");
    clocks(100);
    read_cause_and_clear(v);
    if (v[C_LOSS] || !v[C_CENTER]) fail("a centre fault during acquisition raised LOSS or no CENTER");
    wait_state(ST_TRACK, 40000);

    // random faults and pilot errors against the model
    center_rate = 3000;
    pherr_rate = 40;
    clocks(30000);
    center_rate = 0;
    pherr_rate = 0;
    wait_state(ST_TRACK, 40000);
    clocks(100);
    wr(A_IRQ_STATUS, 32'h7FF);
  endtask

  // blind dispersion scan with a tone model, its failure, and a candidate that times out
  task automatic test_scan();
    logic [31:0] set[NREG];
    logic [31:0] v;
    int count_at_start;
    fast_set(set);
    set[R_TONE] = 32'd2000;
    wr(A_CTRL, 32'h0, 4'h1);
    scan_tone = 1;
    for (int n = 0; n < 5; n++) begin
      case (n)
        0: cd_true = CD_MAX;
        1: cd_true = -CD_MAX;
        2: cd_true = 0;
        default: cd_true = $urandom_range(0, 2 * CD_MAX) - CD_MAX;
      endcase
      set[R_CD] = 32'h8000_0000 | (32'($urandom_range(0, 2 * CD_MAX) - CD_MAX) & 32'h0003_FFFF);
      program_set(set);
      commit();
      wait_not_busy();
      wr(A_IRQ_STATUS, 32'h7FF);
      count_at_start = scans_done;
      wr(A_CTRL, 32'h1, 4'h1);
      wait_state(ST_TIMING, 40000);
      wait_state(ST_TRACK, 40000);
      if (scans_done != count_at_start + 1) fail("scan did not complete once");
      if (m_scan_best > cd_true + FINE || m_scan_best < cd_true - FINE)
        fail($sformatf("scan chose %0d ps/nm for %0d ps/nm", m_scan_best, cd_true));
      clocks(100);
      rd(A_MON + 12'h00, v);
      expect_eq("MON_CD after a scan", v, 32'(m_scan_best));
      rd(A_STATUS, v);
      if (v[8]) fail("STATUS.CD_NEG set after a scan");
      read_cause_and_clear(v);
      if (v[C_CD_NEG] || v[C_TIMEOUT]) fail($sformatf("CD_NEG or TIMEOUT raised by a successful scan: 0x%0h", v));
      wr(A_CTRL, 32'h0, 4'h1);
    end

    // the best tone below TONE_MIN fails like a timeout
    count_at_start = scan_failures;
    set[R_TONE] = 32'd60000;
    program_set(set);
    commit();
    wait_not_busy();
    wr(A_CTRL, 32'h1, 4'h1);
    while (scan_failures < count_at_start + 2) clocks(100);
    clocks(100);
    read_cause_and_clear(v);
    if (!v[C_TIMEOUT]) fail("TIMEOUT not raised by a failed scan");

    // a candidate whose cd_ready never comes times out on its own
    set[R_TONE] = 32'd2000;
    program_set(set);
    commit();
    wait_not_busy();
    wr(A_CTRL, 32'h3, 4'h1);
    wait_state(ST_CD_POS, 100);
    clocks(1500);
    hold_cd_ready = 1;
    clocks(600);
    hold_cd_ready = 0;
    wait_state(ST_TRACK, 40000);
    clocks(100);
    read_cause_and_clear(v);
    if (!v[C_TIMEOUT]) fail("TIMEOUT not raised by a stalled candidate");

    set[R_CD] = 32'h0;
    set[R_TONE] = 32'd200;
    program_set(set);
    commit();
    wait_not_busy();
    scan_tone = 0;
    wr(A_CTRL, 32'h3, 4'h1);
    wait_state(ST_TRACK, 40000);
  endtask

  task automatic run_all();
    power_on();
    test_reset_values();
    test_access_types();
    test_ranges();
    test_strobes();
    test_commit();
    test_w1c();
    test_rules();
    test_sequencer();
    test_slope_sign();
    test_center_pherr();
    test_fallback();
    test_scan();
    test_monitors();
    test_resets();
    test_random_mix();
    units_auto = 0;
  endtask

  initial begin
    void'($urandom(5));
    build_fields();
    for (int i = 0; i < nreg; i++) begin
      reg_mask[i] = 0;
      reg_reset[i] = 0;
    end
    foreach (fields[i]) begin
      reg_mask[fields[i].word] |= field_bits(fields[i]);
      reg_reset[fields[i].word] = put_field(fields[i], reg_reset[fields[i].word], fields[i].rst);
    end

    // pclk 100 MHz against clk 384 MHz, then pclk faster than clk
    for (int ratio = 0; ratio < 2; ratio++) begin
      if (ratio == 1) begin
        pclk_half = 2000;
        clk_half = 3333;
      end
      run_all();
      $display("ratio %0d done at %0t: %0d checks, %0d errors", ratio, $time, checks, errors);
    end

    if (resets_in_transfer < 4) fail("too few resets met a transfer in flight");
    if (sign_trials != 14) fail($sformatf("%0d directed sign trials instead of 14", sign_trials));
    if (slope_trials != 54) fail($sformatf("%0d slope sign trials instead of 54", slope_trials));
    if (clear_delays_checked < 4) fail($sformatf("only %0d MON_CLEAR delays timed", clear_delays_checked));
    foreach (release_accesses[i]) if (release_accesses[i] == 0) fail($sformatf("no access of kind %0d at a reset release", i));
    if (errors == 0)
      $display("PASS ctl at S = %0d: %0d checks, %0d promotions, %0d resets during a transfer, %0d restarts meeting a timeout, %0d returns to CMA, %0d restarts after two returns, %0d scans, %0d failed scans, %0d accesses at a reset release, %0d MON_CLEAR delays (%0d of 6 clk edges)",
               S, checks, promotions, resets_in_transfer, restart_timeout_hits, fallbacks_seen, fallback_limit_hits, scans_done, scan_failures,
               release_accesses.sum(), clear_delays_checked, clear_delays_six);
    else $display("FAIL ctl at S = %0d: %0d errors", S, errors);
    $finish;
  end

endmodule
