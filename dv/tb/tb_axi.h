#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <unordered_map>
#include <utility>
#include <vector>

#include "tb_random.h"

namespace tb {

using FailFunction = std::function<void(const std::string&)>;

constexpr uint8_t RESP_OKAY = 0;
constexpr uint8_t RESP_SLVERR = 2;
constexpr uint8_t RESP_DECERR = 3;

// DRAM CONTENTS
class SparseMemory {
 public:
  void write_beat(uint64_t address, const uint8_t* data, uint16_t strobes);
  void read_beat(uint64_t address, uint8_t* data) const;
  bool read_byte(uint64_t address, uint8_t* value) const;
  void flip(uint64_t address, int bit);
  void clear() { lines_.clear(); }
  size_t written_bytes() const;

  template <class Visit>
  void for_each_written(Visit visit) const {
    for (const auto& [line_address, line] : lines_) {
      for (int byte = 0; byte < 16; byte++) {
        if (line.valid & (1u << byte)) visit(line_address + byte, line.data[byte]);
      }
    }
  }

 private:
  struct Line {
    uint8_t data[16] = {};
    uint16_t valid = 0;
  };
  std::unordered_map<uint64_t, Line> lines_;
};

// HANGS
// Channel codes as the bus timeout log gives them
enum class Channel { kAw = 0, kW = 1, kB = 2, kAr = 3, kR = 4 };
constexpr int kChannels = 5;
const char* channel_name(Channel channel);

// A channel that stops answering from a chosen burst (numbered on that
// channel since reset) and beat, not before a chosen cycle, for a number of
// cycles or until released. AW and AR hold their READY low, W holds WREADY
// low, B and R raise no new VALID.
struct Hang {
  bool armed = false;
  bool scrub = false;        // from_burst counts scrub transactions only (R and B)
  uint64_t from_burst = 0;
  int from_beat = 0;         // W and R only: beats of that burst let through first
  uint64_t from_cycle = 0;
  uint64_t cycles = 0;       // 0 holds until release
  uint64_t since = 0;        // first cycle held, 0 before
  uint64_t released = 0;     // cycle of the release or the end of the duration
};

// Runs of consecutive cycles in which the bus timeout of a channel counts,
// as the specification defines its condition, seen from the slave.
struct StallWatch {
  uint64_t run_start = 0;    // first cycle of the run in progress, 0 when none
  uint64_t longest = 0;
  uint64_t longest_start = 0;
  uint64_t first_reaching = 0;  // start of the first run that reached the mark
  uint64_t mark = 0;
  void tick(uint64_t cycle, bool counting);
};

// SCRUB TRANSACTIONS
// The bench hands each slave the bursts of every sweep that the model
// starts. A read burst is a scrub read when it is the next burst of those
// sweeps in issue order, and a write burst is a scrub write when it has the
// address and length of a burst that the model writes back. A frame read is
// a 4-beat tile and never lands in a buffer that a sweep holds, so the order
// alone tells them apart. A range arms a resting buffer besides: a write
// burst inside it, or a read burst inside it that is not a 4-beat tile, is
// a scrub transaction too, so that one the model does not expect is counted.
struct ScrubBurstKey {
  uint64_t address = 0;
  int beats = 0;
};

struct ScrubRange {
  uint64_t begin = 0;
  uint64_t end = 0;
};

// SLAVE BEHAVIOUR
struct AxiSlaveSettings {
  double aw_stall = 0.0;        // probability of AWREADY low in a cycle
  double w_stall = 0.0;
  double b_stall = 0.0;         // probability of holding BVALID back in a cycle
  double ar_stall = 0.0;
  double r_stall = 0.0;
  bool aw_waits_for_w = false;  // AWREADY only after a W beat of that burst was seen
  bool aw_hold = false;         // AWREADY forced low
  bool w_hold = false;          // WREADY forced low
  bool b_hold = false;          // no new BVALID
  bool ar_hold = false;         // ARREADY forced low
  bool r_hold = false;          // no new RVALID
  int write_latency = 8;        // cycles from the last W beat to BVALID
  int read_latency = 256;       // cycles from AR to the first R beat
  int max_reads = 16;           // read bursts outstanding
  std::map<uint64_t, uint8_t> write_errors;  // burst number (AW order) to BRESP
  std::map<uint64_t, uint8_t> read_errors;   // burst number (AR order) to RRESP
  // Burst or beat address to response, each used by the first burst or beat
  // at that address and then dropped
  std::map<uint64_t, uint8_t> write_error_addresses;
  std::map<uint64_t, uint8_t> read_error_beats;

