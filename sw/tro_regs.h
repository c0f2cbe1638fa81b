/* Troilite-LL register map: byte offsets, field shifts and masks */
#ifndef TRO_REGS_H
#define TRO_REGS_H

/* Identification and sizes */
#define TRO_REG_ID                      0x000u
#define TRO_REG_VERSION                 0x004u
#define TRO_REG_SIZES                   0x008u
#define TRO_REG_STORE_SIZES             0x00Cu

#define TRO_ID_VALUE                    0x54524C4Cu

#define TRO_VERSION_MINOR_SHIFT         0u
#define TRO_VERSION_MINOR_MASK          0x000000FFu
#define TRO_VERSION_MAJOR_SHIFT         8u
#define TRO_VERSION_MAJOR_MASK          0x0000FF00u

#define TRO_SIZES_PATHS_SHIFT           0u
#define TRO_SIZES_PATHS_MASK            0x0000000Fu
#define TRO_SIZES_BUNDLES_SHIFT         4u
#define TRO_SIZES_BUNDLES_MASK          0x000000F0u
#define TRO_SIZES_SOFT_DECODERS_SHIFT   8u
#define TRO_SIZES_SOFT_DECODERS_MASK    0x00000F00u
#define TRO_SIZES_ESC_ENTRIES_SHIFT     12u
#define TRO_SIZES_ESC_ENTRIES_MASK      0x0000F000u
#define TRO_SIZES_REPLAY_ENTRIES_SHIFT  16u
#define TRO_SIZES_REPLAY_ENTRIES_MASK   0x00FF0000u

#define TRO_STORE_SIZES_STORE_SLOTS_SHIFT     0u
#define TRO_STORE_SIZES_STORE_SLOTS_MASK      0x0000FFFFu
#define TRO_STORE_SIZES_REORDER_WINDOW_SHIFT  16u
#define TRO_STORE_SIZES_REORDER_WINDOW_MASK   0xFFFF0000u

/* Leader and interrupts */
#define TRO_REG_LEADER                  0x010u
#define TRO_REG_IRQ_RAW                 0x014u
#define TRO_REG_IRQ_ENABLE              0x018u
#define TRO_REG_IRQ_STATUS              0x01Cu

#define TRO_LEADER_SHIFT                0u
#define TRO_LEADER_MASK                 0x0000000Fu

#define TRO_IRQ_OVER_CREDIT             (1u << 0)
#define TRO_IRQ_UNROUTED                (1u << 1)
#define TRO_IRQ_BUNDLE_TIMEOUT          (1u << 2)
#define TRO_IRQ_PATH_DOWN               (1u << 3)
#define TRO_IRQ_MISMATCH                (1u << 4)
#define TRO_IRQ_POWER_TIMEOUT           (1u << 5)
#define TRO_IRQ_INIT_DISCARD            (1u << 6)
#define TRO_IRQ_SATURATED               (1u << 7)
#define TRO_IRQ_ALL                     0x000000FFu

/* Escalation queue and soft decoders, d = decoder 0..1 */
#define TRO_REG_ESC_STATUS              0x020u
#define TRO_REG_ESC_REFUSED             0x024u
#define TRO_REG_SOFT_STATUS(d)          (0x028u + 4u * (unsigned)(d))

#define TRO_ESC_STATUS_OCCUPANCY_SHIFT          0u
#define TRO_ESC_STATUS_OCCUPANCY_MASK           0x00000007u
#define TRO_SOFT_STATUS_BUSY_SHIFT              0u
#define TRO_SOFT_STATUS_BUSY_MASK               0x00000001u
#define TRO_SOFT_STATUS_HALF_ITERATIONS_SHIFT   4u
#define TRO_SOFT_STATUS_HALF_ITERATIONS_MASK    0x000000F0u

/* Path configuration and status, p = 0..7 */
#define TRO_REG_PATH_CFG(p)             (0x040u + 4u * (unsigned)(p))
#define TRO_REG_PATH_STATUS(p)          (0x060u + 4u * (unsigned)(p))

#define TRO_PATH_CFG_ENABLE_SHIFT       0u
#define TRO_PATH_CFG_ENABLE_MASK        0x00000001u
#define TRO_PATH_CFG_BUNDLE_SHIFT       4u
#define TRO_PATH_CFG_BUNDLE_MASK        0x00000030u
#define TRO_PATH_CFG_POSITION_SHIFT     8u
#define TRO_PATH_CFG_POSITION_MASK      0x00000300u

