// One da_axi_timeout with both sides, a short limit and a legal slave.
module timeout_proof
  import da_pkg::*;
#(
    parameter int unsigned COUNT_W   = 3,
    parameter int unsigned LIMIT_MIN = 5,
    parameter int unsigned LIMIT_MAX = 12
) (
    input logic     clk,
    input logic     rst_n,
    input timeout_t regs_timeout,
    input logic     axi_awvalid,
    input logic     axi_awready,
    input logic     axi_wvalid,
    input logic     axi_wready,
    input logic     axi_wlast,
    input logic     axi_bvalid,
    input logic     axi_arvalid,
    input logic     axi_arready,
    input logic     axi_rvalid,
    input logic     axi_rlast
);

  localparam int unsigned CHANNELS = 5;
  localparam int unsigned STALL_W = 5;
  localparam int unsigned AGE_W = 4;
  localparam int unsigned RAISE_CYCLES = 5;  // cycles from expiry to the fault, at most

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [STALL_W-1:0] stall_t;

  fault_t timeout_fault;

  da_axi_timeout #(
      .MASTER  (MASTER_REF),
      .HAS_READ(1'b1),
      .COUNT_W (COUNT_W)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_timeout (regs_timeout),
      .axi_awvalid  (axi_awvalid),
      .axi_awready  (axi_awready),
      .axi_wvalid   (axi_wvalid),
      .axi_wready   (axi_wready),
      .axi_wlast    (axi_wlast),
      .axi_bvalid   (axi_bvalid),
      .axi_bready   (1'b1),
      .axi_arvalid  (axi_arvalid),
      .axi_arready  (axi_arready),
      .axi_rvalid   (axi_rvalid),
      .axi_rready   (1'b1),
      .axi_rlast    (axi_rlast),
      .timeout_fault(timeout_fault)
  );

`ifdef FORMAL
  // RESET AT THE START
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // OUTSTANDING BURSTS OF A LEGAL SLAVE
  logic   aw_done;
  logic   w_last_done;
  logic   b_done;
  logic   ar_done;
  logic   r_last_done;
  count_t addresses;
  count_t lasts;
  count_t reads;

  assign aw_done     = axi_awvalid && axi_awready;
  assign w_last_done = axi_wvalid && axi_wready && axi_wlast;
  assign b_done      = axi_bvalid;
  assign ar_done     = axi_arvalid && axi_arready;
  assign r_last_done = axi_rvalid && axi_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addresses <= '0;
      lasts     <= '0;
      reads     <= '0;
    end else begin
      addresses <= addresses + count_t'(aw_done) - count_t'(b_done);
      lasts     <= lasts + count_t'(w_last_done) - count_t'(b_done);
      reads     <= reads + count_t'(ar_done) - count_t'(r_last_done);
    end
  end

  always_comb begin
    if (axi_bvalid) assume (addresses != '0 && lasts != '0);
    if (axi_rvalid) assume (reads != '0);
    assume (addresses != '1 && lasts != '1 && reads != '1);
    assume (regs_timeout == '0
            || (32'(regs_timeout) >= LIMIT_MIN && 32'(regs_timeout) <= LIMIT_MAX));
  end

  // CONDITIONS OF THE SPECIFICATION
  logic [CHANNELS-1:0] waiting;

  assign waiting[CHANNEL_AW] = axi_awvalid && !axi_awready;
  assign waiting[CHANNEL_W]  = axi_wvalid && !axi_wready;
  assign waiting[CHANNEL_B]  = addresses != '0 && lasts != '0 && !b_done;
  assign waiting[CHANNEL_AR] = axi_arvalid && !axi_arready;
  assign waiting[CHANNEL_R]  = reads != '0 && !axi_rvalid;

  // TIMER MODEL
  // A channel expires in the cycle that is the limit-th of its stall, or at
  // once when the limit drops below a running stall, and once per stall.
  stall_t     [CHANNELS-1:0] stall;
  logic       [CHANNELS-1:0] fired;
  logic       [CHANNELS-1:0] expire;
  logic       [CHANNELS-1:0] owed;
  logic       [CHANNELS-1:0] raised;
  logic [CHANNELS-1:0][AGE_W-1:0] age;

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    stall_t stall_now;

    assign stall_now = (stall[channel] == '1) ? stall[channel] : stall[channel] + 1'b1;
    assign expire[channel] = waiting[channel] && !fired[channel] && regs_timeout != '0
        && 32'(stall_now) >= 32'(regs_timeout);
    assign raised[channel] = timeout_fault.valid && 32'(timeout_fault.line) == channel;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stall[channel] <= '0;
        fired[channel] <= 1'b0;
        owed[channel]  <= 1'b0;
        age[channel]   <= '0;
      end else begin
        stall[channel] <= waiting[channel] ? stall_now : '0;
        fired[channel] <= waiting[channel] && (fired[channel] || expire[channel]);
        if (regs_timeout == '0) begin
          owed[channel] <= 1'b0;
        end else begin
          owed[channel] <= (owed[channel] && !raised[channel]) || expire[channel];
        end
        age[channel] <= (owed[channel] && !raised[channel]) ? age[channel] + 1'b1 : '0;
      end
    end

    // PROPERTIES
    always_comb begin
      if (started && rst_n) begin
        if (raised[channel]) assert (owed[channel]);
        assert (!(expire[channel] && owed[channel] && !raised[channel]));
        assert (32'(age[channel]) < RAISE_CYCLES);
      end
    end
  end

  always_comb begin
    if (started && rst_n && timeout_fault.valid) begin
      assert (timeout_fault.cause == CAUSE_BUS_TIMEOUT);
      assert (timeout_fault.exposure == MASTER_REF);
      assert (32'(timeout_fault.line) < CHANNELS);
    end
  end
`endif

endmodule