  // Rest scrub on m_ref. Scrub writes may strobe single 4-byte words.
  // Errors are chosen by scrub transaction number since reset (the first
  // beat of a read answers with the code) or by the burst's address.
  bool word_strobes = false;
  std::vector<ScrubRange> scrub_ranges;
  std::map<uint64_t, uint8_t> scrub_read_errors;
  std::map<uint64_t, uint8_t> scrub_write_errors;
  std::map<uint64_t, uint8_t> scrub_read_error_addresses;
  std::map<uint64_t, uint8_t> scrub_write_error_addresses;
  // Outstanding limits of the specification, checked where not zero
  int frame_limit = 0;
  int scrub_limit = 0;
};

bool in_scrub_range(const AxiSlaveSettings& settings, uint64_t address);

struct ReadRecord {
  uint64_t address = 0;
  int beats = 0;
  uint64_t cycle = 0;  // AR handshake
  bool error = false;  // a beat was answered with SLVERR or DECERR
  bool scrub = false;
  uint64_t last_cycle = 0;  // last R beat
};

// PORT SIGNALS
struct AxiWritePins {
  bool awvalid = false;
  uint64_t awaddr = 0;
  uint8_t awid = 0, awlen = 0, awsize = 0, awburst = 0, awlock = 0, awcache = 0, awprot = 0,
          awqos = 0;
  bool wvalid = false;
  uint8_t wdata[16] = {};
  uint16_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
};

struct AxiWriteResponse {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint8_t bid = 0;
  uint8_t bresp = 0;
};

struct AxiReadPins {
  bool arvalid = false;
  uint64_t araddr = 0;
  uint8_t arid = 0, arlen = 0, arsize = 0, arburst = 0, arlock = 0, arcache = 0, arprot = 0,
          arqos = 0;
  bool rready = false;
};

struct AxiReadResponse {
  bool arready = false;
  bool rvalid = false;
  uint8_t rid = 0;
  uint8_t rdata[16] = {};
  uint8_t rresp = 0;
  bool rlast = false;
};

struct BurstRecord {
  uint64_t address = 0;
  int beats = 0;
  int zero_strobe_beats = 0;
  uint8_t resp = 0;
  uint64_t response_cycle = 0;  // B handshake
  uint64_t address_cycle = 0;   // AW handshake
  bool scrub = false;
  int strobed_words = 0;        // 4-byte words with their strobes set
  uint64_t word_mask = 0;       // the same, bit i for word i of the burst
};

// WRITE SLAVE
class AxiWriteSlave {
 public:
  AxiWriteSlave(const std::string& name, SparseMemory& memory, FailFunction fail)
      : name_(name), memory_(memory), fail_(std::move(fail)) {}

  void configure(const AxiSlaveSettings& settings, uint64_t seed);
  AxiSlaveSettings& settings() { return settings_; }
  void reset();
  void tick(uint64_t cycle, const AxiWritePins& pins);
  const AxiWriteResponse& response() const { return response_; }

  // Addresses issued (AWVALID rose) but not yet answered on B.
  uint64_t outstanding() const { return aw_issued_ - b_sent_; }
  bool quiet() const;
  uint64_t aw_issued() const { return aw_issued_; }
  uint64_t aw_accepted() const { return aw_accepted_; }
  uint64_t bursts_done() const { return b_sent_; }
  uint64_t w_beats() const { return w_beats_; }
  uint64_t error_responses() const { return error_responses_; }
  uint64_t first_error_cycle() const { return first_error_cycle_; }
  uint64_t awvalid_wait_cycles() const { return awvalid_wait_cycles_; }
  const std::vector<BurstRecord>& bursts() const { return completed_; }
  // Address of the burst whose B response comes next, 0 when none waits.
  uint64_t next_response_address() const { return responses_.empty() ? 0 : responses_.front().record.address; }

