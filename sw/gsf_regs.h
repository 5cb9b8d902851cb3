// ============================================================================
// gsf_regs.h
// Garryowen-SF register offsets and fields
// ============================================================================
#ifndef GSF_REGS_H
#define GSF_REGS_H

// Offsets are byte addresses on the 12-bit APB address. Every register is
// 32 bits wide and word aligned. A field is read as
// (value >> GSF_x_SHIFT) & GSF_x_MASK.

// ----------------------------------------------------------------------------
// Identification and build
// ----------------------------------------------------------------------------
#define GSF_ID                        0x000u
#define GSF_ID_RESET                  0x47534600u

#define GSF_VERSION                   0x004u
#define GSF_VERSION_RESET             0x00010000u
#define GSF_VERSION_MINOR_SHIFT       0u
#define GSF_VERSION_MINOR_MASK        0xFFFFu
#define GSF_VERSION_MAJOR_SHIFT       16u
#define GSF_VERSION_MAJOR_MASK        0xFFFFu

#define GSF_BUILD                     0x008u
#define GSF_BUILD_RESET_SMALL         0x00004410u
#define GSF_BUILD_RESET_LARGE         0x00006840u
#define GSF_BUILD_NODES_SHIFT         0u
#define GSF_BUILD_NODES_MASK          0xFFu
#define GSF_BUILD_CLASSES_SHIFT       8u
#define GSF_BUILD_CLASSES_MASK        0xFu
#define GSF_BUILD_LINKS_SHIFT         12u
#define GSF_BUILD_LINKS_MASK          0xFu

#define GSF_BUFFERS                   0x00Cu
#define GSF_BUFFERS_RESET_SMALL       0x04000400u
#define GSF_BUFFERS_RESET_LARGE       0x08000800u
#define GSF_BUFFERS_IBUF_SHIFT        0u
#define GSF_BUFFERS_IBUF_MASK         0xFFFFu
#define GSF_BUFFERS_EBUF_SHIFT        16u
#define GSF_BUFFERS_EBUF_MASK         0xFFFFu

// ----------------------------------------------------------------------------
// Control and status
// ----------------------------------------------------------------------------
#define GSF_CTRL                      0x010u
#define GSF_CTRL_RESET                0x00000000u
#define GSF_CTRL_ENABLE_SHIFT         0u
#define GSF_CTRL_ENABLE_MASK          0x1u
#define GSF_CTRL_SCRUB_EN_SHIFT       1u
#define GSF_CTRL_SCRUB_EN_MASK        0x1u

#define GSF_NODE_ID                   0x014u
#define GSF_NODE_ID_RESET             0x00000000u
#define GSF_NODE_ID_ID_SHIFT          0u
#define GSF_NODE_ID_ID_MASK           0x3Fu

#define GSF_STATUS                    0x018u
#define GSF_STATUS_RESET              0x00000000u
#define GSF_STATUS_INIT_DONE_SHIFT    0u
#define GSF_STATUS_INIT_DONE_MASK     0x1u
#define GSF_STATUS_MASK_ACKED_SHIFT   1u
#define GSF_STATUS_MASK_ACKED_MASK    0x1u
#define GSF_STATUS_LOCAL_MASK_SHIFT   8u
#define GSF_STATUS_LOCAL_MASK_MASK    0x3Fu

// Bit n is node n (LO) or node 32 + n (HI)
#define GSF_PEER_PRESENT_LO           0x020u
#define GSF_PEER_PRESENT_HI           0x024u
#define GSF_PEER_PRESENT_RESET        0x00000000u
#define GSF_PEER_RESYNC_LO            0x028u
#define GSF_PEER_RESYNC_HI            0x02Cu
#define GSF_PEER_RESYNC_RESET         0x00000000u

// ----------------------------------------------------------------------------
// Buffer space
// ----------------------------------------------------------------------------
#define GSF_IBUF_FREE                 0x030u
#define GSF_EBUF_FREE                 0x034u
#define GSF_EBUF_UNRESERVED           0x038u
#define GSF_SPACE_COUNT_SHIFT         0u
#define GSF_SPACE_COUNT_MASK          0xFFFu
#define GSF_SPACE_RESET               0x00000000u
#define GSF_SPACE_INIT_SMALL          992u
#define GSF_SPACE_INIT_LARGE          2016u

