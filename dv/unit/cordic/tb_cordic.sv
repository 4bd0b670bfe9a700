module tb_cordic;

  localparam int W = 16;
  localparam int PW = 16;
  localparam int COUNT = 20000;
  // W + 2 micro-rotations, two per stage, then three clocks of input, gain and output
  localparam int LATENCY = (W + 3) / 2 + 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;

  // one instance per mode with its own driver and collector
  `define KB_CORDIC_CASE(NAME, MODE) \
    logic NAME``_in_valid = 1'b0; \
    logic [W-1:0] NAME``_x_in, NAME``_y_in; \
    logic [PW-1:0] NAME``_z_in; \
    wire NAME``_out_valid; \
    wire [W-1:0] NAME``_x_out, NAME``_y_out; \
    wire [PW-1:0] NAME``_z_out; \
    int NAME``_issued[$]; \
    int NAME``_issue_cycle[$]; \
    int NAME``_file; \
    int NAME``_done = 0; \
    kb_cordic #(.W(W), .PW(PW), .VECTORING(MODE)) u_``NAME ( \
        .clk(clk), .rst_n(rst_n), .in_valid(NAME``_in_valid), .x_in(NAME``_x_in), \
        .y_in(NAME``_y_in), .z_in(NAME``_z_in), .out_valid(NAME``_out_valid), \
        .x_out(NAME``_x_out), .y_out(NAME``_y_out), .z_out(NAME``_z_out)); \
    always @(negedge clk) begin \
      if (NAME``_out_valid) begin \
        if (NAME``_issued.size() == 0) begin \
          errors++; \
          $display("FAIL %s: out_valid with nothing in flight at cycle %0d", `"NAME`", cycle); \
        end else begin \
          if (cycle - NAME``_issue_cycle[0] != LATENCY) begin \
            errors++; \
            $display("FAIL %s: latency %0d, expected %0d", `"NAME`", \
                     cycle - NAME``_issue_cycle[0], LATENCY); \
          end \
          $fdisplay(NAME``_file, "%h %h %h %h", NAME``_issued[0], NAME``_x_out, NAME``_y_out, \
                    NAME``_z_out); \
          void'(NAME``_issued.pop_front()); \
          void'(NAME``_issue_cycle.pop_front()); \
          NAME``_done++; \
        end \
      end \
    end

  `KB_CORDIC_CASE(rot, 0)
  `KB_CORDIC_CASE(vec, 1)

  string vecdir;
  logic [47:0] vectors[2*COUNT];

  // rotation inputs first, vectoring inputs after them
  task automatic load(string name, int base);
    int fd;
    int x, y, z;
    fd = $fopen({vecdir, "/", name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s", name);
    for (int i = 0; i < COUNT; i++) begin
      void'($fscanf(fd, "%h %h %h", x, y, z));
      vectors[base+i] = {x[15:0], y[15:0], z[15:0]};
    end
    $fclose(fd);
  endtask

  // asynchronous reset in mid-cycle, dropping whatever is in flight
  task automatic pulse_reset();
    #0.3 rst_n = 1'b0;
    rot_issued.delete();
    rot_issue_cycle.delete();
    vec_issued.delete();
    vec_issue_cycle.delete();
    #0.2;
    if (rot_out_valid || vec_out_valid) begin
      errors++;
      $display("FAIL out_valid during reset");
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int i = 0;
    bit after_reset = 1'b0;
    if (!$value$plusargs("vecdir=%s", vecdir)) vecdir = ".";
    load("cordic_rot_in.txt", 0);
    load("cordic_vec_in.txt", COUNT);
    rot_file = $fopen({vecdir, "/cordic_rot_out.txt"}, "w");
    vec_file = $fopen({vecdir, "/cordic_vec_out.txt"}, "w");

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // traffic with idle cycles, two resets in the middle
    while (i < COUNT) begin
      @(negedge clk);
      if (i == COUNT / 2 || i == COUNT / 2 + 7) begin
        if (!after_reset) begin
          pulse_reset();
          after_reset = 1'b1;
        end
      end else begin
        after_reset = 1'b0;
      end
      {rot_x_in, rot_y_in, rot_z_in} = vectors[i];
      {vec_x_in, vec_y_in, vec_z_in} = vectors[COUNT+i];
      rot_in_valid = ($urandom % 5 != 0) || after_reset;
      vec_in_valid = rot_in_valid;
      if (rot_in_valid) begin
        rot_issued.push_back(i);
        rot_issue_cycle.push_back(cycle);
        vec_issued.push_back(i);
        vec_issue_cycle.push_back(cycle);
        i++;
      end
    end
    @(negedge clk);
    rot_in_valid = 1'b0;
    vec_in_valid = 1'b0;
    repeat (40) @(negedge clk);

    $fclose(rot_file);
    $fclose(vec_file);
    if (rot_issued.size() != 0 || vec_issued.size() != 0) begin
      errors++;
      $display("FAIL vectors still in flight at the end");
    end
    if (errors == 0)
      $display("PASS cordic: %0d rotations, %0d vectorings, latency %0d", rot_done, vec_done,
               LATENCY);
    else $display("FAIL cordic: %0d errors", errors);
    $finish;
  end

endmodule
