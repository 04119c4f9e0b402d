/* =============================================================================
 * dgn_regs.h : Didsbury-GNSS register map for software, hand-written
 * ============================================================================= */

#ifndef DGN_REGS_H
#define DGN_REGS_H

/* Values that have a constant in the RTL packages are compared against them
 * by 'make lint'. The field layouts marked below have no package constant and
 * follow the Interface Specification, Register map. */

/* -----------------------------------------------------------------------------
 * Bus
 * -------------------------------------------------------------------------- */
#define DGN_AXIL_AW                20

/* -----------------------------------------------------------------------------
 * Global registers
 * -------------------------------------------------------------------------- */
#define DGN_REG_ID                 0x00000u
#define DGN_REG_PARAMS             0x00004u
#define DGN_REG_CTRL               0x00008u
#define DGN_REG_STATUS             0x0000Cu
#define DGN_REG_INDEX_LO           0x00010u
#define DGN_REG_INDEX_HI           0x00014u
#define DGN_REG_OFFSET_LO          0x00018u
#define DGN_REG_OFFSET_HI          0x0001Cu
#define DGN_REG_UTIL_BUSY_LO       0x00020u
#define DGN_REG_UTIL_BUSY_HI       0x00024u
#define DGN_REG_UTIL_ELAP_LO       0x00028u
#define DGN_REG_UTIL_ELAP_HI       0x0002Cu
#define DGN_REG_UTIL_CTRL          0x00030u
#define DGN_REG_IRQ_STATUS         0x00040u
#define DGN_REG_IRQ_ENABLE         0x00044u
#define DGN_REG_OVERRUN0           0x00050u
#define DGN_REG_ACTIVE0            0x00060u
#define DGN_REG_VERSION            0x0007Cu

#define DGN_OVERRUN(word)          (DGN_REG_OVERRUN0 + 4u * (word))
#define DGN_ACTIVE(word)           (DGN_REG_ACTIVE0 + 4u * (word))

#define DGN_ID_VALUE               0x44474E31u

/* CTRL */
#define DGN_CTRL_SOURCE_SHIFT      0
#define DGN_CTRL_SOURCE_MASK       (1u << DGN_CTRL_SOURCE_SHIFT)
#define DGN_CTRL_BACKPRESSURE_SHIFT 1
#define DGN_CTRL_BACKPRESSURE_MASK (1u << DGN_CTRL_BACKPRESSURE_SHIFT)

/* STATUS, write 1 to clear except OFFSET_VAL */
#define DGN_STATUS_SRC_REFUSED_SHIFT 0
#define DGN_STATUS_SRC_REFUSED_MASK  (1u << DGN_STATUS_SRC_REFUSED_SHIFT)
#define DGN_STATUS_CMDQ_FULL_SHIFT   1
#define DGN_STATUS_CMDQ_FULL_MASK    (1u << DGN_STATUS_CMDQ_FULL_SHIFT)
#define DGN_STATUS_CMD_REFUSED_SHIFT 2
#define DGN_STATUS_CMD_REFUSED_MASK  (1u << DGN_STATUS_CMD_REFUSED_SHIFT)
#define DGN_STATUS_GAP0_SHIFT        4
#define DGN_STATUS_GAP_MASK          (0xFu << DGN_STATUS_GAP0_SHIFT)
#define DGN_STATUS_OFFSET_VAL_SHIFT  8
#define DGN_STATUS_OFFSET_VAL_MASK   (1u << DGN_STATUS_OFFSET_VAL_SHIFT)

/* PARAMS */
#define DGN_PARAMS_CHANNELS_SHIFT    0
#define DGN_PARAMS_CHANNELS_MASK     (0xFFu << DGN_PARAMS_CHANNELS_SHIFT)
#define DGN_PARAMS_STREAMS_SHIFT     8
#define DGN_PARAMS_STREAMS_MASK      (0x7u << DGN_PARAMS_STREAMS_SHIFT)
#define DGN_PARAMS_SAMPLE_BITS_SHIFT 12
#define DGN_PARAMS_SAMPLE_BITS_MASK  (0x7u << DGN_PARAMS_SAMPLE_BITS_SHIFT)
#define DGN_PARAMS_FFT_LOG2_SHIFT    16
#define DGN_PARAMS_FFT_LOG2_MASK     (0xFu << DGN_PARAMS_FFT_LOG2_SHIFT)

