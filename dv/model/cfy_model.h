// ============================================================================
// cfy_model.h : transaction-level reference model of the codec
// ============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <ostream>
#include <string>
#include <vector>

#include "cfy_fit.h"

namespace cfy {

// ============================================================================
// Parameters
// ============================================================================

enum class RrMode { Repeat = 0, Puncture = 1, Shorten = 2 };

enum class CandStatus {
  CrcPass   = 0,
  CrcFail   = 1,
  EarlyTerm = 2,
  Malformed = 3,
  BusError  = 4,
  Length    = 5,
  Framing   = 6,
  Aborted   = 7
};

struct CodeParams {
  int                     n_log2    = 5;
  int                     k         = 1;
  int                     e         = 32;
  RrMode                  mode      = RrMode::Repeat;
  int                     llr_shift = 0;
  std::vector<uint8_t>    frozen;        // N entries, 1 = frozen
  std::array<uint8_t, 32> map{};         // sub-block order
  int                     crc_len   = 0;
  uint32_t                crc_poly  = 0; // without the x^c term
  uint32_t                crc_init  = 0;
  uint16_t                id        = 0;
};

struct ListParams {
  int      l            = 1;    // 1, 2, 4, 8
  int      m            = 1;    // symbol size M: 1, 2, 4
  int      q            = 1;    // 1 to 2^M
  uint32_t et_threshold = 0;    // 0 = off
  uint8_t  fast         = 0;    // enabled fast-node kinds, kFast* bits
  int      lanes        = 128;  // 64 in the reduced configuration
};

// Datapath widths in bits. The defaults are the shipped widths, and wider
// values only serve the width study.
struct Widths {
  int llr    = 6;
  int acc    = 10;
  int msg    = 8;
  int pm     = 12;
  int offset = 20;
};

// ============================================================================
// Trace
// ============================================================================

struct TraceSymbol {
  int                               symbol     = 0;
  uint8_t                           frozen     = 0;  // bit j for u_{sM+j}
  bool                              all_frozen = false;
  int                               active_in  = 0;
  std::vector<uint32_t>             pm_in;           // by input position
  std::vector<std::array<int, 4>>   leaf;            // leaf messages
  std::vector<std::array<int, 16>>  cost;            // cost[p][h]
  std::vector<int>                  source;          // by new position
  std::vector<int>                  hyp;             // by new position
  std::vector<uint32_t>             pm;              // after normalization
  uint32_t                          offset     = 0;
};

// Frozen: all-frozen update, cost[p][0] per position. Repetition: the REP
// decision. Split: a rate-1 or SPC split on index[p]. The last two are
// one-bit prunings with cost[p][v] for decision v.
enum class StepKind { Frozen = 0, Repetition = 1, Split = 2 };

struct TraceStep {
  StepKind                         kind       = StepKind::Frozen;
  int                              active_in  = 0;
  std::vector<uint32_t>            pm_in;            // by input position
  std::vector<int>                 index;            // i_t by input position, -1 if none
  std::vector<std::array<int, 2>>  cost;             // saturated, by input position
  std::vector<int>                 source;           // by new position
  std::vector<int>                 hyp;              // decision bit by new position
  std::vector<uint32_t>            pm;               // after normalization
  uint32_t                         offset     = 0;
  bool                             growth     = false;  // one-bit step with A < L
  bool                             tie_first  = false;  // cost of 0 equals cost of 1
  bool                             tie_second = false;  // equal sums among the ranked entries
};

struct TraceNode {
  int                               first         = 0;  // u index a
  int                               size          = 0;  // Nv
  int                               level         = 0;  // 1 for N/2 positions
  int                               symbol        = 0;  // first symbol it stands for
  int                               symbols       = 0;  // Nv / M
  NodeClass                         cls           = NodeClass::Mixed;
  bool                              first_subtree = false;  // a = 0
  bool                              last_subtree  = false;  // a + Nv = N
  int                               active_in     = 0;
  std::vector<uint32_t>             pm_in;
  uint32_t                          offset_in     = 0;
  std::vector<std::vector<int>>     alpha;           // node messages by input position
  // Rate-1 and SPC: least reliable indices by (m_i, i), the T + 1 used by an
  // SPC node or the T used by a rate-1 node, then the next one if any
  std::vector<std::vector<int>>     order;
  std::vector<uint8_t>              parity;          // SPC parity of h by input position
  bool                              parity_fix    = false;  // odd parity at some position
  bool                              tie_magnitude = false;  // equal m_i within order
  std::vector<TraceStep>            steps;
  std::vector<int>                  origin;          // input position of each final position
  std::vector<uint32_t>             pm;              // PM by final position
  std::vector<std::vector<uint8_t>> x;               // codeword by final position
  std::vector<std::vector<uint8_t>> u;               // u bits by final position
  uint32_t                          offset        = 0;
  bool                              early_term    = false;  // stopped at this node end
};

// Walked symbols and fast nodes are kept apart. Each covers the symbols from
// its own symbol index, so the two lists merge in order of that index.
struct Trace {
  std::vector<TraceSymbol> symbols;
  std::vector<TraceNode>   nodes;
  void clear() {
    symbols.clear();
    nodes.clear();
  }
  void dump(std::ostream& os) const;
};

// ============================================================================
// Results
// ============================================================================

struct RxResult {
  std::vector<int> acc;  // N accumulators after the reception
  std::vector<int> llr;  // N channel LLRs after shift and fill
};

struct DecResult {
  CandStatus           status     = CandStatus::CrcFail;
  bool                 crc_pass   = false;
  bool                 early_term = false;
  int                  position   = 0;
  uint32_t             best_pm    = 0;
  uint32_t             offset     = 0;
  int                  symbols    = 0;  // symbols decoded before the stop
  std::vector<uint8_t> payload;         // K - c bits, empty on early stop
};

// ============================================================================
// Model entry points
// ============================================================================

std::string check_code_params(const CodeParams& cp, const ListParams& lp);

uint32_t crc_register(int len, uint32_t poly, uint32_t init,
                      const std::vector<uint8_t>& bits);

// Sub-block map to codeword position of circular-buffer index k
int cb_position(const CodeParams& cp, int k);
// Circular-buffer index of received LLR e
int cb_index(const CodeParams& cp, int e);

std::vector<uint8_t> polar_transform(const std::vector<uint8_t>& u);

std::vector<uint8_t> encode(const CodeParams& cp,
                            const std::vector<uint8_t>& payload_bits);

RxResult rate_recover(const CodeParams& cp, const std::vector<int>& rx_llr8,
                      const std::vector<int>* comb_in,
                      const Widths& widths = Widths());

// Unquantized rate recovery for the floating-point decoder: repeated LLRs
// add, punctured positions read 0 and shortened positions read shorten_llr.
std::vector<double> rate_recover_float(const CodeParams& cp,
                                       const std::vector<double>& rx_llr,
                                       double shorten_llr = 1.0e6);

// Throws std::invalid_argument when the parameters fail check_code_params or
// the LLR vector is not N long.
DecResult decode_fixed(const CodeParams& cp, const ListParams& lp,
                       const std::vector<int>& llr6, Trace* trace = nullptr,
                       const Widths& widths = Widths());

// Same list algorithm without quantization or saturation. The early-termination
// threshold is in fixed-point units, so it is not applied here.
DecResult decode_float(const CodeParams& cp, const ListParams& lp,
                       const std::vector<double>& llr);

// ============================================================================
// Fast nodes
// ============================================================================

struct FastNode {
  int       first = 0;
  int       size  = 0;
  NodeClass cls   = NodeClass::Mixed;
};

const char* node_class_name(NodeClass cls);

// Class of u_first to u_first+size-1 from the frozen set, mixed outside
// 2M <= size <= N/2
NodeClass classify_node(const std::vector<uint8_t>& frozen, int first, int size, int m);

// The fit rule at the list parameters of a job
inline bool fast_node_fits(NodeClass cls, int size, int n, const ListParams& lp) {
  return fast_node_fits(cls, size, n, lp.l, lp.m, lp.lanes);
}

inline bool fast_node_fits_at(NodeClass cls, int first, int size, int n, const ListParams& lp) {
  return fast_node_fits_at(cls, first, size, n, lp.l, lp.m, lp.lanes);
}

// Nodes the walk decodes fast, in decoding order
std::vector<FastNode> fast_nodes(const CodeParams& cp, const ListParams& lp);

// ============================================================================
// Code construction
// ============================================================================

// Bit-reversal of the 5-bit sub-block index
std::array<uint8_t, 32> bitrev_map();

// Frozen set by the Bhattacharyya bound at design Es/N0 (dB). Punctured
// positions count as erased. Every u index that covers a shortened position
// is frozen first so the shortened code bits are zero. Returns an empty
// vector when the shortening alone needs more than N - K frozen bits.
std::vector<uint8_t> design_frozen(int n_log2, int k, int e, RrMode mode,
                                   const std::array<uint8_t, 32>& map,
                                   double design_esn0_db);

}  // namespace cfy
