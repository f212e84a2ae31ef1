// ============================================================================
// apb_fw.h : APB master and firmware model
// ============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <vector>

#include "Vdut.h"
#include "job.h"
#include "tb_util.h"

namespace tb {

class Env;

// ============================================================================
// APB master
// ============================================================================

struct ApbAccess {
  bool     write  = false;
  uint16_t addr   = 0;
  uint32_t data   = 0;
  uint8_t  strobe = 0xF;
  uint32_t rdata  = 0;
  bool     slverr = false;
  uint64_t start  = 0;
  uint64_t finish = 0;
};

class ApbMaster {
 public:
  explicit ApbMaster(Vdut* dut) : dut_(dut) {}

  void start(const ApbAccess& access);
  bool busy() const { return phase_ != kIdle || pending_; }
  bool done() const { return has_result_; }
  ApbAccess take();

  void reset();
  void sample();
  void drive();
  void drive_idle();

  uint64_t accesses = 0;

 private:
  enum Phase { kIdle, kSetup, kAccess };
  Vdut*     dut_;
  Phase     phase_      = kIdle;
  bool      pending_    = false;
  bool      has_result_ = false;
  ApbAccess current_;
};

// ============================================================================
// Firmware
// ============================================================================

struct Ring {
  uint64_t base     = 0;
  int      log2size = 1;
  int      tail     = 0;
  int      head     = 0;
  uint32_t fetched  = 0;  // jobs queued since reset, gives the tag
  uint32_t retired  = 0;  // jobs completed since reset
  int      size() const { return 1 << log2size; }
  int      queued() const { return (tail - head) & (size() - 1); }
};

class Firmware {
 public:
  explicit Firmware(Env& env) : env_(env) {}

  // Register access, blocking
  uint32_t read(uint16_t addr, bool expect_error = false);
  void     write(uint16_t addr, uint32_t data, uint8_t strobe = 0xF, bool expect_error = false);

  // Memory
  uint64_t alloc(uint64_t size, uint64_t align = 64);
  void     set_heap(uint64_t base) { heap_ = base; }

  // Setup
  void reset_state();
  void setup_decode(uint64_t base, int log2size);
  void setup_encode(uint64_t base, int log2size);
  void write_defaults(const JobParams& params, uint32_t which);

  // Decode jobs
  void write_tables(const CandSpec& cand);
  void prepare(DecJob& job);
  void submit(DecJob& job, bool doorbell = true);
  void doorbell_decode();
  void send_packets(DecJob& job);
  void wait_decode(const DecJob& job, uint64_t limit);

  // Encode jobs
  void submit(EncJob& job, bool doorbell = true);
  void doorbell_encode();
  void wait_encode(const EncJob& job, uint64_t limit);

  // Interrupt service: clears and returns the causes seen
  uint32_t service();
  uint32_t causes_seen = 0;

  Ring     dec;
  Ring     enc;
  JobParams defaults;
  uint32_t irq_enable = 0;

  static uint32_t all_causes();

  static constexpr uint32_t kDefList = 1;
  static constexpr uint32_t kDefCrc  = 2;
  static constexpr uint32_t kDefEt   = 4;
  static constexpr uint32_t kDefFast = 8;

  // Fast-node kinds let through to the block, in descriptors and DEF_FAST.
  // Zero runs every job with the kinds off (+fast_off), as a check of the
  // stimulus against a design without fast nodes.
  uint8_t fast_mask = cfy::kFastAll;

 private:
  Env&     env_;
  uint64_t heap_ = 0x10'0000'0000ULL;
};

}  // namespace tb
