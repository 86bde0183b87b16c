#ifndef SBY_REGS_H
#define SBY_REGS_H

/* Register addresses (8-bit address, 16-bit data) */
#define SBY_REG_FORMAT            0x00u
#define SBY_REG_LANES             0x01u
#define SBY_REG_EVENTS_PER_STREAM 0x02u
#define SBY_REG_HIT_LIMIT         0x03u
#define SBY_REG_COL_TIMEOUT       0x04u
#define SBY_REG_EOC_WATERMARK     0x05u
#define SBY_REG_SERVICE_PERIOD    0x06u
#define SBY_REG_POWER             0x07u
#define SBY_REG_LINK_TEST         0x08u
#define SBY_REG_LINK_WORD         0x09u
#define SBY_REG_HIST_CTRL         0x0Bu
#define SBY_REG_HIST_FIRST        0x0Cu
#define SBY_REG_HIST_ADDR         0x0Du
#define SBY_REG_HIST_DATA         0x0Eu
#define SBY_REG_TRIG_ACCEPTED     0x10u
#define SBY_REG_TRIG_REFUSED      0x11u
#define SBY_REG_EOC_OVERFLOW      0x12u
#define SBY_REG_COL_TIMEOUTS      0x13u
#define SBY_REG_COL_ERRORS        0x14u
#define SBY_REG_HIT_LIMIT_TRUNC   0x15u
#define SBY_REG_CMD_ERRORS        0x16u
#define SBY_REG_SEU_CORRECTED     0x17u
#define SBY_REG_READBACK_DROPPED  0x18u
#define SBY_REG_IN_FLIGHT         0x19u
#define SBY_REG_CHIP_STATUS       0x1Au
#define SBY_REG_HIST_STATUS       0x1Cu
#define SBY_REG_HIST_REGIONS      0x1Du
#define SBY_REG_CHIP_ID_CODE      0x1Fu
#define SBY_REG_SELF_TRIG         0x20u
#define SBY_REG_SELF_TRIG_DELAY   0x21u
#define SBY_REG_SELF_TRIG_DEAD    0x22u
#define SBY_REG_TIMESTAMP         0x23u
#define SBY_REG_AGG_CTRL          0x24u
#define SBY_REG_AGG_FORWARDED(n)  (0x28u + (n))
#define SBY_REG_AGG_DROPPED(n)    (0x2Cu + (n))
#define SBY_REG_AGG_ERRORS(n)     (0x30u + (n))

/* FORMAT fields */
#define SBY_FORMAT_TREE_SHIFT      0u
#define SBY_FORMAT_TREE_MASK       0x0001u
#define SBY_FORMAT_TOT_EN_SHIFT    1u
#define SBY_FORMAT_TOT_EN_MASK     0x0002u
#define SBY_FORMAT_CHIPID_EN_SHIFT 2u
#define SBY_FORMAT_CHIPID_EN_MASK  0x0004u
#define SBY_FORMAT_CHIP_ID_SHIFT   3u
#define SBY_FORMAT_CHIP_ID_MASK    0x0018u
#define SBY_FORMAT_TIMESTAMP_SHIFT 5u
#define SBY_FORMAT_TIMESTAMP_MASK  0x0020u

/* LANES field and lane codes */
#define SBY_LANES_CODE_SHIFT 0u
#define SBY_LANES_CODE_MASK  0x0003u
#define SBY_LANES_1          0u
#define SBY_LANES_2          1u
#define SBY_LANES_4          2u

/* Numeric fields and their legal ranges */
#define SBY_EVENTS_PER_STREAM_SHIFT 0u
#define SBY_EVENTS_PER_STREAM_MASK  0x001Fu
#define SBY_EVENTS_PER_STREAM_MIN   1u
#define SBY_EVENTS_PER_STREAM_MAX   16u
#define SBY_HIT_LIMIT_SHIFT         0u
#define SBY_HIT_LIMIT_MASK          0xFFFFu
#define SBY_COL_TIMEOUT_SHIFT       0u
#define SBY_COL_TIMEOUT_MASK        0x00FFu
#define SBY_COL_TIMEOUT_MIN         4u
#define SBY_COL_TIMEOUT_MAX         255u
#define SBY_EOC_WATERMARK_SHIFT     0u
#define SBY_EOC_WATERMARK_MASK      0x03FFu
#define SBY_EOC_WATERMARK_MAX       512u
#define SBY_SERVICE_PERIOD_SHIFT    0u
#define SBY_SERVICE_PERIOD_MASK     0x00FFu
#define SBY_SERVICE_PERIOD_MIN      1u
#define SBY_SERVICE_PERIOD_MAX      255u