/* VERSION */
#define DGN_VERSION_MINOR_SHIFT      0
#define DGN_VERSION_MINOR_MASK       (0xFFFFu << DGN_VERSION_MINOR_SHIFT)
#define DGN_VERSION_MAJOR_SHIFT      16
#define DGN_VERSION_MAJOR_MASK       (0xFFFFu << DGN_VERSION_MAJOR_SHIFT)
#define DGN_VERSION_MAJOR_VALUE      1u
#define DGN_VERSION_MINOR_VALUE      0u
#define DGN_VERSION_VALUE            ((DGN_VERSION_MAJOR_VALUE << DGN_VERSION_MAJOR_SHIFT) | \
                                      (DGN_VERSION_MINOR_VALUE << DGN_VERSION_MINOR_SHIFT))

/* UTIL_CTRL, not covered by the package comparison */
#define DGN_UTIL_CTRL_CLEAR_MASK     0x1u

/* -----------------------------------------------------------------------------
 * Interrupts (IRQ_STATUS and IRQ_ENABLE)
 * -------------------------------------------------------------------------- */
#define DGN_IRQ_MEAS_SHIFT         0
#define DGN_IRQ_SYM_SHIFT          1
#define DGN_IRQ_ACQ_SHIFT          2
#define DGN_IRQ_OVERRUN_SHIFT      3
#define DGN_IRQ_RING_ERROR_SHIFT   4
#define DGN_IRQ_RING_DROP_SHIFT    5
#define DGN_IRQ_STREAM_GAP_SHIFT   6
#define DGN_IRQ_CMD_ERROR_SHIFT    7
#define DGN_IRQ_SRC_REFUSED_SHIFT  8
#define DGN_IRQ_READBACK_SHIFT     9
#define DGN_IRQ_MARKER_SHIFT       10
#define DGN_IRQ_HIST_SHIFT         11
#define DGN_IRQ_PPS_SHIFT          12
#define DGN_IRQ_LOSS_OF_LOCK_SHIFT 13
#define DGN_IRQ_BITS               14
#define DGN_IRQ_USED               0x3FFFu

#define DGN_IRQ_MEAS               (1u << DGN_IRQ_MEAS_SHIFT)
#define DGN_IRQ_SYM                (1u << DGN_IRQ_SYM_SHIFT)
#define DGN_IRQ_ACQ                (1u << DGN_IRQ_ACQ_SHIFT)
#define DGN_IRQ_OVERRUN            (1u << DGN_IRQ_OVERRUN_SHIFT)
#define DGN_IRQ_RING_ERROR         (1u << DGN_IRQ_RING_ERROR_SHIFT)
#define DGN_IRQ_RING_DROP          (1u << DGN_IRQ_RING_DROP_SHIFT)
#define DGN_IRQ_STREAM_GAP         (1u << DGN_IRQ_STREAM_GAP_SHIFT)
#define DGN_IRQ_CMD_ERROR          (1u << DGN_IRQ_CMD_ERROR_SHIFT)
#define DGN_IRQ_SRC_REFUSED        (1u << DGN_IRQ_SRC_REFUSED_SHIFT)
#define DGN_IRQ_READBACK           (1u << DGN_IRQ_READBACK_SHIFT)
#define DGN_IRQ_MARKER             (1u << DGN_IRQ_MARKER_SHIFT)
#define DGN_IRQ_HIST               (1u << DGN_IRQ_HIST_SHIFT)
#define DGN_IRQ_PPS                (1u << DGN_IRQ_PPS_SHIFT)
#define DGN_IRQ_LOSS_OF_LOCK       (1u << DGN_IRQ_LOSS_OF_LOCK_SHIFT)
#define DGN_IRQ_ALL                DGN_IRQ_USED

/* -----------------------------------------------------------------------------
 * Streams
 * -------------------------------------------------------------------------- */
#define DGN_REG_STREAM0            0x00100u
#define DGN_STREAM_STRIDE          0x00020u
#define DGN_S_CTRL                 0x00000u
#define DGN_S_MIX_RATE             0x00004u
#define DGN_S_MIX_PHASE            0x00008u
#define DGN_S_START_LO             0x0000Cu
#define DGN_S_START_HI             0x00010u
#define DGN_S_BLOCK                0x00014u
#define DGN_S_STATUS               0x00018u

#define DGN_STREAM_REG(stream, reg) (DGN_REG_STREAM0 + DGN_STREAM_STRIDE * (stream) + (reg))

