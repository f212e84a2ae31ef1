// ============================================================================
// enc_stream.h : encoder payload source and code-bit sink
// ============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <vector>

#include "Vdut.h"
#include "tb_util.h"

namespace tb {

struct EncBeat {
  uint64_t data = 0;
  uint8_t  keep = 0;
  bool     last = false;
};

class EncSource {
 public:
  EncSource(Vdut* dut, Rng& rng) : dut_(dut), rng_(rng) {}

  int gap_percent = 10;

  // Payload bits packed sixty-four a beat, TKEEP on whole bytes
  static std::vector<EncBeat> make_packet(const std::vector<uint8_t>& bits);
  void push(const std::vector<EncBeat>& beats);
  bool idle() const { return queue_.empty() && !valid_; }

  void reset();
  void sample();
  void drive();
  void drive_idle();

  uint64_t beats_accepted = 0;

 private:
  Vdut*               dut_;
  Rng&                rng_;
  std::deque<EncBeat> queue_;
  bool                valid_ = false;
};

class EncSink {
 public:
  EncSink(Vdut* dut, Rng& rng) : dut_(dut), rng_(rng) {}

  int stall_percent = 20;

  void reset();
  void sample();
  void drive();
  void drive_idle();

  // Complete packets, oldest first
  std::deque<std::vector<EncBeat>> packets;
  std::vector<EncBeat>             partial;

 private:
  Vdut*   dut_;
  Rng&    rng_;
  bool    ready_ = false;
  bool    held_  = false;
  EncBeat held_beat_;
};

}  // namespace tb
