/* Lancers-LSU error log registers on the APB port. */
#ifndef LCR_ERRLOG_REGS_H
#define LCR_ERRLOG_REGS_H

/* Offsets */
#define LCR_ERRLOG_ID          0x000u
#define LCR_ERRLOG_CTRL        0x004u
#define LCR_ERRLOG_STATUS      0x008u
#define LCR_ERRLOG_CE_COUNT    0x00Cu
#define LCR_ERRLOG_UE_COUNT    0x010u
#define LCR_ERRLOG_CE_INFO     0x014u
#define LCR_ERRLOG_CE_ADDR_LO  0x018u
#define LCR_ERRLOG_CE_ADDR_HI  0x01Cu
#define LCR_ERRLOG_UE_INFO     0x020u
#define LCR_ERRLOG_UE_ADDR_LO  0x024u
#define LCR_ERRLOG_UE_ADDR_HI  0x028u

/* ID value */
#define LCR_ERRLOG_ID_VALUE    0x4C435201u

/* CTRL */
#define LCR_ERRLOG_CTRL_IRQ_EN        (1u << 0)

/* STATUS, write 1 to clear */
#define LCR_ERRLOG_STATUS_CE_VALID    (1u << 0)
#define LCR_ERRLOG_STATUS_UE_VALID    (1u << 1)
#define LCR_ERRLOG_STATUS_IRQ         (1u << 2)

/* CE_INFO and UE_INFO */
#define LCR_ERRLOG_INFO_SYNDROME_MASK 0x000000FFu
#define LCR_ERRLOG_INFO_SOURCE_SHIFT  8u
#define LCR_ERRLOG_INFO_SOURCE_MASK   0x00000F00u

/* Event sources */
#define LCR_ERRLOG_SRC_LOAD           0u
#define LCR_ERRLOG_SRC_DRAIN          1u
#define LCR_ERRLOG_SRC_PROBE_EVICT    2u
#define LCR_ERRLOG_SRC_TAG            3u

/* ADDR_HI holds PA bits 55:32 */
#define LCR_ERRLOG_ADDR_HI_MASK       0x00FFFFFFu

#endif
