  logic [8*SPC-1:0] adc_mem[4*MAXW];
  int nwords;
  int errors = 0;
  string vecdir;

  task automatic read_adc();
    if (nwords > MAXW) $fatal(1, "too many words");
    $readmemh({vecdir, "/adc.hex"}, adc_mem);
  endtask

  task automatic send_word(int w);
    @(posedge clk);
    adc_valid <= 1;
    for (int l = 0; l < 4; l++) adc[l] <= adc_mem[4*w+l];
  endtask

  // recorded run
  int fd_out;
  int out_words = 0;
  int underruns = 0;
  bit recording = 0;
  bit traffic_done = 0;

  task automatic record(string name);
    read_adc();
    fd_out = $fopen({vecdir, "/out.hex"}, "w");
    recording = 1;
    repeat (3) @(posedge clk);
    rst_n <= 1;
    repeat (2) @(posedge clk);
    run <= 1;
    for (int w = 0; w < nwords; w++) send_word(w);
    @(posedge clk);
    adc_valid <= 0;
    traffic_done <= 1;
    repeat (12) @(posedge clk);
    run <= 0;
    $fclose(fd_out);
    if (out_words != nwords) begin
      $display("output words %0d, expected %0d", out_words, nwords);
      errors++;
    end
    if (underruns != 0) begin
      $display("underrun pulses %0d during traffic", underruns);
      errors++;
    end
    if (errors == 0) $display("PASS %s: %0d words written for the numeric check", name, out_words);
    else $display("FAIL %s: %0d errors", name, errors);
    $finish;
  endtask

  always @(posedge clk) begin
    if (recording && rst_n && ic_valid) begin
      if ($isunknown({ic_x, ic_y})) errors++;
      $fdisplay(fd_out, "%h\n%h", ic_x, ic_y);
      out_words++;
    end
    if (recording && rst_n && ic_underrun && !traffic_done) underruns++;
  end