/* S_CTRL and S_STATUS, not covered by the package comparison */
#define DGN_S_CTRL_ENABLE_MASK     0x1u
#define DGN_S_CTRL_MIX_EN_MASK     0x2u
#define DGN_S_CTRL_DECIM_SHIFT     2
#define DGN_S_CTRL_DECIM_MASK      (0x3u << DGN_S_CTRL_DECIM_SHIFT)
#define DGN_S_CTRL_SHIFT_SHIFT     4
#define DGN_S_CTRL_SHIFT_MASK      (0xFu << DGN_S_CTRL_SHIFT_SHIFT)
#define DGN_S_STATUS_RUNNING_MASK  0x1u

/* -----------------------------------------------------------------------------
 * Record rings
 * -------------------------------------------------------------------------- */
#define DGN_REG_RING0              0x00200u
#define DGN_RING_STRIDE            0x00040u
#define DGN_R_BASE_LO              0x00000u
#define DGN_R_BASE_HI              0x00004u
#define DGN_R_SIZE_LOG2            0x00008u
#define DGN_R_CTRL                 0x0000Cu
#define DGN_R_PI                   0x00010u
#define DGN_R_CI                   0x00014u
#define DGN_R_WB_LO                0x00018u
#define DGN_R_WB_HI                0x0001Cu
#define DGN_R_STATUS               0x00020u
#define DGN_R_DROPS                0x00024u

#define DGN_RING_REG(ring, reg)    (DGN_REG_RING0 + DGN_RING_STRIDE * (ring) + (reg))

/* Ring numbers */
#define DGN_RING_MEAS              0
#define DGN_RING_SYM               1
#define DGN_RING_ACQ               2

/* R_CTRL, not covered by the package comparison */
#define DGN_R_CTRL_ENABLE_MASK     0x1u
#define DGN_R_CTRL_WB_ENABLE_MASK  0x2u

/* R_STATUS, read only */
#define DGN_R_STATUS_HALTED_SHIFT  0
#define DGN_R_STATUS_HALTED_MASK   (1u << DGN_R_STATUS_HALTED_SHIFT)
#define DGN_R_STATUS_FULL_SHIFT    1
#define DGN_R_STATUS_FULL_MASK     (1u << DGN_R_STATUS_FULL_SHIFT)
#define DGN_R_STATUS_RESP_SHIFT    2
#define DGN_R_STATUS_RESP_MASK     (0x3u << DGN_R_STATUS_RESP_SHIFT)
#define DGN_R_STATUS_IDLE_SHIFT    4
#define DGN_R_STATUS_IDLE_MASK     (1u << DGN_R_STATUS_IDLE_SHIFT)

/* -----------------------------------------------------------------------------
 * Time base
 * -------------------------------------------------------------------------- */
#define DGN_REG_TB_CTRL            0x00300u
#define DGN_REG_TICK_PERIOD        0x00304u
#define DGN_REG_TICK_PHASE_LO      0x00308u
#define DGN_REG_TICK_PHASE_HI      0x0030Cu
#define DGN_REG_MARKED_LO          0x00310u
#define DGN_REG_MARKED_HI          0x00314u
#define DGN_REG_MARKED_NUM         0x00318u

/* TB_CTRL, not covered by the package comparison */
#define DGN_TB_CTRL_ENABLE_MASK    0x1u

/* -----------------------------------------------------------------------------
 * 1PPS
 * -------------------------------------------------------------------------- */
#define DGN_REG_PPS_CTRL           0x00340u
#define DGN_REG_PPS_PERIOD         0x00344u
#define DGN_REG_PPS_WIDTH          0x00348u
#define DGN_REG_PPS_PHASE_LO       0x0034Cu
#define DGN_REG_PPS_PHASE_HI       0x00350u
#define DGN_REG_PPS_INDEX_LO       0x00354u
#define DGN_REG_PPS_INDEX_HI       0x00358u
#define DGN_REG_PPS_STATUS         0x0035Cu

#define DGN_PPS_CTRL_ENABLE_SHIFT   0
#define DGN_PPS_CTRL_ENABLE_MASK    (1u << DGN_PPS_CTRL_ENABLE_SHIFT)
#define DGN_PPS_STATUS_MISSED_SHIFT 16
#define DGN_PPS_STATUS_MISSED_MASK  (1u << DGN_PPS_STATUS_MISSED_SHIFT)
#define DGN_PPS_STATUS_COUNT_MASK   0xFFFFu   /* not covered by the package comparison */
#define DGN_PPS_WIDTH_MASK          0xFFFFFFu /* not covered by the package comparison */

