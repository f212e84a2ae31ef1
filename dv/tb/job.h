// ============================================================================
// job.h : decode and encode jobs as the firmware builds them
// ============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "cfy_model.h"

namespace tb {

// ============================================================================
// Status codes
// ============================================================================

enum CandCode : int {
  kCandCrcPass   = 0,
  kCandCrcFail   = 1,
  kCandEarlyTerm = 2,
  kCandMalformed = 3,
  kCandBusError  = 4,
  kCandLength    = 5,
  kCandFraming   = 6,
  kCandAborted   = 7
};

enum JobCode : int {
  kJobOk         = 0,
  kJobDescFormat = 1,
  kJobDescBus    = 2,
  kJobListBus    = 3,
  kJobResultBus  = 4,
  kJobAborted    = 5,
  kJobEncLength  = 6,
  kJobEncTable   = 7
};

// ============================================================================
// Decode job
// ============================================================================

struct CandSpec {
  cfy::CodeParams cp;  // CRC fields are taken from the job when it runs
  bool            comb_read   = false;
  bool            comb_write  = false;
  uint64_t        frozen_addr = 0;
  uint64_t        map_addr    = 0;
  uint64_t        comb_addr   = 0;
  uint64_t        result_addr = 0;
  bool            write_tables = true;

  std::vector<int>     comb_at_submit;  // buffer contents when queued
  std::vector<int>     llr;      // received packet, 8-bit values
  std::vector<uint8_t> payload;  // transmitted payload, for reports
  bool                 send_packet = true;

  // Status fixed by the test (spec-defined outcome), -1 = from the model
  int expect_status = -1;
  // The record write is expected to fail, so memory keeps no record
  bool result_lost = false;
};

struct JobParams {
  int      l_log2   = 0;
  int      m_log2   = 0;
  int      q        = 1;
  int      crc_len  = 0;
  uint32_t crc_poly = 0;
  uint32_t crc_init = 0;
  uint32_t et       = 0;
  uint8_t  fast     = 0;  // fast-node kinds, cfy::kFast* bits
};

struct DecJob {
  JobParams             params;
  bool                  use_def_list = false;
  bool                  use_def_crc  = false;
  bool                  use_def_et   = false;
  bool                  use_def_fast = false;
  int                   count_override = -1;
  uint32_t              word0_set    = 0;
  uint64_t              list_addr    = 0;
  std::vector<CandSpec> cands;

  // Values the block must apply, resolved when the job is submitted
  JobParams effective;

  // Expected job outcome (spec-defined), with the first failing candidate
  int expect_job_status = kJobOk;
  int expect_first_fail = -1;
  // Candidates expected to complete, -1 = unchecked, -2 = from the status
  int expect_completed = -2;
  // With LIST_BUS, the candidates whose entries arrived before the failing
  // list beat. They are decoded and get records, and later ones get none.
  int entries_read = 0;
  // The status word write is expected to fail
  bool status_lost = false;
  // Aborted while running: each candidate either completes exactly or,
  // from some candidate on, every one has the aborted status
  bool abort_race = false;

  // Run state
  int      slot         = -1;
  uint8_t  tag          = 0;
  uint32_t number       = 0;
  uint64_t submit_cycle = 0;
  uint64_t done_cycle   = 0;
  std::vector<int> packet_ids;
};

// ============================================================================
// Encode job
// ============================================================================

struct EncJob {
  cfy::CodeParams      cp;
  uint64_t             frozen_addr = 0;
  uint64_t             map_addr    = 0;
  std::vector<uint8_t> payload;  // K - c bits
  std::vector<uint8_t> sent_bits;  // what the source sends, normally payload
  bool                 decode_back = false;

  int expect_job_status = kJobOk;

  int      slot         = -1;
  uint8_t  tag          = 0;
  uint32_t number       = 0;
  uint64_t submit_cycle = 0;
  uint64_t done_cycle   = 0;
};

}  // namespace tb
