// ============================================================================
// apb_fw.cpp : APB master and firmware model
// ============================================================================

#include "apb_fw.h"

#include <array>

#include <cfy_regs.h>

#include "tb_env.h"

namespace tb {

namespace {

constexpr uint32_t kAllCauses = CFY_IRQ_ALL_MASK;

void write_address(AxiMem& mem, uint64_t at, uint64_t address) {
  mem.write32(at, static_cast<uint32_t>(address));
  mem.write32(at + 4, static_cast<uint32_t>(address >> 32));
}

}  // namespace

uint32_t Firmware::all_causes() { return kAllCauses; }

// ============================================================================
// APB master
// ============================================================================

void ApbMaster::start(const ApbAccess& access) {
  TB_CHECK(!busy(), "APB access started while another is in flight");
  current_       = access;
  current_.start = g_cycle;
  pending_       = true;
  has_result_    = false;
}

ApbAccess ApbMaster::take() {
  has_result_ = false;
  return current_;
}

void ApbMaster::reset() {
  phase_      = kIdle;
  pending_    = false;
  has_result_ = false;
  drive_idle();
}

void ApbMaster::drive_idle() {
  dut_->psel_i    = 0;
  dut_->penable_i = 0;
  dut_->pwrite_i  = 0;
  dut_->paddr_i   = 0;
  dut_->pwdata_i  = 0;
  dut_->pstrb_i   = 0;
  dut_->pprot_i   = 0;
}

void ApbMaster::sample() {
  if (phase_ != kAccess || !dut_->pready_o) return;
  current_.rdata  = dut_->prdata_o;
  current_.slverr = dut_->pslverr_o;
  current_.finish = g_cycle;
  has_result_     = true;
  phase_          = kIdle;
  ++accesses;
}

void ApbMaster::drive() {
  if (phase_ == kSetup) {
    phase_          = kAccess;
    dut_->penable_i = 1;
    return;
  }
  if (phase_ == kAccess) return;
  if (!pending_) {
    drive_idle();
    return;
  }
  pending_        = false;
  phase_          = kSetup;
  dut_->psel_i    = 1;
  dut_->penable_i = 0;
  dut_->pwrite_i  = current_.write;
  dut_->paddr_i   = current_.addr;
  dut_->pwdata_i  = current_.write ? current_.data : 0xDEADBEEF;
  dut_->pstrb_i   = current_.write ? current_.strobe : 0;
  dut_->pprot_i   = 0;
}

// ============================================================================
// Register access
// ============================================================================

uint32_t Firmware::read(uint16_t addr, bool expect_error) {
  ApbAccess access;
  access.addr = addr;
  env_.apb.start(access);
  env_.wait_until([this] { return env_.apb.done(); }, 1000, "APB read");
  ApbAccess result = env_.apb.take();
  TB_CHECK(result.slverr == expect_error, "APB read of 0x%03x: PSLVERR %d, expected %d", addr,
           result.slverr, expect_error);
  return result.rdata;
}

void Firmware::write(uint16_t addr, uint32_t data, uint8_t strobe, bool expect_error) {
  ApbAccess access;
  access.write  = true;
  access.addr   = addr;
  access.data   = data;
  access.strobe = strobe;
  env_.apb.start(access);
  env_.wait_until([this] { return env_.apb.done(); }, 1000, "APB write");
  ApbAccess result = env_.apb.take();
  TB_CHECK(result.slverr == expect_error, "APB write of 0x%03x: PSLVERR %d, expected %d", addr,
           result.slverr, expect_error);
}

uint64_t Firmware::alloc(uint64_t size, uint64_t align) {
  heap_ = (heap_ + align - 1) & ~(align - 1);
  uint64_t at = heap_;
  heap_ += size;
  return at;
}

// ============================================================================
// Setup
// ============================================================================

void Firmware::reset_state() {
  uint64_t dec_base = dec.base, enc_base = enc.base;
  dec         = Ring();
  enc         = Ring();
  dec.base    = dec_base;
  enc.base    = enc_base;
  defaults    = JobParams();
  defaults.q  = 1;
  irq_enable  = 0;
  causes_seen = 0;
}

void Firmware::setup_decode(uint64_t base, int log2size) {
  uint32_t ctrl = read(CFY_REG_CTRL);
  write(CFY_REG_CTRL, ctrl & ~(1u << CFY_CTRL_DEC_ENABLE_LSB));
  dec.base     = base;
  dec.log2size = log2size;
  write(CFY_REG_DEC_BASE_LO, static_cast<uint32_t>(base) & CFY_DEC_BASE_LO_ADDR_MASK);
  write(CFY_REG_DEC_BASE_HI, put(static_cast<uint32_t>(base >> 32), CFY_DEC_BASE_HI_ADDR_MASK,
                                 CFY_DEC_BASE_HI_ADDR_LSB));
  write(CFY_REG_DEC_SIZE, put(log2size, CFY_DEC_SIZE_LOG2_MASK, CFY_DEC_SIZE_LOG2_LSB));
  dec.head = get(read(CFY_REG_DEC_HEAD), CFY_DEC_HEAD_INDEX_MASK, CFY_DEC_HEAD_INDEX_LSB);
  dec.tail = get(read(CFY_REG_DEC_TAIL), CFY_DEC_TAIL_INDEX_MASK, CFY_DEC_TAIL_INDEX_LSB);
  TB_CHECK(dec.head == dec.tail, "decode ring not empty at setup (HEAD %d TAIL %d)", dec.head,
           dec.tail);
  irq_enable = kAllCauses;
  write(CFY_REG_IRQ_ENABLE, irq_enable);
  write(CFY_REG_CTRL, read(CFY_REG_CTRL) | (1u << CFY_CTRL_DEC_ENABLE_LSB));
}

void Firmware::setup_encode(uint64_t base, int log2size) {
  uint32_t ctrl = read(CFY_REG_CTRL);
  write(CFY_REG_CTRL, ctrl & ~(1u << CFY_CTRL_ENC_ENABLE_LSB));
  enc.base     = base;
  enc.log2size = log2size;
  write(CFY_REG_ENC_BASE_LO, static_cast<uint32_t>(base) & CFY_ENC_BASE_LO_ADDR_MASK);
  write(CFY_REG_ENC_BASE_HI, put(static_cast<uint32_t>(base >> 32), CFY_ENC_BASE_HI_ADDR_MASK,
                                 CFY_ENC_BASE_HI_ADDR_LSB));
  write(CFY_REG_ENC_SIZE, put(log2size, CFY_ENC_SIZE_LOG2_MASK, CFY_ENC_SIZE_LOG2_LSB));
  enc.head = get(read(CFY_REG_ENC_HEAD), CFY_ENC_HEAD_INDEX_MASK, CFY_ENC_HEAD_INDEX_LSB);
  enc.tail = get(read(CFY_REG_ENC_TAIL), CFY_ENC_TAIL_INDEX_MASK, CFY_ENC_TAIL_INDEX_LSB);
  TB_CHECK(enc.head == enc.tail, "encode ring not empty at setup (HEAD %d TAIL %d)", enc.head,
           enc.tail);
  irq_enable = kAllCauses;
  write(CFY_REG_IRQ_ENABLE, irq_enable);
  write(CFY_REG_CTRL, read(CFY_REG_CTRL) | (1u << CFY_CTRL_ENC_ENABLE_LSB));
}

void Firmware::write_defaults(const JobParams& params, uint32_t which) {
  if (which & kDefList) {
    write(CFY_REG_DEF_LIST, put(params.l_log2, CFY_DEF_LIST_L_LOG2_MASK, CFY_DEF_LIST_L_LOG2_LSB) |
                                put(params.m_log2, CFY_DEF_LIST_M_LOG2_MASK, CFY_DEF_LIST_M_LOG2_LSB) |
                                put(params.q, CFY_DEF_LIST_Q_MASK, CFY_DEF_LIST_Q_LSB));
    defaults.l_log2 = params.l_log2;
    defaults.m_log2 = params.m_log2;
    defaults.q      = params.q;
  }
  if (which & kDefCrc) {
    write(CFY_REG_DEF_CRC_POLY, params.crc_poly);
    write(CFY_REG_DEF_CRC_INIT, params.crc_init);
    write(CFY_REG_DEF_CRC_LEN, put(params.crc_len, CFY_DEF_CRC_LEN_LEN_MASK, CFY_DEF_CRC_LEN_LEN_LSB));
    defaults.crc_poly = params.crc_poly;
    defaults.crc_init = params.crc_init;
    defaults.crc_len  = params.crc_len;
  }
  if (which & kDefEt) {
    write(CFY_REG_DEF_ET, put(params.et, CFY_DEF_ET_THRESHOLD_MASK, CFY_DEF_ET_THRESHOLD_LSB));
    defaults.et = params.et;
  }
  if (which & kDefFast) {
    uint8_t kinds = params.fast & fast_mask;
    write(CFY_REG_DEF_FAST, kinds & CFY_DEF_FAST_MASK);
    defaults.fast = kinds;
  }
}

// ============================================================================
// Decode jobs
// ============================================================================

void Firmware::write_tables(const CandSpec& cand) {
  int                  n = 1 << cand.cp.n_log2;
  std::vector<uint8_t> frozen(std::max(16, (n / 8 + 15) / 16 * 16), 0);
  for (int i = 0; i < n && i < static_cast<int>(cand.cp.frozen.size()); ++i) {
    if (cand.cp.frozen[i]) frozen[i / 8] |= 1u << (i % 8);
  }
  env_.mem.write_bytes(cand.frozen_addr, frozen.data(), frozen.size());
  env_.mem.write_bytes(cand.map_addr, cand.cp.map.data(), 32);
}

// Addresses and tables of a job, without touching the ring
void Firmware::prepare(DecJob& job) {
  int count = static_cast<int>(job.cands.size());
  if (job.list_addr == 0) job.list_addr = alloc(64ULL * std::max(count, 1), 64);
  for (auto& cand : job.cands) {
    int n = 1 << std::min(std::max(cand.cp.n_log2, 5), 10);
    if (cand.frozen_addr == 0) cand.frozen_addr = alloc(128, 16);
    if (cand.map_addr == 0) cand.map_addr = alloc(32, 16);
    if (cand.write_tables) write_tables(cand);
    if ((cand.comb_read || cand.comb_write) && cand.comb_addr == 0) {
      cand.comb_addr = alloc(2ULL * n, 16);
    }
    if (cand.comb_read || cand.comb_write) {
      cand.comb_at_submit.assign(n, 0);
      for (int i = 0; i < n; ++i) {
        uint8_t bytes[2];
        env_.mem.read_bytes(cand.comb_addr + 2ULL * i, bytes, 2);
        cand.comb_at_submit[i] = static_cast<int16_t>(bytes[0] | (bytes[1] << 8));
      }
    }
    if (cand.result_addr == 0) cand.result_addr = alloc(16 + 128 + 16, 16);
    env_.mem.fill(cand.result_addr, 16 + 128 + 16, 0xCD);
    env_.mem.allow_writes(AxiMem::kIdResult, cand.result_addr, cand.result_addr + 16 + 128);
    if (cand.comb_write) env_.mem.allow_writes(AxiMem::kIdComb, cand.comb_addr, cand.comb_addr + 2ULL * n);
  }

  for (int index = 0; index < count; ++index) {
    const auto& cand  = job.cands[index];
    uint64_t    entry = job.list_addr + CFY_CAND_ENTRY_BYTES * static_cast<uint64_t>(index);
    uint32_t    word0 = put(cand.cp.n_log2, CFY_CAND_N_LOG2_MASK, CFY_CAND_N_LOG2_LSB) |
                     put(cand.cp.k, CFY_CAND_K_MASK, CFY_CAND_K_LSB) |
                     put(static_cast<uint32_t>(cand.cp.mode), CFY_CAND_MODE_MASK, CFY_CAND_MODE_LSB) |
                     put(cand.cp.llr_shift, CFY_CAND_SHIFT_MASK, CFY_CAND_SHIFT_LSB) |
                     put(cand.comb_read, CFY_CAND_COMB_READ_MASK, CFY_CAND_COMB_READ_LSB) |
                     put(cand.comb_write, CFY_CAND_COMB_WRITE_MASK, CFY_CAND_COMB_WRITE_LSB);
    uint32_t word1 = put(cand.cp.e, CFY_CAND_E_MASK, CFY_CAND_E_LSB) |
                     put(cand.cp.id, CFY_CAND_ID_MASK, CFY_CAND_ID_LSB);
    env_.mem.fill(entry, CFY_CAND_ENTRY_BYTES, 0);
    env_.mem.write32(entry + CFY_CAND_N_LOG2_BYTE, word0);
    env_.mem.write32(entry + CFY_CAND_E_BYTE, word1);
    write_address(env_.mem, entry + CFY_CAND_FROZEN_ADDR_BYTE, cand.frozen_addr);
    write_address(env_.mem, entry + CFY_CAND_MAP_ADDR_BYTE, cand.map_addr);
    write_address(env_.mem, entry + CFY_CAND_COMB_ADDR_BYTE, cand.comb_addr);
    write_address(env_.mem, entry + CFY_CAND_RESULT_ADDR_BYTE, cand.result_addr);
  }
}

void Firmware::submit(DecJob& job, bool doorbell) {
  TB_CHECK(dec.queued() < dec.size() - 1, "decode ring full at submit");
  prepare(job);

  job.effective = job.params;
  if (job.use_def_list) {
    job.effective.l_log2 = defaults.l_log2;
    job.effective.m_log2 = defaults.m_log2;
    job.effective.q      = defaults.q;
  }
  if (job.use_def_crc) {
    job.effective.crc_len  = defaults.crc_len;
    job.effective.crc_poly = defaults.crc_poly;
    job.effective.crc_init = defaults.crc_init;
  }
  if (job.use_def_et) job.effective.et = defaults.et;
  uint8_t kinds        = job.params.fast & fast_mask;
  job.effective.fast   = job.use_def_fast ? defaults.fast : kinds;

  int count = job.count_override >= 0 ? job.count_override : static_cast<int>(job.cands.size());
  std::array<uint32_t, 8> words{};
  words[CFY_DDESC_COUNT_WORD] |= put(count, CFY_DDESC_COUNT_MASK, CFY_DDESC_COUNT_LSB);
  words[CFY_DDESC_L_LOG2_WORD] |= put(job.params.l_log2, CFY_DDESC_L_LOG2_MASK, CFY_DDESC_L_LOG2_LSB);
  words[CFY_DDESC_M_LOG2_WORD] |= put(job.params.m_log2, CFY_DDESC_M_LOG2_MASK, CFY_DDESC_M_LOG2_LSB);
  words[CFY_DDESC_Q_WORD] |= put(job.params.q, CFY_DDESC_Q_MASK, CFY_DDESC_Q_LSB);
  words[CFY_DDESC_CRC_LEN_WORD] |= put(job.params.crc_len, CFY_DDESC_CRC_LEN_MASK, CFY_DDESC_CRC_LEN_LSB);
  words[CFY_DDESC_USE_DEF_LIST_WORD] |=
      put(job.use_def_list, CFY_DDESC_USE_DEF_LIST_MASK, CFY_DDESC_USE_DEF_LIST_LSB);
  words[CFY_DDESC_USE_DEF_CRC_WORD] |=
      put(job.use_def_crc, CFY_DDESC_USE_DEF_CRC_MASK, CFY_DDESC_USE_DEF_CRC_LSB);
  words[CFY_DDESC_USE_DEF_ET_WORD] |=
      put(job.use_def_et, CFY_DDESC_USE_DEF_ET_MASK, CFY_DDESC_USE_DEF_ET_LSB);
  words[CFY_DDESC_FAST_WORD] |= put(kinds, CFY_DDESC_FAST_MASK, CFY_DDESC_FAST_LSB);
  words[CFY_DDESC_USE_DEF_FAST_WORD] |=
      put(job.use_def_fast, CFY_DDESC_USE_DEF_FAST_MASK, CFY_DDESC_USE_DEF_FAST_LSB);
  words[CFY_DDESC_CRC_POLY_WORD] |= put(job.params.crc_poly, CFY_DDESC_CRC_POLY_MASK, CFY_DDESC_CRC_POLY_LSB);
  words[CFY_DDESC_CRC_INIT_WORD] |= put(job.params.crc_init, CFY_DDESC_CRC_INIT_MASK, CFY_DDESC_CRC_INIT_LSB);
  words[CFY_DDESC_ET_WORD] |= put(job.params.et, CFY_DDESC_ET_MASK, CFY_DDESC_ET_LSB);
  words[CFY_DDESC_LIST_LO_WORD] |=
      put(static_cast<uint32_t>(job.list_addr), CFY_DDESC_LIST_LO_MASK, CFY_DDESC_LIST_LO_LSB);
  words[CFY_DDESC_LIST_HI_WORD] |=
      put(static_cast<uint32_t>(job.list_addr >> 32), CFY_DDESC_LIST_HI_MASK, CFY_DDESC_LIST_HI_LSB);

  uint64_t slot = dec.base + CFY_RING_SLOT_BYTES * static_cast<uint64_t>(dec.tail);
  env_.mem.fill(slot, CFY_RING_SLOT_BYTES, 0);
  for (int word = 0; word < 8; ++word) env_.mem.write32(slot + 4 * word, words[word]);

  job.slot         = dec.tail;
  job.number       = dec.fetched++;
  job.tag          = static_cast<uint8_t>(job.number);
  job.submit_cycle = g_cycle;
  dec.tail         = (dec.tail + 1) & (dec.size() - 1);
  note("decode job %u slot %d tag %u, %zu candidates", job.number, job.slot, job.tag,
       job.cands.size());
  if (doorbell) doorbell_decode();
}

void Firmware::doorbell_decode() {
  write(CFY_REG_DEC_TAIL, put(dec.tail, CFY_DEC_TAIL_INDEX_MASK, CFY_DEC_TAIL_INDEX_LSB));
}

void Firmware::send_packets(DecJob& job) {
  bool first = true;
  for (const auto& cand : job.cands) {
    if (!cand.send_packet) continue;
    job.packet_ids.push_back(env_.llr.send(cand.llr, first, job.tag));
    first = false;
  }
}

void Firmware::wait_decode(const DecJob& job, uint64_t limit) {
  uint64_t deadline = g_cycle + limit;
  while (dec.retired <= job.number) {
    TB_CHECK(g_cycle < deadline, "decode job %u (slot %d) not complete after %" PRIu64 " cycles",
             job.number, job.slot, limit);
    service();
  }
}

// ============================================================================
// Encode jobs
// ============================================================================

void Firmware::submit(EncJob& job, bool doorbell) {
  TB_CHECK(enc.queued() < enc.size() - 1, "encode ring full at submit");
  if (job.frozen_addr == 0) job.frozen_addr = alloc(128, 16);
  if (job.map_addr == 0) job.map_addr = alloc(32, 16);
  CandSpec tables;
  tables.cp          = job.cp;
  tables.frozen_addr = job.frozen_addr;
  tables.map_addr    = job.map_addr;
  write_tables(tables);

  std::array<uint32_t, 8> words{};
  words[CFY_EDESC_N_LOG2_WORD] |= put(job.cp.n_log2, CFY_EDESC_N_LOG2_MASK, CFY_EDESC_N_LOG2_LSB);
  words[CFY_EDESC_K_WORD] |= put(job.cp.k, CFY_EDESC_K_MASK, CFY_EDESC_K_LSB);
  words[CFY_EDESC_MODE_WORD] |=
      put(static_cast<uint32_t>(job.cp.mode), CFY_EDESC_MODE_MASK, CFY_EDESC_MODE_LSB);
  words[CFY_EDESC_CRC_LEN_WORD] |= put(job.cp.crc_len, CFY_EDESC_CRC_LEN_MASK, CFY_EDESC_CRC_LEN_LSB);
  words[CFY_EDESC_E_WORD] |= put(job.cp.e, CFY_EDESC_E_MASK, CFY_EDESC_E_LSB);
  words[CFY_EDESC_ID_WORD] |= put(job.cp.id, CFY_EDESC_ID_MASK, CFY_EDESC_ID_LSB);
  words[CFY_EDESC_CRC_POLY_WORD] |= put(job.cp.crc_poly, CFY_EDESC_CRC_POLY_MASK, CFY_EDESC_CRC_POLY_LSB);
  words[CFY_EDESC_CRC_INIT_WORD] |= put(job.cp.crc_init, CFY_EDESC_CRC_INIT_MASK, CFY_EDESC_CRC_INIT_LSB);
  words[CFY_EDESC_FROZEN_LO_WORD] |=
      put(static_cast<uint32_t>(job.frozen_addr), CFY_EDESC_FROZEN_LO_MASK, CFY_EDESC_FROZEN_LO_LSB);
  words[CFY_EDESC_FROZEN_HI_WORD] |=
      put(static_cast<uint32_t>(job.frozen_addr >> 32), CFY_EDESC_FROZEN_HI_MASK, CFY_EDESC_FROZEN_HI_LSB);
  words[CFY_EDESC_MAP_LO_WORD] |=
      put(static_cast<uint32_t>(job.map_addr), CFY_EDESC_MAP_LO_MASK, CFY_EDESC_MAP_LO_LSB);
  words[CFY_EDESC_MAP_HI_WORD] |=
      put(static_cast<uint32_t>(job.map_addr >> 32), CFY_EDESC_MAP_HI_MASK, CFY_EDESC_MAP_HI_LSB);

  uint64_t slot = enc.base + CFY_RING_SLOT_BYTES * static_cast<uint64_t>(enc.tail);
  env_.mem.fill(slot, CFY_RING_SLOT_BYTES, 0);
  for (int word = 0; word < 8; ++word) env_.mem.write32(slot + 4 * word, words[word]);

  job.slot         = enc.tail;
  job.number       = enc.fetched++;
  job.tag          = static_cast<uint8_t>(job.number);
  job.submit_cycle = g_cycle;
  enc.tail         = (enc.tail + 1) & (enc.size() - 1);
  env_.enc_in.push(EncSource::make_packet(job.sent_bits));
  note("encode job %u slot %d", job.number, job.slot);
  if (doorbell) doorbell_encode();
}

void Firmware::doorbell_encode() {
  write(CFY_REG_ENC_TAIL, put(enc.tail, CFY_ENC_TAIL_INDEX_MASK, CFY_ENC_TAIL_INDEX_LSB));
}

void Firmware::wait_encode(const EncJob& job, uint64_t limit) {
  uint64_t deadline = g_cycle + limit;
  while (enc.retired <= job.number) {
    TB_CHECK(g_cycle < deadline, "encode job %u (slot %d) not complete after %" PRIu64 " cycles",
             job.number, job.slot, limit);
    service();
  }
}

// ============================================================================
// Interrupt service
// ============================================================================

uint32_t Firmware::service() {
  env_.wait_until([this] { return env_.dut->irq_o != 0; }, 2'000'000, "interrupt");
  uint32_t causes = read(CFY_REG_IRQ_STATUS);
  TB_CHECK((causes & irq_enable) != 0, "irq_o high with IRQ_STATUS 0x%02x and IRQ_ENABLE 0x%02x",
           causes, irq_enable);
  write(CFY_REG_IRQ_STATUS, causes);
  causes_seen |= causes;

  int dec_head = get(read(CFY_REG_DEC_HEAD), CFY_DEC_HEAD_INDEX_MASK, CFY_DEC_HEAD_INDEX_LSB);
  int enc_head = get(read(CFY_REG_ENC_HEAD), CFY_ENC_HEAD_INDEX_MASK, CFY_ENC_HEAD_INDEX_LSB);
  dec.retired += (dec_head - dec.head) & (dec.size() - 1);
  enc.retired += (enc_head - enc.head) & (enc.size() - 1);
  dec.head = dec_head;
  enc.head = enc_head;
  note("irq causes 0x%02x, decode head %d, encode head %d", causes, dec_head, enc_head);
  return causes;
}

}  // namespace tb
