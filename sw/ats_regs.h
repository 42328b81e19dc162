/* Antsirabe-PPS register map */

#ifndef ATS_REGS_H
#define ATS_REGS_H

#include <stdint.h>

/* Common registers */
#define ATS_ID                 0x000u
#define ATS_PARAMS             0x004u
#define ATS_CTRL               0x008u
#define ATS_STATUS             0x00Cu
#define ATS_ERR_STATUS         0x010u
#define ATS_ERR_ENABLE         0x014u
#define ATS_NODE_ID            0x020u
#define ATS_LINK_ENABLE_LO     0x024u
#define ATS_LINK_ENABLE_HI     0x028u
#define ATS_LINK_CFG           0x02Cu
#define ATS_REFRESH            0x030u
#define ATS_LINK_STATE(n)      (0x040u + 4u * (uint32_t)(n))
#define ATS_TBL_ADDR           0x200u
#define ATS_TBL_WDATA0         0x204u
#define ATS_TBL_WDATA1         0x208u
#define ATS_TBL_CMD            0x20Cu
#define ATS_TBL_STATUS         0x210u
#define ATS_TBL_RDATA0         0x214u
#define ATS_TBL_RDATA1         0x218u

/* Fields */
#define ATS_ID_MAGIC           0x4154u
#define ATS_ID_VARIANT_FI      1u
#define ATS_ID_VARIANT_PE      2u
#define ATS_CTRL_ENABLE        (1u << 0)
#define ATS_STATUS_INIT_DONE   (1u << 0)
#define ATS_LINK_CFG_CHECK_PEER (1u << 0)
#define ATS_LINK_CFG_CRC_LIMIT(v)  (((uint32_t)(v) & 0xFFu) << 8)
#define ATS_LINK_CFG_CRC_WINDOW(v) (((uint32_t)(v) & 0xFFFFu) << 16)
#define ATS_LINK_STATE_DOWN    0u
#define ATS_LINK_STATE_TRAINING 1u
#define ATS_LINK_STATE_UP      2u
#define ATS_TBL_ADDR_INDEX(i)  ((uint32_t)(i) & 0xFFFFu)
#define ATS_TBL_ADDR_TABLE(t)  (((uint32_t)(t) & 0xFu) << 16)
#define ATS_TBL_ROUTE          0u
#define ATS_TBL_GROUP          1u
#define ATS_TBL_SOURCE_WEIGHT  2u
#define ATS_TBL_CMD_WRITE      (1u << 0)
#define ATS_TBL_CMD_READ       (1u << 1)
#define ATS_TBL_STATUS_BUSY    (1u << 0)
#define ATS_TBL_STATUS_ERROR   (1u << 1)
#define ATS_ROUTE_VALID        (1u << 31)

/* Error status bits */
#define ATS_ERR_PKT_DROP       (1u << 0)
#define ATS_ERR_HDR_DROP       (1u << 0)
#define ATS_ERR_LINK_DOWN      (1u << 1)
#define ATS_ERR_CRC            (1u << 2)
#define ATS_ERR_ENTRY_DROP     (1u << 3)
#define ATS_ERR_CELL_LOST      (1u << 4)
#define ATS_ERR_BUFFER_FULL    (1u << 4)
#define ATS_ERR_QUIET_DROP     (1u << 5)
#define ATS_ERR_ROUTE_DOWN     (1u << 5)
#define ATS_ERR_TABLE          (1u << 6)

/* FI registers */
#define ATS_FI_SEG_LEN         0x100u
#define ATS_FI_IDLE_CLOSE      0x104u
#define ATS_FI_VOQ_ALPHA       0x108u
#define ATS_FI_CLASS_THRESHOLD(c) (0x110u + 4u * (uint32_t)(c))
#define ATS_FI_SCHED_WEIGHT(c) (0x130u + 4u * (uint32_t)(c))
#define ATS_FI_REQUEST_WINDOW  0x148u
#define ATS_FI_GRANT_LIFETIME  0x14Cu
#define ATS_FI_CREDIT_POOL     0x150u
#define ATS_FI_TOTAL_LIMIT     0x154u
#define ATS_FI_SOURCE_CAP      0x158u
#define ATS_FI_CLASS_LIMIT(c)  (0x160u + 4u * (uint32_t)(c))
#define ATS_FI_LOSS_TIMEOUT    0x180u
#define ATS_FI_MCAST_TIMEOUT   0x184u
#define ATS_FI_PORT_MAP        0x188u
#define ATS_FI_EGRESS_WEIGHT(c) (0x190u + 4u * (uint32_t)(c))
#define ATS_FI_MCAST_PAUSE     0x1A8u
#define ATS_FI_MCAST_RESUME    0x1ACu
#define ATS_FI_EPOCH_MIN       0x1B0u
#define ATS_FI_QUIET_TIME      0x1B4u
#define ATS_FI_STOP_MARGIN     0x1B8u
#define ATS_FI_STOP_HYSTERESIS 0x1BCu
#define ATS_FI_MCAST_TOTAL_PAUSE  0x1C0u
#define ATS_FI_MCAST_TOTAL_RESUME 0x1C4u

/* PE registers */
#define ATS_PE_OUT_WEIGHT(c)   (0x100u + 4u * (uint32_t)(c))
#define ATS_PE_ALPHA           0x118u
#define ATS_PE_MCAST_CAP       0x11Cu

/* Counters */
#define ATS_PKT_DROP           0x300u
#define ATS_HDR_DROP           0x304u
#define ATS_ENTRY_DROP         0x308u
#define ATS_LINK_CELLS_TX(i)   (0x400u + 16u * (uint32_t)(i))
#define ATS_LINK_CELLS_RX(i)   (0x404u + 16u * (uint32_t)(i))
#define ATS_LINK_CRC_ERR(i)    (0x408u + 16u * (uint32_t)(i))
#define ATS_LINK_DOWN(i)       (0x40Cu + 16u * (uint32_t)(i))

#endif