#define TRO_PATH_STATUS_STATE_SHIFT             0u
#define TRO_PATH_STATUS_STATE_MASK              0x00000007u
#define TRO_PATH_STATUS_LOCK_SHIFT              3u
#define TRO_PATH_STATUS_LOCK_MASK               0x00000008u
#define TRO_PATH_STATUS_LANE_LOCK_SHIFT         4u
#define TRO_PATH_STATUS_LANE_LOCK_MASK          0x000000F0u
#define TRO_PATH_STATUS_TX_STATE_SHIFT          8u
#define TRO_PATH_STATUS_TX_STATE_MASK           0x00000300u
#define TRO_PATH_STATUS_PARTNER_TX_STATE_SHIFT  10u
#define TRO_PATH_STATUS_PARTNER_TX_STATE_MASK   0x00000C00u
#define TRO_PATH_STATUS_PARK_SHIFT              12u
#define TRO_PATH_STATUS_PARK_MASK               0x00001000u
#define TRO_PATH_STATUS_PARTNER_PARK_SHIFT      13u
#define TRO_PATH_STATUS_PARTNER_PARK_MASK       0x00002000u
#define TRO_PATH_STATUS_OWN_DEGRADED_SHIFT      14u
#define TRO_PATH_STATUS_OWN_DEGRADED_MASK       0x00004000u
#define TRO_PATH_STATUS_PARTNER_DEGRADED_SHIFT  15u
#define TRO_PATH_STATUS_PARTNER_DEGRADED_MASK   0x00008000u
#define TRO_PATH_STATUS_HEALTH_SHIFT            16u
#define TRO_PATH_STATUS_HEALTH_MASK             0xFFFF0000u

/* Values of PATH_STATUS.STATE */
#define TRO_STATE_DOWN                  0u
#define TRO_STATE_WAKING                1u
#define TRO_STATE_ACTIVE                2u
#define TRO_STATE_DEGRADED              3u
#define TRO_STATE_DRAINING              4u
#define TRO_STATE_STANDBY               5u

/* Values of the transmit state fields */
#define TRO_TX_STATE_DOWN               0u
#define TRO_TX_STATE_UP                 1u
#define TRO_TX_STATE_DRAINING           2u
#define TRO_TX_STATE_DRAINED            3u

/* Route table, n = destination node 0..15 */
#define TRO_REG_ROUTE(n)                (0x080u + 4u * (unsigned)(n))

#define TRO_ROUTE_BUNDLE_SHIFT          0u
#define TRO_ROUTE_BUNDLE_MASK           0x00000003u
#define TRO_ROUTE_VALID_SHIFT           8u
#define TRO_ROUTE_VALID_MASK            0x00000100u

/* Reservations, b = bundle 0..3, v = VC (0 request, 1 response) */
#define TRO_REG_RESERVE(b, v) \
    (0x0C0u + 8u * (unsigned)(b) + 4u * (unsigned)(v))

#define TRO_RESERVE_SLOTS_SHIFT         0u
#define TRO_RESERVE_SLOTS_MASK          0x000001FFu

/* Bundle status, b = 0..3 */
#define TRO_REG_BUNDLE_STATUS(b)        (0x0E0u + 4u * (unsigned)(b))

#define TRO_BUNDLE_STATUS_USABLE_SHIFT      0u
#define TRO_BUNDLE_STATUS_USABLE_MASK       0x0000000Fu
#define TRO_BUNDLE_STATUS_PARKED_SHIFT      4u
#define TRO_BUNDLE_STATUS_PARKED_MASK       0x000000F0u
#define TRO_BUNDLE_STATUS_REQUESTING_SHIFT  8u
#define TRO_BUNDLE_STATUS_REQUESTING_MASK   0x00000100u
#define TRO_BUNDLE_STATUS_ANSWERING_SHIFT   9u
#define TRO_BUNDLE_STATUS_ANSWERING_MASK    0x00000200u
#define TRO_BUNDLE_STATUS_LOAD_SHIFT        16u
#define TRO_BUNDLE_STATUS_LOAD_MASK         0x03FF0000u

/* Health and power settings */
#define TRO_REG_HEALTH_CFG              0x100u
#define TRO_REG_DEGRADE                 0x104u
#define TRO_REG_HEALTH_DOWN             0x108u
#define TRO_REG_HEALTH_HOLD             0x10Cu
#define TRO_REG_LOAD                    0x110u
#define TRO_REG_PARK_HOLD               0x114u
#define TRO_REG_DRAIN_LIMIT             0x118u
#define TRO_REG_BACKLOG_LIMIT           0x11Cu
#define TRO_REG_WEIGHTS                 0x120u

