/* Ackee-PDC register map */
#ifndef AK_PDC_REGS_H
#define AK_PDC_REGS_H

/* Identification and control */
#define AK_REG_ID                0x0000u
#define AK_REG_VERSION           0x0004u
#define AK_REG_CTRL              0x0008u
#define AK_REG_STATUS            0x000Cu
#define AK_REG_LINK_ENABLE       0x0010u
#define AK_REG_LINK_FORMAT       0x0014u
#define AK_REG_HIT_MODE          0x0018u
#define AK_REG_WINDOW            0x001Cu
#define AK_REG_LATENCY           0x0020u
#define AK_REG_MRG_BUSY_THRESH   0x0024u
#define AK_REG_L1_BUSY_THRESH    0x0028u
#define AK_REG_STARVE_LIMIT      0x002Cu
#define AK_REG_MON_PERIOD        0x0030u
#define AK_REG_SCRUB             0x0034u
#define AK_REG_XLT_SWAP_CN       0x0038u
#define AK_REG_CROSSING          0x003Cu
#define AK_REG_IRQ_STATUS        0x0040u
#define AK_REG_IRQ_ENABLE        0x0044u
#define AK_REG_ERRLOG0           0x0048u
#define AK_REG_ERRLOG1           0x004Cu
#define AK_REG_ERRLOG_STATUS     0x0050u
#define AK_REG_STORE_USED        0x0054u
#define AK_REG_STORE_PEAK        0x0058u
#define AK_REG_RETIRED           0x005Cu
#define AK_REG_TMR_ERRORS        0x0060u
#define AK_REG_HMAP_STATUS       0x0064u

/* Counters */
#define AK_REG_FLAG_COUNT(i)     (0x0100u + 4u * (i))
#define AK_REG_LATE_HITS         0x0140u
#define AK_REG_FULL_DROPS        0x0144u
#define AK_REG_ECC_CORRECTED     0x0148u
#define AK_REG_ECC_UNCORRECTABLE 0x014Cu
#define AK_REG_ACCEPTS           0x0150u
#define AK_REG_EVENTS            0x0154u
#define AK_REG_HMAP_DROPS        0x0158u
#define AK_REG_SWEEP_DISCARDS    0x015Cu
#define AK_REG_MASKED_HITS       0x0160u
#define AK_REG_CLUSTERS          0x0164u
#define AK_REG_CLOSED            0x0168u
#define AK_REG_ACCEPTS_LOST      0x016Cu
#define AK_REG_LINK(l, off)      (0x0200u + 0x20u * (l) + (off))

/* Per-link counter offsets */
#define AK_LREG_WORDS            0x00u
#define AK_LREG_FRAMES           0x04u
#define AK_LREG_CRC              0x08u
#define AK_LREG_ALIGN            0x0Cu
#define AK_LREG_OVERFLOW         0x10u
#define AK_LREG_LONG             0x14u
#define AK_LREG_MALFORMED        0x18u
#define AK_LREG_TIMESTAMP        0x1Cu

/* Table access */
#define AK_REG_TBL_ADDR          0x0800u
#define AK_REG_TBL_WDATA_LO      0x0804u
#define AK_REG_TBL_WDATA_HI      0x0808u
#define AK_REG_TBL_RDATA_LO      0x080Cu
#define AK_REG_TBL_RDATA_HI      0x0810u
#define AK_REG_TBL_STATUS        0x0814u
#define AK_TBL_ADDR(table, index) (((unsigned)(table) << 28) | ((index) & 0xFFFFFFu))
#define AK_TBL_XLT_SHADOW        0u
#define AK_TBL_XLT_ACTIVE        1u
#define AK_TBL_MASK              2u
#define AK_TBL_HMAP              3u
#define AK_TBL_DESC              4u

/* Field values */
#define AK_ID_VALUE              0x414B5044u
#define AK_VERSION_VALUE         0x00010000u
#define AK_CTRL_RESYNC           (1u << 0)
#define AK_CTRL_SWAP             (1u << 1)
#define AK_CTRL_ERRLOG_CLEAR     (1u << 2)
#define AK_CTRL_COUNTER_CLEAR    (1u << 3)
#define AK_STATUS_READY          (1u << 0)
#define AK_STATUS_RESYNC_BUSY    (1u << 1)
#define AK_STATUS_SWAP_PENDING   (1u << 2)
#define AK_STATUS_BUSY           (1u << 3)
#define AK_STATUS_MRG_BUSY       (1u << 4)
#define AK_STATUS_L1_BUSY        (1u << 5)
#define AK_STATUS_ERRLOG_NONEMPTY (1u << 6)
#define AK_STATUS_RETIRED        (1u << 7)
#define AK_STATUS_RESYNC_WAIT_MARK (1u << 8)
#define AK_IRQ_ERRLOG            (1u << 0)
#define AK_IRQ_COUNTER           (1u << 1)
#define AK_IRQ_RETIRED           (1u << 2)
#define AK_IRQ_RESYNC_DONE       (1u << 3)
#define AK_IRQ_SWAP_DONE         (1u << 4)
#define AK_IRQ_TMR               (1u << 5)

#endif
