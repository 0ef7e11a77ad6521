#pragma once

#include <cstdint>

namespace tb {

struct ApbPins {
  uint32_t paddr = 0;  // 17 bits, bit 16 the camera window
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint8_t pprot = 0;
};

struct ApbResult {
  uint32_t data = 0;
  bool error = false;
  uint64_t wait_cycles = 0;
  uint64_t done_cycle = 0;
};

// APB4 requester: one transfer at a time, setup then access until PREADY.
class ApbMaster {
 public:
  void reset() {
    pins_ = ApbPins{};
    state_ = State::kIdle;
    done_ = false;
  }

  void start(uint32_t address, bool write, uint32_t data) {
    pins_.paddr = address & 0x1FFFFu;
    pins_.pwrite = write;
    pins_.pwdata = write ? data : 0;
    pins_.pstrb = write ? 0xf : 0;
    pins_.pprot = 0;
    pins_.psel = true;
    pins_.penable = false;
    state_ = State::kSetup;
    result_ = ApbResult{};
    done_ = false;
  }

  void tick(uint64_t cycle, bool pready, uint32_t prdata, bool pslverr) {
    switch (state_) {
      case State::kIdle:
        break;
      case State::kSetup:
        pins_.penable = true;
        state_ = State::kAccess;
        break;
      case State::kAccess:
        if (pready) {
          result_.data = prdata;
          result_.error = pslverr;
          result_.done_cycle = cycle;
          done_ = true;
          pins_.psel = false;
          pins_.penable = false;
          state_ = State::kIdle;
        } else {
          result_.wait_cycles++;
        }
        break;
    }
  }

  bool busy() const { return state_ != State::kIdle; }
  bool done() const { return done_; }
  const ApbResult& result() const { return result_; }
  const ApbPins& pins() const { return pins_; }

 private:
  enum class State { kIdle, kSetup, kAccess };
  ApbPins pins_;
  State state_ = State::kIdle;
  ApbResult result_;
  bool done_ = false;
};

}  // namespace tb