/* -----------------------------------------------------------------------------
 * Channel commands
 * -------------------------------------------------------------------------- */
#define DGN_REG_SHADOW0            0x00400u
#define DGN_REG_CMD                0x00480u
#define DGN_REG_CMDQ_STATUS        0x00484u
#define DGN_REG_RB_STATUS          0x00490u
#define DGN_REG_RB0                0x004A0u
#define DGN_RB_WORDS               16
#define DGN_REG_CH_STATUS0         0x00800u

#define DGN_SHADOW(word)           (DGN_REG_SHADOW0 + 4u * (word))
#define DGN_RB(word)               (DGN_REG_RB0 + 4u * (word))
#define DGN_CH_STATUS(channel)     (DGN_REG_CH_STATUS0 + 4u * (channel))

/* Command opcodes, of which 0 and 6 to 15 are refused */
#define DGN_CMD_INVALID            0
#define DGN_CMD_CONFIGURE          1
#define DGN_CMD_START              2
#define DGN_CMD_STOP               3
#define DGN_CMD_NCO_WRITE          4
#define DGN_CMD_READBACK           5

/* CMD, CMDQ_STATUS, RB_STATUS and CH_STATUS, not covered by the package
 * comparison */
#define DGN_CMD_OP_SHIFT           0
#define DGN_CMD_OP_MASK            (0xFu << DGN_CMD_OP_SHIFT)
#define DGN_CMD_CHANNEL_SHIFT      8
#define DGN_CMD_CHANNEL_MASK       (0x7Fu << DGN_CMD_CHANNEL_SHIFT)
#define DGN_CMD_START_AT_BLOCK     (1u << 16)
#define DGN_CMD_WORD(op, channel) \
  ((((unsigned)(op)) << DGN_CMD_OP_SHIFT) | (((unsigned)(channel)) << DGN_CMD_CHANNEL_SHIFT))

#define DGN_CMDQ_STATUS_WAITING_MASK 0xFu
#define DGN_CMDQ_STATUS_EMPTY_MASK   (1u << 8)
#define DGN_RB_STATUS_VALID_MASK     0x1u
#define DGN_RB_STATUS_CHANNEL_SHIFT  8
#define DGN_RB_STATUS_CHANNEL_MASK   (0x7Fu << DGN_RB_STATUS_CHANNEL_SHIFT)
#define DGN_CH_STATUS_ACTIVE_MASK     0x1u
#define DGN_CH_STATUS_CONFIGURED_MASK 0x2u
#define DGN_CH_STATUS_OVERRUN_MASK    0x4u
#define DGN_CH_STATUS_LOL_MASK        0x8u
#define DGN_CH_STATUS_SESSION_SHIFT   8
#define DGN_CH_STATUS_SESSION_MASK    (0xFFu << DGN_CH_STATUS_SESSION_SHIFT)
#define DGN_CH_STATUS_GEN_SHIFT       16
#define DGN_CH_STATUS_GEN_MASK        (0xFFu << DGN_CH_STATUS_GEN_SHIFT)

/* Shadow word indices */
#define DGN_SHADOW_WORDS           32
#define DGN_CMDQ_DEPTH             8
#define DGN_SH_CFG0                0
#define DGN_SH_CFG1                1
#define DGN_SH_SPACING             2
#define DGN_SH_C0_LFSR_CFG         3
#define DGN_SH_C0_B_TAPS           4
#define DGN_SH_C0_INIT             5
#define DGN_SH_C1_LFSR_CFG         6
#define DGN_SH_C1_B_TAPS           7
#define DGN_SH_C1_INIT             8
#define DGN_SH_MEM_BASE            9
#define DGN_SH_C0_SEC              10
#define DGN_SH_C1_SEC              11
#define DGN_SH_CARR_RATE           12
#define DGN_SH_CARR_PHASE          13
#define DGN_SH_CODE_RATE           14
#define DGN_SH_CODE_FRAC           15
#define DGN_SH_CODE_POS            16
#define DGN_SH_CODE_POS1           17
#define DGN_SH_START_BLOCK         18
#define DGN_SH_C0_STATE            19
#define DGN_SH_C1_STATE            20
#define DGN_SH_LOOP0               21
#define DGN_SH_LOOP_LAST           31

