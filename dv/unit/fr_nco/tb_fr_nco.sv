`timescale 1ns / 1ps
module tb_fr_nco;

  localparam int S = 32;
  localparam int NCO_W = 32;
  localparam int CLOCKS = 3000;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  logic clear;
  logic signed [NCO_W-1:0] freq;
  logic word_valid;
  wire [S*NCO_W-1:0] lane_phase;

  kb_fr_nco #(.SYMS_PER_CLK(S)) dut (.*);

  logic [NCO_W+11:0] stim[CLOCKS];
  logic [S*NCO_W-1:0] expect_mem[CLOCKS];
  logic [31:0] count[2];
  string vecdir;
  int errors = 0;
  int seen = 0;
  logic check_next = 0;

  always @(posedge clk) begin
    if (check_next) begin
      if (lane_phase !== expect_mem[seen]) begin
        if (errors < 5)
          for (int i = 0; i < S; i++)
            if (lane_phase[NCO_W*i+:NCO_W] !== expect_mem[seen][NCO_W*i+:NCO_W])
              $display("word %0d lane %0d: %08x expected %08x", seen, i, lane_phase[NCO_W*i+:NCO_W],
                       expect_mem[seen][NCO_W*i+:NCO_W]);
        errors++;
      end
      seen++;
    end
  end

  initial begin
    int fd, code;
    logic [31:0] f;
    logic v, c, r;
    if (!$value$plusargs("vecdir=%s", vecdir)) vecdir = ".";
    $readmemh({vecdir, "/count.hex"}, count);
    $readmemh({vecdir, "/expect.hex"}, expect_mem);
    fd = $fopen({vecdir, "/stim.hex"}, "r");
    clear = 0;
    word_valid = 0;
    freq = 0;
    repeat (2) @(posedge clk);
    #0.2 rst_n = 1;
    for (int t = 0; t < count[0]; t++) begin
      code = $fscanf(fd, "%h %h %h %h\n", f, v, c, r);
      freq = f;
      word_valid = v;
      clear = c;
      rst_n = !r;
      @(posedge clk);
      #0.2;
      check_next = v && !r;
    end
    word_valid = 0;
    @(posedge clk);
    #0.2 check_next = 0;
    @(posedge clk);
    if (seen != count[1]) begin
      $display("checked %0d words, expected %0d", seen, count[1]);
      errors++;
    end
    if (errors == 0) $display("PASS fr_nco: %0d words bit-exact", seen);
    else $display("FAIL fr_nco: %0d errors", errors);
    $finish;
  end

endmodule
