module tb_round_sat;

  int errors = 0;
  int checks = 0;

  // reference: round half up, then clamp to the output range
  function automatic longint model(longint value, int shift, int out_w, output bit sat);
    longint rounded;
    longint max_out;
    longint min_out;
    rounded = (shift > 0) ? ((value + (64'sd1 <<< (shift - 1))) >>> shift) : value;
    max_out = (64'sd1 <<< (out_w - 1)) - 1;
    min_out = -(64'sd1 <<< (out_w - 1));
    sat = 1'b0;
    if (rounded > max_out) begin
      rounded = max_out;
      sat = 1'b1;
    end else if (rounded < min_out) begin
      rounded = min_out;
      sat = 1'b1;
    end
    return rounded;
  endfunction

  task automatic compare(string name, longint din, longint dout, bit sat, int in_w, int out_w,
                         int shift);
    longint expect_value;
    bit expect_sat;
    expect_value = model(din, shift, out_w, expect_sat);
    checks++;
    if (dout != expect_value || sat != expect_sat) begin
      errors++;
      if (errors <= 10)
        $display("mismatch %s: din %0d dout %0d sat %0d, expected %0d sat %0d", name, din, dout,
                 sat, expect_value, expect_sat);
    end
  endtask

  // exhaustive cases
  `define KB_ROUND_CASE(NAME, IW, OW, SH) \
    logic [IW-1:0] NAME``_din; \
    wire [OW-1:0] NAME``_dout; \
    wire NAME``_sat; \
    kb_round_sat #(.IN_W(IW), .OUT_W(OW), .SHIFT(SH)) u_``NAME ( \
        .din(NAME``_din), .dout(NAME``_dout), .sat(NAME``_sat)); \
    task automatic run_``NAME(); \
      for (longint v = 0; v < (64'sd1 << IW); v++) begin \
        NAME``_din = v[IW-1:0]; \
        #1; \
        compare(`"NAME`", longint'($signed(NAME``_din)), longint'($signed(NAME``_dout)), \
                NAME``_sat, IW, OW, SH); \
      end \
    endtask

  `KB_ROUND_CASE(narrow, 12, 6, 4)
  `KB_ROUND_CASE(noshift, 10, 8, 0)
  `KB_ROUND_CASE(onebit, 17, 16, 1)
  `KB_ROUND_CASE(widen, 6, 8, 2)
  `KB_ROUND_CASE(same, 8, 8, 3)

  // random wide case, corners first
  logic [32:0] wide_din;
  wire [15:0] wide_dout;
  wire wide_sat;

  kb_round_sat #(
      .IN_W (33),
      .OUT_W(16),
      .SHIFT(15)
  ) u_wide (
      .din (wide_din),
      .dout(wide_dout),
      .sat (wide_sat)
  );

  task automatic run_wide();
    longint corners[$];
    longint half = 64'sd1 <<< 14;
    longint top = 64'sd32767 <<< 15;
    corners = '{0, 1, -1, half - 1, half, -half, -half - 1, top + half - 1, top + half,
                -(64'sd32768 <<< 15) - half, -(64'sd32768 <<< 15) - half - 1,
                (64'sd1 <<< 32) - 1, -(64'sd1 <<< 32)};
    foreach (corners[i]) begin
      wide_din = corners[i][32:0];
      #1;
      compare("wide", longint'($signed(wide_din)), longint'($signed(wide_dout)), wide_sat, 33, 16,
              15);
    end
    for (int i = 0; i < 200000; i++) begin
      wide_din = {$urandom, $urandom};
      // bias half the draws towards the saturation edges
      if (i % 2 == 1) wide_din = 33'($signed({$urandom} % 33'd4194304) - 33'sd2097152) + (i % 4 == 1 ? 33'(top) : -33'(top));
      #1;
      compare("wide", longint'($signed(wide_din)), longint'($signed(wide_dout)), wide_sat, 33, 16,
              15);
    end
  endtask

  initial begin
    run_narrow();
    run_noshift();
    run_onebit();
    run_widen();
    run_same();
    run_wide();
    if (errors == 0) $display("PASS round_sat: %0d checks", checks);
    else $display("FAIL round_sat: %0d of %0d checks wrong", errors, checks);
    $finish;
  end

endmodule
