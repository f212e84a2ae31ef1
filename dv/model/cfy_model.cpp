// ============================================================================
// cfy_model.cpp : codec reference model, front end and decoder
// ============================================================================

#include "cfy_model.h"

#include <algorithm>
#include <cmath>
#include <iomanip>
#include <numeric>
#include <sstream>
#include <stdexcept>
#include <type_traits>

namespace cfy {

namespace {

// ============================================================================
// Arithmetic
// ============================================================================

int clamp_int(int value, int low, int high) {
  return value < low ? low : (value > high ? high : value);
}

int floor_shift(int value, int shift) {
  if (value >= 0) return value >> shift;
  return -((-value + (1 << shift) - 1) >> shift);
}

int signed_max(int bits) { return (1 << (bits - 1)) - 1; }

uint32_t low_mask(int bits) {
  return bits >= 32 ? 0xFFFFFFFFu : ((1u << bits) - 1u);
}

int id_bit(uint16_t id, int t) { return t < 16 ? (id >> t) & 1 : 0; }

uint32_t crc_step(uint32_t reg, int bit, int len, uint32_t poly) {
  uint32_t mask = low_mask(len);
  uint32_t top  = (reg >> (len - 1)) & 1u;
  uint32_t t    = top ^ static_cast<uint32_t>(bit & 1);
  reg = static_cast<uint32_t>((static_cast<uint64_t>(reg) << 1) & mask);
  if (t) reg ^= (poly & mask);
  return reg;
}

int log2_exact(int value) {
  int result = 0;
  while ((1 << result) < value) ++result;
  return result;
}

// x = u F^{(x)m} for the symbol hypotheses, bit j of the result is x_j
std::array<uint8_t, 16> symbol_codewords(int m_size) {
  std::array<uint8_t, 16> table{};
  for (int h = 0; h < (1 << m_size); ++h) {
    std::vector<uint8_t> u(m_size);
    for (int j = 0; j < m_size; ++j) u[j] = (h >> j) & 1;
    std::vector<uint8_t> x = polar_transform(u);
    uint8_t bits = 0;
    for (int j = 0; j < m_size; ++j) bits |= static_cast<uint8_t>(x[j] << j);
    table[h] = bits;
  }
  return table;
}

}  // namespace

// ============================================================================
// Trace dump
// ============================================================================

namespace {

const char* step_name(StepKind kind) {
  switch (kind) {
    case StepKind::Repetition: return "rep";
    case StepKind::Split:      return "split";
    default:                   return "frozen";
  }
}

void dump_bits(std::ostream& os, const std::vector<uint8_t>& bits) {
  for (uint8_t b : bits) os << char('0' + b);
}

void dump_node(std::ostream& os, const TraceNode& tn) {
  os << "node " << tn.first << " size " << tn.size << ' ' << node_class_name(tn.cls) << " level "
     << tn.level << " active " << tn.active_in << " offset " << tn.offset_in
     << (tn.parity_fix ? " parity_fix" : "") << (tn.tie_magnitude ? " tie_magnitude" : "") << "\n";
  for (size_t p = 0; p < tn.alpha.size(); ++p) {
    os << "  in " << p << " pm " << tn.pm_in[p];
    if (!tn.parity.empty()) os << " parity " << int(tn.parity[p]);
    if (!tn.order.empty()) {
      os << " order";
      for (int v : tn.order[p]) os << ' ' << v;
    }
    os << " alpha";
    for (int v : tn.alpha[p]) os << ' ' << v;
    os << "\n";
  }
  for (const TraceStep& st : tn.steps) {
    os << "  step " << step_name(st.kind) << " active " << st.active_in << " offset " << st.offset
       << (st.growth ? " growth" : "") << (st.tie_first ? " tie_first" : "")
       << (st.tie_second ? " tie_second" : "") << "\n";
    for (size_t p = 0; p < st.cost.size(); ++p) {
      os << "    in " << p << " pm " << st.pm_in[p];
      if (st.index[p] >= 0) os << " index " << st.index[p];
      os << " cost " << st.cost[p][0];
      if (st.kind != StepKind::Frozen) os << ' ' << st.cost[p][1];
      os << "\n";
    }
    for (size_t i = 0; i < st.source.size(); ++i) {
      os << "    out " << i << " src " << st.source[i] << " hyp " << st.hyp[i] << " pm " << st.pm[i]
         << "\n";
    }
  }
  for (size_t i = 0; i < tn.x.size(); ++i) {
    os << "  end " << i << " from " << tn.origin[i] << " pm " << tn.pm[i] << " x ";
    dump_bits(os, tn.x[i]);
    os << " u ";
    dump_bits(os, tn.u[i]);
    os << "\n";
  }
  os << "  offset " << tn.offset << (tn.early_term ? " early_term" : "") << "\n";
}

}  // namespace

void Trace::dump(std::ostream& os) const {
  size_t next_node = 0;
  for (const TraceSymbol& ts : symbols) {
    while (next_node < nodes.size() && nodes[next_node].symbol < ts.symbol) {
      dump_node(os, nodes[next_node++]);
    }
    os << "sym " << ts.symbol << " frozen 0x" << std::hex << int(ts.frozen)
       << std::dec << (ts.all_frozen ? " all" : "") << " active "
       << ts.active_in << " offset " << ts.offset << "\n";
    for (size_t p = 0; p < ts.leaf.size(); ++p) {
      os << "  in " << p << " pm " << ts.pm_in[p] << " leaf";
      for (int v : ts.leaf[p]) os << ' ' << v;
      os << " cost";
      for (int v : ts.cost[p]) os << ' ' << v;
      os << "\n";
    }
    for (size_t i = 0; i < ts.source.size(); ++i) {
      os << "  out " << i << " src " << ts.source[i] << " hyp " << ts.hyp[i]
         << " pm " << ts.pm[i] << "\n";
    }
  }
  while (next_node < nodes.size()) dump_node(os, nodes[next_node++]);
}

// ============================================================================
// Descriptor checks
// ============================================================================

std::string check_code_params(const CodeParams& cp, const ListParams& lp) {
  std::ostringstream why;
  if (cp.n_log2 < 5 || cp.n_log2 > 10) {
    why << "log2 N " << cp.n_log2 << " outside 5 to 10";
    return why.str();
  }
  int n = 1 << cp.n_log2;
  if (cp.crc_len < 0 || cp.crc_len > 32) {
    why << "CRC length " << cp.crc_len << " above 32";
    return why.str();
  }
  if (cp.k <= cp.crc_len || cp.k > n) {
    why << "K " << cp.k << " not in " << cp.crc_len + 1 << " to " << n;
    return why.str();
  }
  if (cp.e < 1 || cp.e > 8192) {
    why << "E " << cp.e << " not in 1 to 8192";
    return why.str();
  }
  int mode = static_cast<int>(cp.mode);
  if (mode < 0 || mode > 2) return "mode 3";
  if (cp.mode == RrMode::Repeat && cp.e < n) return "E < N in repetition mode";
  if (cp.mode != RrMode::Repeat && cp.e > n) return "E > N in puncture or shorten mode";
  if (cp.llr_shift < 0 || cp.llr_shift > 3) return "LLR shift outside 0 to 3";
  if (lp.l != 1 && lp.l != 2 && lp.l != 4 && lp.l != 8) return "L not 1, 2, 4 or 8";
  if (lp.m != 1 && lp.m != 2 && lp.m != 4) return "M not 1, 2 or 4";
  if (lp.q < 1 || lp.q > (1 << lp.m)) return "q outside 1 to 2^M";
  if (lp.et_threshold > 0xFFFFFu) return "early-termination threshold above 20 bits";
  if (lp.fast > kFastAll) return "fast-node kinds above 4 bits";
  if (lp.lanes != 64 && lp.lanes != 128) return "lane count not 64 or 128";
  if (static_cast<int>(cp.frozen.size()) != n) return "frozen set is not N entries";
  int info = 0;
  for (uint8_t f : cp.frozen) info += f ? 0 : 1;
  if (info != cp.k) {
    why << "non-frozen count " << info << " differs from K " << cp.k;
    return why.str();
  }
  std::array<int, 32> seen{};
  for (uint8_t v : cp.map) {
    if (v >= 32 || seen[v]++) return "sub-block map is not a permutation";
  }
  return "";
}

// ============================================================================
// CRC
// ============================================================================

uint32_t crc_register(int len, uint32_t poly, uint32_t init,
                      const std::vector<uint8_t>& bits) {
  if (len == 0) return 0;
  uint32_t reg = init & low_mask(len);
  for (uint8_t b : bits) reg = crc_step(reg, b, len, poly);
  return reg;
}

// ============================================================================
// Rate-recovery addressing
// ============================================================================

int cb_position(const CodeParams& cp, int k) {
  int block = (1 << cp.n_log2) / 32;
  return cp.map[k / block] * block + (k % block);
}

int cb_index(const CodeParams& cp, int e) {
  int n = 1 << cp.n_log2;
  switch (cp.mode) {
    case RrMode::Repeat:   return e % n;
    case RrMode::Puncture: return e + n - cp.e;
    default:               return e;
  }
}

// ============================================================================
// Encoder
// ============================================================================

std::vector<uint8_t> polar_transform(const std::vector<uint8_t>& u) {
  std::vector<uint8_t> x(u);
  size_t n = x.size();
  for (size_t half = 1; half < n; half *= 2) {
    for (size_t base = 0; base < n; base += 2 * half) {
      for (size_t j = 0; j < half; ++j) x[base + j] ^= x[base + j + half];
    }
  }
  return x;
}

std::vector<uint8_t> encode(const CodeParams& cp,
                            const std::vector<uint8_t>& payload_bits) {
  int n = 1 << cp.n_log2;
  int c = cp.crc_len;

  std::vector<uint8_t> info(payload_bits);
  info.resize(cp.k - c);
  uint32_t reg = crc_register(c, cp.crc_poly, cp.crc_init, info);
  for (int j = 0; j < c; ++j) {
    int t = c - 1 - j;
    info.push_back(static_cast<uint8_t>(((reg >> t) & 1u) ^ id_bit(cp.id, t)));
  }

  std::vector<uint8_t> u(n, 0);
  int next = 0;
  for (int i = 0; i < n && next < cp.k; ++i) {
    if (!cp.frozen[i]) u[i] = info[next++];
  }
  std::vector<uint8_t> x = polar_transform(u);

  std::vector<uint8_t> out(cp.e);
  for (int e = 0; e < cp.e; ++e) out[e] = x[cb_position(cp, cb_index(cp, e))];
  return out;
}

// ============================================================================
// Front end
// ============================================================================

RxResult rate_recover(const CodeParams& cp, const std::vector<int>& rx_llr8,
                      const std::vector<int>* comb_in, const Widths& widths) {
  int n       = 1 << cp.n_log2;
  int llr_max = signed_max(widths.llr);
  int acc_max = signed_max(widths.acc);

  RxResult rx;
  rx.acc.assign(n, 0);
  rx.llr.assign(n, 0);
  std::vector<uint8_t> reached(n, 0);

  if (comb_in) {
    for (int i = 0; i < n; ++i) rx.acc[i] = clamp_int((*comb_in)[i], -acc_max, acc_max);
  }

  // accumulate in arrival order
  int count = std::min<int>(cp.e, static_cast<int>(rx_llr8.size()));
  for (int e = 0; e < count; ++e) {
    int value = clamp_int(rx_llr8[e], -llr_max, llr_max);
    int pos   = cb_position(cp, cb_index(cp, e));
    rx.acc[pos]  = clamp_int(rx.acc[pos] + value, -acc_max, acc_max);
    reached[pos] = 1;
  }

  // shift and fill
  int shift    = cp.llr_shift;
  int rounding = shift > 0 ? 1 << (shift - 1) : 0;
  for (int i = 0; i < n; ++i) {
    if (reached[i]) {
      rx.llr[i] = clamp_int(floor_shift(rx.acc[i] + rounding, shift), -llr_max, llr_max);
    } else if (cp.mode == RrMode::Shorten) {
      rx.llr[i] = llr_max;
    } else {
      rx.llr[i] = 0;
    }
  }
  return rx;
}

std::vector<double> rate_recover_float(const CodeParams& cp,
                                       const std::vector<double>& rx_llr,
                                       double shorten_llr) {
  int n = 1 << cp.n_log2;
  std::vector<double> llr(n, 0.0);
  std::vector<uint8_t> reached(n, 0);
  int count = std::min<int>(cp.e, static_cast<int>(rx_llr.size()));
  for (int e = 0; e < count; ++e) {
    int pos = cb_position(cp, cb_index(cp, e));
    llr[pos] += rx_llr[e];
    reached[pos] = 1;
  }
  if (cp.mode == RrMode::Shorten) {
    for (int i = 0; i < n; ++i) {
      if (!reached[i]) llr[i] = shorten_llr;
    }
  }
  return llr;
}

// ============================================================================
// Fast nodes
// ============================================================================

const char* node_class_name(NodeClass cls) {
  switch (cls) {
    case NodeClass::Rate0: return "rate0";
    case NodeClass::Rate1: return "rate1";
    case NodeClass::Rep:   return "rep";
    case NodeClass::Spc:   return "spc";
    default:               return "mixed";
  }
}

NodeClass classify_node(const std::vector<uint8_t>& frozen, int first, int size, int m) {
  const int n = static_cast<int>(frozen.size());
  if (size < 2 * m || size > n / 2 || first < 0 || first + size > n) return NodeClass::Mixed;
  int count = 0;
  for (int i = first; i < first + size; ++i) count += frozen[i] ? 1 : 0;
  if (count == size) return NodeClass::Rate0;
  if (count == 0) return NodeClass::Rate1;
  if (count == size - 1 && !frozen[first + size - 1]) return NodeClass::Rep;
  if (count == 1 && frozen[first] && size >= 4) return NodeClass::Spc;
  return NodeClass::Mixed;
}

namespace {

// One step of the walk: a symbol at the leaf level or a fast node above it
struct Segment {
  int       level;
  int       symbol;  // first symbol covered
  int       count;   // symbols covered
  NodeClass cls;
};

void plan_node(const CodeParams& cp, const ListParams& lp, int depth, int level, int index,
               std::vector<Segment>& plan) {
  const int n     = 1 << cp.n_log2;
  const int size  = n >> level;
  const int first = index * size;
  if (lp.fast != 0 && level >= 1) {
    const NodeClass cls = classify_node(cp.frozen, first, size, lp.m);
    if ((fast_flag(cls) & lp.fast) != 0 && fast_node_fits_at(cls, first, size, n, lp)) {
      plan.push_back({level, first / lp.m, size / lp.m, cls});
      return;
    }
  }
  if (level == depth) {
    plan.push_back({level, index, 1, NodeClass::Mixed});
    return;
  }
  plan_node(cp, lp, depth, level + 1, 2 * index, plan);
  plan_node(cp, lp, depth, level + 1, 2 * index + 1, plan);
}

std::vector<Segment> walk_plan(const CodeParams& cp, const ListParams& lp) {
  std::vector<Segment> plan;
  plan.reserve((size_t(1) << cp.n_log2) / lp.m);
  plan_node(cp, lp, cp.n_log2 - log2_exact(lp.m), 0, 0, plan);
  return plan;
}

}  // namespace

std::vector<FastNode> fast_nodes(const CodeParams& cp, const ListParams& lp) {
  std::vector<FastNode> nodes;
  for (const Segment& seg : walk_plan(cp, lp)) {
    if (seg.cls != NodeClass::Mixed) nodes.push_back({seg.symbol * lp.m, seg.count * lp.m, seg.cls});
  }
  return nodes;
}

// ============================================================================
// List decoder
// ============================================================================

namespace {

// Ranking key of the first pruning stage, (invalid, cost, h) as one integer
// for fixed point. Costs of the float decoder keep a comparator.
template <class V>
struct StageOne {
  static void rank(const V* cost, uint8_t frozen_bits, int hyps, int keep, int* order) {
    if constexpr (std::is_same<V, int>::value) {
      uint32_t key[16];
      for (int h = 0; h < hyps; ++h) {
        uint32_t invalid = (h & frozen_bits) ? 1u : 0u;
        key[h] = (invalid << 30) | (static_cast<uint32_t>(cost[h]) << 4) | static_cast<uint32_t>(h);
      }
      for (int r = 0; r < keep; ++r) {
        int best = r;
        for (int x = r + 1; x < hyps; ++x) {
          if (key[x] < key[best]) best = x;
        }
        std::swap(key[r], key[best]);
        order[r] = static_cast<int>(key[r] & 15u);
      }
    } else {
      int all[16];
      std::iota(all, all + hyps, 0);
      std::partial_sort(all, all + keep, all + hyps, [&](int x, int y) {
        int ix = (x & frozen_bits) ? 1 : 0, iy = (y & frozen_bits) ? 1 : 0;
        if (ix != iy) return ix < iy;
        if (cost[x] != cost[y]) return cost[x] < cost[y];
        return x < y;
      });
      std::copy(all, all + keep, order);
    }
  }
};

template <class V>
DecResult decode_core(const CodeParams& cp, const ListParams& lp,
                      const std::vector<V>& channel, Trace* trace,
                      const Widths& widths) {
  constexpr bool fixed = std::is_same<V, int>::value;
  using Store  = typename std::conditional<fixed, int16_t, double>::type;
  using Metric = typename std::conditional<fixed, uint32_t, double>::type;

  const int n       = 1 << cp.n_log2;
  const int m_size  = lp.m;
  const int m_log2  = log2_exact(m_size);
  const int depth   = cp.n_log2 - m_log2;
  const int symbols = n / m_size;
  const int hyps    = 1 << m_size;
  const int c       = cp.crc_len;
  const int list    = lp.l;
  const int msg_max = signed_max(std::min(widths.msg, 15));
  const uint32_t pm_max  = low_mask(widths.pm);
  const uint32_t off_max = low_mask(widths.offset);

  // Fast-node sums saturate at the PM maximum and split costs at the symbol
  // cost maximum (4,095 and 511 at the shipped widths). Both follow the
  // message and PM widths so that the width study scales them too.
  const uint32_t node_sum_max   = pm_max;
  const uint32_t split_cost_max = low_mask(std::min(widths.msg, 15) + 1);

  // level offsets into the message and partial-sum stores
  std::vector<int> level_base(depth + 2, 0);
  for (int level = 1; level <= depth; ++level) {
    level_base[level + 1] = level_base[level] + (n >> level);
  }
  const int store_size = level_base[depth + 1];

  // information bits and the identifier mask of the CRC bits
  std::vector<uint8_t> is_info(n, 0), id_mask(n, 0);
  {
    int next = 0;
    for (int i = 0; i < n; ++i) {
      if (cp.frozen[i]) continue;
      is_info[i] = 1;
      if (c > 0 && next >= cp.k - c) {
        id_mask[i] = static_cast<uint8_t>(id_bit(cp.id, c - 1 - (next - (cp.k - c))));
      }
      ++next;
    }
  }

  const std::array<uint8_t, 16> codeword = symbol_codewords(m_size);
  const std::vector<Segment> plan = walk_plan(cp, lp);

  // branch-free forms of f and g for the integer datapath
  auto f_node = [](Store a, Store b) -> Store {
    if constexpr (fixed) {
      int x = a, y = b;
      int mag = std::min(x < 0 ? -x : x, y < 0 ? -y : y);
      int flip = (x ^ y) >> 31;
      return static_cast<Store>((mag ^ flip) - flip);
    } else {
      Store mag = std::min<Store>(a < 0 ? Store(-a) : a, b < 0 ? Store(-b) : b);
      return ((a < 0) != (b < 0)) ? Store(-mag) : mag;
    }
  };

  auto saturate = [](Metric value, uint32_t limit) -> Metric {
    if constexpr (fixed) {
      return std::min<uint32_t>(value, limit);
    } else {
      (void)limit;
      return value;
    }
  };

  // Path state lives in slots, and list position p uses slot slot_of[p]. A
  // fork copies its source's slot into a free one, like the slot table.
  std::vector<Store>    alpha(static_cast<size_t>(list) * store_size, Store(0));
  std::vector<uint8_t>  beta(static_cast<size_t>(list) * store_size, 0);
  std::vector<uint32_t> crc(list, 0);
  std::vector<int>      slot_of(list), next_slot(list);
  std::vector<uint8_t>  slot_used(list);
  slot_of[0] = 0;
  crc[0] = c > 0 ? (cp.crc_init & low_mask(c)) : 0;

  std::vector<Metric> pm(1, Metric(0)), new_pm, new_sum;
  pm.reserve(list);
  Metric offset = Metric(0);
  int active = 1;

  std::vector<uint8_t> surv_source(static_cast<size_t>(symbols) * list, 0);
  std::vector<uint8_t> surv_hyp(static_cast<size_t>(symbols) * list, 0);

  std::vector<std::array<V, 16>> cost(list);
  std::vector<int> new_source, new_hyp;
  new_source.reserve(list);
  new_hyp.reserve(list);

  struct Entry {
    int    invalid;
    Metric sum;
    int    position;
    int    hyp;
  };
  auto entry_less = [](const Entry& x, const Entry& y) {
    if (x.invalid != y.invalid) return x.invalid < y.invalid;
    if (x.sum != y.sum) return x.sum < y.sum;
    if (x.position != y.position) return x.position < y.position;
    return x.hyp < y.hyp;
  };
  std::vector<Entry> merged;
  merged.reserve(static_cast<size_t>(list) * 16);
  std::vector<uint8_t> bits(n);

  DecResult result;

  // --------------------------------------------------------------------------
  // Steps shared by symbols and fast nodes
  // --------------------------------------------------------------------------

  // messages of every active path from below the last common node down to
  // the node of the given level that starts at symbol s
  auto walk_down = [&](int s, int target) {
    int first_level = 1;
    if (s > 0) {
      int diff = s ^ (s - 1);
      int top = 0;
      while ((diff >> (top + 1)) != 0) ++top;
      first_level = depth - top;
    }
    for (int p = 0; p < active; ++p) {
      Store* path_alpha = alpha.data() + static_cast<size_t>(slot_of[p]) * store_size;
      const uint8_t* path_beta = beta.data() + static_cast<size_t>(slot_of[p]) * store_size;
      for (int level = first_level; level <= target; ++level) {
        const int size = n >> level;
        const bool right = ((s >> (depth - level)) & 1) != 0;
        Store* out = path_alpha + level_base[level];
        if (level == 1) {
          const V* parent = channel.data();
          if (right) {
            for (int i = 0; i < size; ++i) {
              if constexpr (fixed) {
                int flip = -static_cast<int>(path_beta[i]);
                out[i] = static_cast<Store>(parent[i + size] + ((parent[i] ^ flip) - flip));
              } else {
                out[i] = path_beta[i] ? parent[i + size] - parent[i] : parent[i + size] + parent[i];
              }
            }
          } else {
            for (int i = 0; i < size; ++i) {
              out[i] = f_node(static_cast<Store>(parent[i]), static_cast<Store>(parent[i + size]));
            }
          }
          continue;
        }
        const Store* parent = path_alpha + level_base[level - 1];
        const uint8_t* left_beta = path_beta + level_base[level];
        if (right) {
          for (int i = 0; i < size; ++i) {
            if constexpr (fixed) {
              int flip = -static_cast<int>(left_beta[i]);
              int v = parent[i + size] + ((parent[i] ^ flip) - flip);
              out[i] = static_cast<Store>(std::max(-msg_max, std::min(msg_max, v)));
            } else {
              out[i] = left_beta[i] ? parent[i + size] - parent[i] : parent[i + size] + parent[i];
            }
          }
        } else {
          for (int i = 0; i < size; ++i) out[i] = f_node(parent[i], parent[i + size]);
        }
      }
    }
  };

  // new PMs from the sums, into new_pm, and the offset
  auto normalize = [&](const std::vector<Metric>& sums) {
    Metric least = sums[0];
    for (Metric v : sums) least = std::min(least, v);
    new_pm.resize(sums.size());
    for (size_t i = 0; i < sums.size(); ++i) {
      Metric v = sums[i] - least;
      if constexpr (fixed) v = std::min<uint32_t>(v, pm_max);
      new_pm[i] = v;
    }
    if constexpr (fixed) {
      uint64_t grown = static_cast<uint64_t>(offset) + least;
      offset = static_cast<uint32_t>(std::min<uint64_t>(grown, off_max));
    } else {
      offset += least;
    }
  };

  // slot table: the first survivor of a source keeps its slot, and every
  // further survivor copies the source into a slot freed by a dropped path
  auto relocate = [&](const std::vector<int>& sources) {
    const int survivors = static_cast<int>(sources.size());
    std::fill(slot_used.begin(), slot_used.end(), 0);
    std::vector<int> first_of(active, -1);
    for (int i = 0; i < survivors; ++i) {
      int src = sources[i];
      if (first_of[src] < 0) {
        first_of[src] = i;
        next_slot[i] = slot_of[src];
        slot_used[slot_of[src]] = 1;
      } else {
        next_slot[i] = -1;
      }
    }
    int free_slot = 0;
    for (int i = 0; i < survivors; ++i) {
      if (next_slot[i] >= 0) continue;
      while (slot_used[free_slot]) ++free_slot;
      slot_used[free_slot] = 1;
      next_slot[i] = free_slot;
      const int from = slot_of[sources[i]];
      std::copy_n(alpha.data() + static_cast<size_t>(from) * store_size, store_size,
                  alpha.data() + static_cast<size_t>(free_slot) * store_size);
      std::copy_n(beta.data() + static_cast<size_t>(from) * store_size, store_size,
                  beta.data() + static_cast<size_t>(free_slot) * store_size);
      crc[free_slot] = crc[from];
    }
    std::copy(next_slot.begin(), next_slot.begin() + survivors, slot_of.begin());
    active = survivors;
  };

  // partial sums of a decided node, held in bits[0..size), up the tree
  auto store_partial_sums = [&](int slot, int level, int node, int size) {
    uint8_t* path_beta = beta.data() + static_cast<size_t>(slot) * store_size;
    while (level > 0) {
      uint8_t* left = path_beta + level_base[level];
      if ((node & 1) == 0) {
        std::copy_n(bits.data(), size, left);
        break;
      }
      for (int k = 0; k < size; ++k) {
        bits[k + size] = bits[k];
        bits[k] = static_cast<uint8_t>(bits[k] ^ left[k]);
      }
      size *= 2;
      --level;
      node >>= 1;
    }
  };

  // --------------------------------------------------------------------------
  // Symbol
  // --------------------------------------------------------------------------

  auto decode_symbol = [&](int s) {
    // frozen vector of the symbol
    uint8_t frozen_bits = 0;
    for (int j = 0; j < m_size; ++j) {
      if (cp.frozen[s * m_size + j]) frozen_bits |= static_cast<uint8_t>(1u << j);
    }
    const bool all_frozen = frozen_bits == static_cast<uint8_t>((1u << m_size) - 1u);

    // symbol costs
    for (int p = 0; p < active; ++p) {
      const Store* lambda = alpha.data() + static_cast<size_t>(slot_of[p]) * store_size + level_base[depth];
      uint8_t hard = 0;
      V mag[4];
      for (int k = 0; k < m_size; ++k) {
        if (lambda[k] < 0) hard |= static_cast<uint8_t>(1u << k);
        mag[k] = lambda[k] < 0 ? V(-lambda[k]) : V(lambda[k]);
      }

      // cost of every disagreement pattern, then by hypothesis
      V pattern[16];
      pattern[0] = V(0);
      for (int d = 1; d < hyps; ++d) {
        int low = 0;
        while (((d >> low) & 1) == 0) ++low;
        pattern[d] = pattern[d & (d - 1)] + mag[low];
      }
      for (int h = 0; h < hyps; ++h) cost[p][h] = pattern[codeword[h] ^ hard];
    }

    // pruning
    new_source.clear();
    new_hyp.clear();
    new_sum.clear();
    if (all_frozen) {
      for (int p = 0; p < active; ++p) {
        new_source.push_back(p);
        new_hyp.push_back(0);
        new_sum.push_back(pm[p] + Metric(cost[p][0]));
      }
    } else {
      const int keep = std::min(std::min(lp.q, hyps), list);
      merged.clear();
      int order[16];
      for (int p = 0; p < active; ++p) {
        StageOne<V>::rank(cost[p].data(), frozen_bits, hyps, keep, order);
        for (int r = 0; r < keep; ++r) {
          int h = order[r];
          merged.push_back({(h & frozen_bits) ? 1 : 0, pm[p] + Metric(cost[p][h]), p, h});
        }
      }
      std::sort(merged.begin(), merged.end(), entry_less);
      for (const Entry& entry : merged) {
        if (entry.invalid || static_cast<int>(new_source.size()) == list) break;
        new_source.push_back(entry.position);
        new_hyp.push_back(entry.hyp);
        new_sum.push_back(entry.sum);
      }
    }
    const int survivors = static_cast<int>(new_source.size());
    normalize(new_sum);

    // survivor memory
    for (int i = 0; i < survivors; ++i) {
      surv_source[static_cast<size_t>(s) * list + i] = static_cast<uint8_t>(new_source[i]);
      surv_hyp[static_cast<size_t>(s) * list + i]    = static_cast<uint8_t>(new_hyp[i]);
    }

    if (trace) {
      TraceSymbol ts;
      ts.symbol     = s;
      ts.frozen     = frozen_bits;
      ts.all_frozen = all_frozen;
      ts.active_in  = active;
      for (int p = 0; p < active; ++p) {
        const Store* lambda = alpha.data() + static_cast<size_t>(slot_of[p]) * store_size + level_base[depth];
        std::array<int, 4> lv{};
        std::array<int, 16> cv{};
        for (int k = 0; k < m_size; ++k) lv[k] = static_cast<int>(lambda[k]);
        for (int h = 0; h < hyps; ++h) cv[h] = static_cast<int>(cost[p][h]);
        ts.pm_in.push_back(static_cast<uint32_t>(pm[p]));
        ts.leaf.push_back(lv);
        ts.cost.push_back(cv);
      }
      ts.source = new_source;
      ts.hyp    = new_hyp;
      for (Metric v : new_pm) ts.pm.push_back(static_cast<uint32_t>(v));
      ts.offset = static_cast<uint32_t>(offset);
      trace->symbols.push_back(std::move(ts));
    }

    relocate(new_source);

    // decisions into partial sums and CRC registers
    for (int i = 0; i < survivors; ++i) {
      const int slot = slot_of[i];
      const int h = new_hyp[i];
      for (int k = 0; k < m_size; ++k) bits[k] = (codeword[h] >> k) & 1;
      store_partial_sums(slot, depth, s, m_size);

      if (c > 0) {
        for (int j = 0; j < m_size; ++j) {
          int u_index = s * m_size + j;
          if (!is_info[u_index]) continue;
          int bit = ((h >> j) & 1) ^ id_mask[u_index];
          crc[slot] = crc_step(crc[slot], bit, c, cp.crc_poly);
        }
      }
    }
    pm.swap(new_pm);
  };

  // --------------------------------------------------------------------------
  // Fast node
  // --------------------------------------------------------------------------

  // Values of the positions at node start, by start position, and the
  // codeword and start position of each current position. Positions made
  // by splits keep reading the values of their start position.
  std::vector<uint8_t> node_hard, node_code, next_code, node_u;
  std::vector<V> node_mag;
  std::vector<int> node_order, origin, next_origin, split_index, positions;
  std::vector<Metric> frozen_cost;
  std::vector<std::array<Metric, 2>> bit_cost;

  auto decode_node = [&](const Segment& seg) {
    const int size  = n >> seg.level;
    const int first = seg.symbol * m_size;
    const int start = active;
    const NodeClass cls = seg.cls;
    const int splits = cls == NodeClass::Rate1 ? std::min(list - 1, size)
                     : cls == NodeClass::Spc   ? std::min(list, size) - 1
                                               : 0;
    const int used   = cls == NodeClass::Spc ? splits + 1 : splits;
    const int ranked = (cls == NodeClass::Rate1 || cls == NodeClass::Spc) ? std::min(used + 1, size) : 0;

    // hard decisions, magnitudes and least reliable indices by (m_i, i)
    node_hard.assign(static_cast<size_t>(start) * size, 0);
    node_mag.assign(static_cast<size_t>(start) * size, V(0));
    node_order.assign(static_cast<size_t>(start) * ranked, 0);
    positions.resize(size);
    for (int p = 0; p < start; ++p) {
      const Store* node_alpha = alpha.data() + static_cast<size_t>(slot_of[p]) * store_size + level_base[seg.level];
      uint8_t* hard = node_hard.data() + static_cast<size_t>(p) * size;
      V* mag = node_mag.data() + static_cast<size_t>(p) * size;
      for (int i = 0; i < size; ++i) {
        hard[i] = node_alpha[i] < 0 ? 1 : 0;
        mag[i]  = node_alpha[i] < 0 ? V(-node_alpha[i]) : V(node_alpha[i]);
      }
      if (ranked > 0) {
        std::iota(positions.begin(), positions.end(), 0);
        std::partial_sort(positions.begin(), positions.begin() + ranked, positions.end(), [&](int x, int y) {
          if (mag[x] != mag[y]) return mag[x] < mag[y];
          return x < y;
        });
        std::copy_n(positions.begin(), ranked, node_order.begin() + static_cast<size_t>(p) * ranked);
      }
    }
    auto hard_of  = [&](int p, int i) { return node_hard[static_cast<size_t>(p) * size + i]; };
    auto mag_of   = [&](int p, int i) { return node_mag[static_cast<size_t>(p) * size + i]; };
    auto order_of = [&](int p, int t) { return node_order[static_cast<size_t>(p) * ranked + t]; };
    auto code_of  = [&](int p) { return node_code.data() + static_cast<size_t>(p) * size; };

    TraceNode* tn = nullptr;
    if (trace) {
      trace->nodes.emplace_back();
      tn = &trace->nodes.back();
      tn->first         = first;
      tn->size          = size;
      tn->level         = seg.level;
      tn->symbol        = seg.symbol;
      tn->symbols       = seg.count;
      tn->cls           = cls;
      tn->first_subtree = first == 0;
      tn->last_subtree  = first + size == n;
      tn->active_in     = start;
      tn->offset_in     = static_cast<uint32_t>(offset);
      for (int p = 0; p < start; ++p) {
        const Store* node_alpha = alpha.data() + static_cast<size_t>(slot_of[p]) * store_size + level_base[seg.level];
        tn->pm_in.push_back(static_cast<uint32_t>(pm[p]));
        tn->alpha.emplace_back(node_alpha, node_alpha + size);
        if (ranked > 0) {
          tn->order.emplace_back(node_order.begin() + static_cast<size_t>(p) * ranked,
                                 node_order.begin() + static_cast<size_t>(p + 1) * ranked);
          for (int t = 1; t < ranked; ++t) {
            if (mag_of(p, order_of(p, t)) == mag_of(p, order_of(p, t - 1))) tn->tie_magnitude = true;
          }
        }
      }
    }

    // codewords start at h for rate-1 and SPC, at zero otherwise
    int count = start;
    origin.resize(start);
    std::iota(origin.begin(), origin.end(), 0);
    if (cls == NodeClass::Rate1 || cls == NodeClass::Spc) {
      node_code = node_hard;
    } else {
      node_code.assign(static_cast<size_t>(start) * size, 0);
    }

    auto record_step = [&](StepKind kind, bool tie_first, bool tie_second) {
      TraceStep st;
      st.kind      = kind;
      st.active_in = count;
      for (int p = 0; p < count; ++p) {
        st.pm_in.push_back(static_cast<uint32_t>(pm[p]));
        st.index.push_back(kind == StepKind::Split ? split_index[p] : -1);
        if (kind == StepKind::Frozen) {
          st.cost.push_back({static_cast<int>(frozen_cost[p]), 0});
        } else {
          st.cost.push_back({static_cast<int>(bit_cost[p][0]), static_cast<int>(bit_cost[p][1])});
        }
      }
      st.source = new_source;
      st.hyp    = new_hyp;
      for (Metric v : new_pm) st.pm.push_back(static_cast<uint32_t>(v));
      st.offset     = static_cast<uint32_t>(offset);
      st.growth     = kind != StepKind::Frozen && count < list;
      st.tie_first  = tie_first;
      st.tie_second = tie_second;
      tn->steps.push_back(std::move(st));
    };

    // all-frozen update with frozen_cost by position
    auto frozen_update = [&]() {
      new_source.resize(count);
      new_hyp.assign(count, 0);
      new_sum.resize(count);
      for (int p = 0; p < count; ++p) {
        new_source[p] = p;
        new_sum[p] = pm[p] + frozen_cost[p];
      }
      normalize(new_sum);
      if (tn) record_step(StepKind::Frozen, false, false);
      pm.swap(new_pm);
    };

    // one-bit pruning with bit_cost by position, positions and codewords
    // following their sources
    auto one_bit = [&](StepKind kind) {
      const int keep = std::min(lp.q, 2);
      bool tie_first = false, tie_second = false;
      merged.clear();
      for (int p = 0; p < count; ++p) {
        const int best = bit_cost[p][1] < bit_cost[p][0] ? 1 : 0;
        tie_first = tie_first || bit_cost[p][0] == bit_cost[p][1];
        merged.push_back({0, pm[p] + bit_cost[p][best], p, best});
        if (keep > 1) merged.push_back({0, pm[p] + bit_cost[p][1 - best], p, 1 - best});
      }
      std::sort(merged.begin(), merged.end(), entry_less);
      for (size_t e = 1; e < merged.size(); ++e) tie_second = tie_second || merged[e].sum == merged[e - 1].sum;
      new_source.clear();
      new_hyp.clear();
      new_sum.clear();
      for (const Entry& entry : merged) {
        if (static_cast<int>(new_source.size()) == list) break;
        new_source.push_back(entry.position);
        new_hyp.push_back(entry.hyp);
        new_sum.push_back(entry.sum);
      }
      normalize(new_sum);
      if (tn) record_step(kind, tie_first, tie_second);
      pm.swap(new_pm);

      const int survivors = static_cast<int>(new_source.size());
      next_origin.resize(survivors);
      next_code.resize(static_cast<size_t>(survivors) * size);
      for (int i = 0; i < survivors; ++i) {
        next_origin[i] = origin[new_source[i]];
        std::copy_n(code_of(new_source[i]), size, next_code.begin() + static_cast<size_t>(i) * size);
      }
      origin.swap(next_origin);
      node_code.swap(next_code);
      count = survivors;
    };

    frozen_cost.resize(start);
    bit_cost.resize(list);
    split_index.resize(list);
    switch (cls) {
      case NodeClass::Rate0: {
        for (int p = 0; p < count; ++p) {
          Metric zero_cost = Metric(0);
          for (int i = 0; i < size; ++i) {
            if (hard_of(p, i)) zero_cost += Metric(mag_of(p, i));
          }
          frozen_cost[p] = saturate(zero_cost, node_sum_max);
        }
        frozen_update();
        break;
      }
      case NodeClass::Rep: {
        for (int p = 0; p < count; ++p) {
          Metric zero_cost = Metric(0), one_cost = Metric(0);
          for (int i = 0; i < size; ++i) {
            if (hard_of(p, i)) {
              zero_cost += Metric(mag_of(p, i));
            } else {
              one_cost += Metric(mag_of(p, i));
            }
          }
          zero_cost = saturate(zero_cost, node_sum_max);
          one_cost  = saturate(one_cost, node_sum_max);
          const Metric least = std::min(zero_cost, one_cost);
          frozen_cost[p] = least;
          bit_cost[p] = {saturate(zero_cost - least, split_cost_max), saturate(one_cost - least, split_cost_max)};
        }
        frozen_update();
        one_bit(StepKind::Repetition);
        for (int i = 0; i < count; ++i) std::fill_n(code_of(i), size, static_cast<uint8_t>(new_hyp[i]));
        break;
      }
      case NodeClass::Rate1: {
        for (int t = 0; t < splits; ++t) {
          for (int p = 0; p < count; ++p) {
            const int at = order_of(origin[p], t);
            split_index[p] = at;
            bit_cost[p] = {Metric(0), saturate(Metric(mag_of(origin[p], at)), split_cost_max)};
          }
          one_bit(StepKind::Split);
          for (int i = 0; i < count; ++i) {
            if (new_hyp[i]) code_of(i)[order_of(origin[i], t)] ^= 1;
          }
        }
        break;
      }
      case NodeClass::Spc: {
        if (tn) tn->parity.assign(start, 0);
        for (int p = 0; p < count; ++p) {
          uint8_t parity = 0;
          for (int i = 0; i < size; ++i) parity ^= hard_of(p, i);
          const int least = order_of(p, 0);
          if (parity) code_of(p)[least] ^= 1;
          frozen_cost[p] = parity ? Metric(mag_of(p, least)) : Metric(0);
          if (tn) {
            tn->parity[p] = parity;
            tn->parity_fix = tn->parity_fix || parity;
          }
        }
        frozen_update();
        for (int t = 1; t <= splits; ++t) {
          for (int p = 0; p < count; ++p) {
            const int from  = origin[p];
            const int least = order_of(from, 0);
            const int at    = order_of(from, t);
            split_index[p] = at;
            const Metric flip = code_of(p)[least] == hard_of(from, least)
                                    ? Metric(mag_of(from, at)) + Metric(mag_of(from, least))
                                    : Metric(mag_of(from, at)) - Metric(mag_of(from, least));
            bit_cost[p] = {Metric(0), saturate(flip, split_cost_max)};
          }
          one_bit(StepKind::Split);
          for (int i = 0; i < count; ++i) {
            if (!new_hyp[i]) continue;
            code_of(i)[order_of(origin[i], 0)] ^= 1;
            code_of(i)[order_of(origin[i], t)] ^= 1;
          }
        }
        break;
      }
      default:
        break;
    }

    // node end: positions take their slots, then partial sums, CRC and the
    // survivor record of every symbol the node stands for
    relocate(origin);
    int info_symbol = seg.symbol + seg.count;
    for (int i = 0; i < size; ++i) {
      if (is_info[first + i]) {
        info_symbol = (first + i) / m_size;
        break;
      }
    }
    // The specification records only the symbols that hold the node's
    // information bits. The all-frozen symbols ahead of them are recorded as
    // walked all-frozen symbols are (own position, u = 0), so that the
    // traceback passes through them unchanged.
    for (int s = seg.symbol; s < info_symbol; ++s) {
      for (int p = 0; p < start; ++p) {
        surv_source[static_cast<size_t>(s) * list + p] = static_cast<uint8_t>(p);
        surv_hyp[static_cast<size_t>(s) * list + p]    = 0;
      }
    }
    node_u.resize(size);
    for (int i = 0; i < count; ++i) {
      std::copy_n(code_of(i), size, node_u.begin());
      for (int half = 1; half < size; half *= 2) {
        for (int base = 0; base < size; base += 2 * half) {
          for (int j = 0; j < half; ++j) node_u[base + j] ^= node_u[base + j + half];
        }
      }
      if (tn) {
        tn->x.emplace_back(code_of(i), code_of(i) + size);
        tn->u.push_back(node_u);
      }

      const int slot = slot_of[i];
      std::copy_n(code_of(i), size, bits.begin());
      store_partial_sums(slot, seg.level, first / size, size);

      if (c > 0) {
        for (int j = 0; j < size; ++j) {
          if (!is_info[first + j]) continue;
          crc[slot] = crc_step(crc[slot], node_u[j] ^ id_mask[first + j], c, cp.crc_poly);
        }
      }

      for (int s = info_symbol; s < seg.symbol + seg.count; ++s) {
        int h = 0;
        for (int j = 0; j < m_size; ++j) h |= node_u[s * m_size + j - first] << j;
        surv_source[static_cast<size_t>(s) * list + i] = static_cast<uint8_t>(s == info_symbol ? origin[i] : i);
        surv_hyp[static_cast<size_t>(s) * list + i]    = static_cast<uint8_t>(h);
      }
    }
    if (tn) {
      tn->origin = origin;
      for (Metric v : pm) tn->pm.push_back(static_cast<uint32_t>(v));
      tn->offset = static_cast<uint32_t>(offset);
    }
  };

  // --------------------------------------------------------------------------
  // Walk
  // --------------------------------------------------------------------------

  for (const Segment& seg : plan) {
    walk_down(seg.symbol, seg.level);
    if (seg.cls == NodeClass::Mixed) {
      decode_symbol(seg.symbol);
    } else {
      decode_node(seg);
    }

    // early termination, after symbols and at node ends only
    if constexpr (fixed) {
      if (lp.et_threshold != 0 && offset > lp.et_threshold) {
        result.status     = CandStatus::EarlyTerm;
        result.early_term = true;
        result.crc_pass   = false;
        result.position   = 0;
        result.best_pm    = 0;
        result.offset     = offset;
        result.symbols    = seg.symbol + seg.count;
        if (trace && seg.cls != NodeClass::Mixed) trace->nodes.back().early_term = true;
        return result;
      }
    }
  }

  // final selection
  int chosen = -1;
  for (int p = 0; p < active; ++p) {
    if (crc[slot_of[p]] != 0) continue;
    if (chosen < 0 || pm[p] < pm[chosen]) chosen = p;
  }
  result.crc_pass = chosen >= 0;
  if (chosen < 0) {
    chosen = 0;
    for (int p = 1; p < active; ++p) {
      if (pm[p] < pm[chosen]) chosen = p;
    }
  }
  result.status   = result.crc_pass ? CandStatus::CrcPass : CandStatus::CrcFail;
  result.position = chosen;
  result.best_pm  = static_cast<uint32_t>(pm[chosen]);
  result.offset   = static_cast<uint32_t>(offset);
  result.symbols  = symbols;

  // traceback
  std::vector<uint8_t> u(n, 0);
  int position = chosen;
  for (int s = symbols - 1; s >= 0; --s) {
    int h = surv_hyp[static_cast<size_t>(s) * list + position];
    for (int j = 0; j < m_size; ++j) u[s * m_size + j] = static_cast<uint8_t>((h >> j) & 1);
    position = surv_source[static_cast<size_t>(s) * list + position];
  }
  int info = 0;
  for (int i = 0; i < n; ++i) {
    if (!is_info[i]) continue;
    if (info < cp.k - c) result.payload.push_back(u[i]);
    ++info;
  }
  return result;
}

void require_legal(const CodeParams& cp, const ListParams& lp, size_t llr_count) {
  std::string why = check_code_params(cp, lp);
  if (!why.empty()) throw std::invalid_argument(why);
  if (llr_count != (size_t(1) << cp.n_log2)) throw std::invalid_argument("LLR vector is not N long");
}

}  // namespace

DecResult decode_fixed(const CodeParams& cp, const ListParams& lp,
                       const std::vector<int>& llr6, Trace* trace,
                       const Widths& widths) {
  require_legal(cp, lp, llr6.size());
  return decode_core<int>(cp, lp, llr6, trace, widths);
}

DecResult decode_float(const CodeParams& cp, const ListParams& lp,
                       const std::vector<double>& llr) {
  require_legal(cp, lp, llr.size());
  return decode_core<double>(cp, lp, llr, nullptr, Widths());
}

// ============================================================================
// Code construction
// ============================================================================

std::array<uint8_t, 32> bitrev_map() {
  std::array<uint8_t, 32> map{};
  for (int j = 0; j < 32; ++j) {
    int r = 0;
    for (int b = 0; b < 5; ++b) r |= ((j >> b) & 1) << (4 - b);
    map[j] = static_cast<uint8_t>(r);
  }
  return map;
}

std::vector<uint8_t> design_frozen(int n_log2, int k, int e, RrMode mode,
                                   const std::array<uint8_t, 32>& map,
                                   double design_esn0_db) {
  const int n = 1 << n_log2;
  CodeParams cp;
  cp.n_log2 = n_log2;
  cp.e      = e;
  cp.mode   = mode;
  cp.map    = map;

  // channel parameters by codeword position
  std::vector<int> copies(n, 0);
  for (int i = 0; i < e; ++i) ++copies[cb_position(cp, cb_index(cp, i))];
  const double z_channel = std::exp(-std::pow(10.0, design_esn0_db / 10.0));
  std::vector<double>  z(n);
  std::vector<uint8_t> erased(n, 0), shortened(n, 0);
  for (int i = 0; i < n; ++i) {
    if (copies[i] > 0) {
      z[i] = std::pow(z_channel, copies[i]);
    } else if (mode == RrMode::Shorten) {
      z[i] = 0.0;
      shortened[i] = 1;
    } else {
      z[i] = 1.0;
      erased[i] = 1;
    }
  }

  // bit channels, natural order
  for (int size = n; size > 1; size /= 2) {
    const int half = size / 2;
    for (int base = 0; base < n; base += size) {
      for (int i = 0; i < half; ++i) {
        double za = z[base + i], zb = z[base + i + half];
        uint8_t ea = erased[base + i], eb = erased[base + i + half];
        z[base + i]        = (ea || eb) ? 1.0 : za + zb - za * zb;
        z[base + i + half] = za * zb;
        erased[base + i]        = static_cast<uint8_t>(ea | eb);
        erased[base + i + half] = static_cast<uint8_t>(ea & eb);
      }
    }
  }

  // u indices covering a shortened position
  std::vector<uint8_t> frozen(shortened);
  for (int b = 0; b < n_log2; ++b) {
    for (int j = 0; j < n; ++j) {
      if ((j >> b) & 1) frozen[j] |= frozen[j ^ (1 << b)];
    }
  }
  int count = 0;
  for (uint8_t f : frozen) count += f;
  if (count > n - k) return {};

  std::vector<int> order(n);
  std::iota(order.begin(), order.end(), 0);
  std::stable_sort(order.begin(), order.end(), [&](int a, int b) {
    if (erased[a] != erased[b]) return erased[a] > erased[b];
    return z[a] > z[b];
  });
  for (int idx : order) {
    if (count >= n - k) break;
    if (!frozen[idx]) {
      frozen[idx] = 1;
      ++count;
    }
  }
  return frozen;
}

}  // namespace cfy
