module tb_ea_sing;

  `include "ea_coef_bench.svh"

  reg check = 1'b0;
  wire singular;

  // the coefficient store alone, re-seeded by the singularity check
  assign reseed = singular;
  assign read_set = 3'd0;
  assign apply_valid = 1'b0;
  assign apply_set = 3'd0;
  assign apply_shift = 5'd0;
  assign apply_generation = '0;
  assign apply_data = '0;

  // the four taps of the eight bins around DC, picked as the adaptation unit does
  localparam integer BINS = 8;
  logic [BINS*4*2*WM_W-1:0] sing_taps;

  always_comb begin
    for (int b = 0; b < BINS; b++) begin
      for (int t = 0; t < 4; t++) begin
        sing_taps[(4*b+t)*2*WM_W+:2*WM_W] =
            taps[(t*NFFT+((b-BINS/2)*(NFFT/32)+NFFT)%NFFT)*2*WM_W+:2*WM_W];
      end
    end
  end

  kb_ea_sing #(
      .SYMS_PER_CLK(SYMS_PER_CLK)
  ) u_sing (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_sing_thresh(8'd32),
      .check(check),
      .taps(sing_taps),
      .singular(singular)
  );

  integer pulses;

  always @(posedge clk) if (rst_n && singular) pulses <= pulses + 1;

  // W from one gradient block, then a V from a second block at the rate step
  task automatic load(input string name);
    seed <= 1'b1;
    @(negedge clk);
    seed <= 1'b0;
    cfg_mu <= 5'd6;
    cfg_nu <= 5'd0;
    repeat (70) @(negedge clk);
    $readmemh({dir, "/load_", name, ".hex"}, load_w);
    for (int i = 0; i < WORDS; i++) grad[GRAD_W*i+:GRAD_W] = load_w[i];
    grad_valid <= 1'b1;
    @(negedge clk);
    grad_valid <= 1'b0;
    cfg_mu <= 5'd24;
    cfg_nu <= 5'd24;
    repeat (2) @(negedge clk);
    grad_valid <= 1'b1;
    @(negedge clk);
    grad_valid <= 1'b0;
    @(negedge clk);
  endtask

  initial begin
    integer fd;
    integer out;
    string name;
    logic [GEN_W-1:0] gen_before;

    if (!$value$plusargs("vecdir=%s", dir)) $fatal(1, "no +vecdir");
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    fd = $fopen({dir, "/cases.txt"}, "r");
    out = $fopen({dir, "/results.txt"}, "w");
    while ($fscanf(fd, "%s", name) == 1) begin
      load(name);
      dump({"before_", name});
      gen_before = generation;
      pulses = 0;
      check <= 1'b1;
      @(negedge clk);
      check <= 1'b0;
      repeat (30) @(negedge clk);
      dump({"after_", name});
      $display("%s: %0d singular pulses, generation advanced by %0d", name, pulses,
               generation - gen_before);
      $fwrite(out, "%s %0d %0d\n", name, pulses, generation - gen_before);
    end
    $fclose(fd);
    $fclose(out);
    $display("PASS");
    $finish;
  end

endmodule
