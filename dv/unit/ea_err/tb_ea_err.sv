module tb_ea_err;

  `include "kb_widths.vh"

  localparam integer ERR_W = 16;
  localparam integer LATENCY = 4;
  localparam integer MAX_VECTORS = 8192;

  reg clk = 1'b0;
  reg [1:0] cfg_format = 2'd0;
  reg rde = 1'b0;
  reg [2*SYM_W-1:0] sym = '0;
  wire [2*ERR_W-1:0] err;
  wire sat;

  always #1 clk = ~clk;

  kb_ea_err #(
      .ERR_W(ERR_W),
      .ERR_FRAC(11)
  ) dut (
      .clk(clk),
      .cfg_format(cfg_format),
      .rde(rde),
      .sym(sym),
      .err(err),
      .sat(sat)
  );

  integer fmt_v [0:MAX_VECTORS-1];
  integer rde_v [0:MAX_VECTORS-1];
  integer re_v  [0:MAX_VECTORS-1];
  integer im_v  [0:MAX_VECTORS-1];
  integer exp_re[0:MAX_VECTORS-1];
  integer exp_im[0:MAX_VECTORS-1];

  initial begin
    string  dir;
    integer fd;
    integer count;
    integer errors;
    integer checked;
    integer sat_seen;

    if (!$value$plusargs("vecdir=%s", dir)) $fatal(1, "no +vecdir");
    fd = $fopen({dir, "/vectors.txt"}, "r");
    if ($fscanf(fd, "%d", count) != 1) $fatal(1, "bad vectors.txt");
    for (int n = 0; n < count; n++) begin
      if ($fscanf(
              fd, "%d %d %d %d %d %d", fmt_v[n], rde_v[n], re_v[n], im_v[n], exp_re[n], exp_im[n]
          ) != 6)
        $fatal(1, "bad vector %0d", n);
    end
    $fclose(fd);

    errors   = 0;
    checked  = 0;
    sat_seen = 0;
    for (int n = 0; n < count + LATENCY; n++) begin
      // the format and mode are static in use, so they are applied with the symbol's second stage
      if (n < count) sym <= {im_v[n][SYM_W-1:0], re_v[n][SYM_W-1:0]};
      if (n >= 1 && n - 1 < count) begin
        cfg_format <= fmt_v[n-1][1:0];
        rde <= rde_v[n-1][0];
      end
      @(posedge clk);
      #0;
      if (n >= LATENCY) begin
        integer k;
        logic signed [ERR_W-1:0] got_re;
        logic signed [ERR_W-1:0] got_im;
        k = n - LATENCY;
        got_re = err[ERR_W-1:0];
        got_im = err[2*ERR_W-1:ERR_W];
        checked++;
        if (sat) sat_seen++;
        if (got_re != exp_re[k] || got_im != exp_im[k]) begin
          if (errors < 10)
            $display(
                "vector %0d fmt %0d rde %0d y (%0d,%0d): got (%0d,%0d) expected (%0d,%0d)",
                k,
                fmt_v[k],
                rde_v[k],
                re_v[k],
                im_v[k],
                got_re,
                got_im,
                exp_re[k],
                exp_im[k]
            );
          errors++;
        end
      end
    end
    $display("%0d errors checked, %0d mismatches, %0d saturated", checked, errors, sat_seen);
    if (errors == 0 && checked == count && sat_seen > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