// ----------------------------------------------------------------------------
// Links
// ----------------------------------------------------------------------------
#define GSF_LINK_ENABLE               0x040u
#define GSF_LINK_ENABLE_RESET         0x00000000u
#define GSF_LINK_ENABLE_MASK          0x3Fu

#define GSF_LINK_STATUS(link)         (0x060u + 4u * (unsigned)(link))
#define GSF_LINK_STATUS_RESET         0x00000000u
#define GSF_LINK_STATUS_STATE_SHIFT   0u
#define GSF_LINK_STATUS_STATE_MASK    0x7u
#define GSF_LINK_STATUS_TRAIN_SHIFT   4u
#define GSF_LINK_STATUS_TRAIN_MASK    0x3u
#define GSF_LINK_STATUS_PEER_TRAIN_SHIFT 6u
#define GSF_LINK_STATUS_PEER_TRAIN_MASK  0x3u
#define GSF_LINK_STATUS_LANE_UP_SHIFT 8u
#define GSF_LINK_STATUS_LANE_UP_MASK  0x1u
#define GSF_LINK_STATUS_REPLAY_EMPTY_SHIFT 9u
#define GSF_LINK_STATUS_REPLAY_EMPTY_MASK  0x1u
#define GSF_LINK_STATUS_CAUSE_SHIFT   12u
#define GSF_LINK_STATUS_CAUSE_MASK    0x7u
#define GSF_LINK_STATUS_PEER_NODE_SHIFT  16u
#define GSF_LINK_STATUS_PEER_NODE_MASK   0x3Fu
#define GSF_LINK_STATUS_PEER_PLANE_SHIFT 24u
#define GSF_LINK_STATUS_PEER_PLANE_MASK  0x7u

// Link states
#define GSF_LINK_DISABLED             0u
#define GSF_LINK_TRAINING             1u
#define GSF_LINK_UP                   2u
#define GSF_LINK_DRAINING             3u
#define GSF_LINK_DOWN                 4u

// Training states
#define GSF_TRAIN_RESET               0u
#define GSF_TRAIN_LOCKED              1u
#define GSF_TRAIN_READY               2u

// Link failure causes
#define GSF_CAUSE_NONE                0u
#define GSF_CAUSE_LANE_LOSS           1u
#define GSF_CAUSE_RX_TIMEOUT          2u
#define GSF_CAUSE_REPLAY_LIMIT        3u
#define GSF_CAUSE_CRC_ERRORS          4u
#define GSF_CAUSE_PEER_RESET          5u

// ----------------------------------------------------------------------------
// Interrupts
// ----------------------------------------------------------------------------
#define GSF_INT_STATUS                0x080u
#define GSF_INT_ENABLE                0x084u
#define GSF_INT_STATUS_RESET          0x00000000u
#define GSF_INT_ENABLE_RESET          0x00000000u

#define GSF_INT_LINK_DOWN_SHIFT       0u
#define GSF_INT_LINK_DOWN_MASK        0x3Fu
#define GSF_INT_BEYOND                (1u << 8)
#define GSF_INT_NO_SLOT               (1u << 9)
#define GSF_INT_ECC_UNCORR            (1u << 10)
#define GSF_INT_ECC_REPAIR            (1u << 11)
#define GSF_INT_UNDERRUN              (1u << 12)
#define GSF_INT_WRITE_LATE            (1u << 13)
#define GSF_INT_RESYNC                (1u << 14)
#define GSF_INT_INIT_DONE             (1u << 15)
#define GSF_INT_LOST                  (1u << 16)
#define GSF_INT_SATURATED             (1u << 17)

