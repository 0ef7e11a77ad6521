// Assertions bound into every da_axi_timeout.
module da_axi_timeout_checker
  import da_pkg::*;
#(
    parameter logic        [EXP_IDX_W-1:0] MASTER   = MASTER_OUT,
    parameter bit                          HAS_READ = 1'b0,
    parameter int unsigned                 COUNT_W  = 5
) (
    input logic                   clk,
    input logic                   rst_n,
    input timeout_t               regs_timeout,
    input logic                   axi_awvalid,
    input logic                   axi_awready,
    input logic                   axi_wvalid,
    input logic                   axi_wready,
    input logic                   axi_wlast,
    input logic                   axi_bvalid,
    input logic                   axi_bready,
    input logic                   axi_arvalid,
    input logic                   axi_arready,
    input logic                   axi_rvalid,
    input logic                   axi_rready,
    input logic                   axi_rlast,
    input fault_t                 timeout_fault,
    input logic     [COUNT_W-1:0] write_addr_count,
    input logic     [COUNT_W-1:0] write_last_count,
    input logic     [COUNT_W-1:0] read_count,
    input logic     [        4:0] pending
);

  localparam int unsigned CHANNELS = HAS_READ ? 5 : 3;

  logic aw_done;
  logic w_last_done;
  logic b_done;
  logic ar_done;
  logic r_done;

  assign aw_done     = axi_awvalid && axi_awready;
  assign w_last_done = axi_wvalid && axi_wready && axi_wlast;
  assign b_done      = axi_bvalid && axi_bready;
  assign ar_done     = axi_arvalid && axi_arready;
  assign r_done      = axi_rvalid && axi_rready;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // COUNTS NEVER NEGATIVE
  // A response needs a burst with its address and last W beat both in, and
  // a read beat needs an address in, so no count is decremented at zero.
  assert property (b_done |-> (write_addr_count != '0) && (write_last_count != '0))
  else $error("da_axi_timeout %m: write response with no burst waiting for one");

  assert property (HAS_READ && r_done |-> read_count != '0)
  else $error("da_axi_timeout %m: read beat with no read address outstanding");

  // COUNTS NEVER SATURATE
  assert property (write_addr_count == '1 |-> !(aw_done && !b_done))
  else $error("da_axi_timeout %m: more addresses outstanding than the count holds");

  assert property (write_last_count == '1 |-> !(w_last_done && !b_done))
  else $error("da_axi_timeout %m: more last W beats outstanding than the count holds");

  assert property (HAS_READ && (read_count == '1) |-> !(ar_done && !(r_done && axi_rlast)))
  else $error("da_axi_timeout %m: more read bursts outstanding than the count holds");

  // READ SIDE TIED OFF
  assert property (!HAS_READ |-> !axi_arvalid && !axi_rvalid)
  else $error("da_axi_timeout %m: read handshake on a master without a read side");

  // FAULTS ONLY WHEN ENABLED
  assert property (timeout_fault.valid |-> $past(regs_timeout) != '0)
  else $error("da_axi_timeout %m: fault raised with the watch disabled");

  assert property (regs_timeout == '0 |=> pending == '0)
  else $error("da_axi_timeout %m: expiry kept waiting with the watch disabled");

  // FAULT FIELDS
  assert property (timeout_fault.valid |->
                   (timeout_fault.cause == CAUSE_BUS_TIMEOUT) &&
                   (timeout_fault.exposure == MASTER) &&
                   (32'(timeout_fault.line) < CHANNELS))
  else
    $error(
        "da_axi_timeout %m: fault cause %0d exposure %0d line %0d",
        timeout_fault.cause,
        timeout_fault.exposure,
        timeout_fault.line
    );

  // FIRES ON A STALL, AND ONLY ON A STALL
  // Each channel's condition is rebuilt from the handshakes. A channel
  // expires in the limit-th cycle of its stall, or at once when the limit
  // drops below a running stall, and once per stall. Its fault must follow
  // within RAISE_CYCLES cycles, because expiries of one cycle leave one per
  // cycle, and no fault may name a channel that has not expired.
  localparam int unsigned RAISE_CYCLES = 5;
  localparam int unsigned ALL_CHANNELS = 5;

  int unsigned         model_addresses;
  int unsigned         model_lasts;
  int unsigned         model_reads;
  logic [ALL_CHANNELS-1:0] stalled;
  int unsigned         stall    [ALL_CHANNELS];
  logic [ALL_CHANNELS-1:0] stall_fired;
  logic [ALL_CHANNELS-1:0] expire;
  logic [ALL_CHANNELS-1:0] owed;
  int unsigned         owed_age [ALL_CHANNELS];
  logic [ALL_CHANNELS-1:0] raised;

  always_comb begin
    stalled[CHANNEL_AW] = axi_awvalid && !axi_awready;
    stalled[CHANNEL_W]  = axi_wvalid && !axi_wready;
    stalled[CHANNEL_B]  = model_addresses != 0 && model_lasts != 0 && !b_done;
    stalled[CHANNEL_AR] = HAS_READ && axi_arvalid && !axi_arready;
    stalled[CHANNEL_R]  = HAS_READ && model_reads != 0 && !r_done;
    for (int channel = 0; channel < ALL_CHANNELS; channel++) begin
      expire[channel] = stalled[channel] && !stall_fired[channel] && regs_timeout != '0
          && stall[channel] + 1 >= 32'(regs_timeout);
      raised[channel] = timeout_fault.valid && 32'(timeout_fault.line) == channel;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_addresses <= 0;
      model_lasts     <= 0;
      model_reads     <= 0;
      stall_fired     <= '0;
      owed            <= '0;
      for (int channel = 0; channel < ALL_CHANNELS; channel++) begin
        stall[channel]    <= 0;
        owed_age[channel] <= 0;
      end
    end else begin
      model_addresses <= model_addresses + 32'(aw_done) - 32'(b_done);
      model_lasts     <= model_lasts + 32'(w_last_done) - 32'(b_done);
      model_reads     <= model_reads + 32'(HAS_READ && ar_done) - 32'(HAS_READ && r_done && axi_rlast);
      for (int channel = 0; channel < ALL_CHANNELS; channel++) begin
        stall[channel] <= stalled[channel] ? stall[channel] + 1 : 0;
        stall_fired[channel] <= stalled[channel] && (stall_fired[channel] || expire[channel]);
        if (regs_timeout == '0) owed[channel] <= 1'b0;
        else owed[channel] <= (owed[channel] && !raised[channel]) || expire[channel];
        owed_age[channel] <= (owed[channel] && !raised[channel]) ? owed_age[channel] + 1 : 0;
      end
    end
  end

  for (genvar channel = 0; channel < ALL_CHANNELS; channel++) begin : g_fires
    assert property (raised[channel] |-> owed[channel])
    else $error("da_axi_timeout %m: channel %0d fault without an expired stall", channel);

    // A limit below 5 lets lower channels that stall again and again hold a
    // higher one back, as the one-per-cycle rule allows, so the bound is
    // checked for limits of 5 and more.
    assert property (32'(regs_timeout) >= RAISE_CYCLES |-> owed_age[channel] < RAISE_CYCLES)
    else $error("da_axi_timeout %m: channel %0d expired %0d cycles ago without a fault",
                channel, owed_age[channel]);
  end

endmodule

bind da_axi_timeout da_axi_timeout_checker #(
    .MASTER  (MASTER),
    .HAS_READ(HAS_READ),
    .COUNT_W (COUNT_W)
) u_timeout_checker (.*);
