#ifndef MKC_IOCU_REGS_H
#define MKC_IOCU_REGS_H

#include <stdint.h>

/* Byte offsets from the APB base of the bridge. Every register is 32 bits wide. */

/* IDENTIFICATION */
#define MKC_IOCU_ID                          0x000u
#define MKC_IOCU_ID_VALUE                    0x4D4B4301u

#define MKC_IOCU_PARAM0                      0x004u
#define MKC_IOCU_PARAM0_NUM_WR_TRACKERS_MASK 0x000000FFu
#define MKC_IOCU_PARAM0_NUM_WR_TRACKERS_SHIFT 0
#define MKC_IOCU_PARAM0_NUM_RD_TRACKERS_MASK 0x0000FF00u
#define MKC_IOCU_PARAM0_NUM_RD_TRACKERS_SHIFT 8
#define MKC_IOCU_PARAM0_NUM_STREAMS_MASK     0x00FF0000u
#define MKC_IOCU_PARAM0_NUM_STREAMS_SHIFT    16
#define MKC_IOCU_PARAM0_NUM_SLICES_MASK      0xFF000000u
#define MKC_IOCU_PARAM0_NUM_SLICES_SHIFT     24

#define MKC_IOCU_PARAM1                      0x008u
#define MKC_IOCU_PARAM1_DATA_WIDTH_MASK      0x0000FFFFu
#define MKC_IOCU_PARAM1_DATA_WIDTH_SHIFT     0
#define MKC_IOCU_PARAM1_ADDR_WIDTH_MASK      0x00FF0000u
#define MKC_IOCU_PARAM1_ADDR_WIDTH_SHIFT     16
#define MKC_IOCU_PARAM1_ID_WIDTH_MASK        0xFF000000u
#define MKC_IOCU_PARAM1_ID_WIDTH_SHIFT       24

/* ERROR TYPES */
/* Used as the bit number in the interrupt registers, the TYPE field of LOG_HEAD0
   and the index of COUNTER. */
#define MKC_IOCU_ERR_WR_CMP_DATA             0u
#define MKC_IOCU_ERR_WR_CMP_NONDATA          1u
#define MKC_IOCU_ERR_WR_TIMEOUT              2u
#define MKC_IOCU_ERR_WBUF_DED                3u
#define MKC_IOCU_ERR_RD_DATA                 4u
#define MKC_IOCU_ERR_RD_POISON               5u
#define MKC_IOCU_ERR_RBUF_DED                6u
#define MKC_IOCU_ERR_RD_TIMEOUT              7u
#define MKC_IOCU_ERR_PROTOCOL                8u
#define MKC_IOCU_ERR_STREAM_RANGE            9u
#define MKC_IOCU_EVT_WBUF_SEC                10u
#define MKC_IOCU_EVT_RBUF_SEC                11u
#define MKC_IOCU_EVT_DEV_POISON              12u
#define MKC_IOCU_NUM_ERR_TYPES               13u

/* INTERRUPTS */
#define MKC_IOCU_INT_STATUS                  0x010u
#define MKC_IOCU_INT_MASK                    0x014u
#define MKC_IOCU_INT_CLEAR                   0x018u
#define MKC_IOCU_INT_ERR(type)               (1u << (type))
#define MKC_IOCU_INT_LOG_OVERFLOW            0x00008000u
#define MKC_IOCU_INT_ALL                     0x00009FFFu
#define MKC_IOCU_INT_MASK_RESET              0x00001C00u
#define MKC_IOCU_INT_MASK_WRITABLE           0x00009FFFu

/* ERROR LOG */
#define MKC_IOCU_LOG_STATUS                  0x020u
#define MKC_IOCU_LOG_STATUS_VALID_MASK       0x00000001u
#define MKC_IOCU_LOG_STATUS_VALID_SHIFT      0
#define MKC_IOCU_LOG_STATUS_LEVEL_MASK       0x0000FF00u
#define MKC_IOCU_LOG_STATUS_LEVEL_SHIFT      8

#define MKC_IOCU_LOG_HEAD0                   0x024u
#define MKC_IOCU_LOG_HEAD0_TYPE_MASK         0x0000000Fu
#define MKC_IOCU_LOG_HEAD0_TYPE_SHIFT        0
#define MKC_IOCU_LOG_HEAD0_STREAM_MASK       0x00001F00u
#define MKC_IOCU_LOG_HEAD0_STREAM_SHIFT      8
#define MKC_IOCU_LOG_HEAD0_TAG_VALID_MASK    0x00010000u
#define MKC_IOCU_LOG_HEAD0_TAG_VALID_SHIFT   16
#define MKC_IOCU_LOG_HEAD0_TAG_MASK          0xFF000000u
#define MKC_IOCU_LOG_HEAD0_TAG_SHIFT         24