#define TRO_HEALTH_CFG_SHIFT_SHIFT          0u
#define TRO_HEALTH_CFG_SHIFT_MASK           0x0000000Fu
#define TRO_HEALTH_CFG_ESC_WEIGHT_SHIFT     8u
#define TRO_HEALTH_CFG_ESC_WEIGHT_MASK      0x0000FF00u
#define TRO_HEALTH_CFG_NAK_WEIGHT_SHIFT     16u
#define TRO_HEALTH_CFG_NAK_WEIGHT_MASK      0x00FF0000u
#define TRO_HEALTH_CFG_TIMEOUT_WEIGHT_SHIFT 24u
#define TRO_HEALTH_CFG_TIMEOUT_WEIGHT_MASK  0xFF000000u

#define TRO_DEGRADE_ENTER_SHIFT         0u
#define TRO_DEGRADE_ENTER_MASK          0x0000FFFFu
#define TRO_DEGRADE_LEAVE_SHIFT         16u
#define TRO_DEGRADE_LEAVE_MASK          0xFFFF0000u

#define TRO_HEALTH_DOWN_THRESHOLD_SHIFT 0u
#define TRO_HEALTH_DOWN_THRESHOLD_MASK  0x0000FFFFu
#define TRO_HEALTH_DOWN_TIMEOUTS_SHIFT  16u
#define TRO_HEALTH_DOWN_TIMEOUTS_MASK   0x000F0000u

#define TRO_HEALTH_HOLD_CYCLES_SHIFT    0u
#define TRO_HEALTH_HOLD_CYCLES_MASK     0x000FFFFFu

#define TRO_LOAD_LOW_SHIFT              0u
#define TRO_LOAD_LOW_MASK               0x000000FFu
#define TRO_LOAD_HIGH_SHIFT             8u
#define TRO_LOAD_HIGH_MASK              0x0000FF00u

#define TRO_PARK_HOLD_WINDOWS_SHIFT     0u
#define TRO_PARK_HOLD_WINDOWS_MASK      0x000000FFu

#define TRO_DRAIN_LIMIT_CYCLES_SHIFT    0u
#define TRO_DRAIN_LIMIT_CYCLES_MASK     0x000FFFFFu

#define TRO_BACKLOG_LIMIT_FLITS_SHIFT   0u
#define TRO_BACKLOG_LIMIT_FLITS_MASK    0x000003FFu

#define TRO_WEIGHTS_ACTIVE_SHIFT        0u
#define TRO_WEIGHTS_ACTIVE_MASK         0x0000001Fu
#define TRO_WEIGHTS_DEGRADED_SHIFT      8u
#define TRO_WEIGHTS_DEGRADED_MASK       0x00001F00u

/* Timeouts */
#define TRO_REG_REPLAY_TIMEOUT          0x124u
#define TRO_REG_BUNDLE_TIMEOUT          0x128u
#define TRO_REG_POWER_TIMEOUT           0x12Cu
#define TRO_REG_WAKE_TIMEOUT            0x130u
#define TRO_REG_RESTART_HOLDOFF         0x134u
#define TRO_REG_SILENCE_LIMIT           0x138u

#define TRO_REPLAY_TIMEOUT_CYCLES_SHIFT   0u
#define TRO_REPLAY_TIMEOUT_CYCLES_MASK    0x0000FFFFu
#define TRO_BUNDLE_TIMEOUT_CYCLES_SHIFT   0u
#define TRO_BUNDLE_TIMEOUT_CYCLES_MASK    0x00FFFFFFu
#define TRO_POWER_TIMEOUT_CYCLES_SHIFT    0u
#define TRO_POWER_TIMEOUT_CYCLES_MASK     0x000FFFFFu
#define TRO_WAKE_TIMEOUT_CYCLES_SHIFT     0u
#define TRO_WAKE_TIMEOUT_CYCLES_MASK      0x000FFFFFu
#define TRO_RESTART_HOLDOFF_CYCLES_SHIFT  0u
#define TRO_RESTART_HOLDOFF_CYCLES_MASK   0x000FFFFFu
#define TRO_SILENCE_LIMIT_CYCLES_SHIFT    0u
#define TRO_SILENCE_LIMIT_CYCLES_MASK     0x000003FFu

