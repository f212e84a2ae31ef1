// ============================================================================
// cfy_pkg.sv : sizes, widths and shared types of the codec
// ============================================================================

package cfy_pkg;

  // ==========================================================================
  // Code and list sizes
  // ==========================================================================

  // CFY_REDUCED selects the capacity used to lay out the large units. Every
  // width below that depends on it is derived, and the interface widths stay.
`ifdef CFY_REDUCED
  localparam int unsigned NMAX          = 256;
  localparam int unsigned LMAX          = 4;
  localparam int unsigned LANES         = 64;
`else
  localparam int unsigned NMAX          = 1024;
  localparam int unsigned LMAX          = 8;
  localparam int unsigned LANES         = 128;
`endif

  localparam int unsigned LOG2_NMAX     = $clog2(NMAX);
  localparam int unsigned NMIN          = 32;
  localparam int unsigned LOG2_NMIN     = 5;
  localparam int unsigned LOG2_LMAX     = $clog2(LMAX);
  localparam int unsigned MMAX          = 4;
  localparam int unsigned LOG2_MMAX     = 2;
  localparam int unsigned HYP_MAX       = 16;
  localparam int unsigned QMAX          = 16;
  localparam int unsigned SYM_MAX       = NMAX;
  localparam int unsigned EMAX          = 8192;
  localparam int unsigned PU_COUNT      = LANES;
  localparam int unsigned LEVELS        = LOG2_NMAX + 1;
  localparam int unsigned SUBBLOCKS     = 32;
  localparam int unsigned CAND_MAX      = 64;
  localparam int unsigned RING_MAX      = 64;

  // Internal widths, from the capacity
  localparam int unsigned POS_W         = LOG2_NMAX;
  localparam int unsigned SYM_W         = LOG2_NMAX;
  localparam int unsigned LEVEL_W       = $clog2(LEVELS);
  localparam int unsigned SLOT_W        = LOG2_LMAX;

  // Interface widths, fixed by the descriptor and record layouts
  localparam int unsigned N_LOG2_W      = 4;
  localparam int unsigned K_W           = 11;
  localparam int unsigned E_W           = 14;
  localparam int unsigned L_LOG2_W      = 2;
  localparam int unsigned M_LOG2_W      = 2;
  localparam int unsigned REC_POS_W     = 3;
  localparam int unsigned Q_W           = 5;
  localparam int unsigned HYP_W         = 4;
  localparam int unsigned SUBBLOCK_W    = 5;
  localparam int unsigned CAND_IDX_W    = 6;
  localparam int unsigned CAND_CNT_W    = 7;
  localparam int unsigned RING_IDX_W    = 6;
  localparam int unsigned RING_SIZE_W   = 3;
  localparam int unsigned TAG_W         = 8;

  // ==========================================================================
  // Fixed-point widths
  // ==========================================================================

  localparam int unsigned LLR_IN_W      = 8;
  localparam int unsigned LLR_W         = 6;
  localparam int unsigned ACC_W         = 10;
  localparam int unsigned L1_W          = 7;
  localparam int unsigned MSG_W         = 8;
  localparam int unsigned COST_W        = 9;
  localparam int unsigned PM_W          = 12;
  localparam int unsigned PM_SUM_W      = 13;
  localparam int unsigned OFFSET_W      = 20;
  localparam int unsigned SHIFT_W       = 2;

  localparam int signed   LLR_MAX       = 31;
  localparam int signed   ACC_MAX       = 511;
  localparam int signed   MSG_MAX       = 127;
  localparam int unsigned PM_MAX        = 4095;
  localparam int unsigned OFFSET_MAX    = 1048575;

  // ==========================================================================
  // CRC and identifier
  // ==========================================================================

  localparam int unsigned CRC_W         = 32;
  localparam int unsigned CRC_LEN_W     = 6;
  localparam int unsigned ID_W          = 16;

  // ==========================================================================
  // Bus widths
  // ==========================================================================

  localparam int unsigned AXI_ADDR_W    = 40;
  localparam int unsigned AXI_DATA_W    = 128;
  localparam int unsigned AXI_STRB_W    = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W      = 4;
  localparam int unsigned AXI_LEN_W     = 8;
  localparam int unsigned AXI_BURST_MAX = 16;
  localparam int unsigned BEAT_BYTES    = AXI_DATA_W / 8;

  localparam int unsigned APB_ADDR_W    = 12;
  localparam int unsigned APB_DATA_W    = 32;

  localparam int unsigned LLR_TDATA_W   = 128;
  localparam int unsigned LLR_PER_BEAT  = LLR_TDATA_W / LLR_IN_W;
  localparam int unsigned LLR_TUSER_W   = 9;

  localparam int unsigned ENC_TDATA_W   = 64;
  localparam int unsigned ENC_TKEEP_W   = ENC_TDATA_W / 8;

  // AXI ID per requester class
  localparam logic [AXI_ID_W-1:0] AXI_ID_DESC  = 4'd0;
  localparam logic [AXI_ID_W-1:0] AXI_ID_TABLE = 4'd1;
  localparam logic [AXI_ID_W-1:0] AXI_ID_COMB  = 4'd2;
  localparam logic [AXI_ID_W-1:0] AXI_ID_ENC   = 4'd3;
  localparam logic [AXI_ID_W-1:0] AXI_ID_RES   = 4'd4;
  localparam logic [AXI_ID_W-1:0] AXI_ID_STAT  = 4'd5;

  localparam logic [1:0] AXI_RESP_OKAY   = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // ==========================================================================
  // Memory layouts, in bytes
  // ==========================================================================

  localparam int unsigned RING_SLOT_BYTES   = 64;
  localparam int unsigned STATUS_WORD_OFS   = 48;
  localparam int unsigned CAND_ENTRY_BYTES  = 64;
  localparam int unsigned RESULT_HDR_BYTES  = 16;
  localparam int unsigned MAP_BYTES         = 32;
  localparam int unsigned FROZEN_BEATS_MAX  = NMAX / AXI_DATA_W;
  localparam int unsigned FTAB_ROW_W        = $clog2(FROZEN_BEATS_MAX);
  localparam int unsigned COMB_ENTRY_BYTES  = 2;
  localparam int unsigned PAYLOAD_BEATS_MAX = NMAX / AXI_DATA_W;

  // ==========================================================================
  // Enumerations
  // ==========================================================================

  typedef enum logic [1:0] {
    RR_REPEAT   = 2'd0,
    RR_PUNCTURE = 2'd1,
    RR_SHORTEN  = 2'd2
  } rr_mode_e;

  // Candidate result status, written in the result record
  typedef enum logic [3:0] {
    CST_CRC_PASS   = 4'd0,
    CST_CRC_FAIL   = 4'd1,
    CST_EARLY_TERM = 4'd2,
    CST_MALFORMED  = 4'd3,
    CST_BUS_ERROR  = 4'd4,
    CST_LENGTH     = 4'd5,
    CST_FRAMING    = 4'd6,
    CST_ABORTED    = 4'd7
  } cand_status_e;

  // Job status, written in the ring slot
  typedef enum logic [3:0] {
    JST_OK          = 4'd0,
    JST_DESC_FORMAT = 4'd1,
    JST_DESC_BUS    = 4'd2,
    JST_LIST_BUS    = 4'd3,
    JST_RESULT_BUS  = 4'd4,
    JST_ABORTED     = 4'd5,
    JST_ENC_LENGTH  = 4'd6,
    JST_ENC_TABLE   = 4'd7
  } job_status_e;

  // Fast-node kinds, as in descriptor word 0 [30:27] and DEF_FAST [3:0]
  typedef struct packed {
    logic spc;
    logic rep;
    logic rate1;
    logic rate0;
  } fast_kinds_t;

  // Class of a node of 2M to N/2 positions, kept with its frozen-set half
  typedef enum logic [2:0] {
    NODE_MIXED = 3'd0,
    NODE_RATE0 = 3'd1,
    NODE_RATE1 = 3'd2,
    NODE_REP   = 3'd3,
    NODE_SPC   = 3'd4
  } node_class_e;

  // ==========================================================================
  // Job and candidate configuration
  // ==========================================================================

  typedef struct packed {
    fast_kinds_t          fast;
    logic [L_LOG2_W-1:0]  l_log2;
    logic [M_LOG2_W-1:0]  m_log2;
    logic [Q_W-1:0]       q;
    logic [CRC_LEN_W-1:0] crc_len;
    logic [CRC_W-1:0]     crc_poly;
    logic [CRC_W-1:0]     crc_init;
    logic [OFFSET_W-1:0]  et_threshold;
  } job_cfg_t;

  typedef struct packed {
    logic [N_LOG2_W-1:0]                  n_log2;
    logic [K_W-1:0]                       k;
    logic [E_W-1:0]                       e;
    rr_mode_e                             mode;
    logic [SHIFT_W-1:0]                   llr_shift;
    logic                                 comb_read;
    logic                                 comb_write;
    logic [ID_W-1:0]                      id;
    logic [AXI_ADDR_W-1:0]                frozen_addr;
    logic [AXI_ADDR_W-1:0]                map_addr;
    logic [AXI_ADDR_W-1:0]                comb_addr;
    logic [AXI_ADDR_W-1:0]                result_addr;
  } cand_entry_t;

  typedef logic [SUBBLOCKS-1:0][SUBBLOCK_W-1:0] subblock_map_t;

  // Candidate handed from cfy_jobq to cfy_llrin, in list order
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [CAND_IDX_W-1:0] index;
    logic                  first;
    logic                  last;
    cand_status_e          status;
    job_cfg_t              job;
    logic [N_LOG2_W-1:0]   n_log2;
    logic [K_W-1:0]        k;
    logic [E_W-1:0]        e;
    rr_mode_e              mode;
    logic [SHIFT_W-1:0]    llr_shift;
    logic                  comb_read;
    logic                  comb_write;
    logic [AXI_ADDR_W-1:0] comb_addr;
    logic [ID_W-1:0]       id;
    subblock_map_t         map;
  } cand_token_t;

  // Candidate handed from cfy_llrin to cfy_seq with its bank, in list order
  typedef struct packed {
    cand_token_t cand;
    logic        bank;
    logic        comb_updated;
  } bank_token_t;

  // Frozen-set half handed from cfy_jobq to cfy_seq, in list order
  typedef struct packed {
    logic         half;
    logic         loaded;
    cand_status_e status;
  } table_token_t;

  // Encode job handed from cfy_jobq to cfy_enc
  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic                 valid_job;
    logic [N_LOG2_W-1:0]  n_log2;
    logic [K_W-1:0]       k;
    logic [E_W-1:0]       e;
    rr_mode_e             mode;
    logic [CRC_LEN_W-1:0] crc_len;
    logic [CRC_W-1:0]     crc_poly;
    logic [CRC_W-1:0]     crc_init;
    logic [ID_W-1:0]      id;
    subblock_map_t        map;
  } enc_job_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    job_status_e      status;
  } enc_done_t;

  // ==========================================================================
  // Result stream from the decode core to cfy_jobq
  // ==========================================================================

  // Beat 0 of every candidate is the record, then the payload beats
  typedef struct packed {
    logic [OFFSET_W-1:0]  offset;
    logic [PM_W-1:0]      best_pm;
    logic [REC_POS_W-1:0] position;
    logic                 comb_updated;
    logic                 early_term;
    logic                 crc_pass;
    logic [K_W-1:0]       payload_bits;
    logic [CAND_IDX_W-1:0] index;
    logic [TAG_W-1:0]     tag;
    cand_status_e         status;
  } result_rec_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  record;
    logic                  last;
  } result_beat_t;

  // ==========================================================================
  // Decode core
  // ==========================================================================

  // Broadcast by cfy_seq at candidate start
  typedef struct packed {
    logic [N_LOG2_W-1:0]  n_log2;
    logic [L_LOG2_W-1:0]  l_log2;
    logic [M_LOG2_W-1:0]  m_log2;
    logic [Q_W-1:0]       q;
    logic [K_W-1:0]       k;
    logic [CRC_LEN_W-1:0] crc_len;
    logic [CRC_W-1:0]     crc_poly;
    logic [CRC_W-1:0]     crc_init;
    logic [ID_W-1:0]      id;
    logic [OFFSET_W-1:0]  et_threshold;
    logic                 table_half;
    logic [TAG_W-1:0]     tag;
    logic [CAND_IDX_W-1:0] index;
    logic                 comb_updated;
    fast_kinds_t          fast;
  } core_cfg_t;

  // How cfy_seq ends a candidate at cfy_path
  typedef enum logic [1:0] {
    END_DECODED    = 2'd0,
    END_EARLY_TERM = 2'd1,
    END_ABORTED    = 2'd2,
    END_SKIPPED    = 2'd3
  } end_kind_e;

  // Symbol information travelling with the costs through screening and
  // pruning. A fast-node step (node) changes no partial sum, survivor entry
  // or CRC register, and node_end marks the last step of its node.
  typedef struct packed {
    logic              node;
    logic              node_end;
    logic [SYM_W-1:0]  symbol;
    logic [MMAX-1:0]   frozen;
    logic              all_frozen;
    logic              last;
  } sym_info_t;

  // One pruning survivor, by new list position
  typedef struct packed {
    logic              active;
    logic [SLOT_W-1:0] source;
    logic [HYP_W-1:0]  hyp;
  } survivor_t;

  // Fast node at its end, held by cfy_node until cfy_path and cfy_crc have
  // taken it. By final list position: the node-start position it descends
  // from, its u bits and its codeword, element e in bit e. Rate-1 and SPC
  // nodes fill Nv bits, a REP node only bit 0 (its decision v), and a rate-0
  // node none.
  localparam int unsigned NODE_SIZE_W = $clog2(LOG2_NMAX);

  typedef struct packed {
    node_class_e                 kind;
    logic [LEVEL_W-1:0]          level;
    logic [NODE_SIZE_W-1:0]      size_log2;
    logic [POS_W-1:0]            base;
    logic                        last;
    logic [LMAX-1:0]             active;
    logic [LMAX-1:0][SLOT_W-1:0] origin;
    logic [LMAX-1:0][LANES-1:0]  u;
    logic [LMAX-1:0][LANES-1:0]  x;
  } node_stage_t;

  typedef logic [COST_W-1:0]   cost_t;
  typedef logic [PM_W-1:0]     pm_t;
  typedef logic [PM_SUM_W-1:0] pm_sum_t;
  typedef logic signed [MSG_W-1:0] msg_t;
  typedef logic signed [L1_W-1:0]  l1_msg_t;
  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // Pruning key, compared as one unsigned integer
  typedef struct packed {
    logic              invalid;
    pm_sum_t           sum;
    logic [SLOT_W-1:0] source;
    logic [HYP_W-1:0]  hyp;
  } lpn_key_t;

  // Processing-unit lanes, the narrowest slot (L = LMAX) and the level-1
  // store width that splits a wider slot into lane groups
  localparam int unsigned LANE_IDX_W     = $clog2(LANES);
  localparam int unsigned LANE_LOG2_W    = $clog2(LANE_IDX_W + 1);
  localparam int unsigned MIN_SLOT_LANES = LANES / LMAX;
  localparam int unsigned MIN_SLOT_LOG2  = $clog2(MIN_SLOT_LANES);
  localparam int unsigned L1_LANES       = 32;
  localparam int unsigned L1_LANE_LOG2   = $clog2(L1_LANES);
  localparam int unsigned L1_GROUPS      = LANES / L1_LANES;
  localparam int unsigned L1_GROUP_W     = $clog2(L1_GROUPS);

  // LL bank rows. A level split over several rows takes rows 2^r to
  // 2^(r+1)-1 of each bank, and every narrower level one row above those.
  localparam int unsigned LL_SINGLE_ROWS = NMAX * LMAX / (4 * LANES);
  localparam int unsigned LL_ROWS        = LL_SINGLE_ROWS + LOG2_NMAX - 2;
  localparam int unsigned LL_ROW_W       = $clog2(LL_ROWS);

  // Level-1 store rows
  localparam int unsigned L1_ROWS        = NMAX / 2 / L1_LANES;
  localparam int unsigned L1_ROW_W       = $clog2(L1_ROWS);

  // Least macro use accepted for the LL banks. The reduced banks (5,120
  // bits) are above the flop limit of the RAM wrappers but too shallow to
  // fill half a macro.
`ifdef CFY_REDUCED
  localparam int unsigned SIZED_RAM_MIN_UTIL_PCT = 20;
