#include "tb_env.h"

#include <cstdio>
#include <cstdlib>

#include "Vda_top.h"
#include "Vda_top__Dpi.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace tb {

namespace {

Env* active_env = nullptr;

std::string hex_address(uint32_t address) {
  char text[16];
  std::snprintf(text, sizeof text, "%05x", address);
  return text;
}

}  // namespace

Env::Env(const EnvOptions& options)
    : out_write("m_out", out_memory, [this](const std::string& text) { fail(text); }),
      ref_write("m_ref write", ref_memory, [this](const std::string& text) { fail(text); }),
      ref_read("m_ref read", ref_memory, [this](const std::string& text) { fail(text); }) {
  name_ = options.name;
  context_ = std::make_unique<VerilatedContext>();
  std::vector<const char*> arguments{"tb"};
  for (const std::string& plusarg : options.plusargs) arguments.push_back(plusarg.c_str());
  context_->commandArgs(static_cast<int>(arguments.size()), arguments.data());
  context_->randReset(options.rand_reset);
  context_->randSeed(static_cast<int>(options.seed % 0x7fffffffu) + 1);
  // Assertion failures are counted and end the test from step(), not the process.
  context_->errorLimit(1 << 30);
  context_->fatalOnError(false);
  top_ = std::make_unique<Vda_top>(context_.get(), "top");
  active_env = this;

  stream.configure(options.seed * 3 + 1);
  watchdog_span_ = options.watchdog;
  watchdog_ = options.watchdog;
  // Start with rst_n high and then lower it, so the asynchronous resets see an edge.
  reset_asserted_ = false;
  drive();
  top_->clk = 0;
  top_->eval();
  reset_asserted_ = true;
  drive();
  top_->eval();
}

Env::~Env() {
  top_->final();
#if VM_COVERAGE
  context_->coveragep()->write(("coverage_" + name_ + ".dat").c_str());
#endif
  if (active_env == this) active_env = nullptr;
}

// FAILURES
void Env::fail(const std::string& message) {
  failures_.push_back("cycle " + std::to_string(cycle_) + ": " + message);
  throw TestStop(failures_.back());
}

void Env::note(const std::string& message) { std::printf("  %s\n", message.c_str()); }

// PINS
bool Env::irq() const { return top_->irq; }
bool Env::tready() const { return top_->s_axis_tready; }

void Env::drive() {
  top_->rst_n = !reset_asserted_;

  const StreamPins& stream_pins = stream.pins();
  top_->s_axis_tdata = stream_pins.tdata;
  top_->s_axis_tuser = stream_pins.tuser;
  top_->s_axis_tlast = stream_pins.tlast;
  top_->s_axis_tvalid = stream_pins.tvalid;

  const ApbPins& apb_pins = apb_master.pins();
  top_->apb_paddr = apb_pins.paddr;
  top_->apb_psel = apb_pins.psel;
  top_->apb_penable = apb_pins.penable;
  top_->apb_pwrite = apb_pins.pwrite;
  top_->apb_pwdata = apb_pins.pwdata;
  top_->apb_pstrb = apb_pins.pstrb;
  top_->apb_pprot = apb_pins.pprot;

  const AxiWriteResponse& out = out_write.response();
  top_->m_out_awready = out.awready;
  top_->m_out_wready = out.wready;
  top_->m_out_bvalid = out.bvalid;
  top_->m_out_bid = out.bid;
  top_->m_out_bresp = out.bresp;

  const AxiWriteResponse& ref = ref_write.response();
  top_->m_ref_awready = ref.awready;
  top_->m_ref_wready = ref.wready;
  top_->m_ref_bvalid = ref.bvalid;
  top_->m_ref_bid = ref.bid;
  top_->m_ref_bresp = ref.bresp;

  const AxiReadResponse& read = ref_read.response();
  top_->m_ref_arready = read.arready;
  top_->m_ref_rvalid = read.rvalid;
  top_->m_ref_rid = read.rid;
  top_->m_ref_rresp = read.rresp;
  top_->m_ref_rlast = read.rlast;
  for (int word = 0; word < 4; word++) {
    uint32_t value = 0;
    for (int byte = 0; byte < 4; byte++) value |= uint32_t{read.rdata[4 * word + byte]} << (8 * byte);
    top_->m_ref_rdata[word] = value;
  }
}

