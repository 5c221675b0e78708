/* ============================================================================
 * cht_regs.h : Chamois-TM register addresses, fields and reset values
 * ============================================================================
 */

#ifndef CHT_REGS_H
#define CHT_REGS_H

/* ==========================================================================
 * Identification
 * ==========================================================================
 */

#define CHT_ID                      0x0000u
#define CHT_BUILD_PORTS             0x0004u
#define CHT_BUILD_LINE_RATE         0x0008u
#define CHT_BUILD_STREAMS           0x000Cu
#define CHT_BUILD_METERS            0x0010u
#define CHT_BUILD_DESCRIPTORS       0x0014u
#define CHT_SCRATCH                 0x0018u

#define CHT_ID_VALUE                0x43544D01u

#define CHT_BUILD_PORTS_PORTS_SHIFT 0u
#define CHT_BUILD_PORTS_PORTS_MASK  0x000000FFu
#define CHT_BUILD_PORTS_LC_SHIFT    8u
#define CHT_BUILD_PORTS_LC_MASK     0x0000FF00u
#define CHT_BUILD_PORTS_TC_SHIFT    16u
#define CHT_BUILD_PORTS_TC_MASK     0x00FF0000u

/* ==========================================================================
 * Global configuration and commands
 * ==========================================================================
 */

#define CHT_CONTROL                 0x0020u
#define CHT_PRESCALE                0x0024u
#define CHT_TAG_ETHERTYPE           0x0028u
#define CHT_MAX_FRAME               0x002Cu
#define CHT_COMMAND                 0x0030u
#define CHT_TIME_LOAD_VALUE         0x0034u

#define CHT_CONTROL_INTAKE_ENABLE   0x00000001u
#define CHT_PRESCALE_MASK           0x0000FFFFu
#define CHT_TAG_ETHERTYPE_MASK      0x0000FFFFu
#define CHT_MAX_FRAME_MASK          0x00003FFFu

#define CHT_COMMAND_TIME_LOAD       0x00000001u
#define CHT_COMMAND_CAPTURE         0x00000002u
#define CHT_COMMAND_SWAP            0x00000004u

#define CHT_CONTROL_RESET           0x00000001u
#define CHT_PRESCALE_RESET          0x00000001u
#define CHT_TAG_ETHERTYPE_RESET     0x000088B5u
#define CHT_MAX_FRAME_RESET         1522u

/* ==========================================================================
 * Status
 * ==========================================================================
 */

#define CHT_STATUS                  0x0040u
#define CHT_NOW                     0x0044u
#define CHT_CAPTURE_LOCAL           0x0048u
#define CHT_CAPTURE_SYNC_LOW        0x004Cu
#define CHT_CAPTURE_SYNC_HIGH       0x0050u
#define CHT_CAPTURE_SYNC_VALID      0x0054u
#define CHT_FREE_COUNT              0x0058u
#define CHT_HOLD_STATUS             0x005Cu

#define CHT_STATUS_INIT_DONE        0x00000001u
#define CHT_STATUS_SWAP_PENDING     0x00000002u
#define CHT_STATUS_ACTIVE_BANK      0x00000004u
#define CHT_STATUS_IDLE             0x00000008u
#define CHT_FREE_COUNT_MASK         0x00007FFFu
#define CHT_HOLD_STATUS_PORT(p)     (1u << (unsigned)(p))

/* ==========================================================================
 * Interrupts
 * ==========================================================================
 */

#define CHT_IRQ_STATUS              0x0060u
#define CHT_IRQ_ENABLE              0x0064u
#define CHT_IRQ_DROP_SELECT         0x0068u

#define CHT_IRQ_DROP                0x00000001u
#define CHT_IRQ_FCS_ERROR           0x00000002u
#define CHT_IRQ_READ_ERROR          0x00000004u
#define CHT_IRQ_LENGTH_ERROR        0x00000008u
#define CHT_IRQ_SWAP_DONE           0x00000010u
#define CHT_IRQ_TABLE_DONE          0x00000020u
#define CHT_IRQ_ALL                 0x0000003Fu

