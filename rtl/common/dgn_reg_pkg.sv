// =============================================================================
// dgn_reg_pkg.sv : register addresses and field positions
// =============================================================================

package dgn_reg_pkg;

  localparam int AXIL_AW = 20;

  // ---------------------------------------------------------------------------
  // Global
  // ---------------------------------------------------------------------------
  localparam logic [19:0] REG_ID            = 20'h0_0000;
  localparam logic [19:0] REG_PARAMS        = 20'h0_0004;
  localparam logic [19:0] REG_CTRL          = 20'h0_0008;
  localparam logic [19:0] REG_STATUS        = 20'h0_000C;
  localparam logic [19:0] REG_INDEX_LO      = 20'h0_0010;
  localparam logic [19:0] REG_INDEX_HI      = 20'h0_0014;
  localparam logic [19:0] REG_OFFSET_LO     = 20'h0_0018;
  localparam logic [19:0] REG_OFFSET_HI     = 20'h0_001C;
  localparam logic [19:0] REG_UTIL_BUSY_LO  = 20'h0_0020;
  localparam logic [19:0] REG_UTIL_BUSY_HI  = 20'h0_0024;
  localparam logic [19:0] REG_UTIL_ELAP_LO  = 20'h0_0028;
  localparam logic [19:0] REG_UTIL_ELAP_HI  = 20'h0_002C;
  localparam logic [19:0] REG_UTIL_CTRL     = 20'h0_0030;
  localparam logic [19:0] REG_IRQ_STATUS    = 20'h0_0040;
  localparam logic [19:0] REG_IRQ_ENABLE    = 20'h0_0044;
  localparam logic [19:0] REG_OVERRUN0      = 20'h0_0050;  // four words
  localparam logic [19:0] REG_ACTIVE0       = 20'h0_0060;  // four words
  localparam logic [19:0] REG_VERSION       = 20'h0_007C;

  // Identification
  localparam logic [31:0] ID_VALUE            = 32'h4447_4E31;  // "DGN1"
  localparam logic [15:0] VERSION_MAJOR_VALUE = 16'd1;
  localparam logic [15:0] VERSION_MINOR_VALUE = 16'd0;
  localparam logic [31:0] VERSION_VALUE       = 32'h0001_0000;

  // PARAMS fields
  localparam int PARAMS_CHANNELS    = 0;   // eight bits
  localparam int PARAMS_STREAMS     = 8;   // three bits
  localparam int PARAMS_SAMPLE_BITS = 12;  // three bits
  localparam int PARAMS_FFT_LOG2    = 16;  // four bits

  // VERSION fields
  localparam int VERSION_MINOR      = 0;   // sixteen bits
  localparam int VERSION_MAJOR      = 16;  // sixteen bits

  // CTRL fields
  localparam int CTRL_SOURCE        = 0;   // 0 RF port, 1 playback port
  localparam int CTRL_BACKPRESSURE  = 1;   // reset value 1

  // STATUS fields (sticky, write 1 to clear)
  localparam int STATUS_SRC_REFUSED = 0;
  localparam int STATUS_CMDQ_FULL   = 1;
  localparam int STATUS_CMD_REFUSED = 2;
  localparam int STATUS_GAP0        = 4;   // four bits, one per stream
  localparam int STATUS_OFFSET_VAL  = 8;   // read only

  // IRQ bits
  localparam int IRQ_MEAS           = 0;
  localparam int IRQ_SYM            = 1;
  localparam int IRQ_ACQ            = 2;
  localparam int IRQ_OVERRUN        = 3;
  localparam int IRQ_RING_ERROR     = 4;
  localparam int IRQ_RING_DROP      = 5;
  localparam int IRQ_STREAM_GAP     = 6;
  localparam int IRQ_CMD_ERROR      = 7;
  localparam int IRQ_SRC_REFUSED    = 8;
  localparam int IRQ_READBACK       = 9;
  localparam int IRQ_MARKER         = 10;
  localparam int IRQ_HIST           = 11;
  localparam int IRQ_PPS            = 12;
  localparam int IRQ_LOSS_OF_LOCK   = 13;
  localparam int IRQ_BITS           = 14;
  localparam logic [13:0] IRQ_USED  = 14'h3FFF;  // bits with an event

  // ---------------------------------------------------------------------------
  // Streams, 0x20 apart
  // ---------------------------------------------------------------------------
  localparam logic [19:0] REG_STREAM0       = 20'h0_0100;
  localparam logic [19:0] STREAM_STRIDE     = 20'h0_0020;
  localparam logic [19:0] S_CTRL            = 20'h0_0000;
  localparam logic [19:0] S_MIX_RATE        = 20'h0_0004;
  localparam logic [19:0] S_MIX_PHASE       = 20'h0_0008;
  localparam logic [19:0] S_START_LO        = 20'h0_000C;
  localparam logic [19:0] S_START_HI        = 20'h0_0010;
  localparam logic [19:0] S_BLOCK           = 20'h0_0014;
  localparam logic [19:0] S_STATUS          = 20'h0_0018;

  // ---------------------------------------------------------------------------
  // Record rings, 0x40 apart
  // ---------------------------------------------------------------------------
  localparam logic [19:0] REG_RING0         = 20'h0_0200;
  localparam logic [19:0] RING_STRIDE       = 20'h0_0040;
  localparam logic [19:0] R_BASE_LO         = 20'h0_0000;
  localparam logic [19:0] R_BASE_HI         = 20'h0_0004;
  localparam logic [19:0] R_SIZE_LOG2       = 20'h0_0008;
  localparam logic [19:0] R_CTRL            = 20'h0_000C;
  localparam logic [19:0] R_PI              = 20'h0_0010;
  localparam logic [19:0] R_CI              = 20'h0_0014;
  localparam logic [19:0] R_WB_LO           = 20'h0_0018;
  localparam logic [19:0] R_WB_HI           = 20'h0_001C;
  localparam logic [19:0] R_STATUS          = 20'h0_0020;
  localparam logic [19:0] R_DROPS           = 20'h0_0024;

  // R_STATUS fields, read only
  localparam int R_STATUS_HALTED    = 0;
  localparam int R_STATUS_FULL      = 1;
  localparam int R_STATUS_RESP      = 2;   // two bits, last error response
  localparam int R_STATUS_IDLE      = 4;   // disabled and drained

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  localparam logic [19:0] REG_TB_CTRL       = 20'h0_0300;
  localparam logic [19:0] REG_TICK_PERIOD   = 20'h0_0304;
  localparam logic [19:0] REG_TICK_PHASE_LO = 20'h0_0308;
  localparam logic [19:0] REG_TICK_PHASE_HI = 20'h0_030C;
  localparam logic [19:0] REG_MARKED_LO     = 20'h0_0310;
  localparam logic [19:0] REG_MARKED_HI     = 20'h0_0314;
  localparam logic [19:0] REG_MARKED_NUM    = 20'h0_0318;

  // ---------------------------------------------------------------------------
  // 1PPS
  // ---------------------------------------------------------------------------
  localparam logic [19:0] REG_PPS_CTRL      = 20'h0_0340;
  localparam logic [19:0] REG_PPS_PERIOD    = 20'h0_0344;
  localparam logic [19:0] REG_PPS_WIDTH     = 20'h0_0348;
  localparam logic [19:0] REG_PPS_PHASE_LO  = 20'h0_034C;
  localparam logic [19:0] REG_PPS_PHASE_HI  = 20'h0_0350;
  localparam logic [19:0] REG_PPS_INDEX_LO  = 20'h0_0354;
  localparam logic [19:0] REG_PPS_INDEX_HI  = 20'h0_0358;
  localparam logic [19:0] REG_PPS_STATUS    = 20'h0_035C;

  localparam int PPS_CTRL_ENABLE    = 0;
  localparam int PPS_STATUS_MISSED  = 16;  // bits 15:0 count pulses

  // ---------------------------------------------------------------------------
  // Channel commands
  // ---------------------------------------------------------------------------
  localparam logic [19:0] REG_SHADOW0       = 20'h0_0400;  // 32 words
  localparam logic [19:0] REG_CMD           = 20'h0_0480;
  localparam logic [19:0] REG_CMDQ_STATUS   = 20'h0_0484;
  localparam logic [19:0] REG_RB_STATUS     = 20'h0_0490;
  localparam logic [19:0] REG_RB0           = 20'h0_04A0;  // 16 words
  localparam int          RB_WORDS          = 16;
  localparam logic [19:0] REG_CH_STATUS0    = 20'h0_0800;  // one word per channel

  // ---------------------------------------------------------------------------
  // Pulse blanking, 0x10 apart per stream
  // ---------------------------------------------------------------------------
  localparam logic [19:0] REG_BLANK0        = 20'h0_0C00;
  localparam logic [19:0] BLANK_STRIDE      = 20'h0_0010;
  localparam logic [19:0] B_CTRL            = 20'h0_0000;
  localparam logic [19:0] B_EXT             = 20'h0_0004;
  localparam logic [19:0] B_COUNT           = 20'h0_0008;

  localparam int B_CTRL_ENABLE      = 0;
  localparam int B_CTRL_THRESHOLD   = 8;   // four bits
  localparam int B_EXT_PRE          = 0;   // four bits
  localparam int B_EXT_POST         = 16;  // sixteen bits

  // ---------------------------------------------------------------------------
  // Bit histograms, 0x40 apart per stream
  // ---------------------------------------------------------------------------
  localparam logic [19:0] REG_HIST0         = 20'h0_0D00;
  localparam logic [19:0] HIST_STRIDE       = 20'h0_0040;
  localparam logic [19:0] H_CTRL            = 20'h0_0000;
  localparam logic [19:0] H_STATUS          = 20'h0_0004;
  localparam logic [19:0] H_START           = 20'h0_0008;
  localparam logic [19:0] H_NEG             = 20'h0_000C;
  localparam logic [19:0] H_I0              = 20'h0_0010;  // four words
  localparam logic [19:0] H_Q0              = 20'h0_0020;  // four words

  localparam int H_CTRL_ENABLE      = 0;
  localparam int H_CTRL_LENGTH      = 16;  // sixteen bits
  localparam int H_STATUS_VALID     = 16;  // bits 15:0 count windows

  // ---------------------------------------------------------------------------
  // Acquisition register window
  // ---------------------------------------------------------------------------
  localparam logic [19:0] REG_ACQ_WIN       = 20'h0_1000;
  localparam logic [19:0] ACQ_WIN_BYTES     = 20'h0_1000;

  // ---------------------------------------------------------------------------
  // Code memory window, 32-bit halves of 64-bit words
  // ---------------------------------------------------------------------------
  localparam logic [19:0] REG_CODEMEM       = 20'h8_0000;
  localparam logic [19:0] CODEMEM_BYTES     = 20'h2_0000;

endpackage
