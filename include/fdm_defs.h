/* Fafnir-DMA definitions for software beside the generated register header (fdm_regs.h,
 * fdm_regs_min.h): state and halt-cause codes, the ring entry layout, ingress flags. */
#ifndef FDM_DEFS_H
#define FDM_DEFS_H

#define FDM_WB_ADDR_BITS 12u
#define FDM_ID_VALUE     0x46444d41u /* "FDMA" */

/* STATUS.state */
#define FDM_ST_DISABLED 0u
#define FDM_ST_RUNNING  1u
#define FDM_ST_PAUSED   2u
#define FDM_ST_HALTED   3u
#define FDM_ST_DRAINING 4u

/* STATUS.cause; the first one sticks until the next start */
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

/* IRQ_STATUS / IRQ_ENABLE bit of channel ch */
#define FDM_IRQ_CPL(ch) (1u << (ch))
#define FDM_IRQ_ERR(ch) (1u << (16u + (ch)))

/* Descriptor and completion record, 16 bytes per ring entry, little endian */
#define FDM_DESC_BYTES    16u
#define FDM_DESC_ADDR     0x0u /* buffer address / record: time stamp */
#define FDM_DESC_LEN      0x8u /* buffer length / record: bytes written */
#define FDM_DESC_CTRL     0xcu /* OWN / record: DONE and ingress flags */
#define FDM_DESC_OWN_BIT  31u
#define FDM_REC_DONE_BIT  30u
#define FDM_FLAG_PROTO    (1u << 0)
#define FDM_FLAG_KEEP     (1u << 1)
#define FDM_FLAG_TRUNC    (1u << 2)
#define FDM_FLAG_NO_TLAST (1u << 3)

#endif /* FDM_DEFS_H */
