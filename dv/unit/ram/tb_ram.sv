module ram_case #(
    parameter int AW = 6,
    parameter int DW = 40,
    parameter int SEED = 7
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int DEPTH = 1 << AW;
  localparam int CYCLES = 20000;

  logic we;
  logic [AW-1:0] waddr;
  logic [DW-1:0] wdata;
  logic re;
  logic [AW-1:0] raddr;
  logic [DW-1:0] rdata;

  logic [DW-1:0] model[DEPTH];
  logic model_valid[DEPTH];
  int checks;

  kb_ram_1r1w #(
      .AW(AW),
      .DW(DW)
  ) dut (
      .clk(clk),
      .we(we),
      .waddr(waddr),
      .wdata(wdata),
      .re(re),
      .raddr(raddr),
      .rdata(rdata)
  );

  function automatic logic [DW-1:0] random_word();
    logic [DW+31:0] word;
    word = '0;
    for (int k = 0; k < DW; k += 32) word = {word[DW-1:0], $urandom()};
    return word[DW-1:0];
  endfunction

  initial begin
    int seed_value;
    logic hold_known;
    logic [DW-1:0] hold_data;
    seed_value = SEED;
    seed_value = $urandom(seed_value);
    done = 0;
    errors = 0;
    checks = 0;
    for (int i = 0; i < DEPTH; i++) model_valid[i] = 1'b0;
    we = 0;
    re = 0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    hold_known = 0;
    hold_data = '0;
    @(negedge clk);

    // fill every word, then random traffic with collisions
    for (int i = 0; i < DEPTH; i++) begin
      we = 1;
      waddr = i[AW-1:0];
      wdata = random_word();
      re = 0;
      @(posedge clk);
      model[i] = wdata;
      model_valid[i] = 1;
      @(negedge clk);
    end

    for (int n = 0; n < CYCLES; n++) begin
      we = ($urandom_range(0, 3) != 0);
      waddr = $urandom() % DEPTH;
      wdata = random_word();
      re = ($urandom_range(0, 3) != 0);
      raddr = (n % 5 == 0) ? waddr : $urandom() % DEPTH;
      // the read samples the old word when it meets a write to the same address
      if (re) begin
        hold_known = model_valid[raddr];
        hold_data = model[raddr];
      end
      @(posedge clk);
      if (we) begin
        model[waddr] = wdata;
        model_valid[waddr] = 1;
      end
      @(negedge clk);
      if (hold_known) begin
        checks++;
        if (rdata !== hold_data) begin
          errors++;
          if (errors < 10)
            $display("mismatch %0dx%0d at cycle %0d: got %h expected %h", DEPTH, DW, n, rdata,
                     hold_data);
        end
      end
    end

    if (checks <= CYCLES / 2) errors++;
    $display("ram %0dx%0d: %0d errors in %0d reads", DEPTH, DW, errors, checks);
    done = 1;
  end

endmodule

module tb_ram;

  logic clk = 0;
  logic [1:0] done;
  int errors[2];

  always #5 clk = ~clk;

  // flops at 64 x 40 bits, one 128 x 64 register file macro
  ram_case #(
      .AW  (6),
      .DW  (40),
      .SEED(7)
  ) u_flops (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  ram_case #(
      .AW  (7),
      .DW  (64),
      .SEED(11)
  ) u_macro (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  initial begin
    wait (done === 2'b11);
    if (errors[0] == 0 && errors[1] == 0) $display("PASS ram: both arrays");
    else $display("FAIL ram: %0d and %0d errors", errors[0], errors[1]);
    $finish;
  end

endmodule