// ----------------------------------------------------------------------------
// Class scheduling and egress shaper
// ----------------------------------------------------------------------------
// STRICT_LEVEL resets to the number of classes, so no class is strict
#define GSF_STRICT_LEVEL              0x0A0u
#define GSF_STRICT_LEVEL_RESET_SMALL  0x00000004u
#define GSF_STRICT_LEVEL_RESET_LARGE  0x00000008u
#define GSF_STRICT_LEVEL_LEVEL_SHIFT  0u
#define GSF_STRICT_LEVEL_LEVEL_MASK   0xFu

// Eight bits per class, class c in register c / 4 at bit 8 * (c % 4).
// QUANTUM1 and WEIGHT1 read zero in the small build, which has 4 classes.
#define GSF_QUANTUM0                  0x0A4u
#define GSF_QUANTUM1                  0x0A8u
#define GSF_QUANTUM_RESET             0x08080808u
#define GSF_WEIGHT0                   0x0ACu
#define GSF_WEIGHT1                   0x0B0u
#define GSF_WEIGHT_RESET              0x01010101u
#define GSF_CLASS_FIELD_SHIFT(cls)    (8u * ((unsigned)(cls) % 4u))
#define GSF_CLASS_FIELD_MASK          0xFFu

#define GSF_SHAPER_RATE               0x0B4u
#define GSF_SHAPER_RATE_RESET         0x00002492u
#define GSF_SHAPER_BURST              0x0B8u
#define GSF_SHAPER_BURST_RESET        0x00000040u
#define GSF_SHAPER_MASK               0xFFFFu

// ----------------------------------------------------------------------------
// Timers and link health thresholds, in clock cycles unless noted
// ----------------------------------------------------------------------------
#define GSF_AGE_TIME                  0x0C0u
#define GSF_AGE_TIME_RESET            0x00001000u
#define GSF_REFRESH_TIME              0x0C4u
#define GSF_REFRESH_TIME_RESET        0x00000800u
#define GSF_LOSS_TIMEOUT              0x0C8u
#define GSF_LOSS_TIMEOUT_RESET        0x00000400u
#define GSF_RESYNC_TIMER              0x0CCu
#define GSF_RESYNC_TIMER_RESET        0x00000800u
#define GSF_CTRL_GAP                  0x0D0u
#define GSF_CTRL_GAP_RESET            0x00000040u
#define GSF_REPLAY_TIMEOUT            0x0D4u
#define GSF_REPLAY_TIMEOUT_RESET      0x00000100u
#define GSF_ACK_TIMER                 0x0D8u
#define GSF_ACK_TIMER_RESET           0x00000020u
#define GSF_RX_TIMEOUT                0x0DCu
#define GSF_RX_TIMEOUT_RESET          0x00000400u
#define GSF_REPLAY_LIMIT              0x0E0u
#define GSF_REPLAY_LIMIT_RESET        0x00000008u
#define GSF_CRC_WINDOW                0x0E4u
#define GSF_CRC_WINDOW_RESET          0x00001000u
#define GSF_CRC_THRESHOLD             0x0E8u
#define GSF_CRC_THRESHOLD_RESET       0x00000008u

#define GSF_TIMER16_MASK              0xFFFFu
#define GSF_TIMER8_MASK               0xFFu

// ----------------------------------------------------------------------------
// VOQ indirect access and flush
// ----------------------------------------------------------------------------
#define GSF_VOQ_INDEX(dest, cls, classes) \
  ((unsigned)(dest) * (unsigned)(classes) + (unsigned)(cls))

#define GSF_VOQ_SEL                   0x100u
#define GSF_VOQ_SEL_RESET             0x00000000u
#define GSF_VOQ_SEL_VOQ_SHIFT         0u
#define GSF_VOQ_SEL_VOQ_MASK          0x1FFu

#define GSF_VOQ_DATA                  0x104u
#define GSF_VOQ_DATA_RESET            0x00000000u
#define GSF_VOQ_DATA_THRESHOLD_SHIFT  0u
#define GSF_VOQ_DATA_THRESHOLD_MASK   0xFFFFu

#define GSF_VOQ_OCC                   0x108u
#define GSF_VOQ_OCC_RESET             0x00000000u
#define GSF_VOQ_OCC_CELLS_SHIFT       0u
#define GSF_VOQ_OCC_CELLS_MASK        0xFFFFu

