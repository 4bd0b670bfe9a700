module tb_cmul;

  localparam int LATENCY = 2;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  int errors = 0;
  int checks = 0;
  int saturated = 0;

  // reference: exact complex product, round half up, clamp
  function automatic longint round_clamp(longint value, int shift, int out_w, inout bit sat);
    longint rounded;
    longint max_out = (64'sd1 <<< (out_w - 1)) - 1;
    longint min_out = -(64'sd1 <<< (out_w - 1));
    rounded = (shift > 0) ? ((value + (64'sd1 <<< (shift - 1))) >>> shift) : value;
    if (rounded > max_out) begin
      sat = 1'b1;
      return max_out;
    end
    if (rounded < min_out) begin
      sat = 1'b1;
      return min_out;
    end
    return rounded;
  endfunction

  // one instance per parameter set, each with its own expected-value pipeline
  `define KB_CMUL_CASE(NAME, AW, BW, PW, SH) \
    logic signed [AW-1:0] NAME``_a_re, NAME``_a_im; \
    logic signed [BW-1:0] NAME``_b_re, NAME``_b_im; \
    wire [PW-1:0] NAME``_p_re, NAME``_p_im; \
    wire NAME``_sat; \
    longint NAME``_expect_re[LATENCY]; \
    longint NAME``_expect_im[LATENCY]; \
    bit NAME``_expect_sat[LATENCY]; \
    bit NAME``_live[LATENCY]; \
    kb_cmul #(.A_W(AW), .B_W(BW), .P_W(PW), .SHIFT(SH)) u_``NAME ( \
        .clk(clk), .a_re(NAME``_a_re), .a_im(NAME``_a_im), .b_re(NAME``_b_re), \
        .b_im(NAME``_b_im), .p_re(NAME``_p_re), .p_im(NAME``_p_im), .sat(NAME``_sat)); \
    task automatic drive_``NAME(longint ar, longint ai, longint br, longint bi, bit live); \
      bit sat = 1'b0; \
      NAME``_a_re <= ar[AW-1:0]; \
      NAME``_a_im <= ai[AW-1:0]; \
      NAME``_b_re <= br[BW-1:0]; \
      NAME``_b_im <= bi[BW-1:0]; \
      for (int k = LATENCY - 1; k > 0; k--) begin \
        NAME``_expect_re[k] = NAME``_expect_re[k-1]; \
        NAME``_expect_im[k] = NAME``_expect_im[k-1]; \
        NAME``_expect_sat[k] = NAME``_expect_sat[k-1]; \
        NAME``_live[k] = NAME``_live[k-1]; \
      end \
      NAME``_expect_re[0] = round_clamp(ar * br - ai * bi, SH, PW, sat); \
      NAME``_expect_im[0] = round_clamp(ar * bi + ai * br, SH, PW, sat); \
      NAME``_expect_sat[0] = sat; \
      NAME``_live[0] = live; \
    endtask \
    task automatic check_``NAME(); \
      if (NAME``_live[LATENCY-1]) begin \
        checks++; \
        if (NAME``_expect_sat[LATENCY-1]) saturated++; \
        if (longint'($signed(NAME``_p_re)) != NAME``_expect_re[LATENCY-1] || \
            longint'($signed(NAME``_p_im)) != NAME``_expect_im[LATENCY-1] || \
            NAME``_sat != NAME``_expect_sat[LATENCY-1]) begin \
          errors++; \
          if (errors <= 10) \
            $display("mismatch %s: got (%0d, %0d) sat %0d, expected (%0d, %0d) sat %0d", `"NAME`", \
                     $signed(NAME``_p_re), $signed(NAME``_p_im), NAME``_sat, \
                     NAME``_expect_re[LATENCY-1], NAME``_expect_im[LATENCY-1], \
                     NAME``_expect_sat[LATENCY-1]); \
        end \
      end \
    endtask

  `KB_CMUL_CASE(fft, 16, 16, 16, 15)
  `KB_CMUL_CASE(odd, 12, 10, 14, 8)
  `KB_CMUL_CASE(full, 16, 16, 33, 0)

  function automatic longint pick(int width, int index);
    longint lo = -(64'sd1 <<< (width - 1));
    longint hi = (64'sd1 <<< (width - 1)) - 1;
    case (index)
      0: return lo;
      1: return lo + 1;
      2: return -1;
      3: return 0;
      4: return 1;
      default: return hi;
    endcase
  endfunction

  function automatic longint draw(int width);
    longint value = longint'($urandom) & ((64'sd1 <<< width) - 1);
    return value - (64'sd1 <<< (width - 1));
  endfunction

  task automatic step(longint ar, longint ai, longint br, longint bi, longint cr, longint ci,
                      longint dr, longint di);
    drive_fft(ar, ai, br, bi, 1'b1);
    drive_odd(cr, ci, dr, di, 1'b1);
    drive_full(ar, ai, br, bi, 1'b1);
    @(posedge clk);
    #0.5;
    check_fft();
    check_odd();
    check_full();
  endtask

  initial begin
    for (int k = 0; k < LATENCY; k++) begin
      fft_live[k] = 0;
      odd_live[k] = 0;
      full_live[k] = 0;
    end

    // every corner combination
    for (int i = 0; i < 1296; i++) begin
      step(pick(16, i % 6), pick(16, (i / 6) % 6), pick(16, (i / 36) % 6), pick(16, i / 216),
           pick(12, i % 6), pick(12, (i / 6) % 6), pick(10, (i / 36) % 6), pick(10, i / 216));
    end

    // random operands
    for (int i = 0; i < 100000; i++) begin
      step(draw(16), draw(16), draw(16), draw(16), draw(12), draw(12), draw(10), draw(10));
    end

    // flush
    for (int i = 0; i < LATENCY; i++) begin
      drive_fft(0, 0, 0, 0, 1'b0);
      drive_odd(0, 0, 0, 0, 1'b0);
      drive_full(0, 0, 0, 0, 1'b0);
      @(posedge clk);
      #0.5;
      check_fft();
      check_odd();
      check_full();
    end

    if (errors == 0 && saturated > 0)
      $display("PASS cmul: %0d checks, %0d saturated", checks, saturated);
    else $display("FAIL cmul: %0d of %0d checks wrong, %0d saturated", errors, checks, saturated);
    $finish;
  end

endmodule
