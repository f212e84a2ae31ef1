// ============================================================================
// tb_env.h : clock, reset and the harness models around cfy_top
// ============================================================================

#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <string>

#include "Vdut.h"
#include "apb_fw.h"
#include "axi_mem.h"
#include "demapper.h"
#include "enc_stream.h"
#include "scoreboard.h"
#include "tb_util.h"

namespace tb {

class Env {
 public:
  Env(VerilatedContext* context, uint64_t seed);
  ~Env();

  VerilatedContext* context;
  Vdut*             dut;
  Rng               rng;

  AxiMem     mem;
  ApbMaster  apb;
  Demapper   llr;
  EncSource  enc_in;
  EncSink    enc_out;
  Firmware   fw;
  Scoreboard sb;

  // A test fails when it runs past this cycle
  uint64_t cycle_limit = 20'000'000;

  // Called every cycle out of reset where the models sample the ports
  std::function<void()> on_sample;

  void tick();
  void ticks(uint64_t count);
  void wait_until(const std::function<bool()>& ready, uint64_t limit, const char* what);

  // rst_ni low asynchronously, the models reset with it
  void reset_assert();
  void reset_release();
  void reset(int cycles);

  bool in_reset() const { return !dut->rst_ni; }
  void set_backpressure(int percent);

 private:
  void check_reset_outputs();

  // No edge has yet reached the flops behind the reset synchronizer
  bool power_on_ = true;
};

}  // namespace tb