  // Hangs on AW, W and B
  void hang(Channel channel, uint64_t from_burst, int from_beat = 0, uint64_t from_cycle = 0, uint64_t cycles = 0);
  // B withheld from the scrub write of that number since reset on
  void hang_scrub(uint64_t from_scrub, uint64_t cycles = 0);
  void release(Channel channel);
  void release_all();
  const Hang& hang_state(Channel channel) const { return hangs_[static_cast<int>(channel)]; }
  bool holding(Channel channel) const { return holding_[static_cast<int>(channel)]; }
  StallWatch& stall(Channel channel) { return stalls_[static_cast<int>(channel)]; }
  void set_stall_mark(uint64_t cycles);
  uint64_t completed_waiting() const { return responses_.size(); }  // bursts with address and last W beat, no B yet

  // Written bursts of a sweep that the model started, and none after an abort
  void expect_scrub(const std::vector<ScrubBurstKey>& bursts);
  void drop_expected_scrub() { expected_scrub_.clear(); }
  size_t expected_scrub_left() const { return expected_scrub_.size(); }

  // Scrub writes accepted at AW, answered with an error, and outstanding
  uint64_t scrub_writes() const { return scrub_writes_; }
  uint64_t scrub_write_errors() const { return scrub_write_errors_; }
  uint64_t scrub_strobed_words() const { return scrub_strobed_words_; }
  int scrub_outstanding() const { return scrub_outstanding_; }
  int most_scrub_outstanding() const { return most_scrub_outstanding_; }
  int most_frame_outstanding() const { return most_frame_outstanding_; }

 private:
  struct PendingBurst {
    uint64_t number = 0;
    uint64_t address = 0;
    uint64_t address_cycle = 0;
    int beats = 0;
    bool has_address = false;
    bool scrub = false;
    uint64_t scrub_number = 0;
    int data_beats = 0;
    int zero_strobe_beats = 0;
    std::vector<std::vector<uint8_t>> data;
    std::vector<uint16_t> strobes;
  };
  struct Response {
    uint64_t number = 0;
    uint64_t ready_cycle = 0;
    uint64_t scrub_number = 0;
    BurstRecord record;
  };

  PendingBurst& burst_at(uint64_t number);
  void check_address(const AxiWritePins& pins);
  void accept_beat(uint64_t cycle, const AxiWritePins& pins);
  void retire_complete(uint64_t cycle);

  std::string name_;
  SparseMemory& memory_;
  FailFunction fail_;
  AxiSlaveSettings settings_;
  Random random_;
  AxiWriteResponse response_;
  AxiWritePins previous_;
  bool previous_valid_ = false;

  std::deque<PendingBurst> bursts_;  // in AW order, W beats may lead their address
  uint64_t address_count_ = 0;       // addresses accepted into bursts_
  uint64_t data_burst_count_ = 0;    // bursts whose W beats have started
  std::deque<Response> responses_;
  std::vector<BurstRecord> completed_;
  uint64_t aw_issued_ = 0;
  uint64_t aw_accepted_ = 0;
  uint64_t b_sent_ = 0;
  uint64_t w_beats_ = 0;
  uint64_t w_bursts_presented_ = 0;  // bursts whose first W beat has been presented
  bool w_in_burst_ = false;          // a W burst has started and not yet seen WLAST
  bool w_first_seen_ = false;        // first beat of the current W burst was presented
  uint64_t error_responses_ = 0;
  uint64_t first_error_cycle_ = 0;
  uint64_t awvalid_wait_cycles_ = 0;
  int w_beats_in_burst_ = 0;         // beats of the current W burst transferred
  uint64_t scrub_writes_ = 0;
  uint64_t scrub_write_errors_ = 0;
  uint64_t scrub_strobed_words_ = 0;
  int scrub_outstanding_ = 0;
  int most_scrub_outstanding_ = 0;
  int most_frame_outstanding_ = 0;
  std::multiset<std::pair<uint64_t, int>> expected_scrub_;
  uint64_t now_ = 0;
  Hang hangs_[kChannels];
  bool holding_[kChannels] = {};
  StallWatch stalls_[kChannels];

  bool hang_holds(Channel channel, uint64_t cycle, uint64_t burst, int beat);
};

// READ SLAVE
class AxiReadSlave {
 public:
  AxiReadSlave(const std::string& name, SparseMemory& memory, FailFunction fail)
      : name_(name), memory_(memory), fail_(std::move(fail)) {}