/* POWER field */
#define SBY_POWER_GATE_EN_SHIFT 0u
#define SBY_POWER_GATE_EN_MASK  0x0001u

/* LINK_TEST fields and pattern codes */
#define SBY_LINK_TEST_PATTERN_SHIFT 0u
#define SBY_LINK_TEST_PATTERN_MASK  0x0007u
#define SBY_LINK_TEST_INJECT_SHIFT  3u
#define SBY_LINK_TEST_INJECT_MASK   0x0008u
#define SBY_LINK_OFF                0u
#define SBY_LINK_PRBS7              1u
#define SBY_LINK_PRBS15             2u
#define SBY_LINK_PRBS23             3u
#define SBY_LINK_PRBS31             4u
#define SBY_LINK_CLOCK              5u
#define SBY_LINK_FIXED              6u
#define SBY_LINK_COUNTER            7u
#define SBY_LINK_WORD_SHIFT         0u
#define SBY_LINK_WORD_MASK          0xFFFFu

/* ToT histogram fields and ranges */
#define SBY_HIST_CTRL_ENABLE_SHIFT      0u
#define SBY_HIST_CTRL_ENABLE_MASK       0x0001u
#define SBY_HIST_CTRL_CLEAR_SHIFT       1u
#define SBY_HIST_CTRL_CLEAR_MASK        0x0002u
#define SBY_HIST_FIRST_SHIFT            0u
#define SBY_HIST_FIRST_MASK             0x3FFFu
#define SBY_HIST_FIRST_MAX              8960u
#define SBY_HIST_ADDR_BIN_SHIFT         0u
#define SBY_HIST_ADDR_BIN_MASK          0x000Fu
#define SBY_HIST_ADDR_ROW_SHIFT         4u
#define SBY_HIST_ADDR_ROW_MASK          0x0FF0u
#define SBY_HIST_ADDR_MAX               4095u
#define SBY_HIST_DATA_SHIFT             0u
#define SBY_HIST_DATA_MASK              0x0FFFu
#define SBY_HIST_DATA_MAX               4095u
#define SBY_HIST_STATUS_BUSY_SHIFT      0u
#define SBY_HIST_STATUS_BUSY_MASK       0x0001u
#define SBY_HIST_STATUS_SATURATED_SHIFT 1u
#define SBY_HIST_STATUS_SATURATED_MASK  0x0002u
#define SBY_HIST_ROWS                   256u
#define SBY_HIST_BINS                   16u
#define SBY_HIST_REGION(ccol, qrow)     (((ccol) - 1u) * 192u + (qrow))

/* Self-triggered mode fields, ranges and timestamps */
#define SBY_SELF_TRIG_ENABLE_SHIFT  0u
#define SBY_SELF_TRIG_ENABLE_MASK   0x0001u
#define SBY_SELF_TRIG_GROUPS_SHIFT  8u
#define SBY_SELF_TRIG_GROUPS_MASK   0xFF00u
#define SBY_SELF_TRIG_GROUP(g)      (0x0100u << (g))
#define SBY_SELF_TRIG_DELAY_SHIFT   0u
#define SBY_SELF_TRIG_DELAY_MASK    0x03FFu
#define SBY_SELF_TRIG_DELAY_MIN     4u
#define SBY_SELF_TRIG_DELAY_MAX     1023u
#define SBY_SELF_TRIG_DEAD_SHIFT    0u
#define SBY_SELF_TRIG_DEAD_MASK     0x00FFu
#define SBY_SELF_TRIG_DEAD_MIN      2u
#define SBY_SELF_TRIG_DEAD_MAX      255u
#define SBY_TIMESTAMP_SHIFT         0u
#define SBY_TIMESTAMP_MASK          0xFFFFu
#define SBY_TIMESTAMP_BITS          16u
#define SBY_TIMESTAMP_WRAP          65536u
#define SBY_PULSE_TO_LANE_BOUND     32768u

