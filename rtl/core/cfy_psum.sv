// ============================================================================
// cfy_psum.sv : partial sums per slot and the lane look-up
// ============================================================================

`include "cfy_assert.svh"

module cfy_psum
  import cfy_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    cand_start_i,
    input  core_cfg_t                               cfg_i,
    input  logic                                    upd_valid_i,
    input  logic                                    upd_write_i,
    input  logic      [      POS_W-1:0]             upd_base_i,
    input  logic      [NODE_SIZE_W-1:0]             upd_size_log2_i,
    input  logic      [       LMAX-1:0][SLOT_W-1:0] upd_source_i,
    input  logic      [       LMAX-1:0][ LANES-1:0] upd_code_i,
    input  logic                                    node_write_i,
    input  logic      [      POS_W-1:0]             node_base_i,
    input  logic      [NODE_SIZE_W-1:0]             node_size_log2_i,
    input  logic      [       LMAX-1:0][ LANES-1:0] node_code_i,
    input  logic                                    psum_req_valid_i,
    input  logic      [    LEVEL_W-1:0]             psum_req_level_i,
    input  logic      [      POS_W-1:0]             psum_req_base_i,
    output logic      [      LANES-1:0]             psum_lanes_o,
    input  logic                                    psum_l1_req_valid_i,
    input  logic      [      POS_W-1:0]             psum_l1_lo_base_i,
    input  logic      [      POS_W-1:0]             psum_l1_hi_base_i,
    output logic      [      LANES-1:0]             psum_l1_lo_o,
    output logic      [      LANES-1:0]             psum_l1_hi_o
);

  // Level l (1 to LOG2_NMAX) holds NMAX >> l elements, element b at bit
  // (NMAX >> l) + b of the slot vector. Bit 0 is never used.
  localparam int unsigned BLOCK = 16;
  localparam int unsigned BLOCK_W = $clog2(BLOCK);
  localparam int unsigned GROUPS = LANES / BLOCK;
  localparam int unsigned DEPTH_W = LOG2_NMAX + 1;
  localparam int unsigned POS_IDX_W = $clog2(POS_W);
  localparam int unsigned LIST_SIZES = LOG2_LMAX + 1;

  // Element, block and block address widths are fixed at the full NMAX
  localparam int unsigned ELEM_W = 12;
  localparam int unsigned BLOCK_NUM_W = ELEM_W - BLOCK_W;
  localparam int unsigned BLOCK_ADDR_W = 6;

  typedef logic [NMAX-1:0] slot_vec_t;

  // ==========================================================================
  // Block geometry
  // ==========================================================================

  // A decided block of 2^k positions from position a (a symbol, or a fast
  // node at its end) adds its codeword to every level l at or above its own
  // level n - k whose node is a left child (bit n - l of a clear). In that
  // node the block sits at offset a mod 2^(n-l) and reaches element b when
  // the bits of b are a subset of that offset with the low k bits set. The
  // node starts afresh when the offset is zero. A copy (upd_write_i low)
  // only moves each slot's sums to the slot that takes them.
  localparam int unsigned REACH_ELEMS = NMAX / 2;

  typedef struct packed {
    logic [LOG2_NMAX:1] on;
    logic [LOG2_NMAX:1] clear;
  } level_terms_t;

  function automatic level_terms_t block_levels(input logic [POS_W-1:0] base,
                                                input logic [NODE_SIZE_W-1:0] size_log2,
                                                input logic [N_LOG2_W-1:0] n_log2);
    level_terms_t terms;
    terms = '0;
    for (int l = 1; l <= LOG2_NMAX; l++) begin
      logic signed [DEPTH_W:0] span;
      span = (DEPTH_W + 1)'(n_log2) - (DEPTH_W + 1)'(l);
      if (span >= (DEPTH_W + 1)'(size_log2)) begin
        terms.on[l]    = !base[span[POS_IDX_W-1:0]];
        terms.clear[l] = (base & ((POS_W'(1) << span[POS_IDX_W-1:0]) - POS_W'(1))) == '0;
      end
    end
    return terms;
  endfunction

  level_terms_t                   upd_levels;
  logic         [    LOG2_NMAX:1] level_on;
  logic         [    LOG2_NMAX:1] level_clear;
  logic         [      POS_W-1:0] reach_mask;
  logic         [REACH_ELEMS-1:0] reached;

  always_comb begin
    reach_mask  = upd_base_i | POS_W'((POS_W'(1) << upd_size_log2_i) - POS_W'(1));
    upd_levels  = block_levels(upd_base_i, upd_size_log2_i, cfg_i.n_log2);
    level_on    = upd_write_i ? upd_levels.on : '0;
    level_clear = upd_write_i ? upd_levels.clear : '0;
    for (int b = 0; b < REACH_ELEMS; b++) begin
      reached[b] = (POS_W'(b) & ~reach_mask) == '0;
    end
  end

  // ==========================================================================
  // Partial-sum registers
  // ==========================================================================

  slot_vec_t [LMAX-1:0] psum_q;
  slot_vec_t [LMAX-1:0] psum_d;

  for (genvar l = 1; l <= LOG2_NMAX; l++) begin : g_level
    for (genvar b = 0; b < (NMAX >> l); b++) begin : g_elem
      localparam int unsigned ADDR = (NMAX >> l) + b;

      logic [LMAX-1:0] column;

      for (genvar s = 0; s < LMAX; s++) begin : g_column
        assign column[s] = psum_q[s][ADDR];
      end

      for (genvar s = 0; s < LMAX; s++) begin : g_slot
        logic source_bit;
        logic code_bit;
        logic updated_bit;

        assign source_bit = column[upd_source_i[s]];
        assign code_bit = upd_code_i[s][b%LANES];
        assign updated_bit = (source_bit && !level_clear[l]) ^ (reached[b] && code_bit);
        assign psum_d[s][ADDR] = level_on[l] ? updated_bit : source_bit;
      end
    end
  end

  for (genvar s = 0; s < LMAX; s++) begin : g_unused_bit
    assign psum_d[s][0] = 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (cand_start_i) begin
      psum_q <= '0;
    end else if (upd_valid_i) begin
      psum_q <= psum_d;
    end
  end

  // ==========================================================================
  // Lane look-up
  // ==========================================================================

  // Three look-up ports: the op's own level, and both halves of level 1 for
  // an op below the right level-1 node. Requests are registered and the
  // lanes are selected from the registers in the following cycle, so a
  // decision applied in the request cycle is already seen.
  //
  // A request base is a multiple of BLOCK, so every group of BLOCK lanes
  // reads one aligned block of one slot. Levels narrower than a block share block 0.
  // Each list size gives a group a fixed slot, so the slot choice is a mux
  // over the list sizes after the block select.
  localparam int unsigned PORTS = 3;
  localparam int unsigned PORT_OWN = 0;
  localparam int unsigned PORT_L1_LO = 1;
  localparam int unsigned PORT_L1_HI = 2;

  typedef logic [NMAX/BLOCK-1:0][BLOCK-1:0] slot_blocks_t;

  logic [PORTS-1:0]              port_req;
  logic [PORTS-1:0][LEVEL_W-1:0] port_level_d;
  logic [PORTS-1:0][  POS_W-1:0] port_base_d;
  logic [PORTS-1:0][LEVEL_W-1:0] port_level_q;
  logic [PORTS-1:0][  POS_W-1:0] port_base_q;
  logic [PORTS-1:0][  LANES-1:0] port_lanes;
  logic                          req_level_ok;

  assign port_req     = {psum_l1_req_valid_i, psum_l1_req_valid_i, psum_req_valid_i};
  assign port_level_d = {LEVEL_W'(1), LEVEL_W'(1), psum_req_level_i};
  assign port_base_d  = {psum_l1_hi_base_i, psum_l1_lo_base_i, psum_req_base_i};
  assign req_level_ok = psum_req_level_i != '0 && psum_req_level_i <= LEVEL_W'(cfg_i.n_log2);

  // The look-up takes the list size, M and N from registers loaded at
  // candidate start, so that the late configuration stays out of the lanes.
  logic [L_LOG2_W-1:0] look_l_log2_q;
  logic [M_LOG2_W-1:0] look_m_log2_q;
  logic [N_LOG2_W-1:0] look_n_log2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_l_log2_q <= '0;
      look_m_log2_q <= '0;
      look_n_log2_q <= N_LOG2_W'(LOG2_NMIN);
    end else if (cand_start_i) begin
      look_l_log2_q <= cfg_i.l_log2;
      look_m_log2_q <= cfg_i.m_log2;
      look_n_log2_q <= cfg_i.n_log2;
    end
  end

  // The first op after a fast node issues in the cycle after the node's
  // last survivors, one cycle before the node's codeword is written, so a
  // node write in the select cycle is applied to the selected lanes as it
  // is to the registers. The node's terms come from the staging register
  // and the look-up's own N, not from the update select. The write strobe
  // is gated by the candidate start, which settles late in the cycle, so it
  // only picks between the stored and the updated lanes as the last step.
  level_terms_t             node_levels;
  logic         [POS_W-1:0] node_reach_mask;

  assign node_levels     = block_levels(node_base_i, node_size_log2_i, look_n_log2_q);
  assign node_reach_mask = node_base_i | POS_W'((POS_W'(1) << node_size_log2_i) - POS_W'(1));

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < PORTS; p++) begin
      if (port_req[p]) begin
        port_level_q[p] <= port_level_d[p];
        port_base_q[p]  <= port_base_d[p];
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic               level_ok;
    logic [LOG2_NMAX:0] node_size;
    logic [LOG2_NMAX:0] level_base;
    logic               narrow_level;
    logic [LEVEL_W-1:0] level;
    logic [  POS_W-1:0] base;
    logic               unused_base;
    logic               node_level;
    logic               node_clear;
    logic               bypass;

    assign level        = port_level_q[port];
    assign base         = port_base_q[port];
    assign unused_base  = ^base[BLOCK_W-1:0];
    assign level_ok     = level != '0 && level <= LEVEL_W'(look_n_log2_q);
    assign node_size    = (LOG2_NMAX + 1)'(1) << (look_n_log2_q - N_LOG2_W'(level));
    assign level_base   = (LOG2_NMAX + 1)'(NMAX) >> level;
    assign narrow_level = level_base < (LOG2_NMAX + 1)'(BLOCK);
    assign node_level   = level_ok && node_levels.on[level];
    assign node_clear   = node_levels.clear[level];
    assign bypass       = node_write_i && node_level;

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic [LIST_SIZES-1:0][      BLOCK-1:0] raw_by_size;
      logic [LIST_SIZES-1:0][BLOCK_NUM_W-1:0] block_by_size;
      logic [LIST_SIZES-1:0][      BLOCK-1:0] code_by_size;

      for (genvar l = 0; l < LIST_SIZES; l++) begin : g_size
        localparam int unsigned SLOT = g >> (LOG2_LMAX - l);
        localparam int unsigned INDEX = g & ((GROUPS >> l) - 1);

        slot_blocks_t                    blocks;
        logic         [BLOCK_ADDR_W-1:0] block_addr;

        assign blocks = psum_q[SLOT];
        assign block_by_size[l] = BLOCK_NUM_W'(base[POS_W-1:BLOCK_W]) + BLOCK_NUM_W'(INDEX);
        assign block_addr = narrow_level ? '0
                          : BLOCK_ADDR_W'(level_base >> BLOCK_W) + block_by_size[l][BLOCK_ADDR_W-1:0];

        always_comb begin
          raw_by_size[l] = '0;
          for (int b = 0; b < NMAX / BLOCK; b++) begin
            if (block_addr == BLOCK_ADDR_W'(b)) raw_by_size[l] = raw_by_size[l] | blocks[b];
          end
        end

        // Node codeword of the group's slot, by element
        always_comb begin
          for (int k = 0; k < BLOCK; k++) begin
            logic [LANE_IDX_W-1:0] lane_element;
            lane_element = narrow_level ? LANE_IDX_W'(k)
                                        : LANE_IDX_W'({block_by_size[l], BLOCK_W'(k)});
            code_by_size[l][k] = node_code_i[SLOT][lane_element];
          end
        end
      end

      // A level narrower than a block starts at bit level_base of block 0
      always_comb begin
        logic [      BLOCK-1:0] raw;
        logic [      BLOCK-1:0] code;
        logic [BLOCK_NUM_W-1:0] block;
        raw   = raw_by_size[look_l_log2_q];
        code  = code_by_size[look_l_log2_q];
        block = block_by_size[look_l_log2_q];
        for (int k = 0; k < BLOCK; k++) begin
          logic [ELEM_W-1:0] element;
          logic [ POS_W-1:0] reach_element;
          logic              in_range;
          logic              stored;
          logic              updated;
          element = {block, BLOCK_W'(k)};
          reach_element = narrow_level ? POS_W'(k) : POS_W'(element);
          in_range = level_ok && element < ELEM_W'(node_size);
          stored = narrow_level ? raw[BLOCK_W'(level_base)+BLOCK_W'(k)] : raw[k];
          updated = (stored && !node_clear) ^ (code[k] && (reach_element & ~node_reach_mask) == '0);
          port_lanes[port][g*BLOCK+k] = in_range && (bypass ? updated : stored);
        end
      end
    end
  end

  assign psum_lanes_o = port_lanes[PORT_OWN];
  assign psum_l1_lo_o = port_lanes[PORT_L1_LO];
  assign psum_l1_hi_o = port_lanes[PORT_L1_HI];

  logic unused_cfg;

  assign unused_cfg = ^{cfg_i.q, cfg_i.k, cfg_i.crc_len, cfg_i.crc_poly,
                        cfg_i.crc_init, cfg_i.id, cfg_i.et_threshold, cfg_i.table_half, cfg_i.tag,
                        cfg_i.index, cfg_i.comb_updated, cfg_i.fast};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `CFY_ASSERT(a_req_base_aligned, psum_req_valid_i |-> psum_req_base_i[BLOCK_W-1:0] == '0)
  `CFY_ASSERT(a_req_level_range, psum_req_valid_i |-> req_level_ok)
  `CFY_ASSERT(
      a_l1_base_aligned,
      psum_l1_req_valid_i |-> psum_l1_lo_base_i[BLOCK_W-1:0] == '0 && psum_l1_hi_base_i[BLOCK_W-1:0] == '0)
  `CFY_ASSERT(a_block_size_range, upd_valid_i |-> 32'(upd_size_log2_i) < 32'(cfg_i.n_log2))
  `CFY_ASSERT(
      a_block_aligned,
      upd_valid_i |-> (upd_base_i & POS_W'((POS_W'(1) << upd_size_log2_i) - POS_W'(1))) == '0)
  `CFY_ASSERT_KNOWN(a_ctrl_known, {cand_start_i, upd_valid_i})
  `CFY_ASSERT(a_upd_known, upd_valid_i |-> !$isunknown({upd_write_i, upd_base_i, upd_size_log2_i}))
  `CFY_ASSERT_KNOWN(a_req_known, {psum_req_valid_i, psum_l1_req_valid_i})

  // A node write keeps every slot's sums in place, as the bypass assumes
  for (genvar s = 0; s < LMAX; s++) begin : g_chk_bypass
    `CFY_ASSERT(a_bypass_own_slot, node_write_i |-> upd_source_i[s] == SLOT_W'(s))
  end

  // The bypass takes its select and terms from the node ports. They must
  // match a look-up bypass on the update select, a write wider than a symbol.
  // At candidate start a symbol write of the ended candidate can be wider
  // than the new M. It is no node write and the sums are cleared in that
  // cycle, so the look-up does not apply it and the select is not compared.
`ifdef CFY_ASSERT_ENABLED
  logic wide_write;

  assign wide_write = upd_valid_i && upd_write_i && (32'(upd_size_log2_i) > 32'(look_m_log2_q));
`endif

  `CFY_ASSERT(a_bypass_select, !cand_start_i |-> node_write_i == wide_write)
  `CFY_ASSERT_NEVER(a_bypass_at_start, node_write_i && cand_start_i)
  `CFY_ASSERT(
      a_bypass_terms,
      node_write_i |-> upd_base_i == node_base_i && upd_size_log2_i == node_size_log2_i && upd_code_i == node_code_i)
  `CFY_ASSERT(a_bypass_n, node_write_i |-> cfg_i.n_log2 == look_n_log2_q)
  `CFY_COVER(c_node_bypass, node_write_i && $past(psum_req_valid_i))

endmodule