#define GSF_VOQ_CMD                   0x10Cu
#define GSF_VOQ_CMD_RESET             0x00000000u
#define GSF_VOQ_CMD_READ              (1u << 0)
#define GSF_VOQ_CMD_WRITE             (1u << 1)
#define GSF_VOQ_CMD_FLUSH             (1u << 2)
#define GSF_VOQ_CMD_BUSY              (1u << 31)

// ----------------------------------------------------------------------------
// Counters, 32 bits, saturating, cleared by any write
// ----------------------------------------------------------------------------
#define GSF_NODE_CNT_BASE             0x400u
#define GSF_NODE_CNT(event)           (GSF_NODE_CNT_BASE + 4u * (unsigned)(event))

#define GSF_LINK_CNT_BASE             0x500u
#define GSF_LINK_CNT_STRIDE           0x040u
#define GSF_LINK_CNT(link, event) \
  (GSF_LINK_CNT_BASE + GSF_LINK_CNT_STRIDE * (unsigned)(link) + 4u * (unsigned)(event))

#define GSF_ECC_CORR_BASE             0x700u
#define GSF_ECC_UNCORR_BASE           0x720u
#define GSF_ECC_REPAIR_BASE           0x740u
#define GSF_ECC_CORR(source)          (GSF_ECC_CORR_BASE + 4u * (unsigned)(source))
#define GSF_ECC_UNCORR(source)        (GSF_ECC_UNCORR_BASE + 4u * (unsigned)(source))
#define GSF_ECC_REPAIR(source)        (GSF_ECC_REPAIR_BASE + 4u * (unsigned)(source))

#define GSF_CNT_RESET                 0x00000000u
#define GSF_CNT_MAX                   0xFFFFFFFFu

// Node counter indices
#define GSF_EV_PKT_IN                 0u
#define GSF_EV_DROP_RUNT              1u
#define GSF_EV_DROP_GIANT             2u
#define GSF_EV_DROP_REFUSED           3u
#define GSF_EV_DROP_NOBUF             4u
#define GSF_EV_DROP_DEST              5u
#define GSF_EV_PKT_OUT                6u
#define GSF_EV_CRC_BAD                7u
#define GSF_EV_INCOMPLETE             8u
#define GSF_EV_HEADLESS               9u
#define GSF_EV_DUPLICATE              10u
#define GSF_EV_STALE                  11u
#define GSF_EV_BEYOND                 12u
#define GSF_EV_LOST                   13u
#define GSF_EV_CTRL_TX                14u
#define GSF_EV_CTRL_RX                15u
#define GSF_EV_STALE_EPOCH            16u
#define GSF_EV_RESYNC                 17u
#define GSF_EV_CTRL_DROP              18u
#define GSF_EV_REQUEST                19u
#define GSF_EV_RETURN                 20u
#define GSF_EV_GRANT_LATE             21u
#define GSF_EV_GRANT                  22u
#define GSF_EV_RESERVE_WAIT           23u
#define GSF_EV_WRITE_LATE             24u
#define GSF_EV_COUNT                  25u

// Link counter indices
#define GSF_LEV_CELL_TX               0u
#define GSF_LEV_REPLAY                1u
#define GSF_LEV_REPLAY_LIM            2u
#define GSF_LEV_CELL_LOST             3u
#define GSF_LEV_UNDERRUN              4u
#define GSF_LEV_CELL_RX               5u
#define GSF_LEV_CRC_ERR               6u
#define GSF_LEV_SEQ_ERR               7u
#define GSF_LEV_NO_SLOT               8u
#define GSF_LEV_LCW_ERR               9u
#define GSF_LEV_COUNT                 10u

// ECC sources
#define GSF_ECC_VOQ                   0u
#define GSF_ECC_CREDIT                1u
#define GSF_ECC_IBUF                  2u
#define GSF_ECC_REPLAY                3u
#define GSF_ECC_EBUF                  4u
#define GSF_ECC_RESEQ                 5u
#define GSF_ECC_REASM                 6u
#define GSF_ECC_GRANT                 7u
#define GSF_ECC_COUNT                 8u

#endif
