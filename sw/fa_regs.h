/* Fritillary-AER registers, error classes and flit fields */

#ifndef FA_REGS_H
#define FA_REGS_H

#include <stdint.h>

/* Register word addresses, as carried by management flits */
#define FA_ID_WORD              0x000u
#define FA_CTRL_WORD            0x001u
#define FA_POSITION_WORD        0x002u
#define FA_SIZE_WORD            0x003u
#define FA_PORT_ENABLE_WORD     0x004u
#define FA_CREDITS_WORD         0x005u
#define FA_FLUSH_WORD           0x006u
#define FA_FLUSH_FLAGS_WORD     0x007u
#define FA_REMOTE_DEST_WORD     0x008u
#define FA_REMOTE_ADDR_WORD     0x009u
#define FA_REMOTE_WDATA_WORD    0x00Au
#define FA_REMOTE_CMD_WORD      0x00Bu
#define FA_REMOTE_STATUS_WORD   0x00Cu
#define FA_REMOTE_RDATA_WORD    0x00Du
#define FA_REMOTE_TIMEOUT_WORD  0x00Eu
#define FA_ERR_STATUS_WORD      0x010u
#define FA_ERR_COUNT_WORD(n)    (0x020u + (uint32_t)(n))
#define FA_TABLE_WORD_BASE      0x400u
#define FA_TABLE_WORDS          1024u
#define FA_TABLE_WORD(tree)     (FA_TABLE_WORD_BASE + ((uint32_t)(tree) >> 2))

/* APB byte offsets */
#define FA_BYTE_OFFSET(word)    ((uint32_t)(word) << 2)
#define FA_ID_OFFSET            0x000u
#define FA_CTRL_OFFSET          0x004u
#define FA_POSITION_OFFSET      0x008u
#define FA_SIZE_OFFSET          0x00Cu
#define FA_PORT_ENABLE_OFFSET   0x010u
#define FA_CREDITS_OFFSET       0x014u
#define FA_FLUSH_OFFSET         0x018u
#define FA_FLUSH_FLAGS_OFFSET   0x01Cu
#define FA_REMOTE_DEST_OFFSET   0x020u
#define FA_REMOTE_ADDR_OFFSET   0x024u
#define FA_REMOTE_WDATA_OFFSET  0x028u
#define FA_REMOTE_CMD_OFFSET    0x02Cu
#define FA_REMOTE_STATUS_OFFSET 0x030u
#define FA_REMOTE_RDATA_OFFSET  0x034u
#define FA_REMOTE_TIMEOUT_OFFSET 0x038u
#define FA_ERR_STATUS_OFFSET    0x040u
#define FA_ERR_COUNT_OFFSET(n)  (0x080u + ((uint32_t)(n) << 2))
#define FA_TABLE_OFFSET_BASE    0x1000u
#define FA_TABLE_OFFSET(tree)   (FA_TABLE_OFFSET_BASE + ((uint32_t)(tree) & ~3u))

/* ID */
#define FA_ID_VALUE             0x46410181u

/* CTRL */
#define FA_CTRL_ENABLE          0x00000001u

/* POSITION and SIZE */
#define FA_POSITION_X_SHIFT     0
#define FA_POSITION_X_MASK      0x000000FFu
#define FA_POSITION_Y_SHIFT     8
#define FA_POSITION_Y_MASK      0x0000FF00u
#define FA_SIZE_WIDTH_M1_SHIFT  0
#define FA_SIZE_WIDTH_M1_MASK   0x000000FFu
#define FA_SIZE_HEIGHT_M1_SHIFT 8
#define FA_SIZE_HEIGHT_M1_MASK  0x0000FF00u

/* Ports, also the bits of a route table entry */
#define FA_PORT_EAST            0
#define FA_PORT_WEST            1
#define FA_PORT_NORTH           2
#define FA_PORT_SOUTH           3
#define FA_PORT_LOCAL           4
#define FA_PORT_BIT(port)       (1u << (port))

/* PORT_ENABLE */
#define FA_PORT_ENABLE_MASK     0x0000000Fu

/* CREDITS */
#define FA_CREDITS_SHIFT(port)  (4 * (port))
#define FA_CREDITS_MASK(port)   (0xFu << FA_CREDITS_SHIFT(port))
#define FA_CREDITS_MIN          1u
#define FA_CREDITS_MAX          8u
#define FA_CREDITS_RESET        0x00008888u

/* Flush channels: torus channel (port, vc), then the local one */
#define FA_FLUSH_CHAN(port, vc) (2 * (port) + (vc))
#define FA_FLUSH_CHAN_LOCAL     8
#define FA_FLUSH_CHAN_MASK      0x1FFu

/* FLUSH */
#define FA_FLUSH_PARITY         0x00000001u
#define FA_FLUSH_HOLD           0x00000002u
#define FA_FLUSH_EMPTY          0x00000004u
#define FA_FLUSH_INJ_PARITY     0x00000008u
#define FA_FLUSH_SENT_SHIFT     16
#define FA_FLUSH_SENT_MASK      0x01FF0000u

/* FLUSH_FLAGS */
#define FA_FLUSH_FLAGS_P0_SHIFT 0
#define FA_FLUSH_FLAGS_P0_MASK  0x000001FFu
#define FA_FLUSH_FLAGS_P1_SHIFT 16
#define FA_FLUSH_FLAGS_P1_MASK  0x01FF0000u

/* REMOTE_DEST, REMOTE_ADDR and REMOTE_TIMEOUT */
#define FA_REMOTE_DEST_X_SHIFT  0
#define FA_REMOTE_DEST_X_MASK   0x000000FFu
#define FA_REMOTE_DEST_Y_SHIFT  8
#define FA_REMOTE_DEST_Y_MASK   0x0000FF00u
#define FA_REMOTE_ADDR_MASK     0x00000FFFu
#define FA_REMOTE_TIMEOUT_MASK  0x00FFFFFFu
#define FA_REMOTE_TIMEOUT_RESET 0x00010000u

