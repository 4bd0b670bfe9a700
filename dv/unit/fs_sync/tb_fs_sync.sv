`timescale 1ns / 1ps
module tb_fs_sync;

  localparam int S = 32;
  localparam int SYM_W = 12;
  localparam int WORD_W = S * 2 * SYM_W;
  localparam int MAX_WORDS = 1024;
  localparam int MAX_SYMS = 12 * 64 * S;
  localparam int FS_LAT = 7;
  localparam int INV_LAT = 1;
  localparam int LOOP_LAT = 3;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  logic seq_fs_en;
  logic ctl_epoch;
  logic [8:0] cfg_pilot_k;
  logic [11:0] cfg_sf_words;
  logic [6:0] cfg_train_words;
  logic [3:0] cfg_fs_miss;
  logic [3:0] cfg_fs_hits;
  logic [7:0] cfg_fs_thresh;
  logic eq_valid;
  logic [WORD_W-1:0] eq_x;
  logic [WORD_W-1:0] eq_y;
  wire fs_valid, fs_sof, fs_epoch, fs_lock, fs_train_word, fs_swap, fs_conj_x, fs_conj_y;
  wire signed [6:0] fs_skew;
  wire [WORD_W-1:0] fs_x, fs_y;
  wire [S*2-1:0] fs_tag, fs_ref_x, fs_ref_y;
  logic cpr_dd_valid;
  logic [WORD_W-1:0] cpr_dd_x, cpr_dd_y;
  wire fs_dd_valid;
  wire [WORD_W-1:0] fs_dd_x, fs_dd_y;

  kb_fs #(.SYMS_PER_CLK(S)) dut (.*);

  // stimulus and expected values
  logic [WORD_W-1:0] eq0_mem[MAX_WORDS];
  logic [WORD_W-1:0] eq1_mem[MAX_WORDS];
  logic [23:0] exp0_mem[MAX_SYMS];
  logic [23:0] exp1_mem[MAX_SYMS];
  logic [7:0] tag_mem[4096 * S];
  logic [31:0] param[18];
  logic [31:0] ncases[1];
  string vecdir;
  int errors = 0;

  // loop the decisions back with a fixed delay
  logic [LOOP_LAT-1:0] loop_v;
  logic [WORD_W-1:0] loop_x[LOOP_LAT];
  logic [WORD_W-1:0] loop_y[LOOP_LAT];
  always @(posedge clk) begin
    loop_v <= {loop_v[LOOP_LAT-2:0], fs_valid};
    loop_x[0] <= fs_x;
    loop_y[0] <= fs_y;
    for (int i = 1; i < LOOP_LAT; i++) begin
      loop_x[i] <= loop_x[i-1];
      loop_y[i] <= loop_y[i-1];
    end
  end
  assign cpr_dd_valid = loop_v[LOOP_LAT-1];
  assign cpr_dd_x = loop_x[LOOP_LAT-1];
  assign cpr_dd_y = loop_y[LOOP_LAT-1];

  // the promotion that kb_ctl makes on fs_train_word
  always @(posedge clk) if (fs_train_word) ctl_epoch <= ~ctl_epoch;

  // history of equalizer words for the round trip check
  localparam int HIST = 64;
  logic [WORD_W-1:0] hist_x[HIST];
  logic [WORD_W-1:0] hist_y[HIST];
  logic hist_v[HIST];
  int cycle = 0;
  always @(posedge clk) begin
    hist_x[cycle%HIST] <= eq_x;
    hist_y[cycle%HIST] <= eq_y;
    hist_v[cycle%HIST] <= eq_valid;
    cycle <= cycle + 1;
  end

  // equalizer words by count, for the round trip with idle clocks
  logic [WORD_W-1:0] word_hist_x[HIST];
  logic [WORD_W-1:0] word_hist_y[HIST];
  int eq_count = 0;
  int dd_index = -1;
  always @(posedge clk) begin
    if (eq_valid) begin
      word_hist_x[eq_count%HIST] <= eq_x;
      word_hist_y[eq_count%HIST] <= eq_y;
      eq_count <= eq_count + 1;
    end
  end

  // checker state per case
  int synced, idx, checked, dd_checked, lock_cycle, lost_word, word_in, first_lock_word;
  int lock_skew, skew_errors;
  int sfs, train_words, n_sf, gap;
  logic last_epoch;
  logic epoch_seen;
  int train_word_at;

  function automatic logic [1:0] lane2(input logic [S*2-1:0] v, input int i);
    return v[2*i+:2];
  endfunction

  always @(posedge clk) begin
    if (rst_n && fs_valid) begin
      // the first word after lock must already be a correct word of some superframe
      if (!synced && lost_word == 0) begin
        for (int base = 0; base < n_sf * sfs && !synced; base += S) begin
          bit ok;
          ok = 1;
          for (int i = 0; i < S; i++) begin
            if (fs_x[24*i+:24] !== exp0_mem[base+i] || fs_y[24*i+:24] !== exp1_mem[base+i]) ok = 0;
          end
          if (ok) begin
            synced = 1;
            idx = base;
          end
        end
        if (!synced) begin
          $display("first word after lock matches no superframe position");
          errors++;
          synced = 1;
          idx = n_sf * sfs;
        end
      end
      if (synced && lost_word == 0 && idx < n_sf * sfs) begin
        for (int i = 0; i < S; i++) begin
          logic [7:0] t;
          t = tag_mem[(idx%sfs)+i];
          if (fs_x[24*i+:24] !== exp0_mem[idx+i] || fs_y[24*i+:24] !== exp1_mem[idx+i]) begin
            if (errors < 10) $display("data mismatch idx %0d lane %0d", idx, i);
            errors++;
          end
          if (lane2(fs_tag, i) !== t[1:0] || lane2(fs_ref_x, i) !== t[3:2]
              || lane2(fs_ref_y, i) !== t[5:4]) begin
            if (errors < 10)
              $display("tag mismatch pos %0d lane %0d: %0d %0d %0d expected %02x", idx % sfs, i,
                       lane2(fs_tag, i), lane2(fs_ref_x, i), lane2(fs_ref_y, i), t);
            errors++;
          end
        end
        if (fs_sof !== (idx % sfs == 0)) begin
          $display("sof mismatch at %0d", idx);
          errors++;
        end
        if (fs_sof && train_word_at != cycle - 2) begin
          $display("fs_train_word not two clocks ahead of the superframe start");
          errors++;
        end
        if (epoch_seen && (fs_epoch != last_epoch) != fs_sof) begin
          $display("epoch changed off the superframe start at %0d", idx);
          errors++;
        end
        checked++;
        idx += S;
      end
      last_epoch = fs_epoch;
      epoch_seen = 1;
    end
    if (fs_train_word) train_word_at = cycle;
    // round trip through the decision path
    if (rst_n && fs_dd_valid) begin
      int back;
      back = (cycle - (FS_LAT + LOOP_LAT + INV_LAT + 2) + HIST) % HIST;
      // each returned word is the next equalizer word in order
      if (dd_index < 0) begin
        for (int j = eq_count - 1; j >= eq_count - HIST + 1 && j >= 0 && dd_index < 0; j--) begin
          if (fs_dd_x === word_hist_x[j%HIST] && fs_dd_y === word_hist_y[j%HIST]) dd_index = j;
        end
        if (dd_index < 0) begin
          $display("decision word matches no recent equalizer word at cycle %0d", cycle);
          errors++;
        end
      end else begin
        dd_index++;
        if (fs_dd_x !== word_hist_x[dd_index%HIST] || fs_dd_y !== word_hist_y[dd_index%HIST]) begin
          if (errors < 10) $display("decision word out of order at cycle %0d", cycle);
          errors++;
        end
      end
      if (gap == 0) begin
        if (fs_dd_x !== hist_x[back] || fs_dd_y !== hist_y[back]) begin
          if (errors < 10) $display("decision path mismatch at cycle %0d, locked at %0d", cycle, lock_cycle);
          errors++;
        end
      end
      dd_checked++;
    end
    if (rst_n && fs_lock && lock_cycle == 0) lock_cycle = cycle;
    if (rst_n && fs_lock && first_lock_word < 0) begin
      first_lock_word = word_in;
      lock_skew = fs_skew;
    end
    if (rst_n && !fs_lock && fs_skew != 0 && skew_errors++ < 4) begin
      $display("fs_skew %0d while unlocked at cycle %0d", fs_skew, cycle);
      errors++;
    end
    if (rst_n && !fs_lock && lock_cycle > 0 && lost_word == 0) begin
      lost_word = word_in;
      synced = 0;
      dd_index = -1;
    end
  end

  task automatic run_case(input int c);
    string name;
    int words, reset_word;
    name = $sformatf("%s/case%0d", vecdir, c);
    $readmemh({name, "_param.hex"}, param);
    $readmemh({name, "_eq0.hex"}, eq0_mem);
    $readmemh({name, "_eq1.hex"}, eq1_mem);
    $readmemh({name, "_exp0.hex"}, exp0_mem);
    $readmemh({name, "_exp1.hex"}, exp1_mem);
    $readmemh({name, "_tag.hex"}, tag_mem);
    cfg_sf_words = param[0];
    cfg_train_words = param[1];
    cfg_pilot_k = param[2];
    words = param[3];
    n_sf = param[4];
    cfg_fs_hits = param[8];
    cfg_fs_miss = param[9];
    cfg_fs_thresh = param[10];
    reset_word = param[13];
    seq_fs_en = param[14][0];
    gap = param[15];
    sfs = param[0] * S;
    train_words = param[1];
    synced = 0;
    dd_index = -1;
    checked = 0;
    dd_checked = 0;
    lock_cycle = 0;
    first_lock_word = -1;
    lock_skew = 0;
    lost_word = 0;
    epoch_seen = 0;
    // the first word already sits on the bus, not yet valid, while reset is held
    eq_valid = 0;
    eq_x = eq0_mem[0];
    eq_y = eq1_mem[0];
    rst_n = 0;
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1;
    word_in = 0;
    while (word_in < words) begin
      @(posedge clk);
      #0.2;
      if (reset_word != 0 && word_in == reset_word) begin
        // reset in mid-traffic, the case then acquires again
        rst_n = 0;
        #0.5 rst_n = 1;
        synced = 0;
        dd_index = -1;
        lock_cycle = 0;
        epoch_seen = 0;
        reset_word = 0;
      end
      if (gap != 0 && (cycle % gap) == 0) begin
        eq_valid = 0;
      end else begin
        eq_valid = 1;
        eq_x = eq0_mem[word_in];
        eq_y = eq1_mem[word_in];
        word_in++;
      end
    end
    @(posedge clk);
    #0.2 eq_valid = 0;
    repeat (20) @(posedge clk);
    if (param[14] == 0) begin
      if (lock_cycle != 0) begin
        $display("case %0d: locked while disabled", c);
        errors++;
      end
    end else begin
      if (checked < 2 * param[0]) begin
        $display("case %0d: only %0d words checked", c, checked);
        errors++;
      end
      if (fs_swap !== param[5][0] || fs_conj_x !== param[6][0] || fs_conj_y !== param[7][0]) begin
        $display("case %0d: swap %0d conj %0d %0d", c, fs_swap, fs_conj_x, fs_conj_y);
        errors++;
      end
      if (param[11] != 0 && (lost_word < param[11] || lost_word > param[12])) begin
        $display("case %0d: lock lost at word %0d, expected %0d to %0d", c, lost_word, param[11],
                 param[12]);
        errors++;
      end
      if (first_lock_word >= 0 && first_lock_word < param[16]) begin
        $display("case %0d: locked after %0d words, before both streams could lock (%0d)", c,
                 first_lock_word, param[16]);
        errors++;
      end
      if (first_lock_word >= 0 && lock_skew != $signed(param[17])) begin
        $display("case %0d: fs_skew %0d at lock, expected %0d", c, lock_skew, $signed(param[17]));
        errors++;
      end
      if (param[11] == 0 && lost_word != 0) begin
        $display("case %0d: lock lost at word %0d", c, lost_word);
        errors++;
      end
    end
    $display("case %0d: lock after %0d words (earliest %0d), skew %0d, %0d words checked, %0d decision words, errors so far %0d",
             c, first_lock_word, param[16], lock_skew, checked, dd_checked, errors);
  endtask

  initial begin
    ctl_epoch = 0;
    seq_fs_en = 0;
    eq_valid = 0;
    if (!$value$plusargs("vecdir=%s", vecdir)) vecdir = ".";
    $readmemh({vecdir, "/cases.hex"}, ncases);
    for (int c = 0; c < ncases[0]; c++) run_case(c);
    if (errors == 0) $display("PASS fs_sync");
    else $display("FAIL fs_sync: %0d errors", errors);
    $finish;
  end

endmodule