`else
  localparam int unsigned SIZED_RAM_MIN_UTIL_PCT = 50;
`endif

  // Processing-unit adders and modes
  localparam int unsigned PU_ADDERS = 4;

  typedef enum logic [1:0] {
    PU_F,
    PU_G,
    PU_COMB
  } pu_mode_e;

  // Level-1 store write from cfy_pcms, 16 pairs per beat
  localparam int unsigned PCMS_PAIRS = 16;

  typedef struct packed {
    logic [POS_W-2:0]                     base;
    logic [PCMS_PAIRS-1:0][L1_W-1:0]      f;
    logic [PCMS_PAIRS-1:0][L1_W-1:0]      g0;
    logic [PCMS_PAIRS-1:0][L1_W-1:0]      g1;
  } l1_write_t;

  // ==========================================================================
  // Register-side structures
  // ==========================================================================

  typedef struct packed {
    logic                   enable;
    logic [AXI_ADDR_W-1:0]  base;
    logic [RING_SIZE_W-1:0] size_log2;
    logic [RING_IDX_W-1:0]  tail;
  } ring_cfg_t;

  typedef struct packed {
    logic [RING_IDX_W-1:0] head;
    logic [RING_IDX_W-1:0] fetch;
    logic [TAG_W-1:0]      seq;
  } ring_state_t;

  typedef struct packed {
    fast_kinds_t          fast;
    logic [L_LOG2_W-1:0]  l_log2;
    logic [M_LOG2_W-1:0]  m_log2;
    logic [Q_W-1:0]       q;
    logic [CRC_LEN_W-1:0] crc_len;
    logic [CRC_W-1:0]     crc_poly;
    logic [CRC_W-1:0]     crc_init;
    logic [OFFSET_W-1:0]  et_threshold;
  } job_defaults_t;

  // One-cycle event pulses from cfy_jobq to the interrupt causes and counters
  typedef struct packed {
    logic                  dec_job_done;
    logic                  enc_job_done;
    logic                  job_error;
    logic                  result_write_error;
    logic                  status_write_error;
    logic                  status_error_ring;
    logic [RING_IDX_W-1:0] status_error_index;
    logic                  abort_missed;
    logic                  cand_crc_pass;
    logic                  cand_crc_fail;
    logic                  cand_early_term;
    logic                  cand_aborted;
    logic                  cand_error;
  } event_t;

  // ==========================================================================
  // Shared functions
  // ==========================================================================

  // Code bits of a decided symbol, x = v F^m, for a symbol of 2^m_log2 bits
  function automatic logic [MMAX-1:0] symbol_code_bits(input logic [HYP_W-1:0] hyp,
                                                       input logic [M_LOG2_W-1:0] m_log2);
    case (m_log2)
      2'd0:    return {3'b000, hyp[0]};
      2'd1:    return {2'b00, hyp[1], ^hyp[1:0]};
      default: return {hyp[3], ^hyp[3:2], hyp[3] ^ hyp[1], ^hyp};
    endcase
  endfunction

  // Lane of the g crossbar that feeds lane j. Lane j belongs to slot
  // j >> lane_shift, which reads the slice of its source slot. Every source
  // lane of j has the same index modulo MIN_SLOT_LANES, so only the column
  // above that index is selected.
  localparam int unsigned XBAR_COLUMN_W = LANE_IDX_W - MIN_SLOT_LOG2;

  function automatic logic [LANE_IDX_W-1:0] g_xbar_lane(
      input logic [LANE_IDX_W-1:0] lane, input logic [LMAX-1:0][SLOT_W-1:0] source_of_slot,
      input logic [LANE_LOG2_W-1:0] lane_shift, input logic [LANE_IDX_W-1:0] lane_mask);
    logic [       SLOT_W-1:0] slot;
    logic [       SLOT_W-1:0] source;
    logic [XBAR_COLUMN_W-1:0] column;
    slot   = SLOT_W'(lane >> lane_shift);
    source = source_of_slot[slot];
    column = XBAR_COLUMN_W'(((LANE_IDX_W'(source) << lane_shift) | (lane & lane_mask))
                            >> MIN_SLOT_LOG2);
    return {column, lane[MIN_SLOT_LOG2-1:0]};
  endfunction

endpackage