#define CHT_IRQ_DROP_SELECT_MASK    0x00000FFFu
#define CHT_IRQ_DROP_SELECT_RESET   0x00000FFEu

/* ==========================================================================
 * Table window
 * ==========================================================================
 */

#define CHT_TBL_SELECT              0x0080u
#define CHT_TBL_INDEX               0x0084u
#define CHT_TBL_DATA(k)             (0x0088u + 4u * (unsigned)(k))
#define CHT_TBL_COMMAND             0x0098u
#define CHT_TBL_STATUS              0x009Cu

#define CHT_TBL_DATA_WORDS          4u
#define CHT_TBL_SELECT_MASK         0x0000000Fu
#define CHT_TBL_INDEX_MASK          0x0000FFFFu
#define CHT_TBL_COMMAND_READ        0x00000000u
#define CHT_TBL_COMMAND_WRITE       0x00000001u
#define CHT_TBL_STATUS_BUSY         0x00000001u

/* Table numbers */
#define CHT_TABLE_STREAM            0u
#define CHT_TABLE_REGULATOR         1u
#define CHT_TABLE_METER_CFG         2u
#define CHT_TABLE_METER_RING        3u
#define CHT_TABLE_GATE              4u
#define CHT_TABLE_OCCUPANCY         5u
#define CHT_TABLE_DAMPER            6u
#define CHT_TABLE_SHAPER            7u
#define CHT_TABLE_STAT_ADMIT        8u
#define CHT_TABLE_STAT_SQ           9u
#define CHT_TABLE_STAT_TQ           10u
#define CHT_TABLE_REG_STATE         11u

/* Tables present in this build, numbers 0 to 11 */
#define CHT_TABLES_PRESENT          0x00000FFFu

/* Banked tables, closed to commands while a swap is pending */
#define CHT_TABLES_BANKED           ((1u << CHT_TABLE_STREAM) | (1u << CHT_TABLE_REGULATOR) | \
                                     (1u << CHT_TABLE_METER_CFG) | (1u << CHT_TABLE_GATE) |    \
                                     (1u << CHT_TABLE_DAMPER) | (1u << CHT_TABLE_SHAPER))

/* Occupancy table entry, read only */
#define CHT_OCCUPANCY_MASK          0x00007FFFu

/* Statistics entries: least significant bit within the 128-bit entry
 * (TBL_DATA[0] holds bits 31 to 0) and width of each counter */
#define CHT_STAT_ADMIT_FRAMES_LSB        0u
#define CHT_STAT_ADMIT_FRAMES_W          32u
#define CHT_STAT_ADMIT_BYTES_LSB         32u
#define CHT_STAT_ADMIT_BYTES_W           40u
#define CHT_STAT_ADMIT_MARKED_LSB        72u
#define CHT_STAT_ADMIT_MARKED_W          28u
#define CHT_STAT_ADMIT_DROPPED_LSB       100u
#define CHT_STAT_ADMIT_DROPPED_W         28u

#define CHT_STAT_SQ_ENQUEUED_LSB         0u
#define CHT_STAT_SQ_RELEASED_LSB         32u
#define CHT_STAT_SQ_LATE_LSB             64u
#define CHT_STAT_SQ_RECHECK_LSB          96u
#define CHT_STAT_SQ_COUNTER_W            32u

#define CHT_STAT_TQ_FRAMES_LSB           0u
#define CHT_STAT_TQ_FRAMES_W             32u
#define CHT_STAT_TQ_BYTES_LSB            32u
#define CHT_STAT_TQ_BYTES_W              48u

