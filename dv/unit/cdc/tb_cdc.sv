module tb_cdc;

  localparam int W = 48;
  localparam int ID_W = 16;
  localparam int EW = 4;

  // clocks in ps, changed between phases
  int src_half = 5000;
  int dst_half = 1302;
  logic src_clk = 0;
  logic dst_clk = 0;

  initial forever #(src_half) src_clk = ~src_clk;
  initial forever #(dst_half) dst_clk = ~dst_clk;

  logic src_raw_n = 1;
  logic dst_raw_n = 1;
  logic src_rst_n;
  logic dst_rst_n;

  logic src_start = 0;
  logic [W-1:0] src_data = '0;
  logic src_busy;
  logic src_done;
  logic src_link;
  logic dst_valid;
  logic [W-1:0] dst_data;
  logic dst_ack = 0;
  logic dst_link;

  logic [EW-1:0] ev_src = '0;
  logic [EW-1:0] ev_dst;

  logic [2:0] level_src = '0;
  logic [2:0] level_dst;

  int errors = 0;
  // flops whose reset is already low at time zero see no edge, so checks start after the first reset
  bit armed = 0;

  kb_rst_sync u_src_rst (
      .clk(src_clk),
      .rst_n_in(src_raw_n),
      .rst_n_out(src_rst_n)
  );

  kb_rst_sync u_dst_rst (
      .clk(dst_clk),
      .rst_n_in(dst_raw_n),
      .rst_n_out(dst_rst_n)
  );

  kb_bundle_cdc #(
      .W(W),
      .REQ_STAGES(2),
      .ACK_STAGES(3)
  ) u_bundle (
      .src_clk(src_clk),
      .src_rst_n(src_rst_n),
      .src_start(src_start),
      .src_data(src_data),
      .src_busy(src_busy),
      .src_done(src_done),
      .src_link(src_link),
      .dst_clk(dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_valid(dst_valid),
      .dst_data(dst_data),
      .dst_ack(dst_ack),
      .dst_link(dst_link)
  );

  kb_pulse_cdc #(
      .W(EW)
  ) u_pulse (
      .src_clk(src_clk),
      .src_rst_n(src_rst_n),
      .src_pulse(ev_src),
      .dst_clk(dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_pulse(ev_dst)
  );

  kb_bit_sync #(
      .W(3)
  ) u_bit (
      .clk(dst_clk),
      .rst_n(dst_rst_n),
      .d(level_src),
      .q(level_dst)
  );

  task automatic fail(input string what);
    errors++;
    if (errors < 20) $display("error at %0t: %s", $time, what);
  endtask

  // traffic switches
  bit traffic_on = 0;
  bit events_on = 0;
  bit resets_on = 0;

  // bundle model
  logic [W-1:0] started[int];
  bit droppable[int];
  int next_id = 1;
  int outstanding = 0;
  int last_delivered = 0;
  int deliveries = 0;
  int completions = 0;
  int ack_wait = -1;

  // pulse model
  int ev_sent[EW];
  int ev_got[EW];
  time ev_last_sent[EW];
  time ev_last_got[EW];

  // a reset makes everything in flight droppable
  always @(negedge src_raw_n or negedge dst_raw_n) begin
    foreach (started[id]) if (id > last_delivered) droppable[id] = 1;
    if (outstanding != 0) droppable[outstanding] = 1;
  end

  // source stimulus on the falling edge
  always @(negedge src_clk) begin
    src_start <= traffic_on && ($urandom_range(0, 3) == 0);
    src_data  <= {ID_W'(next_id), 32'($urandom())};
    for (int b = 0; b < EW; b++) ev_src[b] <= events_on && ($urandom_range(0, 9) == 0);
    if ($urandom_range(0, 7) == 0) level_src <= 3'($urandom());
  end

  // source checks on the rising edge, before the design updates
  always @(posedge src_clk) begin
    if (armed && src_done && !src_busy) fail("completion reported while a new start is allowed");
    if (armed && src_done) begin
      if (outstanding == 0 || last_delivered < outstanding) fail("completion without delivery");
      completions++;
      outstanding = 0;
    end
    if (src_start && !src_busy && src_link && src_rst_n) begin
      if (outstanding != 0 && !droppable.exists(outstanding)) fail("start with a transfer in flight");
      started[next_id] = src_data;
      // a start that meets a crossing reset is lost, like any request outstanding at a reset
      if (!u_bundle.src_xrst_n) droppable[next_id] = 1;
      outstanding = next_id;
      next_id++;
    end
    for (int b = 0; b < EW; b++) begin
      if (ev_src[b] && u_pulse.pulse_link && src_rst_n) begin
        ev_sent[b]++;
        ev_last_sent[b] = $time;
      end
    end
  end

  // destination checks and acknowledgment after a random wait
  always @(posedge dst_clk) begin
    if (dst_valid && armed) begin
      int id;
      id = int'(dst_data[W-1-:ID_W]);
      if (!started.exists(id)) fail("delivery of a word never started");
      else if (started[id] !== dst_data) fail("delivered word differs from the started word");
      if (id <= last_delivered) fail("duplicate or reordered delivery");
      for (int k = last_delivered + 1; k < id; k++) begin
        if (started.exists(k) && !droppable.exists(k)) fail($sformatf("transfer %0d lost without a reset", k));
      end
      last_delivered = id;
      deliveries++;
      ack_wait = $urandom_range(0, 12);
    end
    for (int b = 0; b < EW; b++) begin
      if (ev_dst[b] && armed) begin
        ev_got[b]++;
        ev_last_got[b] = $time;
        if (ev_got[b] > ev_sent[b]) fail($sformatf("event %0d delivered more often than raised", b));
      end
    end
  end

  always @(negedge dst_clk) begin
    dst_ack <= 1'b0;
    if (!dst_link) ack_wait = -1;
    if (ack_wait == 0) dst_ack <= 1'b1;
    if (ack_wait >= 0) ack_wait--;
  end

  // bit synchronizer: output equals a value held for three destination clocks
  logic [2:0] level_hist[3];
  int since_reset = 0;
  always @(posedge dst_clk) begin
    since_reset = dst_rst_n ? since_reset + 1 : 0;
    if (since_reset > 3 && level_hist[0] == level_hist[1] && level_hist[1] == level_hist[2] &&
        level_dst !== level_hist[2] && level_hist[2] == level_src) begin
      fail("bit synchronizer does not follow a steady input");
    end
    level_hist[2] = level_hist[1];
    level_hist[1] = level_hist[0];
    level_hist[0] = level_src;
  end

  // reset synchronizer: asserts at once, releases on the second clock
  always @(negedge dst_raw_n) begin
    #1;
    if (dst_rst_n !== 1'b0) fail("reset synchronizer did not assert at once");
  end

  always @(posedge dst_raw_n) begin
    @(posedge dst_clk);
    #1;
    if (dst_rst_n !== 1'b0 && dst_raw_n) fail("reset synchronizer released after one clock");
    @(posedge dst_clk);
    #1;
    if (dst_rst_n !== 1'b1 && dst_raw_n) fail("reset synchronizer not released after two clocks");
  end

  // random resets of either side, sometimes shorter than a clock
  task automatic reset_pulse();
    int side;
    int width;
    side  = $urandom_range(0, 2);
    width = $urandom_range(0, 1) ? $urandom_range(100, 900) : $urandom_range(1000, 60000);
    // clock edges fall on even times, so an odd release time never meets one
    if ((($time + width) % 2) == 0) width++;
    if (side != 1) src_raw_n = 0;
    if (side != 0) dst_raw_n = 0;
    #(width);
    src_raw_n = 1;
    dst_raw_n = 1;
  endtask

  task automatic run_phase(input int duration_ps, input bit with_resets);
    time t_end;
    t_end = $time + duration_ps;
    while ($time < t_end) begin
      #($urandom_range(20000, 400000));
      if (with_resets) reset_pulse();
    end
  endtask

  int before_deliveries;
  int before_got[EW];

  initial begin
    void'($urandom(11));
    foreach (ev_sent[b]) begin
      ev_sent[b] = 0;
      ev_got[b] = 0;
      ev_last_sent[b] = 0;
      ev_last_got[b] = 0;
    end
    foreach (level_hist[i]) level_hist[i] = '0;
    // reset starts with a falling edge, as it does on silicon
    #1;
    src_raw_n = 0;
    dst_raw_n = 0;
    #20000;
    armed = 1;
    src_raw_n = 1;
    dst_raw_n = 1;
    #50000;

    // slow source, fast destination
    traffic_on = 1;
    events_on  = 1;
    run_phase(20_000_000, 0);
    if (deliveries < 100) fail("too few deliveries without resets");
    run_phase(40_000_000, 1);

    // fast source, slow destination
    src_half = 1000;
    dst_half = 3650;
    run_phase(20_000_000, 0);
    run_phase(40_000_000, 1);

    // resets with nothing to send never produce a transfer or an event
    traffic_on = 0;
    events_on  = 0;
    #200000;
    before_deliveries = deliveries;
    foreach (before_got[b]) before_got[b] = ev_got[b];
    run_phase(30_000_000, 1);
    src_half = 5000;
    dst_half = 1302;
    run_phase(30_000_000, 1);
    if (deliveries != before_deliveries) fail("a reset produced a transfer");
    foreach (before_got[b]) if (ev_got[b] != before_got[b]) fail("a reset produced an event");

    // traffic resumes after the last reset
    traffic_on = 1;
    events_on  = 1;
    before_deliveries = deliveries;
    run_phase(10_000_000, 0);
    if (deliveries - before_deliveries < 20) fail("no recovery after resets");
    traffic_on = 0;
    events_on  = 0;
    #2_000_000;
    if (outstanding != 0) fail("transfer still outstanding at the end");
    for (int b = 0; b < EW; b++) begin
      if (ev_last_sent[b] > ev_last_got[b]) fail($sformatf("event %0d raised but never delivered", b));
    end

    if (errors == 0) $display("PASS cdc: %0d transfers, %0d completions", deliveries, completions);
    else $display("FAIL cdc: %0d errors", errors);
    $finish;
  end

endmodule
