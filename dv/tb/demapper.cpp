// ============================================================================
// demapper.cpp : LLR stream source with markers, tags and gaps
// ============================================================================

#include "demapper.h"

#include <algorithm>

namespace tb {

std::vector<LlrBeat> Demapper::make_packet(const std::vector<int>& llr, bool marker, uint8_t tag) {
  // An empty packet still takes one beat, which carries TLAST
  std::vector<LlrBeat> beats(std::max<size_t>(1, (llr.size() + 15) / 16));
  for (size_t beat = 0; beat < beats.size(); ++beat) {
    for (int lane = 0; lane < 16; ++lane) {
      size_t e                  = 16 * beat + lane;
      beats[beat].lanes[lane] = e < llr.size() ? static_cast<int8_t>(llr[e])
                                               : static_cast<int8_t>(rng_.bits(8));
    }
  }
  beats.front().marker = marker;
  beats.front().tag    = tag;
  beats.back().last    = true;
  return beats;
}

int Demapper::push(std::vector<LlrBeat> beats) {
  int number = static_cast<int>(packets.size());
  packets.push_back(LlrPacketStats());
  for (auto& beat : beats) {
    beat.packet = number;
    queue_.push_back(beat);
  }
  return number;
}

int Demapper::send(const std::vector<int>& llr, bool marker, uint8_t tag) {
  return push(make_packet(llr, marker, tag));
}

void Demapper::reset() {
  queue_.clear();
  valid_ = false;
  drive_idle();
}

void Demapper::drive_idle() {
  dut_->s_llr_tvalid_i = 0;
  dut_->s_llr_tlast_i  = 0;
  dut_->s_llr_tuser_i  = 0;
}

void Demapper::sample() {
  if (!valid_) return;
  if (!dut_->s_llr_tready_o) {
    ++stall_cycles;
    return;
  }
  const LlrBeat& beat = queue_.front();
  if (beat.packet >= 0) {
    auto& stats = packets[beat.packet];
    if (stats.beats == 0) stats.first_accept = g_cycle;
    stats.last_accept = g_cycle;
    stats.accepts.push_back(g_cycle);
    ++stats.beats;
    stats.done = beat.last || stats.done;
  }
  ++beats_accepted;
  queue_.pop_front();
  valid_ = false;
}

void Demapper::drive() {
  // Once valid, a beat is held until it is taken.
  if (!valid_ && !queue_.empty() && !rng_.chance(gap_percent)) valid_ = true;
  dut_->s_llr_tvalid_i = valid_;
  if (!valid_) return;
  const LlrBeat& beat = queue_.front();
  for (int word = 0; word < 4; ++word) {
    uint32_t value = 0;
    for (int byte = 0; byte < 4; ++byte) {
      value |= static_cast<uint32_t>(static_cast<uint8_t>(beat.lanes[4 * word + byte])) << (8 * byte);
    }
    dut_->s_llr_tdata_i[word] = value;
  }
  dut_->s_llr_tlast_i = beat.last;
  dut_->s_llr_tuser_i = (beat.marker ? 1 : 0) | (static_cast<uint32_t>(beat.tag) << 1);
}

}  // namespace tb