void Env::sample_axi(AxiWritePins& out, AxiWritePins& ref, AxiReadPins& read) const {
  out.awvalid = top_->m_out_awvalid;
  out.awaddr = top_->m_out_awaddr;
  out.awid = top_->m_out_awid;
  out.awlen = top_->m_out_awlen;
  out.awsize = top_->m_out_awsize;
  out.awburst = top_->m_out_awburst;
  out.awlock = top_->m_out_awlock;
  out.awcache = top_->m_out_awcache;
  out.awprot = top_->m_out_awprot;
  out.awqos = top_->m_out_awqos;
  out.wvalid = top_->m_out_wvalid;
  out.wstrb = top_->m_out_wstrb;
  out.wlast = top_->m_out_wlast;
  out.bready = top_->m_out_bready;
  for (int byte = 0; byte < 16; byte++) {
    out.wdata[byte] = static_cast<uint8_t>(top_->m_out_wdata[byte / 4] >> (8 * (byte % 4)));
  }

  ref.awvalid = top_->m_ref_awvalid;
  ref.awaddr = top_->m_ref_awaddr;
  ref.awid = top_->m_ref_awid;
  ref.awlen = top_->m_ref_awlen;
  ref.awsize = top_->m_ref_awsize;
  ref.awburst = top_->m_ref_awburst;
  ref.awlock = top_->m_ref_awlock;
  ref.awcache = top_->m_ref_awcache;
  ref.awprot = top_->m_ref_awprot;
  ref.awqos = top_->m_ref_awqos;
  ref.wvalid = top_->m_ref_wvalid;
  ref.wstrb = top_->m_ref_wstrb;
  ref.wlast = top_->m_ref_wlast;
  ref.bready = top_->m_ref_bready;
  for (int byte = 0; byte < 16; byte++) {
    ref.wdata[byte] = static_cast<uint8_t>(top_->m_ref_wdata[byte / 4] >> (8 * (byte % 4)));
  }

  read.arvalid = top_->m_ref_arvalid;
  read.araddr = top_->m_ref_araddr;
  read.arid = top_->m_ref_arid;
  read.arlen = top_->m_ref_arlen;
  read.arsize = top_->m_ref_arsize;
  read.arburst = top_->m_ref_arburst;
  read.arlock = top_->m_ref_arlock;
  read.arcache = top_->m_ref_arcache;
  read.arprot = top_->m_ref_arprot;
  read.arqos = top_->m_ref_arqos;
  read.rready = top_->m_ref_rready;
}

bool Env::ref_port_quiet() const {
  return !top_->m_ref_awvalid && !top_->m_ref_wvalid && !top_->m_ref_arvalid;
}

bool Env::camera_windows() const { return sizeof(top_->apb_paddr) > 2; }

bool Env::awvalid_waiting() const { return top_->m_out_awvalid && !top_->m_out_awready; }

// CLOCK
void Env::step(uint64_t cycles) {
  for (uint64_t count = 0; count < cycles; count++) {
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);

    // Values before the edge decide every handshake at it
    bool tready = top_->s_axis_tready;
    bool pready = top_->apb_pready;
    uint32_t prdata = top_->apb_prdata;
    bool pslverr = top_->apb_pslverr;
    AxiWritePins out_pins, ref_pins;
    AxiReadPins read_pins;
    sample_axi(out_pins, ref_pins, read_pins);

    // The first edge in reset is skipped: with a random start state the synchronized
    // reset may already be low, so the asynchronous resets see no edge before it.
    if (reset_asserted_ && reset_cycles_++ > 0) {
      std::string high;
      if (tready) high += " s_axis_tready";
      if (pready) high += " apb_pready";
      if (out_pins.awvalid || out_pins.wvalid) high += " m_out valid";
      if (ref_pins.awvalid || ref_pins.wvalid || read_pins.arvalid) high += " m_ref valid";
      if (top_->irq) high += " irq";
      if (!high.empty()) fail("high while rst_n is low:" + high);
    }

    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    cycle_++;

    if (!reset_asserted_) {
      stream.tick(cycle_, tready);
      apb_master.tick(cycle_, pready, prdata, pslverr);
      out_write.tick(cycle_, out_pins);
      ref_write.tick(cycle_, ref_pins);
      ref_read.tick(cycle_, read_pins);
      if (!tready) tready_low_cycles_++;
    }
    if (irq_armed_ && irq_rise_cycle_ == 0 && top_->irq) irq_rise_cycle_ = cycle_;
    drive();

    // Checkers that have no reset input can fire on the random start state
    // while rst_n is low, so only failures after the release count.
    if (reset_asserted_) {
      reset_errors_ = static_cast<uint64_t>(context_->errorCount());
    } else if (static_cast<uint64_t>(context_->errorCount()) > reset_errors_) {
      fail("an assertion in a bound checker failed (see the log above)");
    }
    if (cycle_ >= watchdog_) fail("watchdog: no progress within " + std::to_string(watchdog_span_) + " cycles");
    if (cycle_hook) cycle_hook();
  }
}

void Env::set_reset(bool asserted) {
  reset_asserted_ = asserted;
  reset_cycles_ = 0;
  if (asserted) {
    stream.reset();
    apb_master.reset();
    out_write.reset();
    ref_write.reset();
    ref_read.reset();
  }
  drive();
  top_->eval();
}

void Env::reset(int cycles) {
  set_reset(true);
  step(static_cast<uint64_t>(cycles));
  set_reset(false);
}

