// ============================================================================
// cfy_regs_pkg.sv : register map offsets and field positions
// ============================================================================

package cfy_regs_pkg;

  localparam logic [31:0] CFY_ID_VALUE = 32'h4346_5912;

  // ==========================================================================
  // Offsets
  // ==========================================================================

  localparam logic [11:0] REG_ID             = 12'h000;
  localparam logic [11:0] REG_CTRL           = 12'h004;
  localparam logic [11:0] REG_STATUS         = 12'h008;
  localparam logic [11:0] REG_ABORT          = 12'h00C;
  localparam logic [11:0] REG_IRQ_ENABLE     = 12'h010;
  localparam logic [11:0] REG_IRQ_STATUS     = 12'h014;
  localparam logic [11:0] REG_ERR_CAPTURE    = 12'h018;

  localparam logic [11:0] REG_DEC_BASE_LO    = 12'h020;
  localparam logic [11:0] REG_DEC_BASE_HI    = 12'h024;
  localparam logic [11:0] REG_DEC_SIZE       = 12'h028;
  localparam logic [11:0] REG_DEC_HEAD       = 12'h02C;
  localparam logic [11:0] REG_DEC_TAIL       = 12'h030;
  localparam logic [11:0] REG_DEC_FETCH      = 12'h034;
  localparam logic [11:0] REG_DEC_SEQ        = 12'h038;

  localparam logic [11:0] REG_ENC_BASE_LO    = 12'h040;
  localparam logic [11:0] REG_ENC_BASE_HI    = 12'h044;
  localparam logic [11:0] REG_ENC_SIZE       = 12'h048;
  localparam logic [11:0] REG_ENC_HEAD       = 12'h04C;
  localparam logic [11:0] REG_ENC_TAIL       = 12'h050;
  localparam logic [11:0] REG_ENC_FETCH      = 12'h054;
  localparam logic [11:0] REG_ENC_SEQ        = 12'h058;

  localparam logic [11:0] REG_DEF_LIST       = 12'h060;
  localparam logic [11:0] REG_DEF_CRC_POLY   = 12'h064;
  localparam logic [11:0] REG_DEF_CRC_INIT   = 12'h068;
  localparam logic [11:0] REG_DEF_CRC_LEN    = 12'h06C;
  localparam logic [11:0] REG_DEF_ET         = 12'h070;
  localparam logic [11:0] REG_DEF_FAST       = 12'h074;

  localparam logic [11:0] REG_CNT_DECODED    = 12'h080;
  localparam logic [11:0] REG_CNT_CRC_PASS   = 12'h084;
  localparam logic [11:0] REG_CNT_CRC_FAIL   = 12'h088;
  localparam logic [11:0] REG_CNT_EARLY_TERM = 12'h08C;
  localparam logic [11:0] REG_CNT_ABORTED    = 12'h090;
  localparam logic [11:0] REG_CNT_ERRORS     = 12'h094;

  // ==========================================================================
  // Fields
  // ==========================================================================

  // CTRL
  localparam int unsigned CTRL_DEC_ENABLE    = 0;
  localparam int unsigned CTRL_ENC_ENABLE    = 1;
  localparam int unsigned CTRL_W             = 2;

  // STATUS
  localparam int unsigned STATUS_DEC_BUSY    = 0;
  localparam int unsigned STATUS_ENC_BUSY    = 1;

  // ABORT: ring index in [5:0]
  localparam int unsigned ABORT_INDEX_LSB    = 0;

  // IRQ_ENABLE and IRQ_STATUS
  localparam int unsigned IRQ_DEC_DONE       = 0;
  localparam int unsigned IRQ_ENC_DONE       = 1;
  localparam int unsigned IRQ_JOB_ERROR      = 2;
  localparam int unsigned IRQ_RESULT_ERROR   = 3;
  localparam int unsigned IRQ_STATUS_ERROR   = 4;
  localparam int unsigned IRQ_ABORT_MISSED   = 5;
  localparam int unsigned IRQ_COUNT          = 6;

  // ERR_CAPTURE: [0] valid, [1] ring (1 = encode), [13:8] ring index
  localparam int unsigned ERRCAP_VALID       = 0;
  localparam int unsigned ERRCAP_RING        = 1;
  localparam int unsigned ERRCAP_INDEX_LSB   = 8;

  // Ring BASE_LO [31:6] and BASE_HI [7:0]
  localparam int unsigned BASE_LO_LSB        = 6;
  localparam int unsigned BASE_HI_W          = 8;

  // Ring SIZE: log2 of the slot count in [2:0]
  localparam int unsigned RING_SIZE_LOG2_MIN = 1;
  localparam int unsigned RING_SIZE_LOG2_MAX = 6;

  // DEF_LIST: [1:0] log2 L, [3:2] log2 M, [8:4] q
  localparam int unsigned DEF_L_LSB          = 0;
  localparam int unsigned DEF_M_LSB          = 2;
  localparam int unsigned DEF_Q_LSB          = 4;
  localparam int unsigned DEF_LIST_W         = 9;
  localparam int unsigned DEF_LIST_RESET     = 'h10;

  // DEF_FAST: [0] rate-0, [1] rate-1, [2] REP, [3] SPC
  localparam int unsigned DEF_FAST_W         = 4;

endpackage
