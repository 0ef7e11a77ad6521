// Bus timeout watchers of both masters against directed stalls and a cycle model.
module tb_axi_timeout;

  import da_pkg::*;

  localparam int unsigned WATCHERS = 2;  // 0 write-only on m_out, 1 with a read side on m_ref
  localparam int unsigned CHANNELS = 5;
  localparam int unsigned RANDOM_CYCLES = 200000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // STIMULUS
  timeout_t limit = '0;
  logic awvalid = 1'b0;
  logic awready = 1'b0;
  logic wvalid = 1'b0;
  logic wready = 1'b0;
  logic wlast = 1'b0;
  logic bvalid = 1'b0;
  logic bready = 1'b0;
  logic arvalid = 1'b0;
  logic arready = 1'b0;
  logic rvalid = 1'b0;
  logic rready = 1'b0;
  logic rlast = 1'b0;

  fault_t [WATCHERS-1:0] fault;

  // DEVICES UNDER TEST
  da_axi_timeout #(
      .MASTER  (MASTER_OUT),
      .HAS_READ(1'b0)
  ) u_out_timeout (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_timeout (limit),
      .axi_awvalid  (awvalid),
      .axi_awready  (awready),
      .axi_wvalid   (wvalid),
      .axi_wready   (wready),
      .axi_wlast    (wlast),
      .axi_bvalid   (bvalid),
      .axi_bready   (bready),
      .axi_arvalid  (1'b0),
      .axi_arready  (1'b0),
      .axi_rvalid   (1'b0),
      .axi_rready   (1'b0),
      .axi_rlast    (1'b0),
      .timeout_fault(fault[0])
  );

  da_axi_timeout #(
      .MASTER  (MASTER_REF),
      .HAS_READ(1'b1)
  ) u_ref_timeout (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_timeout (limit),
      .axi_awvalid  (awvalid),
      .axi_awready  (awready),
      .axi_wvalid   (wvalid),
      .axi_wready   (wready),
      .axi_wlast    (wlast),
      .axi_bvalid   (bvalid),
      .axi_bready   (bready),
      .axi_arvalid  (arvalid),
      .axi_arready  (arready),
      .axi_rvalid   (rvalid),
      .axi_rready   (rready),
      .axi_rlast    (rlast),
      .timeout_fault(fault[1])
  );

  int unsigned errors = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 30) $display("tb_axi_timeout: ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // CYCLE MODEL
  // Written from the specification's table: consecutive cycles per
  // condition, one fault per expiry, the lowest channel first and the others
  // in the following cycles.
  typedef struct {
    int unsigned addresses;          // addresses transferred, no response yet
    int unsigned lasts;              // last W beats transferred, no response yet
    int unsigned reads;              // read addresses transferred, last beat not yet
    int unsigned run[CHANNELS];
    bit          spent[CHANNELS];    // fired, condition not yet false
    bit          waiting[CHANNELS];  // expired, fault not yet raised
    bit          fault_valid;
    int unsigned fault_line;
  } model_t;

  model_t model[WATCHERS];

  function automatic void model_reset(input int unsigned watcher);
    model[watcher].addresses = 0;
    model[watcher].lasts = 0;
    model[watcher].reads = 0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      model[watcher].run[channel] = 0;
      model[watcher].spent[channel] = 0;
      model[watcher].waiting[channel] = 0;
    end
    model[watcher].fault_valid = 0;
    model[watcher].fault_line  = 0;
  endfunction

  function automatic void model_cycle(input int unsigned watcher);
    bit condition[CHANNELS];
    bit has_read;
    bit b_done;
    bit r_done;
    has_read = watcher == 1;
    b_done = bvalid && bready;
    r_done = has_read && rvalid && rready;
    condition[CHANNEL_AW] = awvalid && !awready;
    condition[CHANNEL_W] = wvalid && !wready;
    condition[CHANNEL_B] = (model[watcher].addresses > 0) && (model[watcher].lasts > 0) && !b_done;
    condition[CHANNEL_AR] = has_read && arvalid && !arready;
    condition[CHANNEL_R] = has_read && (model[watcher].reads > 0) && !r_done;

    if (limit == 0) begin
      for (int channel = 0; channel < CHANNELS; channel++) model[watcher].waiting[channel] = 0;
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (!condition[channel]) begin
        model[watcher].run[channel]   = 0;
        model[watcher].spent[channel] = 0;
      end else begin
        model[watcher].run[channel]++;
        if (limit != 0 && model[watcher].run[channel] >= limit && !model[watcher].spent[channel]) begin
          model[watcher].spent[channel]   = 1;
          model[watcher].waiting[channel] = 1;
        end
      end
    end

    model[watcher].fault_valid = 0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (model[watcher].waiting[channel] && !model[watcher].fault_valid) begin
        model[watcher].fault_valid = 1;
        model[watcher].fault_line = channel;
        model[watcher].waiting[channel] = 0;
      end
    end

    if (awvalid && awready) model[watcher].addresses++;
    if (wvalid && wready && wlast) model[watcher].lasts++;
    if (b_done) begin
      model[watcher].addresses--;
      model[watcher].lasts--;
    end
    if (has_read && arvalid && arready) model[watcher].reads++;
    if (r_done && rlast) model[watcher].reads--;
  endfunction

  // MONITOR
  // Faults are logged with the cycle in which they are seen. The model's
  // fault of a cycle is seen in the next one.
  typedef struct {
    int unsigned cycle;
    int unsigned watcher;
    int unsigned line;
  } seen_t;

  seen_t seen[$];
  bit expected_valid[WATCHERS];
  int unsigned expected_line[WATCHERS];
  int unsigned model_faults = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int watcher = 0; watcher < WATCHERS; watcher++) begin
        if (fault[watcher].valid) begin
          seen.push_back('{cycle: cycle, watcher: watcher, line: int'(fault[watcher].line)});
          if (fault[watcher].cause != CAUSE_BUS_TIMEOUT) fail("fault with another cause");
          if (fault[watcher].exposure != ((watcher == 0) ? MASTER_OUT : MASTER_REF)) begin
            fail($sformatf("watcher %0d names master %0d", watcher, fault[watcher].exposure));
          end
        end
        if (fault[watcher].valid != expected_valid[watcher] ||
            (expected_valid[watcher] && int'(fault[watcher].line) != expected_line[watcher])) begin
          fail($sformatf(
               "watcher %0d fault %0b line %0d, model %0b line %0d",
               watcher,
               fault[watcher].valid,
               fault[watcher].line,
               expected_valid[watcher],
               expected_line[watcher]
               ));
        end
      end
      for (int watcher = 0; watcher < WATCHERS; watcher++) begin
        model_cycle(watcher);
        expected_valid[watcher] = model[watcher].fault_valid;
        expected_line[watcher]  = model[watcher].fault_line;
        if (model[watcher].fault_valid) model_faults++;
      end
    end
  end

  // DIRECTED STEPS
  // Stimulus changes at the falling edge, so a value set while `cycle` reads
  // n is sampled at the end of cycle n.
  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic void quiet();
    awvalid = 1'b0;
    awready = 1'b0;
    wvalid  = 1'b0;
    wready  = 1'b0;
    wlast   = 1'b0;
    bvalid  = 1'b0;
    arvalid = 1'b0;
    arready = 1'b0;
    rvalid  = 1'b0;
    rlast   = 1'b0;
  endfunction

  task automatic address_handshake();
    awvalid = 1'b1;
    awready = 1'b1;
    @(negedge clk);
    awvalid = 1'b0;
    awready = 1'b0;
  endtask

  task automatic last_beat_handshake();
    wvalid = 1'b1;
    wready = 1'b1;
    wlast  = 1'b1;
    @(negedge clk);
    wvalid = 1'b0;
    wready = 1'b0;
    wlast  = 1'b0;
  endtask

  task automatic response_handshake();
    bvalid = 1'b1;
    @(negedge clk);
    bvalid = 1'b0;
  endtask

  task automatic read_address_handshake();
    arvalid = 1'b1;
    arready = 1'b1;
    @(negedge clk);
    arvalid = 1'b0;
    arready = 1'b0;
  endtask

  task automatic read_beat(input bit last);
    rvalid = 1'b1;
    rlast  = last;
    @(negedge clk);
    rvalid = 1'b0;
    rlast  = 1'b0;
  endtask

  // Completes every open burst with the watch off, so a scenario starts with
  // nothing outstanding. The model's counts say what is open.
  task automatic drain();
    timeout_t saved;
    saved = limit;
    limit = '0;
    quiet();
    while (model[1].addresses > 0 || model[1].lasts > 0) begin
      if (model[1].addresses == 0) address_handshake();
      else if (model[1].lasts == 0) last_beat_handshake();
      else response_handshake();
    end
    while (model[1].reads > 0) read_beat(1'b1);
    idle(2);
    limit = saved;
    seen.delete();
  endtask

  // Checks that exactly the listed faults were seen since the log was last
  // cleared, in order, and clears it.
  task automatic expect_faults(input string name, input seen_t wanted[$]);
    if (seen.size() != wanted.size()) begin
      fail($sformatf("%s: %0d faults, expected %0d", name, seen.size(), wanted.size()));
      foreach (seen[index]) begin
        $display("  seen cycle %0d watcher %0d line %0d", seen[index].cycle, seen[index].watcher,
                 seen[index].line);
      end
      foreach (wanted[index]) begin
        $display("  wanted cycle %0d watcher %0d line %0d", wanted[index].cycle,
                 wanted[index].watcher, wanted[index].line);
      end
    end else begin
      foreach (wanted[index]) begin
        if (seen[index] != wanted[index]) begin
          fail($sformatf(
               "%s: fault %0d at cycle %0d watcher %0d line %0d, expected %0d %0d %0d",
               name,
               index,
               seen[index].cycle,
               seen[index].watcher,
               seen[index].line,
               wanted[index].cycle,
               wanted[index].watcher,
               wanted[index].line
               ));
        end
      end
    end
    seen.delete();
  endtask

  function automatic seen_t at(input int unsigned cycle_seen, input int unsigned watcher,
                               input channel_e channel);
    return '{cycle: cycle_seen, watcher: watcher, line: int'(channel)};
  endfunction

  // Both watchers see the write channels.
  function automatic void both(ref seen_t list[$], input int unsigned cycle_seen,
                               input channel_e channel);
    list.push_back(at(cycle_seen, 0, channel));
    list.push_back(at(cycle_seen, 1, channel));
  endfunction

  // DIRECTED SCENARIOS
  task automatic each_channel();
    seen_t wanted[$];
    int unsigned start;
    limit   = 8;

    // AW: one fault after eight stalled cycles, none more while it lasts
    start   = cycle;
    awvalid = 1'b1;
    idle(30);
    both(wanted, start + 8, CHANNEL_AW);
    quiet();
    idle(4);
    expect_faults("AW stall", wanted);
    wanted.delete();

    // W
    start  = cycle;
    wvalid = 1'b1;
    idle(30);
    both(wanted, start + 8, CHANNEL_W);
    quiet();
    idle(4);
    expect_faults("W stall", wanted);
    wanted.delete();

    // B: counts from the cycle after the later of address and last beat
    address_handshake();
    idle(3);
    last_beat_handshake();
    start = cycle;
    idle(30);
    both(wanted, start + 8, CHANNEL_B);
    response_handshake();
    idle(12);
    expect_faults("B stall", wanted);
    wanted.delete();

    // AR, on the read side only
    start   = cycle;
    arvalid = 1'b1;
    idle(30);
    wanted.push_back(at(start + 8, 1, CHANNEL_AR));
    quiet();
    idle(4);
    expect_faults("AR stall", wanted);
    wanted.delete();

    // R: any beat restarts the timer, the last beat ends the wait
    read_address_handshake();
    start = cycle;
    idle(5);
    read_beat(1'b0);
    start = cycle;
    idle(30);
    wanted.push_back(at(start + 8, 1, CHANNEL_R));
    read_beat(1'b0);
    read_beat(1'b1);
    idle(20);
    expect_faults("R stall", wanted);
    wanted.delete();
  endtask

  task automatic limit_zero();
    seen_t wanted[$];
    drain();

    limit = 0;

    // Every channel waits 200 cycles with the watch off.
    address_handshake();
    last_beat_handshake();
    read_address_handshake();
    awvalid = 1'b1;
    wvalid  = 1'b1;
    arvalid = 1'b1;
    idle(200);
    quiet();
    response_handshake();
    read_beat(1'b1);
    idle(4);
    expect_faults("limit 0", wanted);
  endtask

  task automatic limit_one();
    seen_t wanted[$];
    int unsigned start;
    drain();

    limit   = 1;

    // A single stalled cycle is enough, and a long one raises once.
    start   = cycle;
    awvalid = 1'b1;
    @(negedge clk);
    awready = 1'b1;
    @(negedge clk);
    awvalid = 1'b0;
    awready = 1'b0;
    idle(3);
    both(wanted, start + 1, CHANNEL_AW);
    expect_faults("limit 1, one cycle", wanted);
    wanted.delete();

    start  = cycle;
    wvalid = 1'b1;
    idle(10);
    wvalid = 1'b0;
    idle(1);
    wvalid = 1'b1;
    idle(10);
    quiet();
    idle(3);
    both(wanted, start + 1, CHANNEL_W);
    both(wanted, start + 12, CHANNEL_W);
    expect_faults("limit 1, condition false for a cycle", wanted);
    wanted.delete();

    // B waits from the cycle after the last beat.
    address_handshake();
    last_beat_handshake();
    start = cycle;
    idle(1);
    response_handshake();
    idle(3);
    both(wanted, start + 1, CHANNEL_B);
    expect_faults("limit 1, B", wanted);
  endtask

  task automatic restart_after_handshake();
    seen_t wanted[$];
    int unsigned start;
    drain();

    limit   = 10;

    // Ready in the tenth cycle restarts the count, so the fault comes ten
    // cycles after the next stall begins.
    awvalid = 1'b1;
    idle(9);
    awready = 1'b1;
    @(negedge clk);
    awready = 1'b0;
    start   = cycle;
    idle(20);
    quiet();
    both(wanted, start + 10, CHANNEL_AW);
    idle(3);
    expect_faults("AW restart", wanted);
    wanted.delete();

    // Every response restarts the B timer while bursts remain.
    for (int burst = 0; burst < 3; burst++) begin
      address_handshake();
      last_beat_handshake();
    end
    idle(4);
    response_handshake();
    idle(8);
    response_handshake();
    start = cycle;
    idle(15);
    both(wanted, start + 10, CHANNEL_B);
    response_handshake();
    idle(15);
    expect_faults("B restart", wanted);
    wanted.delete();

    // Read beats restart the R timer.
    read_address_handshake();
    for (int beat = 0; beat < 3; beat++) begin
      idle(9);
      read_beat(beat == 2);
    end
    idle(15);
    expect_faults("R restart", wanted);
  endtask

  task automatic w_before_aw();
    seen_t wanted[$];
    int unsigned start;
    drain();

    limit = 6;

    // The last W beat comes first, so nothing waits on B until the address.
    last_beat_handshake();
    idle(20);
    expect_faults("W before AW, before the address", wanted);
    address_handshake();
    start = cycle;
    idle(20);
    both(wanted, start + 6, CHANNEL_B);
    response_handshake();
    idle(10);
    expect_faults("W before AW", wanted);
    if (u_out_timeout.write_addr_count != '0 || u_out_timeout.write_last_count != '0) begin
      fail("counts not back at zero after W before AW");
    end
  endtask

  task automatic sixteen_outstanding();
    seen_t wanted[$];
    int unsigned start;
    drain();

    limit = 40;

    // Sixteen bursts, their responses in gaps below the limit, then a gap
    // that reaches it, then the rest.
    for (int burst = 0; burst < 16; burst++) address_handshake();
    for (int burst = 0; burst < 16; burst++) last_beat_handshake();
    if (u_ref_timeout.write_addr_count != 5'd16 || u_ref_timeout.write_last_count != 5'd16) begin
      fail($sformatf(
           "counts %0d and %0d with sixteen bursts outstanding",
           u_ref_timeout.write_addr_count,
           u_ref_timeout.write_last_count
           ));
    end
    for (int burst = 0; burst < 8; burst++) begin
      idle(10);
      response_handshake();
    end
    start = cycle;
    idle(50);
    both(wanted, start + 40, CHANNEL_B);
    for (int burst = 0; burst < 8; burst++) response_handshake();
    idle(20);
    expect_faults("sixteen outstanding", wanted);
    wanted.delete();
    if (u_ref_timeout.write_addr_count != '0 || u_ref_timeout.write_last_count != '0) begin
      fail("counts not back at zero after sixteen bursts");
    end

    // Sixteen read bursts
    for (int burst = 0; burst < 16; burst++) read_address_handshake();
    for (int burst = 0; burst < 16; burst++) begin
      idle(5);
      read_beat(1'b1);
    end
    idle(15);
    expect_faults("sixteen reads outstanding", wanted);
    if (u_ref_timeout.read_count != '0) fail("read count not back at zero");
  endtask

  task automatic channels_at_once();
    seen_t wanted[$];
    int unsigned start;
    drain();

    limit = 5;

    // The last beat and the read address go in together, so all five
    // channels wait from the same cycle. The faults leave one per cycle,
    // lowest channel first.
    address_handshake();
    wvalid  = 1'b1;
    wready  = 1'b1;
    wlast   = 1'b1;
    arvalid = 1'b1;
    arready = 1'b1;
    @(negedge clk);
    quiet();
    start   = cycle;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    arvalid = 1'b1;
    idle(20);
    quiet();
    response_handshake();
    read_beat(1'b1);
    idle(10);
    both(wanted, start + 5, CHANNEL_AW);
    both(wanted, start + 6, CHANNEL_W);
    both(wanted, start + 7, CHANNEL_B);
    wanted.push_back(at(start + 8, 1, CHANNEL_AR));
    wanted.push_back(at(start + 9, 1, CHANNEL_R));
    expect_faults("channels at once", wanted);
    wanted.delete();

    // Two channels expiring in one cycle
    start   = cycle;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    idle(20);
    quiet();
    idle(3);
    both(wanted, start + 5, CHANNEL_AW);
    both(wanted, start + 6, CHANNEL_W);
    expect_faults("AW and W at once", wanted);
  endtask

  task automatic limit_lowered();
    seen_t wanted[$];
    int unsigned start;
    drain();

    limit   = 100;

    // A limit written below a running timer expires it in the next cycle.
    awvalid = 1'b1;
    idle(40);
    limit = 10;
    start = cycle;
    idle(10);
    quiet();
    idle(3);
    both(wanted, start + 1, CHANNEL_AW);
    expect_faults("limit lowered", wanted);
    wanted.delete();

    // Zero drops expiries still waiting to be raised.
    limit = 3;
    address_handshake();
    last_beat_handshake();
    read_address_handshake();
    start   = cycle;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    arvalid = 1'b1;
    idle(3);
    limit = 0;
    idle(10);
    quiet();
    response_handshake();
    read_beat(1'b1);
    idle(5);
    both(wanted, start + 2, CHANNEL_B);
    both(wanted, start + 3, CHANNEL_AW);
    expect_faults("limit set to zero with expiries waiting", wanted);
  endtask

  // RANDOM TRAFFIC AGAINST THE MODEL
  // Responses and read beats come only for bursts that may have them, so
  // the checker's count assertions hold.
  task automatic random_traffic();
    int unsigned addresses;
    int unsigned lasts;
    int unsigned responses;
    int unsigned reads;
    drain();

    addresses = 0;
    lasts = 0;
    responses = 0;
    reads = 0;
    for (int unsigned step = 0; step < RANDOM_CYCLES; step++) begin
      if (step % 2000 == 0) limit = timeout_t'($urandom_range(8));
      awvalid = (addresses - responses < 16) && ($urandom_range(3) != 0);
      awready = $urandom_range(3) == 0;
      wvalid  = (lasts - responses < 16) && ($urandom_range(3) != 0);
      wready  = $urandom_range(2) == 0;
      wlast   = $urandom_range(3) == 0;
      bready  = $urandom_range(7) != 0;
      bvalid  = (addresses > responses) && (lasts > responses) && ($urandom_range(5) == 0);
      arvalid = (reads < 16) && ($urandom_range(3) != 0);
      arready = $urandom_range(3) == 0;
      rready  = $urandom_range(7) != 0;
      rvalid  = (reads > 0) && ($urandom_range(4) == 0);
      rlast   = $urandom_range(3) == 0;
      @(posedge clk);
      if (awvalid && awready) addresses++;
      if (wvalid && wready && wlast) lasts++;
      if (bvalid && bready) responses++;
      if (arvalid && arready) reads++;
      if (rvalid && rready && rlast) reads--;
      @(negedge clk);
    end
    quiet();
    bready = 1'b1;
    rready = 1'b1;
    while (addresses > responses || lasts > responses) begin
      if (addresses == responses) begin
        address_handshake();
        addresses++;
      end else if (lasts == responses) begin
        last_beat_handshake();
        lasts++;
      end else begin
        response_handshake();
        responses++;
      end
    end
    while (reads > 0) begin
      read_beat(1'b1);
      reads--;
    end
    idle(10);
    seen.delete();
  endtask

  initial begin
    model_reset(0);
    model_reset(1);
    expected_valid = '{default: 0};
    expected_line  = '{default: 0};
    idle(3);
    rst_n  = 1'b1;
    bready = 1'b1;
    rready = 1'b1;
    idle(2);

    each_channel();
    limit_zero();
    limit_one();
    restart_after_handshake();
    w_before_aw();
    sixteen_outstanding();
    channels_at_once();
    limit_lowered();
    random_traffic();

    $display("tb_axi_timeout: %0d model faults compared, %0d errors", model_faults, errors);
    if (errors != 0) begin
      $display("FAIL");
      $fatal(1, "tb_axi_timeout: FAILED");
    end
    $display("PASS");
    $finish;
  end

endmodule