/* REMOTE_CMD */
#define FA_REMOTE_CMD_WRITE     0x00000001u
#define FA_REMOTE_CMD_READ      0x00000002u
#define FA_REMOTE_CMD_ABORT     0x00000004u
#define FA_REMOTE_CMD_FREE_SHIFT 4
#define FA_REMOTE_CMD_FREE_MASK  0x000000F0u

/* REMOTE_STATUS */
#define FA_REMOTE_STATUS_BUSY     0x00000001u
#define FA_REMOTE_STATUS_DONE     0x00000002u
#define FA_REMOTE_STATUS_ERROR    0x00000004u
#define FA_REMOTE_STATUS_TIMEOUT  0x00000008u
#define FA_REMOTE_STATUS_HELD_SHIFT 4
#define FA_REMOTE_STATUS_HELD_MASK  0x000000F0u

/* Requests outstanding toward one tile, summed over every master that sends to it */
#define FA_REMOTE_OUTSTANDING_MAX 4u

/* ERR_COUNT */
#define FA_ERR_COUNT_MASK       0x0000FFFFu

/* Route table window: entry of tree t in byte t mod 4 of its word */
#define FA_TABLE_ENTRY_SHIFT(tree) (8 * ((uint32_t)(tree) & 3u))
#define FA_TABLE_ENTRY_MASK     0x1Fu
#define FA_TABLE_REMOTE_ENABLE  0x80u

/* Error classes, also the bits of ERR_STATUS */
#define FA_ERR_TURN             0
#define FA_ERR_DISABLED_BRANCH  1
#define FA_ERR_NO_BRANCH        2
#define FA_ERR_BAD_VC           3
#define FA_ERR_BAD_TYPE         4
#define FA_ERR_DEAD_CHANNEL     5
#define FA_ERR_UNDELIVERABLE    6
#define FA_ERR_CREDIT_OVERFLOW  7
#define FA_ERR_TOKEN_REPEAT     8
#define FA_ERR_SLOT_OVERFLOW    9
#define FA_ERR_STRAY_RESPONSE   10
#define FA_ERR_INJ_PARITY       11
#define FA_ERR_REMOTE_REJECT    12
#define FA_ERR_NUM              13

/* Flit types */
#define FA_FLIT_TYPE_SHIFT      61
#define FA_FLIT_TYPE_MASK       0xE000000000000000ull
#define FA_FLIT_SPIKE           0u
#define FA_FLIT_TOKEN           1u
#define FA_FLIT_WRITE           2u
#define FA_FLIT_READ            3u
#define FA_FLIT_RESPONSE(tag)   (4u + ((uint32_t)(tag) & 3u))

/* Spike and flush token fields */
#define FA_SPIKE_PARITY_SHIFT   60
#define FA_SPIKE_PARITY_MASK    0x1000000000000000ull
#define FA_SPIKE_TREE_SHIFT     48
#define FA_SPIKE_TREE_MASK      0x0FFF000000000000ull
#define FA_SPIKE_SRC_X_SHIFT    40
#define FA_SPIKE_SRC_X_MASK     0x0000FF0000000000ull
#define FA_SPIKE_SRC_Y_SHIFT    32
#define FA_SPIKE_SRC_Y_MASK     0x000000FF00000000ull
#define FA_SPIKE_PAYLOAD_SHIFT  0
#define FA_SPIKE_PAYLOAD_MASK   0x000000000000FFFFull

/* Management write, read and response fields */
#define FA_MGMT_DEST_X_SHIFT    53
#define FA_MGMT_DEST_X_MASK     0x1FE0000000000000ull
#define FA_MGMT_DEST_Y_SHIFT    45
#define FA_MGMT_DEST_Y_MASK     0x001FE00000000000ull
#define FA_MGMT_ADDR_SHIFT      33
#define FA_MGMT_ADDR_MASK       0x00001FFE00000000ull
#define FA_MGMT_ERROR_SHIFT     32
#define FA_MGMT_ERROR_MASK      0x0000000100000000ull
#define FA_MGMT_DATA_SHIFT      0
#define FA_MGMT_DATA_MASK       0x00000000FFFFFFFFull

/* Requester inside the data field of a read */
#define FA_READ_REQ_X_SHIFT     24
#define FA_READ_REQ_X_MASK      0xFF000000u
#define FA_READ_REQ_Y_SHIFT     16
#define FA_READ_REQ_Y_MASK      0x00FF0000u
#define FA_READ_TAG_SHIFT       0
#define FA_READ_TAG_MASK        0x00000003u

static inline uint64_t fa_mgmt_flit(uint32_t type, uint32_t dest_x, uint32_t dest_y,
                                    uint32_t addr, uint32_t data)
{
    return ((uint64_t)(type & 7u) << FA_FLIT_TYPE_SHIFT) |
           ((uint64_t)(dest_x & 0xFFu) << FA_MGMT_DEST_X_SHIFT) |
           ((uint64_t)(dest_y & 0xFFu) << FA_MGMT_DEST_Y_SHIFT) |
           ((uint64_t)(addr & 0xFFFu) << FA_MGMT_ADDR_SHIFT) |
           (uint64_t)data;
}

static inline uint32_t fa_read_info(uint32_t req_x, uint32_t req_y, uint32_t tag)
{
    return ((req_x & 0xFFu) << FA_READ_REQ_X_SHIFT) |
           ((req_y & 0xFFu) << FA_READ_REQ_Y_SHIFT) |
           (tag & FA_READ_TAG_MASK);
}

#endif /* FA_REGS_H */