/* The line address is the byte address shifted right by 6. */
#define MKC_IOCU_LOG_HEAD1                   0x028u
#define MKC_IOCU_LOG_HEAD2                   0x02Cu
#define MKC_IOCU_LOG_HEAD2_LINE_HIGH_MASK    0x000003FFu
#define MKC_IOCU_LOG_HEAD2_LINE_HIGH_SHIFT   0

#define MKC_IOCU_LOG_POP                     0x030u
#define MKC_IOCU_LOG_OVERFLOW                0x034u

/* ERROR COUNTERS */
#define MKC_IOCU_COUNTER_BASE                0x040u
#define MKC_IOCU_COUNTER(type)               (MKC_IOCU_COUNTER_BASE + 4u * (type))

/* STREAM REGISTERS */
/* Present for streams below PARAM0.NUM_STREAMS, other stream blocks answer with an error. */
#define MKC_IOCU_STREAM_BASE                 0x100u
#define MKC_IOCU_STREAM_STRIDE               0x20u
#define MKC_IOCU_STREAM_REG(s, offset) \
  (MKC_IOCU_STREAM_BASE + MKC_IOCU_STREAM_STRIDE * (s) + (offset))

#define MKC_IOCU_S_CTRL_OFFSET               0x00u
#define MKC_IOCU_S_TIMEOUT_OFFSET            0x04u
#define MKC_IOCU_S_STATUS_OFFSET             0x08u
#define MKC_IOCU_S_ERR_COUNT_OFFSET          0x0Cu
#define MKC_IOCU_S_CMD_OFFSET                0x10u

#define MKC_IOCU_S_CTRL(s)                   MKC_IOCU_STREAM_REG(s, MKC_IOCU_S_CTRL_OFFSET)
#define MKC_IOCU_S_CTRL_LATE_B_MASK          0x00000001u
#define MKC_IOCU_S_CTRL_LATE_B_SHIFT         0
#define MKC_IOCU_S_CTRL_RESET                0x00000000u

/* One tick is 256 cycles, and 0 turns the timeout off. */
#define MKC_IOCU_S_TIMEOUT(s)                MKC_IOCU_STREAM_REG(s, MKC_IOCU_S_TIMEOUT_OFFSET)
#define MKC_IOCU_S_TIMEOUT_TICKS_MASK        0x0000FFFFu
#define MKC_IOCU_S_TIMEOUT_TICKS_SHIFT       0
#define MKC_IOCU_S_TIMEOUT_RESET             0x00000040u

#define MKC_IOCU_S_STATUS(s)                 MKC_IOCU_STREAM_REG(s, MKC_IOCU_S_STATUS_OFFSET)
#define MKC_IOCU_S_STATUS_STATE_MASK         0x00000003u
#define MKC_IOCU_S_STATUS_STATE_SHIFT        0
#define MKC_IOCU_S_STATUS_IDLE_MASK          0x00000010u
#define MKC_IOCU_S_STATUS_IDLE_SHIFT         4
#define MKC_IOCU_S_STATUS_ERR_COUNT_MASK     0xFFFF0000u
#define MKC_IOCU_S_STATUS_ERR_COUNT_SHIFT    16
#define MKC_IOCU_STATE_NORMAL                0u
#define MKC_IOCU_STATE_CONTAINED             1u
#define MKC_IOCU_STATE_DRAINING              2u

#define MKC_IOCU_S_ERR_COUNT(s)              MKC_IOCU_STREAM_REG(s, MKC_IOCU_S_ERR_COUNT_OFFSET)
#define MKC_IOCU_S_ERR_COUNT_COUNT_MASK      0x0000FFFFu
#define MKC_IOCU_S_ERR_COUNT_COUNT_SHIFT     0

#define MKC_IOCU_S_CMD(s)                    MKC_IOCU_STREAM_REG(s, MKC_IOCU_S_CMD_OFFSET)
#define MKC_IOCU_S_CMD_DRAIN                 0x00000001u
#define MKC_IOCU_S_CMD_REENABLE              0x00000002u

/* FIELD ACCESS */
#define MKC_IOCU_FIELD_GET(reg, field, value) \
  (((value) & reg##_##field##_MASK) >> reg##_##field##_SHIFT)
#define MKC_IOCU_FIELD_PREP(reg, field, value) \
  (((uint32_t)(value) << reg##_##field##_SHIFT) & reg##_##field##_MASK)

#endif