/* -----------------------------------------------------------------------------
 * Pulse blanking, 0x10 apart per stream
 * -------------------------------------------------------------------------- */
#define DGN_REG_BLANK0             0x00C00u
#define DGN_BLANK_STRIDE           0x00010u
#define DGN_B_CTRL                 0x00000u
#define DGN_B_EXT                  0x00004u
#define DGN_B_COUNT                0x00008u

#define DGN_BLANK_REG(stream, reg) (DGN_REG_BLANK0 + DGN_BLANK_STRIDE * (stream) + (reg))

#define DGN_B_CTRL_ENABLE_SHIFT    0
#define DGN_B_CTRL_ENABLE_MASK     (1u << DGN_B_CTRL_ENABLE_SHIFT)
#define DGN_B_CTRL_THRESHOLD_SHIFT 8
#define DGN_B_CTRL_THRESHOLD_MASK  (0xFu << DGN_B_CTRL_THRESHOLD_SHIFT)
#define DGN_B_EXT_PRE_SHIFT        0
#define DGN_B_EXT_PRE_MASK         (0xFu << DGN_B_EXT_PRE_SHIFT)
#define DGN_B_EXT_POST_SHIFT       16
#define DGN_B_EXT_POST_MASK        (0xFFFFu << DGN_B_EXT_POST_SHIFT)

/* -----------------------------------------------------------------------------
 * Bit histograms, 0x40 apart per stream. Counts by magnitude m of the raw
 * code (x for x >= 0, -1 - x for x < 0), two 16-bit counts per word.
 * -------------------------------------------------------------------------- */
#define DGN_REG_HIST0              0x00D00u
#define DGN_HIST_STRIDE            0x00040u
#define DGN_H_CTRL                 0x00000u
#define DGN_H_STATUS               0x00004u
#define DGN_H_START                0x00008u
#define DGN_H_NEG                  0x0000Cu
#define DGN_H_I0                   0x00010u
#define DGN_H_Q0                   0x00020u

#define DGN_HIST_REG(stream, reg)  (DGN_REG_HIST0 + DGN_HIST_STRIDE * (stream) + (reg))
#define DGN_HIST_I(stream, m)      (DGN_HIST_REG(stream, DGN_H_I0) + 4u * ((m) / 2u))
#define DGN_HIST_Q(stream, m)      (DGN_HIST_REG(stream, DGN_H_Q0) + 4u * ((m) / 2u))
#define DGN_HIST_SHIFT_OF(m)       (16u * ((m) & 1u))

#define DGN_H_CTRL_ENABLE_SHIFT    0
#define DGN_H_CTRL_ENABLE_MASK     (1u << DGN_H_CTRL_ENABLE_SHIFT)
#define DGN_H_CTRL_LENGTH_SHIFT    16
#define DGN_H_CTRL_LENGTH_MASK     (0xFFFFu << DGN_H_CTRL_LENGTH_SHIFT)
#define DGN_H_STATUS_VALID_SHIFT   16
#define DGN_H_STATUS_VALID_MASK    (1u << DGN_H_STATUS_VALID_SHIFT)
#define DGN_H_STATUS_WINDOWS_MASK  0xFFFFu  /* not covered by the package comparison */

/* -----------------------------------------------------------------------------
 * Acquisition register window, served by the acquisition unit
 * -------------------------------------------------------------------------- */
#define DGN_REG_ACQ_WIN            0x01000u
#define DGN_ACQ_WIN_BYTES          0x01000u

/* -----------------------------------------------------------------------------
 * Code memory window, 32-bit halves of 64-bit words
 * -------------------------------------------------------------------------- */
#define DGN_REG_CODEMEM            0x80000u
#define DGN_CODEMEM_BYTES          0x20000u

/* -----------------------------------------------------------------------------
 * Records
 * -------------------------------------------------------------------------- */
#define DGN_REC_BYTES              64

#define DGN_REC_MEAS               0x01
#define DGN_REC_MARKER             0x02
#define DGN_REC_SYMBOL             0x03
#define DGN_REC_SEARCH             0x04
#define DGN_REC_VERIFY             0x05
#define DGN_REC_ERROR              0x06

#define DGN_ERR_OVERRUN_DISPATCH   0x01
#define DGN_ERR_OVERRUN_READ       0x02
#define DGN_ERR_CMD_REFUSED        0x03

#endif /* DGN_REGS_H */