void Env::wait_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  uint64_t end = cycle_ + limit;
  while (!done()) {
    if (cycle_ >= end) fail("timeout after " + std::to_string(limit) + " cycles waiting for " + what);
    step();
  }
}

void Env::arm_irq_monitor() {
  irq_armed_ = true;
  irq_rise_cycle_ = 0;
}

// REGISTER PORT
ApbResult Env::apb(uint32_t address, bool write, uint32_t data) {
  apb_master.start(address, write, data);
  drive();
  wait_until([this] { return apb_master.done(); }, 20000,
             std::string("APB ") + (write ? "write" : "read") + " of 0x" + hex_address(address));
  return apb_master.result();
}

ApbResult Env::apb_after_reset(uint32_t address, bool write, uint32_t data, int release_cycles) {
  set_reset(true);
  step(8);
  set_reset(false);
  // The setup phase lands on the edge given by release_cycles after rst_n rises.
  step(static_cast<uint64_t>(release_cycles));
  return apb(address, write, data);
}

uint32_t Env::read(uint32_t address) {
  ApbResult result = apb(address, false, 0);
  if (result.error) {
    fail("PSLVERR on a read of 0x" + hex_address(address));
  }
  return result.data;
}

bool Env::write(uint32_t address, uint32_t data) { return !apb(address, true, data).error; }

// MERGE TAP
void Env::merge_beat(int flags, uint32_t pixel0, uint32_t pixel1) {
  bool sof = flags & 4;
  bool eol = flags & 2;
  bool eof = flags & 1;
  if (sof || merge_frames_.empty() || merge_frames_.back().finished) {
    merge_frames_.emplace_back();
  }
  MergeCapture& frame = merge_frames_.back();
  static const bool trace = std::getenv("TB_TRACE_FLOW") != nullptr;
  if (trace && flags) {
    std::printf("merge beat %zu of capture %zu marks %d\n", frame.samples.size() / 2, merge_frames_.size() - 1, flags);
  }
  frame.samples.push_back(pixel0 & 0x1ffff);
  frame.samples.push_back(pixel1 & 0x1ffff);
  if (eol) frame.rows++;
  if (eof) frame.finished = true;
}

// FRONT-END TAP
void Env::fe_beat(int flags, int exposure, const uint32_t* values) {
  if ((flags & 4) && exposure == 0) fe_frames_.emplace_back();
  if (fe_frames_.empty()) return;
  FeCapture& frame = fe_frames_.back();
  for (int lane = 0; lane < 2; lane++) {
    frame.sat[exposure].push_back(static_cast<uint8_t>(values[3 * lane]));
    frame.level[exposure].push_back(values[3 * lane + 1]);
    frame.gained[exposure].push_back(values[3 * lane + 2]);
  }
}

// UNIT BOUNDARIES
void Env::flow_mark(int stage, int flags) {
  if (stage < 0 || stage >= kFlowStages) return;
  static const bool trace = std::getenv("TB_TRACE_FLOW") != nullptr;
  if (trace) std::printf("flow cycle %llu stage %d marks %d\n", static_cast<unsigned long long>(cycle_), stage, flags);
  if (flags & 4) flow_[stage].frames++;
  if (flags & 2) flow_[stage].rows++;
  if (flags & 1) {
    flow_[stage].ends++;
    flow_[stage].end_cycles.push_back(cycle_);
  }
}

std::string Env::flow_report() const {
  static const char* const names[kFlowStages] = {"align", "fe", "merge", "sdn", "demosaic", "ccm", "tone", "tnr"};
  std::string text = "sof/rows/eof out of";
  for (int stage = 0; stage < kFlowStages; stage++) {
    text += std::string(" ") + names[stage] + " " + std::to_string(flow_[stage].frames) + "/" +
            std::to_string(flow_[stage].rows) + "/" + std::to_string(flow_[stage].ends);
  }
  return text;
}

}  // namespace tb

extern "C" void tb_flow_mark(int stage, int flags) {
  if (tb::active_env) tb::active_env->flow_mark(stage, flags);
}

extern "C" void tb_fe_beat(int flags, int exposure, int sat0, int level0, int gained0, int sat1,
                           int level1, int gained1) {
  if (!tb::active_env) return;
  uint32_t values[6] = {static_cast<uint32_t>(sat0),  static_cast<uint32_t>(level0),
                        static_cast<uint32_t>(gained0), static_cast<uint32_t>(sat1),
                        static_cast<uint32_t>(level1), static_cast<uint32_t>(gained1)};
  tb::active_env->fe_beat(flags, exposure, values);
}

extern "C" void tb_align_fault() {
  if (tb::active_env) tb::active_env->align_fault();
}

extern "C" void tb_merge_beat(int flags, int pixel0, int pixel1) {
  if (tb::active_env) {
    tb::active_env->merge_beat(flags, static_cast<uint32_t>(pixel0), static_cast<uint32_t>(pixel1));
  }
}
