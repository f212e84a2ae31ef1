// ============================================================================
// axi_mem.h : AXI4 slave memory model with stalls and errors
// ============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vdut.h"
#include "tb_util.h"

namespace tb {

// ============================================================================
// Settings
// ============================================================================

struct AxiMemConfig {
  int  read_latency_min  = 1;
  int  read_latency_max  = 12;
  int  write_latency_min = 1;
  int  write_latency_max = 12;
  int  ar_stall_percent  = 20;
  int  aw_stall_percent  = 20;
  int  w_stall_percent   = 20;
  int  r_gap_percent     = 10;
  bool interleave_reads  = true;
};

// Injected error: every access that touches [low, high) gets resp, for count
// accesses (negative count = until cleared)
struct AxiErrorRange {
  uint64_t low   = 0;
  uint64_t high  = 0;
  uint8_t  resp  = 2;
  bool     read  = true;
  bool     write = true;
  int      count = -1;
  int      hits  = 0;
};

struct AxiWriteEvent {
  uint64_t cycle_accept   = 0;
  uint64_t cycle_response = 0;
  int      id             = 0;
  uint64_t address        = 0;
  int      beats          = 0;
  uint8_t  resp           = 0;

  // Written bytes and byte strobes, sixteen a beat
  std::vector<uint8_t>  data;
  std::vector<uint16_t> strobe;
};

struct AxiReadEvent {
  uint64_t cycle_accept = 0;
  int      id           = 0;
  uint64_t address      = 0;
  int      beats        = 0;
  uint64_t cycle_valid  = 0;  // first cycle with ARVALID for this burst
};

// ============================================================================
// Model
// ============================================================================

class AxiMem {
 public:
  static constexpr int kIdCount   = 16;
  static constexpr int kBeatBytes = 16;
  static constexpr int kIdComb    = 2;
  static constexpr int kIdResult  = 4;
  static constexpr int kIdStatus  = 5;

  AxiMem(Vdut* dut, Rng& rng) : dut_(dut), rng_(rng) {}

  AxiMemConfig config;

  // Backdoor
  void     write_bytes(uint64_t address, const uint8_t* data, size_t size);
  void     read_bytes(uint64_t address, uint8_t* data, size_t size) const;
  void     write32(uint64_t address, uint32_t value);
  uint32_t read32(uint64_t address) const;
  void     fill(uint64_t address, size_t size, uint8_t value);

  // Error injection
  void add_error(const AxiErrorRange& range) { errors_.push_back(range); }
  void clear_errors() { errors_.clear(); }
  int  error_hits() const;

  // Cycle hooks
  void reset();
  void sample();
  void drive();
  void drive_idle();
  bool idle() const;

  // Every combining and result burst must lie inside a region registered for
  // its ID, and every status word burst is one full beat at byte 48 of a slot
  void allow_writes(int id, uint64_t low, uint64_t high) { allowed_.push_back({id, low, high}); }

  // Writes of one ID that touch a region, accepted at or after since, against
  // the region's expected bytes where mask is set. Every such burst must lie
  // inside the region with all strobes set, each beat must carry the bytes of
  // its own address, and every beat of the region must be written exactly
  // once. Returns the first fault, or an empty string.
  std::string check_region(int id, uint64_t address, const std::vector<uint8_t>& expected,
                           const std::vector<uint8_t>& mask, uint64_t since) const;

  // Every AR or AW burst that touches a fenced range fails the test at its
  // address handshake
  void fence(uint64_t low, uint64_t high) { fences_.push_back({low, high}); }
  void clear_fences() { fences_.clear(); }

  // Observation
  std::vector<AxiWriteEvent> write_log;
  std::vector<AxiReadEvent>  read_log;
  uint64_t                   read_beats  = 0;
  uint64_t                   write_beats = 0;
  int                        outstanding_reads() const;
  int                        outstanding_writes() const;

 private:
  struct ReadBurst {
    int                                        id    = 0;
    uint64_t                                   ready = 0;
    int                                        next  = 0;
    std::vector<std::array<uint8_t, kBeatBytes>> data;
    std::vector<uint8_t>                       resp;
  };

  struct WriteBurst {
    int      id      = 0;
    uint64_t address = 0;
    int      beats   = 0;
    uint64_t accept  = 0;
  };

  struct WriteBeat {
    std::array<uint8_t, kBeatBytes> data{};
    uint16_t                        strobe = 0;
    bool                            last   = false;
  };

  struct WriteResponse {
    int                    id    = 0;
    uint64_t               ready = 0;
    uint8_t                resp  = 0;
    WriteBurst             burst;
    std::vector<WriteBeat> beats;
  };

  struct Held {
    bool     valid = false;
    uint64_t word[6]{};
  };

  uint8_t* page(uint64_t address);
  uint8_t  error_for(uint64_t low, uint64_t high, bool is_read);
  void     check_burst(const char* channel, uint64_t address, int len, int size, int burst, int id);
  void     check_fences(const char* channel, uint64_t address, int len, int id) const;
  void     commit(const WriteResponse& response);
  void     pick_read();
  void     pick_write_response();

  Vdut* dut_;
  Rng&  rng_;

  mutable std::unordered_map<uint64_t, std::unique_ptr<std::array<uint8_t, 4096>>> pages_;
  std::vector<AxiErrorRange> errors_;

  struct WriteRegion {
    int      id   = 0;
    uint64_t low  = 0;
    uint64_t high = 0;
  };
  std::vector<WriteRegion> allowed_;

  struct Fence {
    uint64_t low  = 0;
    uint64_t high = 0;
  };
  std::vector<Fence> fences_;

  std::deque<ReadBurst>     read_queue_[kIdCount];
  std::deque<WriteBurst>    aw_queue_;
  std::deque<WriteBeat>     w_queue_;
  std::deque<WriteResponse> b_queue_[kIdCount];

  // Current R and B beats driven on the bus
  int  r_id_     = -1;
  bool r_valid_  = false;
  int  b_id_     = -1;
  bool b_valid_  = false;
  bool ar_ready_ = false;
  bool aw_ready_ = false;
  bool w_ready_  = false;

  Held ar_held_;
  Held aw_held_;
  Held w_held_;

  // First ARVALID cycle of the burst on the AR channel
  uint64_t ar_first_ = 0;
};

}  // namespace tb