/* Aggregation inputs */
#define SBY_AGG_INPUTS            3u
#define SBY_AGG_CTRL_ENABLE_SHIFT 0u
#define SBY_AGG_CTRL_ENABLE_MASK  0x0007u
#define SBY_AGG_CTRL_ENABLE(n)    (0x0001u << (n))
#define SBY_AGG_FIFO_DEPTH        8u

/* Status fields */
#define SBY_IN_FLIGHT_SHIFT          0u
#define SBY_IN_FLIGHT_MASK           0x007Fu
#define SBY_CHIP_STATUS_LOCKED_SHIFT 0u
#define SBY_CHIP_STATUS_LOCKED_MASK  0x0001u
#define SBY_COUNTER_MAX              0xFFFFu

/* Reset values */
#define SBY_RST_FORMAT            0x0002u
#define SBY_RST_LANES             0x0000u
#define SBY_RST_EVENTS_PER_STREAM 16u
#define SBY_RST_HIT_LIMIT         0u
#define SBY_RST_COL_TIMEOUT       32u
#define SBY_RST_EOC_WATERMARK     192u
#define SBY_RST_SERVICE_PERIOD    8u
#define SBY_RST_POWER             0x0001u
#define SBY_RST_LINK_TEST         0x0000u
#define SBY_RST_LINK_WORD         0x0000u
#define SBY_RST_HIST_CTRL         0x0000u
#define SBY_RST_HIST_FIRST        0x0000u
#define SBY_RST_HIST_ADDR         0x0000u
#define SBY_RST_SELF_TRIG         0xFF00u
#define SBY_RST_SELF_TRIG_DELAY   128u
#define SBY_RST_SELF_TRIG_DEAD    16u
#define SBY_RST_TIMESTAMP         0x0000u
#define SBY_RST_AGG_CTRL          0x0000u
#define SBY_CHIP_ID_CODE          0x5B01u

/* Control block types, bits 63:56 of a block with the control sideband set */
#define SBY_CTRL_TYPE_SHIFT     56u
#define SBY_CTRL_IDLE           0x01u
#define SBY_CTRL_READBACK       0x02u
#define SBY_CTRL_FORMAT         0x03u
#define SBY_CTRL_TEST_START     0x04u
#define SBY_CTRL_CUT            0x05u
#define SBY_CTRL_AGG(n, type)   (0x80u + 0x10u * ((n) + 1u) + (type))
#define SBY_CUT_INPUT_MASK      0x3u
#define SBY_READBACK_ADDR_SHIFT 48u
#define SBY_READBACK_DATA_SHIFT 32u
#define SBY_READBACK_HIST_SHIFT 0u
#define SBY_READBACK_HIST_MASK  0x0FFFu

/* Format marker payload, bits 7:0 of the block */
#define SBY_MARKER_TREE_MASK      0x01u
#define SBY_MARKER_TOT_EN_MASK    0x02u
#define SBY_MARKER_CHIPID_EN_MASK 0x04u
#define SBY_MARKER_CHIP_ID_SHIFT  3u
#define SBY_MARKER_CHIP_ID_MASK   0x18u
#define SBY_MARKER_LANES_SHIFT    5u
#define SBY_MARKER_LANES_MASK     0x60u
#define SBY_MARKER_TIMESTAMP_MASK 0x80u

/* Test-start block payload */
#define SBY_TEST_START_CODE_SHIFT 16u
#define SBY_TEST_START_CODE_MASK  0x7u
#define SBY_TEST_START_WORD_MASK  0xFFFFu

/* Command symbols */
#define SBY_CMD_IDLE    0x6Au
#define SBY_CMD_SYNC    0x81u
#define SBY_CMD_TRIGGER 0x2Bu
#define SBY_CMD_READ    0x2Du
#define SBY_CMD_WRITE   0x33u
#define SBY_CMD_CLEAR   0x35u
#define SBY_CMD_DATA(n) (0x40u | ((n) & 0x0Fu))

#endif
