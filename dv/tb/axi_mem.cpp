// ============================================================================
// axi_mem.cpp : AXI4 slave memory model with stalls and errors
// ============================================================================

#include "axi_mem.h"

#include <algorithm>
#include <cstring>

namespace tb {

namespace {

constexpr int     kBurstIncr = 1;
constexpr int     kSize16    = 4;
constexpr uint8_t kRespOkay  = 0;

// Unwritten bytes read as a fixed hash of their address, so a read of
// memory that was never written cannot pass for zero.
uint8_t background(uint64_t address) {
  uint64_t x = address * 0x9E3779B97F4A7C15ULL;
  x ^= x >> 29;
  return static_cast<uint8_t>(x >> 17);
}

void wide_to_bytes(const uint32_t* words, uint8_t* bytes) {
  for (int i = 0; i < 16; ++i) bytes[i] = static_cast<uint8_t>(words[i / 4] >> (8 * (i % 4)));
}

}  // namespace

// ============================================================================
// Backdoor
// ============================================================================

uint8_t* AxiMem::page(uint64_t address) {
  uint64_t number = address >> 12;
  auto&    slot   = pages_[number];
  if (!slot) {
    slot = std::make_unique<std::array<uint8_t, 4096>>();
    for (int i = 0; i < 4096; ++i) (*slot)[i] = background((number << 12) + i);
  }
  return slot->data();
}

void AxiMem::write_bytes(uint64_t address, const uint8_t* data, size_t size) {
  for (size_t i = 0; i < size; ++i) page(address + i)[(address + i) & 0xFFF] = data[i];
}

void AxiMem::read_bytes(uint64_t address, uint8_t* data, size_t size) const {
  for (size_t i = 0; i < size; ++i) {
    uint64_t at = address + i;
    auto     it = pages_.find(at >> 12);
    data[i]     = (it == pages_.end() || !it->second) ? background(at) : (*it->second)[at & 0xFFF];
  }
}

void AxiMem::write32(uint64_t address, uint32_t value) {
  uint8_t bytes[4] = {static_cast<uint8_t>(value), static_cast<uint8_t>(value >> 8),
                      static_cast<uint8_t>(value >> 16), static_cast<uint8_t>(value >> 24)};
  write_bytes(address, bytes, 4);
}

uint32_t AxiMem::read32(uint64_t address) const {
  uint8_t bytes[4];
  read_bytes(address, bytes, 4);
  return bytes[0] | (bytes[1] << 8) | (bytes[2] << 16) | (static_cast<uint32_t>(bytes[3]) << 24);
}

void AxiMem::fill(uint64_t address, size_t size, uint8_t value) {
  std::vector<uint8_t> bytes(size, value);
  write_bytes(address, bytes.data(), size);
}

// ============================================================================
// Error injection
// ============================================================================

uint8_t AxiMem::error_for(uint64_t low, uint64_t high, bool is_read) {
  for (auto& range : errors_) {
    if (range.count == 0) continue;
    if (is_read ? !range.read : !range.write) continue;
    if (high <= range.low || low >= range.high) continue;
    if (range.count > 0) --range.count;
    ++range.hits;
    return range.resp;
  }
  return kRespOkay;
}

int AxiMem::error_hits() const {
  int total = 0;
  for (const auto& range : errors_) total += range.hits;
  return total;
}

// ============================================================================
// Protocol checks
// ============================================================================

void AxiMem::check_burst(const char* channel, uint64_t address, int len, int size, int burst,
                         int id) {
  TB_CHECK(burst == kBurstIncr, "AXI %s burst type %d at 0x%010" PRIx64 ", only INCR allowed",
           channel, burst, address);
  TB_CHECK(size == kSize16, "AXI %s size %d at 0x%010" PRIx64 ", must be 16 bytes", channel, size,
           address);
  TB_CHECK(len <= 15, "AXI %s len %d at 0x%010" PRIx64 " above 15", channel, len, address);
  TB_CHECK((address & 0xF) == 0, "AXI %s address 0x%010" PRIx64 " not 16-byte aligned", channel,
           address);
  TB_CHECK((address & 0xFFF) + 16ULL * (len + 1) <= 4096,
           "AXI %s burst at 0x%010" PRIx64 " len %d crosses a 4 KB boundary", channel, address, len);
  TB_CHECK(id <= 5, "AXI %s id %d not in the ID table", channel, id);
}

void AxiMem::check_fences(const char* channel, uint64_t address, int len, int id) const {
  uint64_t end = address + 16ULL * (len + 1);
  for (const Fence& fence : fences_) {
    TB_CHECK(end <= fence.low || address >= fence.high,
             "AXI %s id %d at 0x%010" PRIx64 " len %d touches the fenced range 0x%010" PRIx64
             " to 0x%010" PRIx64,
             channel, id, address, len, fence.low, fence.high);
  }
}

// ============================================================================
// Write checks
// ============================================================================

std::string AxiMem::check_region(int id, uint64_t address, const std::vector<uint8_t>& expected,
                                 const std::vector<uint8_t>& mask, uint64_t since) const {
  char             text[200];
  uint64_t         bytes = expected.size();
  std::vector<int> written(bytes / kBeatBytes, 0);
  for (const AxiWriteEvent& event : write_log) {
    if (event.id != id || event.cycle_accept < since) continue;
    uint64_t end = event.address + 16ULL * event.beats;
    if (end <= address || event.address >= address + bytes) continue;
    if (event.address < address || end > address + bytes) {
      std::snprintf(text, sizeof text,
                    "burst at 0x%010" PRIx64 " of %d beats runs outside the %" PRIu64
                    "-beat region at 0x%010" PRIx64,
                    event.address, event.beats, bytes / kBeatBytes, address);
      return text;
    }
    for (int beat = 0; beat < event.beats; ++beat) {
      uint64_t index = (event.address - address) / kBeatBytes + beat;
      if (event.strobe[beat] != 0xFFFF) {
        std::snprintf(text, sizeof text, "beat %d of the burst at 0x%010" PRIx64 " has WSTRB 0x%04x",
                      beat, event.address, event.strobe[beat]);
        return text;
      }
      if (++written[index] > 1) {
        std::snprintf(text, sizeof text, "beat %" PRIu64 " of the region at 0x%010" PRIx64
                      " written twice, again by the burst at 0x%010" PRIx64,
                      index, address, event.address);
        return text;
      }
      for (int i = 0; i < kBeatBytes; ++i) {
        uint64_t at  = kBeatBytes * index + i;
        uint8_t  got = event.data[kBeatBytes * beat + i];
        if (((got ^ expected[at]) & mask[at]) == 0) continue;
        std::snprintf(text, sizeof text,
                      "beat %d of %d of the burst at 0x%010" PRIx64 " (region beat %" PRIu64
                      ") byte %d is 0x%02x, expected 0x%02x",
                      beat, event.beats, event.address, index, i, got, expected[at]);
        return text;
      }
    }
  }
  for (size_t index = 0; index < written.size(); ++index) {
    if (written[index] == 0) {
      std::snprintf(text, sizeof text, "beat %zu of the %zu-beat region at 0x%010" PRIx64 " never written",
                    index, written.size(), address);
      return text;
    }
  }
  return "";
}

// ============================================================================
// Cycle hooks
// ============================================================================

void AxiMem::reset() {
  for (auto& queue : read_queue_) queue.clear();
  for (auto& queue : b_queue_) queue.clear();
  aw_queue_.clear();
  w_queue_.clear();
  r_id_     = -1;
  r_valid_  = false;
  b_id_     = -1;
  b_valid_  = false;
  ar_ready_ = false;
  aw_ready_ = false;
  w_ready_  = false;
  ar_held_  = Held();
  aw_held_  = Held();
  w_held_   = Held();
  drive_idle();
}

void AxiMem::drive_idle() {
  dut_->m_axi_arready_i = 0;
  dut_->m_axi_awready_i = 0;
  dut_->m_axi_wready_i  = 0;
  dut_->m_axi_rvalid_i  = 0;
  dut_->m_axi_bvalid_i  = 0;
  dut_->m_axi_rlast_i   = 0;
  dut_->m_axi_rresp_i   = 0;
  dut_->m_axi_rid_i     = 0;
  dut_->m_axi_bid_i     = 0;
  dut_->m_axi_bresp_i   = 0;
  for (int i = 0; i < 4; ++i) dut_->m_axi_rdata_i[i] = 0;
}

bool AxiMem::idle() const { return outstanding_reads() == 0 && outstanding_writes() == 0; }

int AxiMem::outstanding_reads() const {
  int total = 0;
  for (const auto& queue : read_queue_) total += static_cast<int>(queue.size());
  return total;
}

int AxiMem::outstanding_writes() const {
  int total = static_cast<int>(aw_queue_.size());
  for (const auto& queue : b_queue_) total += static_cast<int>(queue.size());
  return total;
}

void AxiMem::sample() {
  auto* d = dut_;

  // Stable until ready
  if (ar_held_.valid) {
    TB_CHECK(d->m_axi_arvalid_o, "AXI ARVALID dropped before ARREADY");
    TB_CHECK(ar_held_.word[0] == d->m_axi_araddr_o && ar_held_.word[1] == d->m_axi_arlen_o &&
                 ar_held_.word[2] == d->m_axi_arid_o,
             "AXI AR payload changed while stalled (addr 0x%010" PRIx64 " -> 0x%010" PRIx64 ")",
             ar_held_.word[0], static_cast<uint64_t>(d->m_axi_araddr_o));
  }
  if (aw_held_.valid) {
    TB_CHECK(d->m_axi_awvalid_o, "AXI AWVALID dropped before AWREADY");
    TB_CHECK(aw_held_.word[0] == d->m_axi_awaddr_o && aw_held_.word[1] == d->m_axi_awlen_o &&
                 aw_held_.word[2] == d->m_axi_awid_o,
             "AXI AW payload changed while stalled (addr 0x%010" PRIx64 " -> 0x%010" PRIx64 ")",
             aw_held_.word[0], static_cast<uint64_t>(d->m_axi_awaddr_o));
  }
  if (w_held_.valid) {
    TB_CHECK(d->m_axi_wvalid_o, "AXI WVALID dropped before WREADY");
    bool same = w_held_.word[4] == d->m_axi_wstrb_o && w_held_.word[5] == d->m_axi_wlast_o;
    for (int i = 0; i < 4; ++i) same = same && w_held_.word[i] == d->m_axi_wdata_o[i];
    TB_CHECK(same, "AXI W payload changed while stalled");
  }

  // Read address
  if (d->m_axi_arvalid_o && !ar_held_.valid) ar_first_ = g_cycle;
  if (d->m_axi_arvalid_o && ar_ready_) {
    uint64_t address = d->m_axi_araddr_o;
    int      len     = d->m_axi_arlen_o;
    int      id      = d->m_axi_arid_o;
    check_burst("AR", address, len, d->m_axi_arsize_o, d->m_axi_arburst_o, id);
    check_fences("AR", address, len, id);
    ReadBurst burst;
    burst.id    = id;
    burst.ready = g_cycle + rng_.range(config.read_latency_min, config.read_latency_max);
    for (int beat = 0; beat <= len; ++beat) {
      uint64_t at = address + 16ULL * beat;
      std::array<uint8_t, kBeatBytes> data;
      read_bytes(at, data.data(), kBeatBytes);
      burst.data.push_back(data);
      burst.resp.push_back(error_for(at, at + 16, true));
    }
    read_queue_[id].push_back(std::move(burst));
    read_log.push_back({g_cycle, id, address, len + 1, ar_first_});
    note("AR id %d addr 0x%010" PRIx64 " len %d", id, address, len);
  }
  ar_held_.valid = d->m_axi_arvalid_o && !ar_ready_;
  if (ar_held_.valid) {
    ar_held_.word[0] = d->m_axi_araddr_o;
    ar_held_.word[1] = d->m_axi_arlen_o;
    ar_held_.word[2] = d->m_axi_arid_o;
  }

  // Write address
  if (d->m_axi_awvalid_o && aw_ready_) {
    WriteBurst burst;
    burst.address = d->m_axi_awaddr_o;
    burst.beats   = d->m_axi_awlen_o + 1;
    burst.id      = d->m_axi_awid_o;
    burst.accept  = g_cycle;
    check_burst("AW", burst.address, burst.beats - 1, d->m_axi_awsize_o, d->m_axi_awburst_o,
                burst.id);
    check_fences("AW", burst.address, burst.beats - 1, burst.id);
    aw_queue_.push_back(burst);
    note("AW id %d addr 0x%010" PRIx64 " len %d", burst.id, burst.address, burst.beats - 1);
  }
  aw_held_.valid = d->m_axi_awvalid_o && !aw_ready_;
  if (aw_held_.valid) {
    aw_held_.word[0] = d->m_axi_awaddr_o;
    aw_held_.word[1] = d->m_axi_awlen_o;
    aw_held_.word[2] = d->m_axi_awid_o;
  }

  // Write data
  if (d->m_axi_wvalid_o && w_ready_) {
    WriteBeat beat;
    uint32_t  words[4];
    for (int i = 0; i < 4; ++i) words[i] = d->m_axi_wdata_o[i];
    wide_to_bytes(words, beat.data.data());
    beat.strobe = d->m_axi_wstrb_o;
    beat.last   = d->m_axi_wlast_o;
    w_queue_.push_back(beat);
    ++write_beats;
  }
  w_held_.valid = d->m_axi_wvalid_o && !w_ready_;
  if (w_held_.valid) {
    for (int i = 0; i < 4; ++i) w_held_.word[i] = d->m_axi_wdata_o[i];
    w_held_.word[4] = d->m_axi_wstrb_o;
    w_held_.word[5] = d->m_axi_wlast_o;
  }

  // Pair bursts with their data
  while (!aw_queue_.empty() && static_cast<int>(w_queue_.size()) >= aw_queue_.front().beats) {
    WriteResponse response;
    response.burst = aw_queue_.front();
    aw_queue_.pop_front();
    for (int beat = 0; beat < response.burst.beats; ++beat) {
      WriteBeat data = w_queue_.front();
      w_queue_.pop_front();
      TB_CHECK(data.last == (beat == response.burst.beats - 1),
               "AXI WLAST %d on beat %d of %d (burst at 0x%010" PRIx64 ")", data.last, beat,
               response.burst.beats, response.burst.address);
      response.beats.push_back(data);
    }
    uint64_t low  = response.burst.address;
    uint64_t high = low + 16ULL * response.burst.beats;
    if (response.burst.id == kIdComb || response.burst.id == kIdResult) {
      bool inside = false;
      for (const WriteRegion& region : allowed_) {
        inside |= region.id == response.burst.id && region.low <= low && high <= region.high;
      }
      TB_CHECK(inside, "AXI write id %d at 0x%010" PRIx64 " of %d beats outside every %s region",
               response.burst.id, low, response.burst.beats,
               response.burst.id == kIdComb ? "combining buffer" : "result");
    }
    if (response.burst.id == kIdStatus) {
      TB_CHECK(response.burst.beats == 1 && (response.burst.address & 63) == 48 &&
                   response.beats[0].strobe == 0xFFFF,
               "AXI status word write at 0x%010" PRIx64 " of %d beats, WSTRB 0x%04x; one full beat "
               "at byte 48 of a slot expected",
               response.burst.address, response.burst.beats, response.beats[0].strobe);
    }
    response.id    = response.burst.id;
    response.ready = g_cycle + rng_.range(config.write_latency_min, config.write_latency_max);
    response.resp  = error_for(response.burst.address,
                               response.burst.address + 16ULL * response.burst.beats, false);
    b_queue_[response.id].push_back(std::move(response));
  }
  // Read data
  if (r_valid_ && d->m_axi_rready_o) {
    auto& burst = read_queue_[r_id_].front();
    ++burst.next;
    ++read_beats;
    if (burst.next == static_cast<int>(burst.data.size())) read_queue_[r_id_].pop_front();
    r_valid_ = false;
  }

  // Write response
  if (b_valid_ && d->m_axi_bready_o) {
    auto response = std::move(b_queue_[b_id_].front());
    b_queue_[b_id_].pop_front();
    commit(response);
    b_valid_ = false;
  }
}

void AxiMem::commit(const WriteResponse& response) {
  if (response.resp == kRespOkay) {
    for (int beat = 0; beat < response.burst.beats; ++beat) {
      const auto& data = response.beats[beat];
      for (int i = 0; i < kBeatBytes; ++i) {
        if (data.strobe & (1u << i)) {
          uint64_t at         = response.burst.address + 16ULL * beat + i;
          page(at)[at & 0xFFF] = data.data[i];
        }
      }
    }
  }
  AxiWriteEvent event;
  event.cycle_accept   = response.burst.accept;
  event.cycle_response = g_cycle;
  event.id             = response.id;
  event.address        = response.burst.address;
  event.beats          = response.burst.beats;
  event.resp           = response.resp;
  for (const auto& beat : response.beats) {
    event.data.insert(event.data.end(), beat.data.begin(), beat.data.end());
    event.strobe.push_back(beat.strobe);
  }
  note("B id %d addr 0x%010" PRIx64 " resp %d", event.id, event.address, event.resp);
  write_log.push_back(std::move(event));
}

void AxiMem::pick_read() {
  // Without interleaving a burst that has started runs to its last beat.
  if (r_id_ >= 0 && !config.interleave_reads && !read_queue_[r_id_].empty() &&
      read_queue_[r_id_].front().next > 0) {
    r_valid_ = true;
    return;
  }
  std::vector<int> ready;
  for (int id = 0; id < kIdCount; ++id) {
    if (!read_queue_[id].empty() && read_queue_[id].front().ready <= g_cycle) ready.push_back(id);
  }
  if (ready.empty() || rng_.chance(config.r_gap_percent)) return;
  r_id_    = rng_.pick(ready);
  r_valid_ = true;
}

void AxiMem::pick_write_response() {
  std::vector<int> ready;
  for (int id = 0; id < kIdCount; ++id) {
    if (!b_queue_[id].empty() && b_queue_[id].front().ready <= g_cycle) ready.push_back(id);
  }
  if (ready.empty()) return;
  b_id_    = rng_.pick(ready);
  b_valid_ = true;
}

void AxiMem::drive() {
  auto* d   = dut_;
  ar_ready_ = !rng_.chance(config.ar_stall_percent);
  aw_ready_ = !rng_.chance(config.aw_stall_percent);
  w_ready_  = !rng_.chance(config.w_stall_percent);
  d->m_axi_arready_i = ar_ready_;
  d->m_axi_awready_i = aw_ready_;
  d->m_axi_wready_i  = w_ready_;

  if (!r_valid_) pick_read();
  d->m_axi_rvalid_i = r_valid_;
  if (r_valid_) {
    const auto& burst = read_queue_[r_id_].front();
    const auto& data  = burst.data[burst.next];
    for (int i = 0; i < 4; ++i) {
      d->m_axi_rdata_i[i] = data[4 * i] | (data[4 * i + 1] << 8) | (data[4 * i + 2] << 16) |
                            (static_cast<uint32_t>(data[4 * i + 3]) << 24);
    }
    d->m_axi_rid_i   = r_id_;
    d->m_axi_rresp_i = burst.resp[burst.next];
    d->m_axi_rlast_i = burst.next == static_cast<int>(burst.data.size()) - 1;
  } else {
    d->m_axi_rlast_i = 0;
    d->m_axi_rresp_i = 0;
  }

  if (!b_valid_) pick_write_response();
  d->m_axi_bvalid_i = b_valid_;
  if (b_valid_) {
    d->m_axi_bid_i   = b_id_;
    d->m_axi_bresp_i = b_queue_[b_id_].front().resp;
  }
}

}  // namespace tb