/* Stream table entry, as word and bit position within TBL_DATA */
#define CHT_STREAM_SHARE_WORD            0u
#define CHT_STREAM_SHARE_SHIFT           0u
#define CHT_STREAM_SHARE_MASK            0x00007FFFu
#define CHT_STREAM_DAMP_WORD             0u
#define CHT_STREAM_DAMP_SHIFT            15u
#define CHT_STREAM_DAMP_MASK             0x00008000u
#define CHT_STREAM_LATENCY_CLASS_WORD    0u
#define CHT_STREAM_LATENCY_CLASS_SHIFT   16u
#define CHT_STREAM_LATENCY_CLASS_MASK    0x00030000u
#define CHT_STREAM_SHAPED_WORD           0u
#define CHT_STREAM_SHAPED_SHIFT          18u
#define CHT_STREAM_SHAPED_MASK           0x00040000u
#define CHT_STREAM_REGULATOR_WORD        0u
#define CHT_STREAM_REGULATOR_SHIFT       19u
#define CHT_STREAM_REGULATOR_MASK        0x7FF80000u
#define CHT_STREAM_REGULATOR_VALID_WORD  0u
#define CHT_STREAM_REGULATOR_VALID_SHIFT 31u
#define CHT_STREAM_REGULATOR_VALID_MASK  0x80000000u
#define CHT_STREAM_METER_WORD            1u
#define CHT_STREAM_METER_SHIFT           0u
#define CHT_STREAM_METER_MASK            0x000003FFu
#define CHT_STREAM_METER_VALID_WORD      1u
#define CHT_STREAM_METER_VALID_SHIFT     10u
#define CHT_STREAM_METER_VALID_MASK      0x00000400u
#define CHT_STREAM_MAX_SDU_WORD          1u
#define CHT_STREAM_MAX_SDU_SHIFT         11u
#define CHT_STREAM_MAX_SDU_MASK          0x01FFF800u
#define CHT_STREAM_PCP_WORD              1u
#define CHT_STREAM_PCP_SHIFT             25u
#define CHT_STREAM_PCP_MASK              0x0E000000u
#define CHT_STREAM_PCP_CHECK_WORD        1u
#define CHT_STREAM_PCP_CHECK_SHIFT       28u
#define CHT_STREAM_PCP_CHECK_MASK        0x10000000u
#define CHT_STREAM_ENABLE_WORD           1u
#define CHT_STREAM_ENABLE_SHIFT          29u
#define CHT_STREAM_ENABLE_MASK           0x20000000u

/* ==========================================================================
 * Counters
 * ==========================================================================
 */

#define CHT_DROP_REASONS            12u
#define CHT_DROP_COUNT(r)           (0x0100u + 4u * (unsigned)(r))
#define CHT_FCS_ERROR_COUNT(p)      (0x0200u + 16u * (unsigned)(p))
#define CHT_READ_ERROR_COUNT(p)     (0x0204u + 16u * (unsigned)(p))
#define CHT_LENGTH_ERROR_COUNT(p)   (0x0208u + 16u * (unsigned)(p))

/* Drop reasons, the index of DROP_COUNT */
#define CHT_DROP_NONE               0u
#define CHT_DROP_MALFORMED          1u
#define CHT_DROP_STREAM             2u
#define CHT_DROP_PRIORITY           3u
#define CHT_DROP_OVERSIZE           4u
#define CHT_DROP_CLASS_MAP          5u
#define CHT_DROP_METER              6u
#define CHT_DROP_NONCONFORM         7u
#define CHT_DROP_RESIDENCE          8u
#define CHT_DROP_SHARE              9u
#define CHT_DROP_BUFFER             10u
#define CHT_DROP_HEAD_EXPIRY        11u

/* ==========================================================================
 * Port configuration
 * ==========================================================================
 */

#define CHT_PORT_EDIT_MODE(p)       (0x1000u + 32u * (unsigned)(p))
#define CHT_PORT_PCP_TC_MAP(p)      (0x1004u + 32u * (unsigned)(p))
#define CHT_PORT_LC_TC_MAP(p)       (0x1008u + 32u * (unsigned)(p))
#define CHT_PORT_TC_SHAPED(p)       (0x100Cu + 32u * (unsigned)(p))
#define CHT_PORT_BYTE_LIMIT(p)      (0x1010u + 32u * (unsigned)(p))
#define CHT_PORT_TICKS_PER_BYTE(p)  (0x1014u + 32u * (unsigned)(p))
#define CHT_PORT_HOLDOVER(p)        (0x1018u + 32u * (unsigned)(p))

