// Handshake timers of one AXI4 master, raising a bus-timeout fault on expiry.
module da_axi_timeout
  import da_pkg::*;
#(
    parameter logic        [EXP_IDX_W-1:0] MASTER   = MASTER_OUT,
    parameter bit                          HAS_READ = 1'b0,
    parameter int unsigned                 COUNT_W  = 5            // bursts tracked per count
) (
    input logic     clk,
    input logic     rst_n,
    input timeout_t regs_timeout, // zero disables

    // WRITE CHANNELS
    input logic axi_awvalid,
    input logic axi_awready,
    input logic axi_wvalid,
    input logic axi_wready,
    input logic axi_wlast,
    input logic axi_bvalid,
    input logic axi_bready,

    // READ CHANNELS, TIED LOW WITHOUT HAS_READ
    input logic axi_arvalid,
    input logic axi_arready,
    input logic axi_rvalid,
    input logic axi_rready,
    input logic axi_rlast,

    output fault_t timeout_fault
);

  localparam int unsigned CHANNELS = 5;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [CHANNELS-1:0] channel_set_t;

  logic                        aw_done;
  logic                        w_last_done;
  logic                        b_done;
  logic                        ar_done;
  logic                        r_done;
  logic                        r_last_done;

  count_t                      write_addr_count;  // addresses transferred, no response yet
  count_t                      write_last_count;  // last W beats transferred, no response yet
  count_t                      read_count;  // read addresses transferred, last beat not yet

  channel_set_t                waiting;
  timeout_t     [CHANNELS-1:0] timer;
  timeout_t     [CHANNELS-1:0] timer_next;
  channel_set_t                reached;
  channel_set_t                fired;
  channel_set_t                expired;
  channel_set_t                pending;
  channel_set_t                candidates;
  channel_set_t                raised;
  channel_e                    raised_channel;
  logic                        enabled;

  function automatic count_t count_step(input count_t count, input logic up, input logic down);
    if (up && !down) return (count == '1) ? count : count + 1'b1;
    if (down && !up) return (count == '0) ? count : count - 1'b1;
    return count;
  endfunction

  // HANDSHAKES
  assign aw_done     = axi_awvalid && axi_awready;
  assign w_last_done = axi_wvalid && axi_wready && axi_wlast;
  assign b_done      = axi_bvalid && axi_bready;
  assign ar_done     = HAS_READ && axi_arvalid && axi_arready;
  assign r_done      = HAS_READ && axi_rvalid && axi_rready;
  assign r_last_done = r_done && axi_rlast;

  // OUTSTANDING BURSTS
  // Addresses and last W beats are counted apart, because the last W beat
  // of a burst can be transferred before its address.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_count <= '0;
      write_last_count <= '0;
      read_count       <= '0;
    end else begin
      write_addr_count <= count_step(write_addr_count, aw_done, b_done);
      write_last_count <= count_step(write_last_count, w_last_done, b_done);
      read_count       <= count_step(read_count, ar_done, r_last_done);
    end
  end

  // CONDITIONS
  assign waiting[CHANNEL_AW] = axi_awvalid && !axi_awready;
  assign waiting[CHANNEL_W] = axi_wvalid && !axi_wready;
  assign waiting[CHANNEL_B] = (write_addr_count != '0) && (write_last_count != '0) && !b_done;
  assign waiting[CHANNEL_AR] = HAS_READ && axi_arvalid && !axi_arready;
  assign waiting[CHANNEL_R] = HAS_READ && (read_count != '0) && !r_done;

  // TIMERS
  // A timer holds the waiting cycles before this one, so it reaches the limit
  // in the cycle that counts as the limit-th. A limit written below a running
  // timer expires it at once.
  assign enabled = regs_timeout != '0;

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    assign timer_next[channel] = (timer[channel] == '1) ? timer[channel] : timer[channel] + 1'b1;
    assign reached[channel]    = waiting[channel] && (timer_next[channel] >= regs_timeout);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        timer[channel] <= '0;
        fired[channel] <= 1'b0;
      end else if (!waiting[channel]) begin
        timer[channel] <= '0;
        fired[channel] <= 1'b0;
      end else begin
        timer[channel] <= timer_next[channel];
        fired[channel] <= fired[channel] || (enabled && reached[channel]);
      end
    end
  end

  assign expired    = enabled ? (reached & ~fired) : '0;

  // FAULTS, LOWEST CHANNEL FIRST
  // Expiries of one cycle leave one per cycle, and a limit of zero drops
  // those still waiting.
  assign candidates = (enabled ? pending : '0) | expired;
  assign raised     = candidates & (~candidates + 1'b1);

  always_comb begin
    raised_channel = CHANNEL_AW;
    for (int channel = CHANNELS - 1; channel >= 0; channel--) begin
      if (raised[channel]) raised_channel = channel_e'(channel);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending       <= '0;
      timeout_fault <= '0;
    end else begin
      pending                <= candidates & ~raised;
      timeout_fault.valid    <= candidates != '0;
      timeout_fault.cause    <= CAUSE_BUS_TIMEOUT;
      timeout_fault.exposure <= MASTER;
      timeout_fault.line     <= row_t'(raised_channel);
    end
  end

endmodule
