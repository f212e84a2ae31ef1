// ============================================================================
// cfy_bit_scl.h : bit-decision SCL reference for model checks
// ============================================================================

#pragma once

#include <cstdint>
#include <vector>

#include "cfy_model.h"

namespace cfy {

// Message into u_i from the channel LLRs y, through the tree, for the
// decisions u_0 to u_{i-1}
int bit_message(const std::vector<int>& y, const std::vector<uint8_t>& u, int i);

// List decoder of the specification with one bit a step. The fast-node
// kinds of lp are ignored, so that it stands for a decode with every kind off.
DecResult bit_scl(const CodeParams& cp, const ListParams& lp, const std::vector<int>& y);

}  // namespace cfy
