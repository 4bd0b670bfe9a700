`timescale 1ns / 1ps
module tb_tr_farrow;
  localparam int S = 32;
  localparam int SPC = 2 * S;
  localparam int BUS = 2 * 12 * SPC;
  localparam int MAXW = 256;

  logic clk = 0;
  logic rst_n = 0;
  logic in_valid = 0;
  logic [BUS-1:0] in_x, in_y;
  logic signed [15:0] delay = 0;
  logic out_valid;
  logic [BUS-1:0] out_x, out_y;
  logic sat;

  always #1.3 clk = ~clk;

  kb_tr_farrow #(
      .SYMS_PER_CLK(S),
      .SAMP_WIDTH(12),
      .MU_WIDTH(16)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_x(in_x),
      .in_y(in_y),
      .delay(delay),
      .out_valid(out_valid),
      .out_x(out_x),
      .out_y(out_y),
      .sat(sat)
  );

  logic [15:0] delay_mem[MAXW];
  logic [BUS-1:0] x_mem[MAXW], y_mem[MAXW], ex_mem[MAXW], ey_mem[MAXW];
  bit check_mem[MAXW], sat_mem[MAXW];
  int nwords;
  int errors = 0;
  int compared = 0;
  int out_word = 0;
  int sat_words = 0;
  bit sat_expected = 0;
  bit sat_pending = 0;
  string vecdir;

  initial begin
    int fd, c, s;
    if (!$value$plusargs("vecdir=%s", vecdir)) vecdir = ".";
    fd = $fopen({vecdir, "/count.txt"}, "r");
    void'($fscanf(fd, "%d", nwords));
    $fclose(fd);
    if (nwords > MAXW) $fatal(1, "too many words");
    fd = $fopen({vecdir, "/stim.hex"}, "r");
    for (int w = 0; w < nwords; w++)
    void'($fscanf(fd, "%h %h %h", delay_mem[w], x_mem[w], y_mem[w]));
    $fclose(fd);
    fd = $fopen({vecdir, "/expect.hex"}, "r");
    for (int w = 0; w < nwords; w++) begin
      void'($fscanf(fd, "%d %d %h %h", c, s, ex_mem[w], ey_mem[w]));
      check_mem[w] = c != 0;
      sat_mem[w]   = s != 0;
    end
    $fclose(fd);

    repeat (3) @(posedge clk);
    rst_n <= 1;
    for (int w = 0; w < nwords; w++) begin
      @(posedge clk);
      in_valid <= 1;
      in_x <= x_mem[w];
      in_y <= y_mem[w];
      delay <= delay_mem[w];
      // a gap in the input must not disturb the history
      if (w == 30) begin
        @(posedge clk);
        in_valid <= 0;
        in_x <= '0;
        in_y <= '0;
      end
    end
    @(posedge clk);
    in_valid <= 0;
    repeat (10) @(posedge clk);
    if (out_word != nwords) begin
      $display("output words %0d, expected %0d", out_word, nwords);
      errors++;
    end
    if (sat_words == 0) begin
      $display("saturation never flagged");
      errors++;
    end
    if (errors == 0 && compared > 0)
      $display("PASS tr_farrow: %0d words bit-exact, %0d saturated", compared, sat_words);
    else $display("FAIL tr_farrow: %0d errors in %0d compared", errors, compared);
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // sat follows its word by one clock
      if (sat_pending && sat !== sat_expected) begin
        errors++;
        $display("word %0d sat %b, expected %b", out_word - 1, sat, sat_expected);
      end
      if (sat_pending && sat) sat_words++;
      sat_pending <= 0;
      if (out_valid) begin
        if (check_mem[out_word]) begin
          compared++;
          if (out_x !== ex_mem[out_word] || out_y !== ey_mem[out_word]) begin
            errors++;
            if (errors < 4)
              $display(
                  "word %0d mismatch delay %0d\n got %h\n exp %h",
                  out_word,
                  $signed(
                      delay_mem[out_word]
                  ),
                  out_x,
                  ex_mem[out_word]
              );
          end
        end
        sat_expected <= sat_mem[out_word];
        sat_pending  <= check_mem[out_word];
        out_word++;
      end
    end
  end
endmodule
