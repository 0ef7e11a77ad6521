#include "tb_axi.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

namespace tb {

namespace {

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

// Whether a hang holds its channel in the cycle after this one
bool hang_step(Hang& hang, uint64_t cycle, uint64_t burst, int beat) {
  if (!hang.armed) return false;
  if (hang.since == 0) {
    if (cycle < hang.from_cycle) return false;
    if (burst < hang.from_burst || (burst == hang.from_burst && beat < hang.from_beat)) return false;
    hang.since = cycle + 1;
  }
  if (hang.cycles != 0 && cycle + 1 >= hang.since + hang.cycles) {
    hang.armed = false;
    hang.released = cycle + 1;
    return false;
  }
  return true;
}

void arm_hang(Hang& hang, uint64_t from_burst, int from_beat, uint64_t from_cycle, uint64_t cycles) {
  hang = Hang{};
  hang.armed = true;
  hang.from_burst = from_burst;
  hang.from_beat = from_beat;
  hang.from_cycle = from_cycle;
  hang.cycles = cycles;
}

void end_hang(Hang& hang, uint64_t cycle) {
  if (!hang.armed) return;
  hang.armed = false;
  hang.released = cycle;
}

}  // namespace

bool in_scrub_range(const AxiSlaveSettings& settings, uint64_t address) {
  for (const ScrubRange& range : settings.scrub_ranges) {
    if (address >= range.begin && address < range.end) return true;
  }
  return false;
}

const char* channel_name(Channel channel) {
  switch (channel) {
    case Channel::kAw: return "aw";
    case Channel::kW: return "w";
    case Channel::kB: return "b";
    case Channel::kAr: return "ar";
    case Channel::kR: return "r";
  }
  return "?";
}

void StallWatch::tick(uint64_t cycle, bool counting) {
  if (!counting) {
    run_start = 0;
    return;
  }
  if (run_start == 0) run_start = cycle;
  uint64_t length = cycle - run_start + 1;
  if (length > longest) {
    longest = length;
    longest_start = run_start;
  }
  if (mark != 0 && length >= mark && first_reaching == 0) first_reaching = run_start;
}

// SPARSE MEMORY
void SparseMemory::write_beat(uint64_t address, const uint8_t* data, uint16_t strobes) {
  if (strobes == 0) return;
  Line& line = lines_[address & ~uint64_t{15}];
  for (int byte = 0; byte < 16; byte++) {
    if (strobes & (1u << byte)) {
      line.data[byte] = data[byte];
      line.valid |= static_cast<uint16_t>(1u << byte);
    }
  }
}

void SparseMemory::read_beat(uint64_t address, uint8_t* data) const {
  auto found = lines_.find(address & ~uint64_t{15});
  for (int byte = 0; byte < 16; byte++) {
    bool valid = found != lines_.end() && (found->second.valid & (1u << byte));
    data[byte] = valid ? found->second.data[byte] : static_cast<uint8_t>(0xa5 ^ byte);
  }
}

bool SparseMemory::read_byte(uint64_t address, uint8_t* value) const {
  auto found = lines_.find(address & ~uint64_t{15});
  if (found == lines_.end()) return false;
  int byte = static_cast<int>(address & 15);
  if (!(found->second.valid & (1u << byte))) return false;
  *value = found->second.data[byte];
  return true;
}

void SparseMemory::flip(uint64_t address, int bit) {
  auto found = lines_.find(address & ~uint64_t{15});
  if (found == lines_.end()) return;
  found->second.data[(address & 15) + bit / 8] ^= static_cast<uint8_t>(1u << (bit % 8));
}

size_t SparseMemory::written_bytes() const {
  size_t count = 0;
  for (const auto& entry : lines_) count += __builtin_popcount(entry.second.valid);
  return count;
}

// WRITE SLAVE
void AxiWriteSlave::configure(const AxiSlaveSettings& settings, uint64_t seed) {
  settings_ = settings;
  random_.reseed(seed);
}

void AxiWriteSlave::reset() {
  response_ = AxiWriteResponse{};
  previous_ = AxiWritePins{};
  previous_valid_ = false;
  bursts_.clear();
  address_count_ = 0;
  data_burst_count_ = 0;
  responses_.clear();
  aw_issued_ = aw_accepted_ = b_sent_ = w_beats_ = 0;
  w_bursts_presented_ = 0;
  w_in_burst_ = false;
  w_first_seen_ = false;
  w_beats_in_burst_ = 0;
  scrub_writes_ = scrub_write_errors_ = scrub_strobed_words_ = 0;
  scrub_outstanding_ = most_scrub_outstanding_ = most_frame_outstanding_ = 0;
  for (int channel = 0; channel < kChannels; channel++) {
    hangs_[channel] = Hang{};
    holding_[channel] = false;
    uint64_t mark = stalls_[channel].mark;
    stalls_[channel] = StallWatch{};
    stalls_[channel].mark = mark;
  }
}

void AxiWriteSlave::expect_scrub(const std::vector<ScrubBurstKey>& bursts) {
  for (const ScrubBurstKey& burst : bursts) expected_scrub_.insert({burst.address, burst.beats});
}

// HANGS
void AxiWriteSlave::hang(Channel channel, uint64_t from_burst, int from_beat, uint64_t from_cycle, uint64_t cycles) {
  arm_hang(hangs_[static_cast<int>(channel)], from_burst, from_beat, from_cycle, cycles);
}

void AxiWriteSlave::hang_scrub(uint64_t from_scrub, uint64_t cycles) {
  Hang& hang = hangs_[static_cast<int>(Channel::kB)];
  arm_hang(hang, from_scrub + 1, 0, 0, cycles);
  hang.scrub = true;
}

void AxiWriteSlave::release(Channel channel) { end_hang(hangs_[static_cast<int>(channel)], now_); }

void AxiWriteSlave::release_all() {
  for (Hang& hang : hangs_) end_hang(hang, now_);
}

void AxiWriteSlave::set_stall_mark(uint64_t cycles) {
  for (StallWatch& watch : stalls_) {
    watch.mark = cycles;
    watch.first_reaching = 0;
  }
}

bool AxiWriteSlave::hang_holds(Channel channel, uint64_t cycle, uint64_t burst, int beat) {
  int index = static_cast<int>(channel);
  holding_[index] = hang_step(hangs_[index], cycle, burst, beat);
  return holding_[index];
}

bool AxiWriteSlave::quiet() const {
  return bursts_.empty() && responses_.empty() && !response_.bvalid && aw_issued_ == aw_accepted_;
}

void AxiWriteSlave::check_address(const AxiWritePins& pins) {
  std::string where = name_ + " burst at " + hex(pins.awaddr) + ": ";
  if (pins.awburst != 1) fail_(where + "AWBURST is not INCR");
  if (pins.awsize != 4) fail_(where + "AWSIZE is not 16 bytes");
  if (pins.awlen > 15) fail_(where + "longer than 16 beats");
  if (pins.awaddr & 15) fail_(where + "address not aligned to 16 bytes");
  if ((pins.awaddr & 0xfff) + (uint64_t{pins.awlen} + 1) * 16 > 0x1000) fail_(where + "crosses 4 KB");
  if (pins.awid != 0 || pins.awlock != 0 || pins.awcache != 3 || pins.awprot != 0 || pins.awqos != 0) {
    fail_(where + "AWID, AWLOCK, AWCACHE, AWPROT or AWQOS differs from the fixed values");
  }
}

// Bursts are numbered in AW order. An empty queue means both counters point at the next burst.
AxiWriteSlave::PendingBurst& AxiWriteSlave::burst_at(uint64_t number) {
  while (bursts_.empty() || bursts_.back().number < number) {
    PendingBurst fresh;
    fresh.number = bursts_.empty() ? number : bursts_.back().number + 1;
    bursts_.push_back(fresh);
  }
  return bursts_[number - bursts_.front().number];
}

void AxiWriteSlave::accept_beat(uint64_t cycle, const AxiWritePins& pins) {
  (void)cycle;
  PendingBurst& burst = burst_at(data_burst_count_);
  int index = burst.data_beats++;
  burst.data.emplace_back(pins.wdata, pins.wdata + 16);
  burst.strobes.push_back(pins.wstrb);
  w_beats_++;
  if (pins.wstrb == 0) burst.zero_strobe_beats++;
  if (burst.has_address) {
    bool last_expected = index == burst.beats - 1;
    if (pins.wlast != last_expected) {
      fail_(name_ + " burst at " + hex(burst.address) + ": WLAST on beat " + std::to_string(index) +
            " of " + std::to_string(burst.beats) + " is " + (pins.wlast ? "set" : "clear"));
    }
  }
  if (pins.wlast || (burst.has_address && index == burst.beats - 1)) data_burst_count_++;
}

void AxiWriteSlave::retire_complete(uint64_t cycle) {
  while (!bursts_.empty()) {
    PendingBurst& burst = bursts_.front();
    if (!burst.has_address || burst.data_beats < burst.beats) break;
    if (data_burst_count_ <= burst.number) break;
    if (burst.data_beats != burst.beats) {
      fail_(name_ + " burst at " + hex(burst.address) + ": " + std::to_string(burst.data_beats) +
            " W beats for AWLEN + 1 = " + std::to_string(burst.beats));
    }
    // Frame writes strobe whole beats or none, scrub writes whole words
    int strobed_words = 0;
    uint64_t word_mask = 0;
    for (int beat = 0; beat < burst.data_beats; beat++) {
      uint16_t strobes = burst.strobes[beat];
      bool whole_words = true;
      for (int word = 0; word < 4; word++) {
        uint16_t lanes = (strobes >> (4 * word)) & 0xf;
        whole_words &= lanes == 0 || lanes == 0xf;
        if (lanes == 0xf && beat * 4 + word < 64) {
          strobed_words++;
          word_mask |= uint64_t{1} << (beat * 4 + word);
        }
      }
      bool partial = strobes != 0xffff && strobes != 0;
      if (partial && !(burst.scrub && settings_.word_strobes && whole_words)) {
        fail_(name_ + " burst at " + hex(burst.address) + ": W beat " + std::to_string(beat) +
              " with partial strobes " + hex(strobes));
      }
      memory_.write_beat(burst.address + 16 * static_cast<uint64_t>(beat), burst.data[beat].data(), strobes);
    }
    if (burst.scrub) scrub_strobed_words_ += static_cast<uint64_t>(strobed_words);
    Response answer;
    answer.number = burst.number;
    answer.scrub_number = burst.scrub_number;
    answer.record.scrub = burst.scrub;
    answer.record.address_cycle = burst.address_cycle;
    answer.record.strobed_words = strobed_words;
    answer.record.word_mask = word_mask;
    answer.ready_cycle = cycle + static_cast<uint64_t>(settings_.write_latency);
    answer.record.address = burst.address;
    answer.record.beats = burst.beats;
    answer.record.zero_strobe_beats = burst.zero_strobe_beats;
    responses_.push_back(answer);
    bursts_.pop_front();
  }
}

void AxiWriteSlave::tick(uint64_t cycle, const AxiWritePins& pins) {
  now_ = cycle;
  bool aw_fire = pins.awvalid && response_.awready;
  bool w_fire = pins.wvalid && response_.wready;
  bool b_fire = response_.bvalid && pins.bready;

  // Bus timeout conditions, on the values before the edge
  stalls_[static_cast<int>(Channel::kAw)].tick(cycle, pins.awvalid && !response_.awready);
  stalls_[static_cast<int>(Channel::kW)].tick(cycle, pins.wvalid && !response_.wready);
  stalls_[static_cast<int>(Channel::kB)].tick(cycle, !responses_.empty() && !b_fire);

  // Stability while waiting for ready
  bool aw_waiting = previous_valid_ && previous_.awvalid;
  bool w_waiting = previous_valid_ && previous_.wvalid;
  if (aw_waiting) {
    if (!pins.awvalid) {
      fail_(name_ + ": AWVALID dropped before AWREADY");
    } else if (pins.awaddr != previous_.awaddr || pins.awlen != previous_.awlen ||
               pins.awsize != previous_.awsize || pins.awburst != previous_.awburst) {
      fail_(name_ + ": AW payload changed while waiting for AWREADY");
    }
  }
  if (w_waiting) {
    if (!pins.wvalid) {
      fail_(name_ + ": WVALID dropped before WREADY");
    } else if (std::memcmp(pins.wdata, previous_.wdata, 16) != 0 || pins.wstrb != previous_.wstrb ||
               pins.wlast != previous_.wlast) {
      fail_(name_ + ": W payload changed while waiting for WREADY");
    }
  }

  // Addresses issued and W ordering
  if (pins.awvalid && !aw_waiting) aw_issued_++;
  if (pins.awvalid && !response_.awready) awvalid_wait_cycles_++;
  if (pins.wvalid && !w_in_burst_ && !w_first_seen_) {
    w_first_seen_ = true;
    w_bursts_presented_++;
    if (w_bursts_presented_ > aw_issued_) fail_(name_ + ": W beat presented before its address");
  }

  if (aw_fire) {
    check_address(pins);
    PendingBurst& burst = burst_at(address_count_++);
    burst.has_address = true;
    burst.address = pins.awaddr;
    burst.address_cycle = cycle;
    burst.beats = pins.awlen + 1;
    auto expected = expected_scrub_.find({pins.awaddr, burst.beats});
    burst.scrub = expected != expected_scrub_.end() || in_scrub_range(settings_, pins.awaddr);
    if (expected != expected_scrub_.end()) expected_scrub_.erase(expected);
    if (burst.scrub) {
      burst.scrub_number = scrub_writes_++;
      most_scrub_outstanding_ = std::max(most_scrub_outstanding_, ++scrub_outstanding_);
      if (settings_.scrub_limit && scrub_outstanding_ > settings_.scrub_limit) {
        fail_(name_ + ": " + std::to_string(scrub_outstanding_) + " scrub write bursts outstanding");
      }
    }
    bool data_done = data_burst_count_ > burst.number;
    if (burst.data_beats > burst.beats || (data_done && burst.data_beats != burst.beats)) {
      fail_(name_ + " burst at " + hex(burst.address) + ": WLAST does not match AWLEN");
    }
    aw_accepted_++;
    int frame_outstanding = static_cast<int>(aw_accepted_ - b_sent_) - scrub_outstanding_;
    most_frame_outstanding_ = std::max(most_frame_outstanding_, frame_outstanding);
    if (!burst.scrub && settings_.frame_limit && frame_outstanding > settings_.frame_limit) {
      fail_(name_ + ": " + std::to_string(frame_outstanding) + " frame write bursts outstanding");
    }
  }
  if (w_fire) {
    accept_beat(cycle, pins);
    w_in_burst_ = !pins.wlast;
    w_beats_in_burst_ = pins.wlast ? 0 : w_beats_in_burst_ + 1;
    if (pins.wlast) w_first_seen_ = false;
  }
  retire_complete(cycle);

  if (b_fire) {
    Response& answer = responses_.front();
    answer.record.resp = response_.bresp;
    answer.record.response_cycle = cycle;
    if (response_.bresp != RESP_OKAY) {
      if (error_responses_ == 0) first_error_cycle_ = cycle;
      error_responses_++;
    }
    if (answer.record.scrub) {
      scrub_outstanding_--;
      if (response_.bresp != RESP_OKAY) scrub_write_errors_++;
    }
    completed_.push_back(answer.record);
    responses_.pop_front();
    b_sent_++;
  }

  // Drive the next cycle
  uint64_t next_response = responses_.empty() ? b_sent_ : responses_.front().number;
  if (hangs_[static_cast<int>(Channel::kB)].scrub) {
    next_response = !responses_.empty() && responses_.front().record.scrub ? responses_.front().scrub_number + 1 : 0;
  }
  bool b_held = hang_holds(Channel::kB, cycle, next_response, 0);
  if (!response_.bvalid || b_fire) {
    response_.bvalid = false;
    if (!responses_.empty() && responses_.front().ready_cycle <= cycle && !settings_.b_hold && !b_held &&
        !random_.chance(settings_.b_stall)) {
      // The response code is chosen when BVALID rises, so a test can set it late.
      auto error = settings_.write_errors.find(responses_.front().number);
      response_.bvalid = true;
      response_.bresp = error == settings_.write_errors.end() ? RESP_OKAY : error->second;
      auto by_address = settings_.write_error_addresses.find(responses_.front().record.address);
      if (by_address != settings_.write_error_addresses.end()) {
        response_.bresp = by_address->second;
        settings_.write_error_addresses.erase(by_address);
      }
      const Response& front = responses_.front();
      if (front.record.scrub) {
        auto scrub_error = settings_.scrub_write_errors.find(front.scrub_number);
        if (scrub_error != settings_.scrub_write_errors.end()) response_.bresp = scrub_error->second;
        auto scrub_address = settings_.scrub_write_error_addresses.find(front.record.address);
        if (scrub_address != settings_.scrub_write_error_addresses.end()) {
          response_.bresp = scrub_address->second;
          settings_.scrub_write_error_addresses.erase(scrub_address);
        }
      }
      response_.bid = 0;
    }
  }
  bool aw_ready = !random_.chance(settings_.aw_stall);
  if (settings_.aw_waits_for_w) aw_ready = aw_ready && w_bursts_presented_ > aw_accepted_;
  if (settings_.aw_hold) aw_ready = false;
  if (hang_holds(Channel::kAw, cycle, aw_accepted_, 0)) aw_ready = false;
  response_.awready = aw_ready;
  bool w_held = hang_holds(Channel::kW, cycle, data_burst_count_, w_beats_in_burst_);
  response_.wready = !settings_.w_hold && !w_held && !random_.chance(settings_.w_stall);

  previous_ = pins;
  previous_.awvalid = pins.awvalid && !aw_fire;
  previous_.wvalid = pins.wvalid && !w_fire;
  previous_valid_ = true;
}

// READ SLAVE
void AxiReadSlave::configure(const AxiSlaveSettings& settings, uint64_t seed) {
  settings_ = settings;
  random_.reseed(seed);
}

void AxiReadSlave::set_flip_rate(uint64_t seed, double rate_per_word) {
  flip_random_.reseed(seed);
  flip_rate_ = rate_per_word;
}

void AxiReadSlave::reset() {
  response_ = AxiReadResponse{};
  previous_ = AxiReadPins{};
  previous_valid_ = false;
  reads_.clear();
  ar_issued_ = ar_accepted_ = r_bursts_done_ = r_beats_ = 0;
  error_bursts_ = 0;
  first_error_cycle_ = 0;
  scrub_reads_ = scrub_read_errors_ = 0;
  scrub_outstanding_ = most_scrub_outstanding_ = most_frame_outstanding_ = 0;
  log_.clear();
  for (int channel = 0; channel < kChannels; channel++) {
    hangs_[channel] = Hang{};
    holding_[channel] = false;
    uint64_t mark = stalls_[channel].mark;
    stalls_[channel] = StallWatch{};
    stalls_[channel].mark = mark;
  }
}

void AxiReadSlave::expect_scrub(const std::vector<ScrubBurstKey>& bursts) {
  expected_scrub_.insert(expected_scrub_.end(), bursts.begin(), bursts.end());
}

// HANGS
void AxiReadSlave::hang(Channel channel, uint64_t from_burst, int from_beat, uint64_t from_cycle, uint64_t cycles) {
  arm_hang(hangs_[static_cast<int>(channel)], from_burst, from_beat, from_cycle, cycles);
}

void AxiReadSlave::hang_scrub(uint64_t from_scrub, int from_beat, uint64_t cycles) {
  Hang& hang = hangs_[static_cast<int>(Channel::kR)];
  arm_hang(hang, from_scrub + 1, from_beat, 0, cycles);
  hang.scrub = true;
}

void AxiReadSlave::release(Channel channel) { end_hang(hangs_[static_cast<int>(channel)], now_); }

void AxiReadSlave::release_all() {
  for (Hang& hang : hangs_) end_hang(hang, now_);
}

void AxiReadSlave::set_stall_mark(uint64_t cycles) {
  for (StallWatch& watch : stalls_) {
    watch.mark = cycles;
    watch.first_reaching = 0;
  }
}

bool AxiReadSlave::hang_holds(Channel channel, uint64_t cycle, uint64_t burst, int beat) {
  int index = static_cast<int>(channel);
  holding_[index] = hang_step(hangs_[index], cycle, burst, beat);
  return holding_[index];
}

void AxiReadSlave::load_beat(ReadBurst& burst) {
  uint64_t address = burst.address + 16 * static_cast<uint64_t>(burst.sent);
  for (auto flip = flip_log_.begin(); flip != flip_log_.end();) {
    if ((flip->address & ~uint64_t{15}) == address) {
      memory_.flip(flip->address, flip->bit);
      flips_applied_++;
      flip = flip_log_.erase(flip);
    } else {
      ++flip;
    }
  }
  if (flip_rate_ > 0.0) {
    for (int word = 0; word < 4; word++) {
      if (flip_random_.chance(flip_rate_)) {
        memory_.flip(address + 4 * word, static_cast<int>(flip_random_.below(32)));
        flips_applied_++;
      }
    }
  }
  memory_.read_beat(address, response_.rdata);
  response_.rresp = burst.resp;
  auto error = settings_.read_error_beats.find(address);
  if (error != settings_.read_error_beats.end()) {
    response_.rresp = error->second;
    settings_.read_error_beats.erase(error);
  }
  if (burst.sent == 0 && burst.scrub_resp != RESP_OKAY) response_.rresp = burst.scrub_resp;
  if (response_.rresp != RESP_OKAY && !log_[burst.log_index].error) {
    log_[burst.log_index].error = true;
    error_bursts_++;
    if (burst.scrub) scrub_read_errors_++;
  }
  response_.rlast = burst.sent == burst.beats - 1;
  response_.rid = 0;
}

void AxiReadSlave::tick(uint64_t cycle, const AxiReadPins& pins) {
  now_ = cycle;
  bool ar_fire = pins.arvalid && response_.arready;
  bool r_fire = response_.rvalid && pins.rready;
  bool ar_waiting = previous_valid_ && previous_.arvalid;

  stalls_[static_cast<int>(Channel::kAr)].tick(cycle, pins.arvalid && !response_.arready);
  stalls_[static_cast<int>(Channel::kR)].tick(cycle, !reads_.empty() && !r_fire);

  if (ar_waiting) {
    if (!pins.arvalid) {
      fail_(name_ + ": ARVALID dropped before ARREADY");
    } else if (pins.araddr != previous_.araddr || pins.arlen != previous_.arlen) {
      fail_(name_ + ": AR payload changed while waiting for ARREADY");
    }
  }
  if (pins.arvalid && !ar_waiting) ar_issued_++;

  if (ar_fire) {
    std::string where = name_ + " read at " + hex(pins.araddr) + ": ";
    if (pins.arburst != 1 || pins.arsize != 4) fail_(where + "not an INCR burst of 16-byte beats");
    if (pins.araddr & 15) fail_(where + "address not aligned to 16 bytes");
    if (pins.arlen > 15) fail_(where + "longer than 16 beats");
    if ((pins.araddr & 0xfff) + (uint64_t{pins.arlen} + 1) * 16 > 0x1000) fail_(where + "crosses 4 KB");
    if (pins.arid != 0 || pins.arlock != 0 || pins.arcache != 3 || pins.arprot != 0 || pins.arqos != 0) {
      fail_(where + "ARID, ARLOCK, ARCACHE, ARPROT or ARQOS differs from the fixed values");
    }
    ReadBurst burst;
    burst.address = pins.araddr;
    burst.beats = pins.arlen + 1;
    burst.ready_cycle = cycle + static_cast<uint64_t>(settings_.read_latency);
    auto error = settings_.read_errors.find(ar_accepted_);
    burst.resp = error == settings_.read_errors.end() ? RESP_OKAY : error->second;
    burst.log_index = log_.size();
    bool expected = !expected_scrub_.empty() && expected_scrub_.front().address == pins.araddr &&
                    expected_scrub_.front().beats == burst.beats;
    if (expected) expected_scrub_.pop_front();
    burst.scrub = expected || (burst.beats != 4 && in_scrub_range(settings_, pins.araddr));
    if (burst.scrub) {
      burst.scrub_number = scrub_reads_++;
      auto scrub_error = settings_.scrub_read_errors.find(burst.scrub_number);
      if (scrub_error != settings_.scrub_read_errors.end()) burst.scrub_resp = scrub_error->second;
      auto scrub_address = settings_.scrub_read_error_addresses.find(pins.araddr);
      if (scrub_address != settings_.scrub_read_error_addresses.end()) {
        burst.scrub_resp = scrub_address->second;
        settings_.scrub_read_error_addresses.erase(scrub_address);
      }
      most_scrub_outstanding_ = std::max(most_scrub_outstanding_, ++scrub_outstanding_);
      if (settings_.scrub_limit && scrub_outstanding_ > settings_.scrub_limit) {
        fail_(name_ + ": " + std::to_string(scrub_outstanding_) + " scrub read bursts outstanding");
      }
    }
    log_.push_back({pins.araddr, burst.beats, cycle, false, burst.scrub, 0});
    reads_.push_back(burst);
    ar_accepted_++;
    int frame_outstanding = static_cast<int>(outstanding()) - scrub_outstanding_;
    most_frame_outstanding_ = std::max(most_frame_outstanding_, frame_outstanding);
    if (!burst.scrub && settings_.frame_limit && frame_outstanding > settings_.frame_limit) {
      fail_(name_ + ": " + std::to_string(frame_outstanding) + " frame read bursts outstanding");
    }
  }

  if (r_fire) {
    if (response_.rresp != RESP_OKAY && first_error_cycle_ == 0) first_error_cycle_ = cycle;
    r_beats_++;
    ReadBurst& burst = reads_.front();
    burst.sent++;
    if (burst.sent == burst.beats) {
      if (burst.scrub) scrub_outstanding_--;
      log_[burst.log_index].last_cycle = cycle;
      reads_.pop_front();
      r_bursts_done_++;
    }
  }

  uint64_t r_burst = r_bursts_done_;
  if (hangs_[static_cast<int>(Channel::kR)].scrub) {
    r_burst = !reads_.empty() && reads_.front().scrub ? reads_.front().scrub_number + 1 : 0;
  }
  bool r_held = hang_holds(Channel::kR, cycle, r_burst, reads_.empty() ? 0 : reads_.front().sent);
  if (!response_.rvalid || r_fire) {
    response_.rvalid = false;
    if (!reads_.empty() && reads_.front().ready_cycle <= cycle && !settings_.r_hold && !r_held &&
        !random_.chance(settings_.r_stall)) {
      response_.rvalid = true;
      load_beat(reads_.front());
    }
  }
  bool ar_held = hang_holds(Channel::kAr, cycle, ar_accepted_, 0);
  response_.arready = outstanding() < static_cast<uint64_t>(settings_.max_reads) && !settings_.ar_hold &&
                      !ar_held && !random_.chance(settings_.ar_stall);

  previous_ = pins;
  previous_.arvalid = pins.arvalid && !ar_fire;
  previous_valid_ = true;
}

}  // namespace tb
