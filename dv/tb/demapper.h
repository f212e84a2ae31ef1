// ============================================================================
// demapper.h : LLR stream source with markers, tags and gaps
// ============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "Vdut.h"
#include "tb_util.h"

namespace tb {

struct LlrBeat {
  std::array<int8_t, 16> lanes{};
  bool                   last   = false;
  bool                   marker = false;
  uint8_t                tag    = 0;
  int                    packet = -1;
};

struct LlrPacketStats {
  std::vector<uint64_t> accepts;  // cycle of every beat taken
  uint64_t first_accept = 0;
  uint64_t last_accept  = 0;
  int      beats        = 0;
  bool     done         = false;
};

class Demapper {
 public:
  Demapper(Vdut* dut, Rng& rng) : dut_(dut), rng_(rng) {}

  int gap_percent = 10;

  // One candidate's packet, sixteen LLRs a beat. Lanes past the end carry
  // random values, which the block must ignore.
  std::vector<LlrBeat> make_packet(const std::vector<int>& llr, bool marker, uint8_t tag);

  // Queue beats and return the packet number used for statistics
  int  push(std::vector<LlrBeat> beats);
  int  send(const std::vector<int>& llr, bool marker, uint8_t tag);
  bool idle() const { return queue_.empty() && !valid_; }
  int  queued() const { return static_cast<int>(queue_.size()); }

  void reset();
  void sample();
  void drive();
  void drive_idle();

  std::vector<LlrPacketStats> packets;
  uint64_t                    beats_accepted = 0;
  uint64_t                    stall_cycles   = 0;

 private:
  Vdut*               dut_;
  Rng&                rng_;
  std::deque<LlrBeat> queue_;
  bool                valid_ = false;
};

}  // namespace tb
