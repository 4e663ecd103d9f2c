#ifndef MKC_HOME_REGS_H
#define MKC_HOME_REGS_H

#include <stdint.h>

/* Byte offsets from the APB base of one home slice. Every register is 32 bits wide. */

/* IDENTIFICATION */
#define MKC_HOME_ID                           0x000u
#define MKC_HOME_ID_VALUE                     0x4D4B4801u

#define MKC_HOME_PARAM0                       0x004u
#define MKC_HOME_PARAM0_HOME_TRACKERS_MASK    0x000000FFu
#define MKC_HOME_PARAM0_HOME_TRACKERS_SHIFT   0
#define MKC_HOME_PARAM0_IO_WRITE_TRACKERS_MASK 0x0000FF00u
#define MKC_HOME_PARAM0_IO_WRITE_TRACKERS_SHIFT 8
#define MKC_HOME_PARAM0_IO_WRITE_TAGS_MASK    0x00FF0000u
#define MKC_HOME_PARAM0_IO_WRITE_TAGS_SHIFT   16
#define MKC_HOME_PARAM0_EVICT_TRACKERS_MASK   0x0F000000u
#define MKC_HOME_PARAM0_EVICT_TRACKERS_SHIFT  24
#define MKC_HOME_PARAM0_CPU_PORTS_MASK        0xF0000000u
#define MKC_HOME_PARAM0_CPU_PORTS_SHIFT       28

#define MKC_HOME_PARAM1                       0x008u
#define MKC_HOME_PARAM1_SF_SETS_MASK          0x0000FFFFu
#define MKC_HOME_PARAM1_SF_SETS_SHIFT         0
#define MKC_HOME_PARAM1_SF_WAYS_MASK          0x001F0000u
#define MKC_HOME_PARAM1_SF_WAYS_SHIFT         16
#define MKC_HOME_PARAM1_SLICES_MASK           0x0F000000u
#define MKC_HOME_PARAM1_SLICES_SHIFT          24
#define MKC_HOME_PARAM1_SLICE_ID_MASK         0x70000000u
#define MKC_HOME_PARAM1_SLICE_ID_SHIFT        28

#define MKC_HOME_PARAM2                       0x00Cu
#define MKC_HOME_PARAM2_DATA_WIDTH_MASK       0x0000FFFFu
#define MKC_HOME_PARAM2_DATA_WIDTH_SHIFT      0
#define MKC_HOME_PARAM2_ADDR_WIDTH_MASK       0x00FF0000u
#define MKC_HOME_PARAM2_ADDR_WIDTH_SHIFT      16
#define MKC_HOME_PARAM2_ID_WIDTH_MASK         0xFF000000u
#define MKC_HOME_PARAM2_ID_WIDTH_SHIFT        24

/* ERROR TYPES */
/* Used as the bit number in the interrupt registers, the TYPE field of LOG_HEAD0
   and the index of COUNTER. */
#define MKC_HOME_ERR_MEM_READ                 0u
#define MKC_HOME_ERR_MEM_WRITE                1u
#define MKC_HOME_ERR_DBUF_DED                 2u
#define MKC_HOME_ERR_REQ_TIMEOUT              3u
#define MKC_HOME_ERR_PROTOCOL                 4u
#define MKC_HOME_ERR_MEM_TIMEOUT              5u
#define MKC_HOME_ERR_SNP_TIMEOUT              6u
#define MKC_HOME_ERR_SF_DED                   7u
#define MKC_HOME_EVT_SF_SEC                   8u
#define MKC_HOME_EVT_DBUF_SEC                 9u
#define MKC_HOME_EVT_MEM_POISON               10u
#define MKC_HOME_EVT_DATA_POISON              11u
#define MKC_HOME_NUM_ERR_TYPES                12u

/* INTERRUPTS */
/* Types 5 to 7 drive irq_fatal, the other status bits irq. */
#define MKC_HOME_INT_STATUS                   0x010u
#define MKC_HOME_INT_MASK                     0x014u
#define MKC_HOME_INT_CLEAR                    0x018u
#define MKC_HOME_INT_ERR(type)                (1u << (type))
#define MKC_HOME_INT_LOG_OVERFLOW             0x00008000u
#define MKC_HOME_INT_FATAL                    0x000000E0u
#define MKC_HOME_INT_ALL                      0x00008FFFu
#define MKC_HOME_INT_MASK_RESET               0x00000F00u
#define MKC_HOME_INT_MASK_WRITABLE            0x00008FFFu

/* ERROR LOG */
#define MKC_HOME_LOG_STATUS                   0x020u
#define MKC_HOME_LOG_STATUS_NOT_EMPTY_MASK    0x00000001u
#define MKC_HOME_LOG_STATUS_NOT_EMPTY_SHIFT   0
#define MKC_HOME_LOG_STATUS_LEVEL_MASK        0x0000FF00u
#define MKC_HOME_LOG_STATUS_LEVEL_SHIFT       8
#define MKC_HOME_LOG_DEPTH                    16u

