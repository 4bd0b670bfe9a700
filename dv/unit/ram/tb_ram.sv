module tb_ram;

  localparam int AW = 6;
  localparam int DW = 40;
  localparam int DEPTH = 1 << AW;
  localparam int CYCLES = 20000;

  logic clk = 0;
  logic we;
  logic [AW-1:0] waddr;
  logic [DW-1:0] wdata;
  logic re;
  logic [AW-1:0] raddr;
  logic [DW-1:0] rdata;

  logic [DW-1:0] model[DEPTH];
  logic model_valid[DEPTH];
  logic [DW-1:0] expect_data;
  logic expect_known;
  int errors = 0;
  int checks = 0;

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

  always #5 clk = ~clk;

  function automatic logic [DW-1:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  initial begin
    int seed_value;
    logic hold_known;
    logic [DW-1:0] hold_data;
    seed_value = $urandom(7);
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
      waddr = AW'(i);
      wdata = random_word();
      re = 0;
      @(posedge clk);
      model[i] = wdata;
      model_valid[i] = 1;
      @(negedge clk);
    end

    for (int n = 0; n < CYCLES; n++) begin
      we = ($urandom_range(0, 3) != 0);
      waddr = AW'($urandom());
      wdata = random_word();
      re = ($urandom_range(0, 3) != 0);
      raddr = (n % 5 == 0) ? waddr : AW'($urandom());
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
          if (errors < 10) $display("mismatch at cycle %0d: got %h expected %h", n, rdata, hold_data);
        end
      end
    end

    if (errors == 0 && checks > CYCLES / 2) $display("PASS ram: %0d reads checked", checks);
    else $display("FAIL ram: %0d errors in %0d reads", errors, checks);
    $finish;
  end

endmodule
