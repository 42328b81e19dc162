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
#define ATS_ERR_CRC_LIMIT      (1u << 7)
#define ATS_ERR_MALFORMED      (1u << 8)
#define ATS_ERR_MCAST_ALLOWANCE (1u << 8)
#define ATS_ERR_REASM_TIMEOUT  (1u << 9)
#define ATS_ERR_MCAST_ROOM     (1u << 10)
#define ATS_ERR_PLANE_QUEUE    (1u << 11)
#define ATS_ERR_CREDIT         (1u << 12)
#define ATS_ERR_ALL_FI         0x1FFFu
#define ATS_ERR_ALL_PE         0x01FFu

/* FI registers */
#define ATS_FI_SEG_LEN         0x100u
#define ATS_FI_IDLE_CLOSE      0x104u
#define ATS_FI_VOQ_ALPHA       0x108u
#define ATS_FI_CLASS_THRESHOLD(c) (0x110u + 4u * (uint32_t)(c))
#define ATS_FI_SCHED_WEIGHT(c) (0x130u + 4u * (uint32_t)(c))
#define ATS_FI_REQUEST_WINDOW  0x148u
#define ATS_FI_GRANT_LIFETIME  0x14Cu
#define ATS_FI_CREDIT_POOL     0x150u /* cells per UP plane link, reset 44 */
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

/* Chip counters, 32 bits */
#define ATS_PKT_DROP           0x300u
#define ATS_HDR_DROP           0x304u
#define ATS_ENTRY_DROP         0x308u

/* Short link counters: low words of link fields 0, 1, 4 and 5 */
#define ATS_LINK_CELLS_TX(i)   (0x400u + 16u * (uint32_t)(i))
#define ATS_LINK_CELLS_RX(i)   (0x404u + 16u * (uint32_t)(i))
#define ATS_LINK_CRC_ERR(i)    (0x408u + 16u * (uint32_t)(i))
#define ATS_LINK_DOWN(i)       (0x40Cu + 16u * (uint32_t)(i))

/* 64-bit counters: the low word at the address, the high word after it */
#define ATS_CNT_HIGH(addr)     ((addr) + 4u)
#define ATS_CNT_LINK(i, f)     (0x1000u + 128u * (uint32_t)(i) + 8u * (uint32_t)(f))
#define ATS_CNT_CLASS(c, f)    (0x3000u + 64u * (uint32_t)(c) + 8u * (uint32_t)(f))
#define ATS_CNT_HOST(p, f)     (0x3200u + 64u * (uint32_t)(p) + 8u * (uint32_t)(f))
#define ATS_CNT_VOQ_ENQ(q)     (0x8000u + 8u * (uint32_t)(q))
#define ATS_CNT_VOQ_DEQ(q)     (0xA000u + 8u * (uint32_t)(q))
#define ATS_CNT_VOQ_DROP(q)    (0xC000u + 8u * (uint32_t)(q))
#define ATS_CNT_OUT_CELLS(o, c)     (0x4000u + 64u * (uint32_t)(o) + 8u * (uint32_t)(c))
#define ATS_CNT_OUT_REFUSED(o, c)   (0x5000u + 64u * (uint32_t)(o) + 8u * (uint32_t)(c))
#define ATS_CNT_OUT_FULL_DROP(o, c) (0x6000u + 64u * (uint32_t)(o) + 8u * (uint32_t)(c))
#define ATS_VOQ_UNICAST(d, c)  (8u * (uint32_t)(d) + (uint32_t)(c))
#define ATS_VOQ_MULTICAST(c)   (512u + (uint32_t)(c))

/* Link fields */
#define ATS_LINK_F_CELLS_TX    0u
#define ATS_LINK_F_CELLS_RX    1u
#define ATS_LINK_F_BEATS_TX    2u
#define ATS_LINK_F_BEATS_RX    3u
#define ATS_LINK_F_CRC_ERR     4u
#define ATS_LINK_F_DOWN        5u
#define ATS_LINK_F_ENTRY_DROP  6u
#define ATS_LINK_F_HDR_DROP    7u
#define ATS_LINK_F_ELASTIC_DROP 8u
#define ATS_LINK_F_ROUTE_DOWN  9u
#define ATS_LINK_F_FULL_DROP   10u
#define ATS_LINK_F_MCAST_DROP  11u
#define ATS_LINK_F_PAUSE       12u

/* Class fields (FI) */
#define ATS_CLASS_F_CELLS      0u
#define ATS_CLASS_F_PACKETS    1u
#define ATS_CLASS_F_PAUSE      2u
#define ATS_CLASS_F_DISCARD    3u
#define ATS_CLASS_F_LOST       4u
#define ATS_CLASS_F_MCAST_DROP 5u

/* Host port fields (FI) */
#define ATS_HOST_F_PKTS_IN     0u
#define ATS_HOST_F_BYTES_IN    1u
#define ATS_HOST_F_PKTS_OUT    2u
#define ATS_HOST_F_BYTES_OUT   3u
#define ATS_HOST_F_DROP        4u
#define ATS_HOST_F_DROP_SHORT  5u
#define ATS_HOST_F_DROP_LONG   6u
#define ATS_HOST_F_DROP_MALFORMED 7u

#endif
