// Flips in the stored words of da_elastic, and its credit handshake under random traffic.
module tb_elastic;

  timeunit 1ns; timeprecision 1ps;

  parameter int unsigned WIDTH = 169;
  parameter int unsigned DEPTH = 12;
  parameter int unsigned LATENCY = 6;  // pipeline stages between reserve and in_valid

  localparam int unsigned PAIRS = da_pkg::elastic_pairs(WIDTH);
  localparam int unsigned DATA_W = da_pkg::elastic_data_width(WIDTH);
  localparam int unsigned CODE_W = da_pkg::secded_width(DATA_W);
  localparam int unsigned PAIR_W = 2 * CODE_W;
  localparam int unsigned STORED_W = PAIRS * PAIR_W;
  localparam int unsigned TRAFFIC_BEATS = 4000;
  localparam int unsigned WRONG_ROUNDS = 24;
  localparam int unsigned CLEARS = 30;
  localparam int unsigned TIMEOUT = 100000;

  typedef logic [WIDTH-1:0] data_t;
  typedef logic [PAIR_W-1:0] pair_word_t;

  typedef enum logic [1:0] {
    WORD_CLEAN,
    WORD_CORRECTED,
    WORD_UNCORRECTABLE
  } word_e;

  typedef struct {
    data_t data;
    word_e kind;
  } beat_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;

  always #1 clk = ~clk;

  // DEVICE UNDER TEST
  logic  reserve;
  logic  room;
  logic  idle;
  logic  in_valid;
  data_t in_data;
  logic  out_valid;
  logic  out_ready = 1'b0;
  data_t out_data;
  logic  corrected;
  logic  uncorrectable;

  da_elastic #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .reserve      (reserve),
    .room         (room),
    .idle         (idle),
    .in_valid     (in_valid),
    .in_data      (in_data),
    .out_valid    (out_valid),
    .out_ready    (out_ready),
    .out_data     (out_data),
    .corrected    (corrected),
    .uncorrectable(uncorrectable)
  );

  // BOOKKEEPING
  int unsigned errors = 0;
  int unsigned beats_in = 0;
  int unsigned beats_out = 0;
  int unsigned corrected_seen = 0;
  int unsigned uncorrectable_seen = 0;
  int unsigned single_flips = 0;
  int unsigned double_flips = 0;
  int unsigned wrong_words = 0;
  int unsigned credit_waits = 0;
  bit          count_waits = 1'b0;

  beat_t       sent_q[$];  // every reserved beat not yet out, in order
  word_e       stored_q[$];  // kind of each word in the FIFO, oldest first

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("tb_elastic: ERROR %s", what);
  endfunction

  function automatic data_t random_data();
    logic [WIDTH+31:0] value;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      value[bit_index+:32] = $urandom;
    end
    return value[WIDTH-1:0];
  endfunction

  // PRODUCER
  // A pipeline of fixed latency that never stalls, fed only while a credit is free.
  bit                  produce = 1'b0;
  int unsigned         gap_percent = 0;
  int unsigned         stall_percent = 0;
  logic                want;
  data_t               next_data;
  logic  [LATENCY-1:0] pipe_valid;
  data_t               pipe_data  [LATENCY];

  assign reserve  = want && room && !clear;
  assign in_valid = pipe_valid[LATENCY-1];
  assign in_data  = pipe_data[LATENCY-1];

  always @(negedge clk) begin
    want = produce && ($urandom_range(99) >= gap_percent);
    next_data = random_data();
    out_ready = $urandom_range(99) >= stall_percent;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else if (clear) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[LATENCY-2:0], reserve};
    end
  end

  always @(posedge clk) begin
    if (reserve) pipe_data[0] <= next_data;
    for (int unsigned stage = 1; stage < LATENCY; stage++) pipe_data[stage] <= pipe_data[stage-1];
  end

  // SCOREBOARD
  // Events are compared with the word that the FIFO gave up one cycle earlier.
  word_e read_kind = WORD_CLEAN;
  bit    read_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (corrected !== (read_seen && read_kind == WORD_CORRECTED)) begin
        fail($sformatf("corrected %b after a %s word", corrected, read_seen ? read_kind.name() :
                       "missing"));
      end
      if (uncorrectable !== (read_seen && read_kind == WORD_UNCORRECTABLE)) begin
        fail($sformatf("uncorrectable %b after a %s word", uncorrectable, read_seen ?
                       read_kind.name() : "missing"));
      end
      corrected_seen += 32'(corrected);
      uncorrectable_seen += 32'(uncorrectable);
      read_seen = 1'b0;

      if (clear) begin
        sent_q.delete();
        stored_q.delete();
      end else begin
        if (u_dut.pop) begin
          if (stored_q.size() == 0) begin
            fail("word read from an empty FIFO");
          end else begin
            read_kind = stored_q.pop_front();
            read_seen = 1'b1;
          end
        end
        if (in_valid) stored_q.push_back(WORD_CLEAN);
        if (reserve) begin
          sent_q.push_back('{data: next_data, kind: WORD_CLEAN});
          beats_in++;
        end
        if (out_valid && out_ready) begin
          if (sent_q.size() == 0) begin
            fail("beat out with none sent");
          end else begin
            beat_t expected;
            expected = sent_q.pop_front();
            if (expected.kind != WORD_UNCORRECTABLE && out_data !== expected.data) begin
              fail($sformatf("beat %0d (%s): got %h want %h", beats_out, expected.kind.name(),
                             out_data, expected.data));
            end
          end
          beats_out++;
        end
        if (count_waits && want && !room) credit_waits++;
      end
    end
  end

  // FLIP INJECTION
  // Masks are built by the age of the word, moved to the storage entries and
  // applied at a falling edge, while the output is held and nothing is pushed.
  pair_word_t age_mask [PAIRS][DEPTH];
  pair_word_t flip_mask[PAIRS][DEPTH];
  bit         inject = 1'b0;
  word_e      kinds    [DEPTH];

  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_inject
    always @(negedge clk) begin
      if (inject) begin
        for (int unsigned entry = 0; entry < DEPTH; entry++) begin
          u_dut.g_pair[pair].u_fifo.slots[entry] = u_dut.g_pair[pair].u_fifo.slots[entry] ^
              flip_mask[pair][entry];
        end
      end
    end
  end

  function automatic void clear_masks();
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        age_mask[pair][entry]  = '0;
        flip_mask[pair][entry] = '0;
      end
    end
    for (int unsigned offset = 0; offset < DEPTH; offset++) kinds[offset] = WORD_CLEAN;
  endfunction

  // Bit `position` of a stored word, counted over its pair words in order.
  function automatic void mark_flip(input int unsigned offset, input int unsigned position);
    age_mask[position/PAIR_W][offset][position%PAIR_W] ^= 1'b1;
  endfunction

  task automatic cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    int unsigned waited = 0;
    produce = 1'b0;
    stall_percent = 30;
    while (sent_q.size() != 0 || !idle) begin
      @(posedge clk);
      if (++waited > TIMEOUT) begin
        fail($sformatf("%0d beats never came out", sent_q.size()));
        break;
      end
    end
    cycles(2);
  endtask

  // Fills the FIFO with the output held, so every credit sits in a stored word.
  task automatic fill();
    int unsigned waited = 0;
    stall_percent = 100;
    gap_percent = 0;
    produce = 1'b1;
    while (32'(u_dut.count) != DEPTH) begin
      @(posedge clk);
      if (++waited > TIMEOUT) begin
        fail("FIFO never filled");
        break;
      end
    end
    produce = 1'b0;
    cycles(LATENCY + 2);
    if (u_dut.count != u_dut.reserved || stored_q.size() != DEPTH) begin
      fail($sformatf("full FIFO holds %0d words on %0d credits", u_dut.count, u_dut.reserved));
    end
  endtask

  // Applies the masks to a full FIFO and records the kind of every word.
  task automatic apply_flips();
    int unsigned held;
    held = sent_q.size() - stored_q.size();  // beats in the skid ahead of the FIFO
    for (int unsigned offset = 0; offset < DEPTH; offset++) begin
      int unsigned entry;
      entry = (32'(u_dut.g_pair[0].u_fifo.read_ptr) + offset) % DEPTH;
      for (int unsigned pair = 0; pair < PAIRS; pair++) begin
        flip_mask[pair][entry] = age_mask[pair][offset];
      end
      stored_q[offset] = kinds[offset];
      sent_q[held+offset].kind = kinds[offset];
    end
    @(posedge clk);
    inject = 1'b1;
    @(negedge clk);
    @(posedge clk);
    inject = 1'b0;
    clear_masks();
  endtask

  // One single or adjacent double flip per word, sweeping every position.
  task automatic sweep(input int unsigned width_of_flip);
    int unsigned positions;
    positions = STORED_W - width_of_flip + 1;
    for (int unsigned first = 0; first < positions; first += DEPTH) begin
      fill();
      clear_masks();
      for (int unsigned offset = 0; offset < DEPTH; offset++) begin
        int unsigned position;
        position = first + offset;
        if (position < positions) begin
          for (int unsigned flip = 0; flip < width_of_flip; flip++) begin
            mark_flip(offset, position + flip);
          end
          kinds[offset] = WORD_CORRECTED;
          if (width_of_flip == 1) single_flips++;
          else double_flips++;
        end
      end
      apply_flips();
      drain();
    end
  endtask

  // Two flips in one codeword of some words, which must come out flagged.
  task automatic wrong_round();
    fill();
    clear_masks();
    for (int unsigned offset = 0; offset < DEPTH; offset++) begin
      if ($urandom_range(2) == 0) begin
        int unsigned pair;
        int unsigned code;
        int unsigned first;
        int unsigned second;
        pair = $urandom_range(PAIRS - 1);
        code = $urandom_range(1);
        first = $urandom_range(CODE_W - 1);
        second = (first + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
        mark_flip(offset, pair * PAIR_W + 2 * first + code);
        mark_flip(offset, pair * PAIR_W + 2 * second + code);
        kinds[offset] = WORD_UNCORRECTABLE;
        wrong_words++;
      end
    end
    apply_flips();
    drain();
  endtask

  // Random traffic with the output held back at random.
  task automatic traffic(input int unsigned beats, input int unsigned gaps,
                         input int unsigned stalls);
    int unsigned target;
    target = beats_in + beats;
    gap_percent = gaps;
    stall_percent = stalls;
    produce = 1'b1;
    while (beats_in < target) @(posedge clk);
    drain();
  endtask

  // A clear in mid-traffic drops every beat, and the block is idle one cycle later.
  task automatic clear_round();
    gap_percent = $urandom_range(50);
    stall_percent = $urandom_range(80);
    produce = 1'b1;
    cycles($urandom_range(40, 1));
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    if (!idle) fail("not idle in the cycle after a clear");
    if (out_valid) fail("beat held after a clear");
    drain();
  endtask

  initial begin
    int unsigned expected_corrected;

    clear_masks();
    cycles(3);
    rst_n = 1'b1;
    cycles(2);
    if (!idle || !room) fail("not idle with every credit free after reset");

    // Full rate with a free output: the credits never hold the producer back.
    count_waits = 1'b1;
    traffic(TRAFFIC_BEATS, 0, 0);
    count_waits = 1'b0;
    if (credit_waits != 0) fail($sformatf("producer held back %0d cycles at full rate",
                                          credit_waits));

    traffic(TRAFFIC_BEATS, 30, 40);
    traffic(TRAFFIC_BEATS, 5, 80);

    sweep(1);
    sweep(2);
    expected_corrected = single_flips + double_flips;
    if (corrected_seen != expected_corrected) begin
      fail($sformatf("%0d corrected events for %0d flipped words", corrected_seen,
                     expected_corrected));
    end

    for (int unsigned round = 0; round < WRONG_ROUNDS; round++) wrong_round();
    if (uncorrectable_seen != wrong_words) begin
      fail($sformatf("%0d uncorrectable events for %0d flagged words", uncorrectable_seen,
                     wrong_words));
    end

    for (int unsigned round = 0; round < CLEARS; round++) clear_round();
    traffic(TRAFFIC_BEATS, 10, 50);

    $display("tb_elastic: width %0d depth %0d, %0d pairs of (%0d,%0d), %0d stored bits",
             WIDTH, DEPTH, PAIRS, CODE_W, DATA_W, STORED_W);
    $display(
        "tb_elastic: %0d beats in, %0d out, %0d single and %0d adjacent double flips corrected, %0d words flagged",
        beats_in, beats_out, single_flips, double_flips, uncorrectable_seen);
    if (errors != 0) begin
      $display("tb_elastic: FAILED with %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