#define CHT_EDIT_TRANSPARENT        0u
#define CHT_EDIT_INSERT             1u
#define CHT_EDIT_STRIP              2u

/* Class of PCP n and of latency class l, 3 bits each */
#define CHT_PCP_TC_SHIFT(n)         (3u * (unsigned)(n))
#define CHT_LC_TC_SHIFT(l)          (3u * (unsigned)(l))
#define CHT_TC_MASK                 0x7u

#define CHT_PORT_PCP_TC_MAP_MASK    0x00FFFFFFu
#define CHT_PORT_LC_TC_MAP_MASK     0x00000FFFu
#define CHT_PORT_TC_SHAPED_MASK     0x000000FFu
#define CHT_PORT_BYTE_LIMIT_MASK    0x0000FFFFu
#define CHT_PORT_TICKS_MASK         0x00FFFFFFu
#define CHT_PORT_HOLDOVER_MASK      0x0000FFFFu

#define CHT_PORT_EDIT_MODE_RESET    0x00000000u
#define CHT_PORT_PCP_TC_MAP_RESET   0x006D2240u
#define CHT_PORT_LC_TC_MAP_RESET    0x00000977u
#define CHT_PORT_TC_SHAPED_RESET    0x000000F0u
#define CHT_PORT_BYTE_LIMIT_RESET   192u
#define CHT_PORT_TICKS_LARGE_RESET  0x0000624Eu
#define CHT_PORT_TICKS_SMALL_RESET  0x00018937u
#define CHT_HOLDOVER_LARGE_RESET    1234u      /* nanoseconds */
#define CHT_HOLDOVER_SMALL_RESET    4935u

/* ==========================================================================
 * Buffer thresholds, shadow bank
 * ==========================================================================
 */

#define CHT_CLASS_MIN(c)            (0x2000u + 4u * (unsigned)(c))
#define CHT_PORT_MIN(p)             (0x2040u + 4u * (unsigned)(p))
#define CHT_ALPHA                   0x2080u
#define CHT_MARKED_ALPHA            0x2084u

#define CHT_MIN_MASK                0x00007FFFu
#define CHT_ALPHA_SHIFT(c)          (4u * (unsigned)(c))
#define CHT_ALPHA_FIELD_MASK        0xFu

#define CHT_CLASS_MIN_RESET         8u
#define CHT_PORT_MIN_RESET          32u
#define CHT_ALPHA_RESET             0x00000000u
#define CHT_MARKED_ALPHA_RESET      0xFFFFFFFFu

/* ==========================================================================
 * Meter tables
 * ==========================================================================
 * Bit positions are within the 128-bit entry; TBL_DATA[k] holds bits
 * 32k + 31 to 32k.
 */

#define CHT_METER_CFG_INDEX(m, part)     (4u * (unsigned)(m) + (unsigned)(part))
#define CHT_METER_CFG_GENERAL            0u
#define CHT_METER_CFG_WINDOWS_01         1u
#define CHT_METER_CFG_WINDOWS_23         2u

#define CHT_METER_MODE_LSB               0u     /* 0 bytes, 1 frames */
#define CHT_METER_HOLD_LSB               1u
#define CHT_METER_K_LSB                  2u
#define CHT_METER_K_W                    5u
#define CHT_METER_HOLD_LIMIT_LSB         7u
#define CHT_METER_HOLD_LIMIT_W           30u
#define CHT_METER_ADMIT_LSB              64u    /* verdict of index x at 2x */
#define CHT_METER_ADMIT_W                32u
#define CHT_METER_VERDICT_PASS           0u
#define CHT_METER_VERDICT_MARK           1u
#define CHT_METER_VERDICT_DROP           2u

