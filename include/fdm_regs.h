/* Fafnir-DMA register map for software: byte offsets on the 32-bit Wishbone port,
 * fields, encodings and reset values. Mirrors the register map in fdm_pkg. */
#ifndef FDM_REGS_H
#define FDM_REGS_H

#define FDM_WB_ADDR_BITS 12u
#define FDM_ID_VALUE     0x46444d41u /* "FDMA" */
#define FDM_VERSION      0x00010000u

/* Global page */
#define FDM_REG_ID         0x000u /* RO */
#define FDM_REG_VERSION    0x004u /* RO */
#define FDM_REG_CAPS0      0x008u /* RO */
#define FDM_REG_CAPS1      0x00cu /* RO */
#define FDM_REG_IRQ_STATUS 0x010u /* W1C */
#define FDM_REG_IRQ_ENABLE 0x014u
#define FDM_REG_TIME_PRE   0x018u /* one tick every TIME_PRE + 1 control clocks */
#define FDM_REG_GLB_ERR    0x01cu /* RO, sticky until the block reset */

/* CAPS0 / CAPS1 fields */
#define FDM_CAPS0_CHANNELS_LSB   0u
#define FDM_CAPS0_BEAT_BYTES_LSB 8u
#define FDM_CAPS0_ADDR_BITS_LSB  16u
#define FDM_CAPS0_WR_SLOTS_LSB   24u
#define FDM_CAPS0_FIELD_MASK     0xffu
#define FDM_CAPS1_MAX_BURST_LSB  0u  /* MAX_BURST limit, bytes */
#define FDM_CAPS1_RUNT_MIN_LSB   16u /* RUNT_MIN limit, bytes */
#define FDM_CAPS1_FIELD_MASK     0xffffu

/* IRQ_STATUS / IRQ_ENABLE bits */
#define FDM_IRQ_CPL_LSB 0u
#define FDM_IRQ_ERR_LSB 16u
#define FDM_IRQ_CPL(ch) (1u << (FDM_IRQ_CPL_LSB + (ch)))
#define FDM_IRQ_ERR(ch) (1u << (FDM_IRQ_ERR_LSB + (ch)))

/* GLB_ERR bits */
#define FDM_GLB_ERR_UNEXP_B_BIT 0u
#define FDM_GLB_ERR_UNEXP_R_BIT 1u

/* Channel pages */
#define FDM_CH_BASE          0x100u
#define FDM_CH_STRIDE        0x080u
#define FDM_CH_REG(ch, off)  (FDM_CH_BASE + FDM_CH_STRIDE * (ch) + (off))

#define FDM_CH_CTRL              0x00u
#define FDM_CH_STATUS            0x04u /* RO */
#define FDM_CH_ERR_INDEX         0x08u /* RO */
#define FDM_CH_RING_BASE_LO      0x0cu /* writable while DISABLED, 16-byte aligned */
#define FDM_CH_RING_BASE_HI      0x10u /* writable while DISABLED */
#define FDM_CH_RING_LOG2         0x14u /* writable while DISABLED, 1..15 */
#define FDM_CH_TAIL              0x18u
#define FDM_CH_HEAD              0x1cu /* RO */
#define FDM_CH_RUNT_MIN          0x20u /* bytes, saturating */
#define FDM_CH_IDLE_GAP          0x24u /* stream cycles, 0 = off */
#define FDM_CH_MAX_BURST         0x28u /* bytes, saturating, whole beats */
#define FDM_CH_IRQ_COUNT         0x2cu /* completions, 0 = off */
#define FDM_CH_IRQ_TIME          0x30u /* ticks, 0 = off */
#define FDM_CH_CNT_PROTO         0x34u /* RO counters, 32-bit wrapping */
#define FDM_CH_CNT_KEEP          0x38u
#define FDM_CH_CNT_TRUNC         0x3cu
#define FDM_CH_CNT_NO_TLAST      0x40u
#define FDM_CH_CNT_DROP_NODESC   0x44u
#define FDM_CH_CNT_DROP_RUNT     0x48u
#define FDM_CH_CNT_DROP_BEHIND   0x4cu /* no token while descriptors were posted */

/* CTRL fields */
#define FDM_CTRL_ENABLE_BIT  0u
#define FDM_CTRL_STALL_BIT   1u /* 1: stall, 0: drop when no descriptor */
#define FDM_CTRL_SR_BIT      2u /* write 1: soft reset; reads 1 until done */
#define FDM_CTRL_WEIGHT_LSB  8u
#define FDM_CTRL_WEIGHT_MASK (0xfu << FDM_CTRL_WEIGHT_LSB) /* 1..15 */
#define FDM_CTRL_ENABLE      (1u << FDM_CTRL_ENABLE_BIT)
#define FDM_CTRL_STALL       (1u << FDM_CTRL_STALL_BIT)
#define FDM_CTRL_SR          (1u << FDM_CTRL_SR_BIT)

/* STATUS fields */
#define FDM_STATUS_STATE_LSB  0u
#define FDM_STATUS_STATE_MASK (0x7u << FDM_STATUS_STATE_LSB)
#define FDM_STATUS_CAUSE_LSB  8u
#define FDM_STATUS_CAUSE_MASK (0xfu << FDM_STATUS_CAUSE_LSB)

/* Channel states */
#define FDM_ST_DISABLED 0u
#define FDM_ST_RUNNING  1u
#define FDM_ST_PAUSED   2u
#define FDM_ST_HALTED   3u
#define FDM_ST_DRAINING 4u

/* Halt causes; the first one sticks until the next start */
#define FDM_CAUSE_NONE          0u
#define FDM_CAUSE_DATA_SLVERR   1u
#define FDM_CAUSE_DATA_DECERR   2u
#define FDM_CAUSE_REC_SLVERR    3u
#define FDM_CAUSE_REC_DECERR    4u
#define FDM_CAUSE_RD_SLVERR     5u
#define FDM_CAUSE_RD_DECERR     6u
#define FDM_CAUSE_RD_LAST       7u
#define FDM_CAUSE_DESC_UNOWNED  8u
#define FDM_CAUSE_DESC_ZERO_LEN 9u
#define FDM_CAUSE_DESC_ALIGN    10u
#define FDM_CAUSE_DESC_RANGE    11u
#define FDM_CAUSE_RING_OVERRUN  12u

#define FDM_MAX_RING_LOG2 15u

/* Descriptor and completion record, 16 bytes per ring entry */
#define FDM_DESC_BYTES     16u
#define FDM_DESC_ADDR      0x0u /* buffer address / record: time stamp */
#define FDM_DESC_LEN       0x8u /* buffer length / record: bytes written */
#define FDM_DESC_CTRL      0xcu /* OWN / record: DONE and ingress flags */
#define FDM_DESC_OWN_BIT   31u
#define FDM_REC_DONE_BIT   30u
#define FDM_FLAG_PROTO     (1u << 0)
#define FDM_FLAG_KEEP      (1u << 1)
#define FDM_FLAG_TRUNC     (1u << 2)
#define FDM_FLAG_NO_TLAST  (1u << 3)

/* Reset values */
#define FDM_DEF_MAX_BURST_BYTES 256u
#define FDM_DEF_WEIGHT          1u
#define FDM_DEF_RUNT_MIN        1u
#define FDM_DEF_IDLE_GAP        0u
#define FDM_DEF_RING_LOG2       1u
#define FDM_DEF_TIME_PRE        0u
#define FDM_DEF_IRQ_COUNT       0u
#define FDM_DEF_IRQ_TIME        0u

#endif /* FDM_REGS_H */
