// ============================================================================
// tb_env.cpp : clock, reset and the harness models around cfy_top
// ============================================================================

#include "tb_env.h"

namespace tb {

uint64_t    g_cycle   = 0;
uint64_t    g_seed    = 0;
std::string g_test;
bool        g_verbose = false;
void (*g_on_fail)()   = nullptr;
bool        g_defer   = false;

Env::Env(VerilatedContext* context_in, uint64_t seed)
    : context(context_in),
      dut(new Vdut(context_in)),
      rng(seed),
      mem(dut, rng),
      apb(dut),
      llr(dut, rng),
      enc_in(dut, rng),
      enc_out(dut, rng),
      fw(*this),
      sb(mem) {
  dut->clk_i  = 0;
  dut->rst_ni = 1;
  mem.drive_idle();
  apb.drive_idle();
  llr.drive_idle();
  enc_in.drive_idle();
  enc_out.drive_idle();
  dut->eval();
}

Env::~Env() {
  dut->final();
  delete dut;
}

// ============================================================================
// Clock
// ============================================================================

void Env::tick() {
  dut->clk_i = 0;
  dut->eval();
  context->timeInc(1);

  // At power-on the synchronizer flops may start low, so no reset edge
  // reaches the flops behind them until the first clock edge in reset.
  if (in_reset()) {
    if (!power_on_) check_reset_outputs();
  } else {
    mem.sample();
    apb.sample();
    llr.sample();
    enc_in.sample();
    enc_out.sample();
    if (on_sample) on_sample();
  }

  dut->clk_i = 1;
  dut->eval();
  context->timeInc(1);
  ++g_cycle;
  if (in_reset()) power_on_ = false;
  TB_CHECK(g_cycle < cycle_limit, "cycle limit %" PRIu64 " reached, the test hangs", cycle_limit);

  if (in_reset()) return;
  mem.drive();
  apb.drive();
  llr.drive();
  enc_in.drive();
  enc_out.drive();
}

void Env::ticks(uint64_t count) {
  for (uint64_t i = 0; i < count; ++i) tick();
}

void Env::wait_until(const std::function<bool()>& ready, uint64_t limit, const char* what) {
  uint64_t start = g_cycle;
  while (!ready()) {
    TB_CHECK(g_cycle - start < limit, "watchdog: no %s within %" PRIu64 " cycles (waiting since cycle %" PRIu64 ")",
             what, limit, start);
    tick();
  }
}

void Env::set_backpressure(int percent) {
  mem.config.ar_stall_percent = percent;
  mem.config.aw_stall_percent = percent;
  mem.config.w_stall_percent  = percent;
  mem.config.r_gap_percent    = percent / 2;
  llr.gap_percent             = percent / 2;
  enc_in.gap_percent          = percent / 2;
  enc_out.stall_percent       = percent;
}

// ============================================================================
// Reset
// ============================================================================

// Every model resets in the same half cycle as the block, as the AMBA
// protocols require of the components on ARESETn and PRESETn.
void Env::reset_assert() {
  dut->rst_ni = 0;
  mem.reset();
  apb.reset();
  llr.reset();
  enc_in.reset();
  enc_out.reset();
  dut->eval();
}

void Env::reset_release() {
  dut->rst_ni = 1;
  mem.drive();
  apb.drive();
  llr.drive();
  enc_in.drive();
  enc_out.drive();
  dut->eval();
}

void Env::reset(int cycles) {
  reset_assert();
  ticks(cycles);
  reset_release();
}

void Env::check_reset_outputs() {
  auto* d = dut;
  TB_CHECK(!d->m_axi_arvalid_o && !d->m_axi_awvalid_o && !d->m_axi_wvalid_o,
           "AXI valid high in reset (AR %d AW %d W %d)", d->m_axi_arvalid_o, d->m_axi_awvalid_o,
           d->m_axi_wvalid_o);
  TB_CHECK(!d->m_axi_rready_o && !d->m_axi_bready_o, "AXI ready high in reset (R %d B %d)",
           d->m_axi_rready_o, d->m_axi_bready_o);
  TB_CHECK(!d->s_llr_tready_o && !d->s_enc_tready_o, "stream ready high in reset (LLR %d ENC %d)",
           d->s_llr_tready_o, d->s_enc_tready_o);
  TB_CHECK(!d->m_enc_tvalid_o, "encoder TVALID high in reset");
  TB_CHECK(!d->irq_o, "irq_o high in reset");
  TB_CHECK(d->pready_o, "pready_o low in reset");
}

}  // namespace tb