  void configure(const AxiSlaveSettings& settings, uint64_t seed);
  AxiSlaveSettings& settings() { return settings_; }
  void reset();
  void tick(uint64_t cycle, const AxiReadPins& pins);
  const AxiReadResponse& response() const { return response_; }

  void add_flip(uint64_t address, int bit) { flip_log_.push_back({address, bit}); }
  void set_flip_rate(uint64_t seed, double rate_per_word);

  uint64_t outstanding() const { return ar_accepted_ - r_bursts_done_; }
  uint64_t ar_issued() const { return ar_issued_; }
  uint64_t ar_accepted() const { return ar_accepted_; }
  uint64_t error_bursts() const { return error_bursts_; }
  uint64_t first_error_cycle() const { return first_error_cycle_; }  // error beat handshake
  const std::vector<ReadRecord>& reads() const { return log_; }
  void clear_log() { log_.clear(); }
  size_t pending_flips() const { return flip_log_.size(); }
  void drop_flips() { flip_log_.clear(); }
  uint64_t r_beats() const { return r_beats_; }
  uint64_t flips_applied() const { return flips_applied_; }

  // Hangs on AR and R
  void hang(Channel channel, uint64_t from_burst, int from_beat = 0, uint64_t from_cycle = 0, uint64_t cycles = 0);
  // R withheld from beat from_beat of the scrub read of that number since reset on
  void hang_scrub(uint64_t from_scrub, int from_beat = 0, uint64_t cycles = 0);

  // Read bursts of a sweep that the model started, and none after an abort
  void expect_scrub(const std::vector<ScrubBurstKey>& bursts);
  void drop_expected_scrub() { expected_scrub_.clear(); }
  size_t expected_scrub_left() const { return expected_scrub_.size(); }

  // Scrub reads accepted, answered with an error, and outstanding
  uint64_t scrub_reads() const { return scrub_reads_; }
  uint64_t scrub_read_errors() const { return scrub_read_errors_; }
  int scrub_outstanding() const { return scrub_outstanding_; }
  int most_scrub_outstanding() const { return most_scrub_outstanding_; }
  int most_frame_outstanding() const { return most_frame_outstanding_; }
  void release(Channel channel);
  void release_all();
  const Hang& hang_state(Channel channel) const { return hangs_[static_cast<int>(channel)]; }
  bool holding(Channel channel) const { return holding_[static_cast<int>(channel)]; }
  StallWatch& stall(Channel channel) { return stalls_[static_cast<int>(channel)]; }
  void set_stall_mark(uint64_t cycles);

 private:
  struct ReadBurst {
    uint64_t address = 0;
    int beats = 0;
    int sent = 0;
    uint64_t ready_cycle = 0;
    uint8_t resp = 0;
    size_t log_index = 0;
    bool scrub = false;
    uint64_t scrub_number = 0;
    uint8_t scrub_resp = 0;  // first beat only
  };
  struct Flip {
    uint64_t address;
    int bit;
  };

  void load_beat(ReadBurst& burst);

  std::string name_;
  SparseMemory& memory_;
  FailFunction fail_;
  AxiSlaveSettings settings_;
  Random random_;
  Random flip_random_;
  double flip_rate_ = 0.0;
  AxiReadResponse response_;
  AxiReadPins previous_;
  bool previous_valid_ = false;
  std::deque<ReadBurst> reads_;
  std::vector<Flip> flip_log_;
  uint64_t ar_issued_ = 0;
  uint64_t ar_accepted_ = 0;
  uint64_t r_bursts_done_ = 0;
  uint64_t r_beats_ = 0;
  uint64_t flips_applied_ = 0;
  uint64_t error_bursts_ = 0;
  uint64_t first_error_cycle_ = 0;
  uint64_t scrub_reads_ = 0;
  uint64_t scrub_read_errors_ = 0;
  int scrub_outstanding_ = 0;
  int most_scrub_outstanding_ = 0;
  int most_frame_outstanding_ = 0;
  std::deque<ScrubBurstKey> expected_scrub_;
  std::vector<ReadRecord> log_;
  uint64_t now_ = 0;
  Hang hangs_[kChannels];
  bool holding_[kChannels] = {};
  StallWatch stalls_[kChannels];

  bool hang_holds(Channel channel, uint64_t cycle, uint64_t burst, int beat);
};

}  // namespace tb