/* One window in each 64-bit half of parts 1 and 2 */
#define CHT_METER_WINDOW_LSB(w)          (64u * ((unsigned)(w) & 1u))
#define CHT_METER_THRESHOLD_LSB          0u
#define CHT_METER_THRESHOLD_W            44u
#define CHT_METER_NEAR_LSB               44u
#define CHT_METER_FAR_LSB                50u
#define CHT_METER_OFFSET_W               6u
#define CHT_METER_ENABLE_LSB             56u
#define CHT_METER_JUMPING_LSB            57u
#define CHT_METER_PERIOD_LSB             58u
#define CHT_METER_PERIOD_W               3u

#define CHT_METER_RING_INDEX(m, part)    (32u * (unsigned)(m) + (unsigned)(part))
#define CHT_METER_RING_STATE             16u    /* a write loads S */
#define CHT_METER_RING_SLOT_W            44u    /* slots 2p and 2p + 1 */
#define CHT_METER_RING_GRANULE_LSB       88u
#define CHT_METER_STATE_SUM_LSB          0u
#define CHT_METER_STATE_LAST_LSB         44u
#define CHT_METER_STATE_GRANULE_LSB      76u
#define CHT_METER_STATE_KS_LSB           108u
#define CHT_METER_STATE_TS_LSB           113u

/* ==========================================================================
 * Regulator, damper and state tables
 * ==========================================================================
 */

#define CHT_REGULATOR_RATE_LSB           0u     /* ticks per byte, Q8.16 */
#define CHT_REGULATOR_RATE_W             24u
#define CHT_REGULATOR_BURST_LSB          32u    /* bytes */
#define CHT_REGULATOR_BURST_W            20u
#define CHT_REGULATOR_RESIDENCE_LSB      64u    /* ticks */
#define CHT_REGULATOR_RESIDENCE_W        30u

#define CHT_DAMPER_DELTA_INDEX(p, l)     (4u * (unsigned)(p) + (unsigned)(l))
#define CHT_DAMPER_LINK_INDEX(p)         (64u + (unsigned)(p))
#define CHT_DAMPER_VALUE_MASK            0x3FFFFFFFu

#define CHT_REG_STATE_BET_WORD           0u
#define CHT_REG_STATE_GE_WORD            1u

/* ==========================================================================
 * Transmission selection tables
 * ==========================================================================
 */

#define CHT_SHAPER_INDEX(p, t)           (8u * (unsigned)(p) + (unsigned)(t))
#define CHT_SHAPER_ALGORITHM_LSB         0u
#define CHT_SHAPER_STRICT                0u
#define CHT_SHAPER_CBS                   1u
#define CHT_SHAPER_DRR                   2u
#define CHT_SHAPER_PREEMPTABLE_LSB       2u
#define CHT_SHAPER_IDLE_SLOPE_LSB        32u    /* bytes per tick, Q8.16 */
#define CHT_SHAPER_IDLE_SLOPE_W          24u
#define CHT_SHAPER_HI_CREDIT_LSB         64u
#define CHT_SHAPER_LO_CREDIT_LSB         80u
#define CHT_SHAPER_QUANTUM_LSB           96u
#define CHT_SHAPER_FIELD_W               16u

#define CHT_GATE_INDEX(p, k)             (32u * (unsigned)(p) + (unsigned)(k))
#define CHT_GATE_ENTRIES                 16u
#define CHT_GATE_SCHEDULE                16u
#define CHT_GATE_PORT_TIMING             17u
#define CHT_GATE_MASK_LSB                0u
#define CHT_GATE_HOLD_LSB                8u
#define CHT_GATE_INTERVAL_LSB            32u    /* nanoseconds */
#define CHT_GATE_BASE_TIME_LSB           0u     /* 64 bits, nanoseconds */
#define CHT_GATE_CYCLE_TIME_LSB          64u
#define CHT_GATE_LAST_ENTRY_LSB          96u
#define CHT_GATE_LIST_ENABLE_LSB         100u
#define CHT_GATE_HOLD_MASK_LSB           0u
#define CHT_GATE_LEAD_LSB                32u
#define CHT_GATE_NS_PER_BYTE_LSB         64u
#define CHT_GATE_BYTES_PER_NS_LSB        96u

#endif
