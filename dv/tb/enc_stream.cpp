// ============================================================================
// enc_stream.cpp : encoder payload source and code-bit sink
// ============================================================================

#include "enc_stream.h"

#include <algorithm>

namespace tb {

// ============================================================================
// Source
// ============================================================================

std::vector<EncBeat> EncSource::make_packet(const std::vector<uint8_t>& bits) {
  size_t               count = bits.size();
  std::vector<EncBeat> beats(count == 0 ? 1 : (count + 63) / 64);
  for (size_t i = 0; i < count; ++i) {
    if (bits[i]) beats[i / 64].data |= 1ULL << (i % 64);
  }
  for (size_t beat = 0; beat < beats.size(); ++beat) {
    size_t in_beat   = count > 64 * beat ? std::min<size_t>(64, count - 64 * beat) : 0;
    size_t bytes     = (in_beat + 7) / 8;
    beats[beat].keep = static_cast<uint8_t>((1u << bytes) - 1);
  }
  beats.back().last = true;
  return beats;
}

void EncSource::push(const std::vector<EncBeat>& beats) {
  for (const auto& beat : beats) queue_.push_back(beat);
}

void EncSource::reset() {
  queue_.clear();
  valid_ = false;
  drive_idle();
}

void EncSource::drive_idle() {
  dut_->s_enc_tvalid_i = 0;
  dut_->s_enc_tlast_i  = 0;
  dut_->s_enc_tkeep_i  = 0;
}

void EncSource::sample() {
  if (valid_ && dut_->s_enc_tready_o) {
    queue_.pop_front();
    valid_ = false;
    ++beats_accepted;
  }
}

void EncSource::drive() {
  if (!valid_ && !queue_.empty() && !rng_.chance(gap_percent)) valid_ = true;
  dut_->s_enc_tvalid_i = valid_;
  if (!valid_) return;
  dut_->s_enc_tdata_i = queue_.front().data;
  dut_->s_enc_tkeep_i = queue_.front().keep;
  dut_->s_enc_tlast_i = queue_.front().last;
}

// ============================================================================
// Sink
// ============================================================================

void EncSink::reset() {
  partial.clear();
  ready_ = false;
  held_  = false;
  drive_idle();
}

void EncSink::drive_idle() { dut_->m_enc_tready_i = 0; }

void EncSink::sample() {
  auto* d = dut_;
  if (held_) {
    TB_CHECK(d->m_enc_tvalid_o, "encoder TVALID dropped before TREADY");
    TB_CHECK(d->m_enc_tdata_o == held_beat_.data && d->m_enc_tkeep_o == held_beat_.keep &&
                 d->m_enc_tlast_o == held_beat_.last,
             "encoder output beat changed while stalled");
  }
  held_ = d->m_enc_tvalid_o && !ready_;
  if (held_) {
    held_beat_.data = d->m_enc_tdata_o;
    held_beat_.keep = d->m_enc_tkeep_o;
    held_beat_.last = d->m_enc_tlast_o;
  }
  if (d->m_enc_tvalid_o && ready_) {
    EncBeat beat;
    beat.data = d->m_enc_tdata_o;
    beat.keep = d->m_enc_tkeep_o;
    beat.last = d->m_enc_tlast_o;
    partial.push_back(beat);
    if (beat.last) {
      packets.push_back(partial);
      partial.clear();
    }
  }
}

void EncSink::drive() {
  ready_              = !rng_.chance(stall_percent);
  dut_->m_enc_tready_i = ready_;
}

}  // namespace tb