#define MKC_HOME_LOG_HEAD0                    0x024u
#define MKC_HOME_LOG_HEAD0_TYPE_MASK          0x0000000Fu
#define MKC_HOME_LOG_HEAD0_TYPE_SHIFT         0
#define MKC_HOME_LOG_HEAD0_PORT_MASK          0x00000F00u
#define MKC_HOME_LOG_HEAD0_PORT_SHIFT         8
#define MKC_HOME_LOG_HEAD0_TAG_VALID_MASK     0x00010000u
#define MKC_HOME_LOG_HEAD0_TAG_VALID_SHIFT    16
#define MKC_HOME_LOG_HEAD0_TRACKER_VALID_MASK 0x00020000u
#define MKC_HOME_LOG_HEAD0_TRACKER_VALID_SHIFT 17
#define MKC_HOME_LOG_HEAD0_LINE_VALID_MASK    0x00040000u
#define MKC_HOME_LOG_HEAD0_LINE_VALID_SHIFT   18
#define MKC_HOME_LOG_HEAD0_SET_VALID_MASK     0x00080000u
#define MKC_HOME_LOG_HEAD0_SET_VALID_SHIFT    19
#define MKC_HOME_LOG_HEAD0_ANSWERED_MASK      0x00100000u
#define MKC_HOME_LOG_HEAD0_ANSWERED_SHIFT     20
#define MKC_HOME_LOG_HEAD0_TAG_MASK           0xFF000000u
#define MKC_HOME_LOG_HEAD0_TAG_SHIFT          24

/* Port numbers of the PORT field; CPU ports are 0 to 7. */
#define MKC_HOME_PORT_IO                      8u
#define MKC_HOME_PORT_MEMORY                  9u
#define MKC_HOME_PORT_NONE                    15u

/* The line address is the byte address shifted right by 6. */
#define MKC_HOME_LOG_HEAD1                    0x028u
#define MKC_HOME_LOG_HEAD2                    0x02Cu
#define MKC_HOME_LOG_HEAD2_LINE_HIGH_MASK     0x000003FFu
#define MKC_HOME_LOG_HEAD2_LINE_HIGH_SHIFT    0
#define MKC_HOME_LOG_HEAD2_TRACKER_MASK       0x01FF0000u
#define MKC_HOME_LOG_HEAD2_TRACKER_SHIFT      16

/* Tracker identity: kind in bits 8:7, index in bits 6:0. */
#define MKC_HOME_TRACKER_KIND(id)             (((id) >> 7) & 0x3u)
#define MKC_HOME_TRACKER_INDEX(id)            ((id) & 0x7Fu)
#define MKC_HOME_TRACKER_HOME                 0u
#define MKC_HOME_TRACKER_IO_WRITE             1u
#define MKC_HOME_TRACKER_EVICT                2u

#define MKC_HOME_LOG_HEAD3                    0x030u
#define MKC_HOME_LOG_HEAD3_SET_MASK           0x000007FFu
#define MKC_HOME_LOG_HEAD3_SET_SHIFT          0
#define MKC_HOME_LOG_HEAD3_WAY_MASK           0x000F0000u
#define MKC_HOME_LOG_HEAD3_WAY_SHIFT          16
#define MKC_HOME_LOG_HEAD3_AGENTS_MASK        0xFF000000u
#define MKC_HOME_LOG_HEAD3_AGENTS_SHIFT       24

#define MKC_HOME_LOG_POP                      0x034u
#define MKC_HOME_LOG_OVERFLOW                 0x038u

/* ERROR COUNTERS */
#define MKC_HOME_COUNTER_BASE                 0x040u
#define MKC_HOME_COUNTER(type)                (MKC_HOME_COUNTER_BASE + 4u * (type))

/* TIMEOUTS */
/* One tick is 256 cycles, and 0 turns the timeout off. */
#define MKC_HOME_SNOOP_TIMEOUT                0x080u
#define MKC_HOME_SNOOP_TIMEOUT_RESET          0x00000040u
#define MKC_HOME_MEM_TIMEOUT                  0x084u
#define MKC_HOME_MEM_TIMEOUT_RESET            0x00000040u
#define MKC_HOME_REQ_TIMEOUT                  0x088u
#define MKC_HOME_REQ_TIMEOUT_RESET            0x00000100u
#define MKC_HOME_TIMEOUT_TICKS_MASK           0x0000FFFFu
#define MKC_HOME_TIMEOUT_TICKS_SHIFT          0

/* FIELD ACCESS */
#define MKC_HOME_FIELD_GET(reg, field, value) \
  (((value) & reg##_##field##_MASK) >> reg##_##field##_SHIFT)
#define MKC_HOME_FIELD_PREP(reg, field, value) \
  (((uint32_t)(value) << reg##_##field##_SHIFT) & reg##_##field##_MASK)

#endif
