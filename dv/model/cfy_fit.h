// ============================================================================
// cfy_fit.h : fit rule of fast nodes
// ============================================================================

#pragma once

#include <cstdint>

namespace cfy {

// ============================================================================
// Classes and enables
// ============================================================================

// Encoding of node_class_e in cfy_pkg
enum class NodeClass { Mixed = 0, Rate0 = 1, Rate1 = 2, Rep = 3, Spc = 4 };

// Fast-node kinds, in the bit order of descriptor word 0 [30:27]
constexpr uint8_t kFastRate0 = 1u << 0;
constexpr uint8_t kFastRate1 = 1u << 1;
constexpr uint8_t kFastRep   = 1u << 2;
constexpr uint8_t kFastSpc   = 1u << 3;
constexpr uint8_t kFastAll   = 0xF;

// Bit of the class among the kinds, 0 for a mixed node
constexpr uint8_t fast_flag(NodeClass cls) {
  switch (cls) {
    case NodeClass::Rate0: return kFastRate0;
    case NodeClass::Rate1: return kFastRate1;
    case NodeClass::Rep:   return kFastRep;
    case NodeClass::Spc:   return kFastSpc;
    default:               return 0;
  }
}

// ============================================================================
// Fit rule
// ============================================================================

// Widest read of the level-1 store, in positions
constexpr int kFitLevel1Width = 32;

// Least Nv of a fast rate-1 or SPC node by log2 L, then log2 M, 0 for none
constexpr int kFitLeastSize[4][3] = {
    {4,  8, 16},
    {4,  8, 16},
    {8,  8, 16},
    {8, 16,  0},
};

// Least Nv of a fast rate-1 or SPC node, 0 where none fits
constexpr int fast_least_size(int l, int m) {
  const int l_log2 = l >= 8 ? 3 : (l >= 4 ? 2 : (l >= 2 ? 1 : 0));
  const int m_log2 = m >= 4 ? 2 : (m >= 2 ? 1 : 0);
  return kFitLeastSize[l_log2][m_log2];
}

// Whether a node of this class and size fits when it does not end the
// codeword. Sizes are in positions, lanes is the lane count of the core.
constexpr bool fast_node_fits(NodeClass cls, int size, int n, int l, int m, int lanes) {
  switch (cls) {
    case NodeClass::Rate0:
      return true;
    case NodeClass::Rep:
      return size >= 4 * m;
    case NodeClass::Rate1:
    case NodeClass::Spc: {
      // one op of one position's lanes, level-1 reads at most 32 wide, and
      // no slower than the walk
      const int  least       = fast_least_size(l, m);
      const bool from_level1 = size >= n / 4;
      return size <= lanes / l && !(from_level1 && size > kFitLevel1Width) && least != 0 &&
             size >= least;
    }
    default:
      return false;
  }
}

// The same for the node of u_first to u_first+size-1, which may end the
// codeword. A rate-0 or REP node there also waits for its node end, so it
// needs 8M positions.
constexpr bool fast_node_fits_at(NodeClass cls, int first, int size, int n, int l, int m,
                                 int lanes) {
  const bool ends = first + size == n;
  if (ends && (cls == NodeClass::Rate0 || cls == NodeClass::Rep) && size < 8 * m) return false;
  return fast_node_fits(cls, size, n, l, m, lanes);
}

// Whether the walk decodes the node fast: looked up (2M <= Nv <= N/2), its
// kind enabled for the job, and fitting
constexpr bool fast_node_taken(NodeClass cls, int first, int size, int n, int l, int m, int lanes,
                               uint8_t fast) {
  if (size < 2 * m || size > n / 2) return false;
  if ((fast_flag(cls) & fast) == 0) return false;
  return fast_node_fits_at(cls, first, size, n, l, m, lanes);
}

// Spot checks of the table (Specification, Section 4.9)
static_assert(fast_least_size(1, 1) == 4 && fast_least_size(2, 4) == 16, "least size at L <= 2");
static_assert(fast_least_size(4, 1) == 8 && fast_least_size(8, 2) == 16, "least size at L >= 4");
static_assert(fast_least_size(8, 4) == 0, "no rate-1 or SPC node at L = 8, M = 4");

}  // namespace cfy
