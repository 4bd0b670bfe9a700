module fft_driver #(
    parameter int NPTS = 64,
    parameter int INVERSE = 0,
    parameter string NAME = "fft64_fwd",
    parameter int KEEP_FIRST = 0,
    parameter int KEEP_COUNT = NPTS
) (
    input  logic clk,
    input  logic rst_n,
    input  int   cycle,
    output bit   done,
    output int   errors
);

  localparam int W = 16;
  localparam int STAGES = $clog2(NPTS);
  // one clock per butterfly stage and two per twiddle stage
  localparam int LATENCY = STAGES + 2 * ((STAGES - 1) / 2);
  localparam int MAX_BLOCKS = 96;

  logic in_valid = 1'b0;
  logic [STAGES-1:0] scale;
  logic [NPTS*2*W-1:0] in_data;
  wire out_valid;
  wire [NPTS*2*W-1:0] out_data;
  wire sat;

  kb_fft #(
      .NPTS(NPTS),
      .W(W),
      .INVERSE(INVERSE),
      .KEEP_FIRST(KEEP_FIRST),
      .KEEP_COUNT(KEEP_COUNT)
  ) u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .scale(scale),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_data(out_data),
      .sat(sat)
  );

  logic [2*W-1:0] samples[MAX_BLOCKS*NPTS];
  logic [19:0] config_word[MAX_BLOCKS];
  logic [15:0] block_count[1];
  int pending[$];
  int flight[$];
  int flight_cycle[$];
  int received = 0;
  int file;
  string vecdir;

  // collect, check latency and sat
  always @(negedge clk) begin
    if (out_valid) begin
      if (flight.size() == 0) begin
        errors++;
        $display("FAIL %s: out_valid with no block in flight", NAME);
      end else begin
        if (cycle - flight_cycle[0] != LATENCY) begin
          errors++;
          $display("FAIL %s: block %0d latency %0d, expected %0d", NAME, flight[0],
                   cycle - flight_cycle[0], LATENCY);
        end
        if (sat != config_word[flight[0]][16]) begin
          errors++;
          $display("FAIL %s: block %0d sat %0d, expected %0d", NAME, flight[0], sat,
                   config_word[flight[0]][16]);
        end
        $fdisplay(file, "block %0d %0d", flight[0], sat);
        for (int k = 0; k < NPTS; k++) $fdisplay(file, "%h", out_data[2*W*k+:2*W]);
        void'(flight.pop_front());
        void'(flight_cycle.pop_front());
        received++;
      end
    end else if (sat) begin
      errors++;
      $display("FAIL %s: sat without out_valid", NAME);
    end
    if (!rst_n && out_valid) begin
      errors++;
      $display("FAIL %s: out_valid during reset", NAME);
    end
  end

  // blocks lost to a reset go back to the head of the queue
  always @(negedge rst_n) begin
    while (flight.size() > 0) begin
      pending.push_front(flight.pop_back());
      void'(flight_cycle.pop_back());
    end
  end

  initial begin
    int block;
    errors = 0;
    done = 1'b0;
    if (!$value$plusargs("vecdir=%s", vecdir)) vecdir = ".";
    $readmemh({vecdir, "/", NAME, "_in.hex"}, samples);
    $readmemh({vecdir, "/", NAME, "_cfg.hex"}, config_word);
    $readmemh({vecdir, "/", NAME, "_count.hex"}, block_count);
    file = $fopen({vecdir, "/", NAME, "_out.txt"}, "w");
    if (block_count[0] == 0 || block_count[0] > MAX_BLOCKS) begin
      errors++;
      $display("FAIL %s: block count %0d outside 1 to %0d", NAME, block_count[0], MAX_BLOCKS);
    end else begin
      for (int b = 0; b < int'(block_count[0]); b++) pending.push_back(b);
    end

    while (pending.size() > 0 || flight.size() > 0) begin
      @(negedge clk);
      in_valid = 1'b0;
      // idle cycles, and a new block right after reset ends
      if (rst_n && pending.size() > 0 && ($urandom % 4 != 0 || flight.size() == 0)) begin
        block = pending.pop_front();
        for (int k = 0; k < NPTS; k++) in_data[2*W*k+:2*W] = samples[block*NPTS+k];
        scale = config_word[block][STAGES-1:0];
        in_valid = 1'b1;
        flight.push_back(block);
        flight_cycle.push_back(cycle);
      end else begin
        in_data = {NPTS * 2 * W{1'bx}};
        scale = 'x;
      end
    end
    $fclose(file);
    if (received != int'(block_count[0])) begin
      errors++;
      $display("FAIL %s: %0d blocks out of %0d", NAME, received, block_count[0]);
    end
    done = 1'b1;
  end

endmodule