/* Reset values */
#define TRO_RESET_VERSION               0x00000100u
#define TRO_RESET_SIZES                 0x00204248u
#define TRO_RESET_STORE_SIZES           0x01000200u
#define TRO_RESET_RESERVE               0x00000010u
#define TRO_RESET_BUNDLE_STATUS         0x00000100u
#define TRO_RESET_HEALTH_CFG            0x40201006u
#define TRO_RESET_DEGRADE               0x00200040u
#define TRO_RESET_HEALTH_DOWN           0x00044000u
#define TRO_RESET_HEALTH_HOLD           0x00000400u
#define TRO_RESET_LOAD                  0x00005028u
#define TRO_RESET_PARK_HOLD             0x00000004u
#define TRO_RESET_DRAIN_LIMIT           0x00001000u
#define TRO_RESET_BACKLOG_LIMIT         0x00000040u
#define TRO_RESET_WEIGHTS               0x00000110u
#define TRO_RESET_REPLAY_TIMEOUT        0x000004B0u
#define TRO_RESET_BUNDLE_TIMEOUT        0x00010000u
#define TRO_RESET_POWER_TIMEOUT         0x00002000u
#define TRO_RESET_WAKE_TIMEOUT          0x00008000u
#define TRO_RESET_RESTART_HOLDOFF       0x00000400u
#define TRO_RESET_SILENCE_LIMIT         0x00000200u

/* Path counters, p = 0..7, i = TRO_PATH_CNT_* */
#define TRO_REG_PATH_CNT(p, i) \
    (0x200u + 0x40u * (unsigned)(p) + 4u * (unsigned)(i))

#define TRO_PATH_CNT_CORRECTED          0u
#define TRO_PATH_CNT_ESCALATED          1u
#define TRO_PATH_CNT_OVERFLOW           2u
#define TRO_PATH_CNT_SOFT_OK            3u
#define TRO_PATH_CNT_SOFT_FAIL          4u
#define TRO_PATH_CNT_CRC_ERROR          5u
#define TRO_PATH_CNT_NAK_SENT           6u
#define TRO_PATH_CNT_NAK_RECEIVED       7u
#define TRO_PATH_CNT_REPLAY             8u
#define TRO_PATH_CNT_TIMEOUT            9u
#define TRO_PATH_CNT_DOWN               10u
#define TRO_PATH_CNT_MISMATCH           11u
#define TRO_PATH_CNT_POWER_TIMEOUT      12u
#define TRO_PATH_CNT_FLIT_RX            13u
#define TRO_PATH_CNT_FLIT_TX            14u
#define TRO_PATH_CNT_COUNT              15u

/* Bundle counters, b = 0..3, i = TRO_BUNDLE_CNT_* */
#define TRO_REG_BUNDLE_CNT(b, i) \
    (0x400u + 0x20u * (unsigned)(b) + 4u * (unsigned)(i))

#define TRO_BUNDLE_CNT_DUPLICATE        0u
#define TRO_BUNDLE_CNT_OVER_CREDIT      1u
#define TRO_BUNDLE_CNT_UNROUTED         2u
#define TRO_BUNDLE_CNT_TIMEOUT_DISCARD  3u
#define TRO_BUNDLE_CNT_INIT_DISCARD     4u
#define TRO_BUNDLE_CNT_COUNT            5u

/* Pending blocks and replay occupancy, p = 0..7 */
#define TRO_REG_PATH_QUEUE(p)           (0x500u + 4u * (unsigned)(p))

#define TRO_PATH_QUEUE_PENDING_SHIFT        0u
#define TRO_PATH_QUEUE_PENDING_MASK         0x00000007u
#define TRO_PATH_QUEUE_REPLAY_DATA_SHIFT    8u
#define TRO_PATH_QUEUE_REPLAY_DATA_MASK     0x00003F00u
#define TRO_PATH_QUEUE_REPLAY_PSN_SHIFT     16u
#define TRO_PATH_QUEUE_REPLAY_PSN_MASK      0x007F0000u

/* Switch backlog, b = output bundle 0..3, v = VC */
#define TRO_REG_BACKLOG(b, v) \
    (0x540u + 8u * (unsigned)(b) + 4u * (unsigned)(v))

#define TRO_BACKLOG_FLITS_SHIFT         0u
#define TRO_BACKLOG_FLITS_MASK          0x000003FFu

/* Receive adapter counters, p = 0..7, i = TRO_RX_CNT_* */
#define TRO_REG_RX_CNT(p, i) \
    (0x580u + 8u * (unsigned)(p) + 4u * (unsigned)(i))

#define TRO_RX_CNT_DESKEW_ERROR         0u
#define TRO_RX_CNT_LOCK_LOSS            1u
#define TRO_RX_CNT_COUNT                2u

#define TRO_COUNTER_MAX                 0xFFFFFFFFu

/* Field helpers */
#define TRO_FIELD_GET(value, field) \
    (((value) & field##_MASK) >> field##_SHIFT)
#define TRO_FIELD_PUT(value, field) \
    (((unsigned)(value) << field##_SHIFT) & field##_MASK)

#endif
