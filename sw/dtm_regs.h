/* =============================================================================
 * dtm_regs.h : Debrecen-TM register offsets, fields and reset values
 * =============================================================================
 */

#ifndef DTM_REGS_H
#define DTM_REGS_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* -----------------------------------------------------------------------------
 * Scalar registers
 * -------------------------------------------------------------------------- */

#define DTM_REG_ID                  0x0000u
#define DTM_REG_BUILD               0x0004u
#define DTM_REG_COMMIT              0x0008u
#define DTM_REG_INT_STATUS          0x000Cu
#define DTM_REG_INT_ENABLE          0x0010u
#define DTM_REG_FREE_CELLS          0x0014u
#define DTM_REG_ECC_SBE_COUNT       0x0018u
#define DTM_REG_ECC_DBE_COUNT       0x001Cu
#define DTM_REG_ECC_LOG_STATUS      0x0020u
#define DTM_REG_ECC_LOG_ENTRY       0x0024u
#define DTM_REG_ECC_LOG_POP         0x0028u
#define DTM_REG_SHARED_WATERMARK    0x0030u
#define DTM_REG_SHARED_SIZE         0x0040u
#define DTM_REG_SLICE_DESC_LIMIT    0x0044u
#define DTM_REG_XON_HYST            0x0048u
#define DTM_REG_EGR_CFG             0x004Cu
#define DTM_REG_WRED_WEIGHT         0x0050u
#define DTM_REG_DESC_RESERVE        0x0054u
#define DTM_REG_PORT_DESC_LIMIT     0x0058u

/* -----------------------------------------------------------------------------
 * Register arrays
 * -------------------------------------------------------------------------- */

#define DTM_CLASSES                 8u
#define DTM_PGS                     8u

#define DTM_CLASS_STRIDE            0x10u
#define DTM_PG_STRIDE               0x10u
#define DTM_PORT_STRIDE             0x10u
#define DTM_WRED_STRIDE             0x10u
#define DTM_PORT_COUNT_STRIDE       0x40u
#define DTM_QUEUE_STRIDE            0x40u
#define DTM_PG_PORT_STRIDE          0x20u
#define DTM_PG_GROUP_STRIDE         0x04u
#define DTM_MC_GROUP_STRIDE         0x04u
#define DTM_SHAPER_PORT_STRIDE      0x100u
#define DTM_SHAPER_CLASS_STRIDE     0x10u

/* Shadowed: written values take effect at the next commit */
#define DTM_REG_CLASS_CFG(c)        (0x0100u + DTM_CLASS_STRIDE * (uint32_t)(c))
#define DTM_REG_QUANTUM(c)          (0x0104u + DTM_CLASS_STRIDE * (uint32_t)(c))
#define DTM_REG_QUEUE_DT(c)         (0x0108u + DTM_CLASS_STRIDE * (uint32_t)(c))

#define DTM_REG_PG_MIN(g)           (0x0200u + DTM_PG_STRIDE * (uint32_t)(g))
#define DTM_REG_PG_DT(g)            (0x0204u + DTM_PG_STRIDE * (uint32_t)(g))
#define DTM_REG_PG_XOFF(g)          (0x0208u + DTM_PG_STRIDE * (uint32_t)(g))
#define DTM_REG_PG_HEADROOM(g)      (0x020Cu + DTM_PG_STRIDE * (uint32_t)(g))

#define DTM_REG_PORT_CFG(p)         (0x0400u + DTM_PORT_STRIDE * (uint32_t)(p))
#define DTM_REG_PORT_CT(p)          (0x0404u + DTM_PORT_STRIDE * (uint32_t)(p))
#define DTM_REG_PORT_CT_START(p)    (0x0408u + DTM_PORT_STRIDE * (uint32_t)(p))

#define DTM_REG_WRED_MIN(c)         (0x0600u + DTM_WRED_STRIDE * (uint32_t)(c))
#define DTM_REG_WRED_MAX(c)         (0x0604u + DTM_WRED_STRIDE * (uint32_t)(c))
#define DTM_REG_WRED_SLOPE(c)       (0x0608u + DTM_WRED_STRIDE * (uint32_t)(c))

/* Port counters. The 64-bit ones hold the low word at the offset given and
 * the high word 4 bytes above it. A read of the low word captures the whole
 * counter, and the high word then returns its captured half. */
#define DTM_REG_RX_PKTS(p)          (0x1000u + DTM_PORT_COUNT_STRIDE * (uint32_t)(p))
#define DTM_REG_RX_BYTES(p)         (0x1008u + DTM_PORT_COUNT_STRIDE * (uint32_t)(p))
#define DTM_REG_RX_DROP(p)          (0x1010u + DTM_PORT_COUNT_STRIDE * (uint32_t)(p))
#define DTM_REG_RX_ERR(p)           (0x1018u + DTM_PORT_COUNT_STRIDE * (uint32_t)(p))
#define DTM_REG_TX_PKTS(p)          (0x1020u + DTM_PORT_COUNT_STRIDE * (uint32_t)(p))
#define DTM_REG_TX_BYTES(p)         (0x1028u + DTM_PORT_COUNT_STRIDE * (uint32_t)(p))
#define DTM_REG_TX_ERR(p)           (0x1030u + DTM_PORT_COUNT_STRIDE * (uint32_t)(p))
#define DTM_REG_TX_UNDERRUN(p)      (0x1034u + DTM_PORT_COUNT_STRIDE * (uint32_t)(p))
#define DTM_REG_TX_DISCARD(p)       (0x1038u + DTM_PORT_COUNT_STRIDE * (uint32_t)(p))

#define DTM_REG_HIGH_WORD(offset)   ((uint32_t)(offset) + 4u)

/* Queue q = 8 * port + class */
#define DTM_QUEUE(p, c)             ((uint32_t)(p) * DTM_CLASSES + (uint32_t)(c))
#define DTM_REG_Q_DEPTH(q)          (0x2000u + DTM_QUEUE_STRIDE * (uint32_t)(q))
#define DTM_REG_Q_WATERMARK(q)      (0x2004u + DTM_QUEUE_STRIDE * (uint32_t)(q))
#define DTM_REG_Q_ENQ_PKTS(q)       (0x2008u + DTM_QUEUE_STRIDE * (uint32_t)(q))
#define DTM_REG_Q_ENQ_BYTES(q)      (0x2010u + DTM_QUEUE_STRIDE * (uint32_t)(q))
#define DTM_REG_Q_DEQ_PKTS(q)       (0x2018u + DTM_QUEUE_STRIDE * (uint32_t)(q))
#define DTM_REG_Q_DEQ_BYTES(q)      (0x2020u + DTM_QUEUE_STRIDE * (uint32_t)(q))
#define DTM_REG_Q_DROP_SHARED(q)    (0x2028u + DTM_QUEUE_STRIDE * (uint32_t)(q))
#define DTM_REG_Q_DROP_QUEUE(q)     (0x202Cu + DTM_QUEUE_STRIDE * (uint32_t)(q))
#define DTM_REG_Q_DROP_DESC(q)      (0x2030u + DTM_QUEUE_STRIDE * (uint32_t)(q))
#define DTM_REG_Q_DROP_WRED(q)      (0x2034u + DTM_QUEUE_STRIDE * (uint32_t)(q))
#define DTM_REG_Q_DROP_LOSSLESS(q)  (0x2038u + DTM_QUEUE_STRIDE * (uint32_t)(q))
#define DTM_REG_Q_ECN_MARKED(q)     (0x203Cu + DTM_QUEUE_STRIDE * (uint32_t)(q))

/* Priority group g of ingress port p */
#define DTM_REG_PG_WATERMARK(p, g) \
  (0x4000u + DTM_PG_PORT_STRIDE * (uint32_t)(p) + DTM_PG_GROUP_STRIDE * (uint32_t)(g))
#define DTM_REG_PG_HR_WATERMARK(p, g) \
  (0x4200u + DTM_PG_PORT_STRIDE * (uint32_t)(p) + DTM_PG_GROUP_STRIDE * (uint32_t)(g))
#define DTM_REG_PG_LOSSLESS_DROP(p, g) \
  (0x4400u + DTM_PG_PORT_STRIDE * (uint32_t)(p) + DTM_PG_GROUP_STRIDE * (uint32_t)(g))

/* Multicast group table entry m, not reset */
#define DTM_REG_MC_GROUP(m)         (0x8000u + DTM_MC_GROUP_STRIDE * (uint32_t)(m))

/* Shapers, shadowed */
#define DTM_REG_CLASS_MAX_RATE(p, c) \
  (0xC000u + DTM_SHAPER_PORT_STRIDE * (uint32_t)(p) + DTM_SHAPER_CLASS_STRIDE * (uint32_t)(c))
#define DTM_REG_CLASS_MAX_BURST(p, c) \
  (0xC004u + DTM_SHAPER_PORT_STRIDE * (uint32_t)(p) + DTM_SHAPER_CLASS_STRIDE * (uint32_t)(c))
#define DTM_REG_CLASS_MIN_RATE(p, c) \
  (0xC008u + DTM_SHAPER_PORT_STRIDE * (uint32_t)(p) + DTM_SHAPER_CLASS_STRIDE * (uint32_t)(c))
#define DTM_REG_CLASS_MIN_BURST(p, c) \
  (0xC00Cu + DTM_SHAPER_PORT_STRIDE * (uint32_t)(p) + DTM_SHAPER_CLASS_STRIDE * (uint32_t)(c))
#define DTM_REG_PORT_MAX_RATE(p)    (0xC080u + DTM_SHAPER_PORT_STRIDE * (uint32_t)(p))
#define DTM_REG_PORT_MAX_BURST(p)   (0xC084u + DTM_SHAPER_PORT_STRIDE * (uint32_t)(p))
#define DTM_REG_PORT_MIN_RATE(p)    (0xC088u + DTM_SHAPER_PORT_STRIDE * (uint32_t)(p))
#define DTM_REG_PORT_MIN_BURST(p)   (0xC08Cu + DTM_SHAPER_PORT_STRIDE * (uint32_t)(p))

/* -----------------------------------------------------------------------------
 * Fields
 * -------------------------------------------------------------------------- */

#define DTM_BUILD_PORTS_SHIFT       0u
#define DTM_BUILD_PORTS_MASK        0x000000FFu
#define DTM_BUILD_BANKS_SHIFT       8u
#define DTM_BUILD_BANKS_MASK        0x0000FF00u
#define DTM_BUILD_ROWS_SHIFT        16u
#define DTM_BUILD_ROWS_MASK         0xFFFF0000u

#define DTM_COMMIT                  0x00000001u

#define DTM_INT_ECC_SBE             0x00000001u
#define DTM_INT_ECC_DBE             0x00000002u
#define DTM_INT_LOSSLESS_DROP       0x00000004u
#define DTM_INT_UNDERRUN            0x00000008u
#define DTM_INT_ECC_LOG_OVERFLOW    0x00000010u
#define DTM_INT_MASK                0x0000001Fu

#define DTM_ECC_LOG_HELD_SHIFT      0u
#define DTM_ECC_LOG_HELD_MASK       0x0000001Fu
#define DTM_ECC_LOG_LOST_SHIFT      16u
#define DTM_ECC_LOG_LOST_MASK       0xFFFF0000u
#define DTM_ECC_LOG_ENTRIES         16u

#define DTM_ECC_ENTRY_DOUBLE        0x00000001u
#define DTM_ECC_ENTRY_WORD_SHIFT    1u
#define DTM_ECC_ENTRY_WORD_MASK     0x0000003Eu
#define DTM_ECC_ENTRY_SYND_SHIFT    6u
#define DTM_ECC_ENTRY_SYND_MASK     0x00003FC0u
#define DTM_ECC_ENTRY_BANK_SHIFT    14u
#define DTM_ECC_ENTRY_BANK_MASK     0x0003C000u
#define DTM_ECC_ENTRY_ROW_SHIFT     18u
#define DTM_ECC_ENTRY_ROW_MASK      0xFFFC0000u

#define DTM_SHARED_SIZE_SHIFT       0u
#define DTM_SHARED_SIZE_MASK        0x0001FFFFu
#define DTM_SLICE_DESC_LIMIT_SHIFT  0u
#define DTM_SLICE_DESC_LIMIT_MASK   0x0000FFFFu
#define DTM_XON_HYST_SHIFT          0u
#define DTM_XON_HYST_MASK           0x0000FFFFu

#define DTM_EGR_CFG_LOW_SHIFT       0u
#define DTM_EGR_CFG_LOW_MASK        0x0000000Fu
#define DTM_EGR_CFG_START_SHIFT     4u
#define DTM_EGR_CFG_START_MASK      0x000000F0u

#define DTM_WRED_WEIGHT_SHIFT       0u
#define DTM_WRED_WEIGHT_MASK        0x0000000Fu
#define DTM_DESC_RESERVE_SHIFT      0u
#define DTM_DESC_RESERVE_MASK       0x0000FFFFu
#define DTM_PORT_DESC_LIMIT_SHIFT   0u
#define DTM_PORT_DESC_LIMIT_MASK    0x0000FFFFu

#define DTM_CLASS_CFG_LOSSLESS      0x00000001u
#define DTM_CLASS_CFG_STRICT        0x00000002u
#define DTM_CLASS_CFG_ECN           0x00000004u
#define DTM_CLASS_CFG_MASK          0x00000007u
#define DTM_QUANTUM_SHIFT           0u
#define DTM_QUANTUM_MASK            0x0000FFFFu
#define DTM_QUEUE_DT_SHIFT          0u
#define DTM_QUEUE_DT_MASK           0x00000007u

#define DTM_PG_MIN_SHIFT            0u
#define DTM_PG_MIN_MASK             0x0000FFFFu
#define DTM_PG_DT_SHIFT             0u
#define DTM_PG_DT_MASK              0x00000007u
#define DTM_PG_XOFF_SHIFT           0u
#define DTM_PG_XOFF_MASK            0x0000FFFFu
#define DTM_PG_HEADROOM_SHIFT       0u
#define DTM_PG_HEADROOM_MASK        0x0000FFFFu

#define DTM_PORT_CFG_SPEED_SHIFT    0u
#define DTM_PORT_CFG_SPEED_MASK     0x00000003u
#define DTM_SPEED_100G              0u
#define DTM_SPEED_50G               1u
#define DTM_SPEED_25G               2u
#define DTM_SPEED_10G               3u

/* Bit e selects cut-through toward egress port e (ports of the build only) */
#define DTM_PORT_CT_SHIFT           0u
#define DTM_PORT_CT_MASK            0x0000FFFFu
#define DTM_PORT_CT_START_SHIFT     0u
#define DTM_PORT_CT_START_MASK      0x0000007Fu

#define DTM_WRED_MIN_MASK           0x0000FFFFu
#define DTM_WRED_MAX_MASK           0x0000FFFFu
#define DTM_WRED_SLOPE_MASK         0x0000FFFFu

/* Bit p selects target port p (ports of the build only) */
#define DTM_MC_GROUP_MASK           0x0000FFFFu

/* Rates in bytes per cycle with 20 fraction bits, 0 turns the shaper off */
#define DTM_RATE_FRAC_BITS          20u
#define DTM_RATE_MASK               0xFFFFFFFFu
#define DTM_BURST_MASK              0x0000FFFFu

/* -----------------------------------------------------------------------------
 * Reset values
 * -------------------------------------------------------------------------- */

#define DTM_ID_VALUE                0x44544D02u

#define DTM_BUILD_VALUE(ports, banks, rows) \
  (((uint32_t)(rows) << DTM_BUILD_ROWS_SHIFT) | ((uint32_t)(banks) << DTM_BUILD_BANKS_SHIFT) | \
   ((uint32_t)(ports) << DTM_BUILD_PORTS_SHIFT))

/* Buffer values scaled by the cells per port, 2,048 in the full build */
#define DTM_PORT_CELLS(ports, banks, rows) \
  ((uint32_t)(banks) * (uint32_t)(rows) / (uint32_t)(ports))
#define DTM_PORT_SCALED(value, ports, banks, rows) \
  ((uint32_t)(value) * DTM_PORT_CELLS(ports, banks, rows) / 2048u)
#define DTM_PG_MIN_RESET_OF(ports, banks, rows) DTM_PORT_SCALED(16u, ports, banks, rows)
#define DTM_PG_XOFF_RESET_OF(ports, banks, rows) DTM_PORT_SCALED(1024u, ports, banks, rows)

/* Buffer less one 72-cell frame per port and the default minimums */
#define DTM_SHARED_SIZE_RESET(ports, banks, rows) \
  ((uint32_t)(banks) * (uint32_t)(rows) - 72u * (uint32_t)(ports) - \
   8u * DTM_PG_MIN_RESET_OF(ports, banks, rows) * (uint32_t)(ports))

/* Descriptors of a slice less 16 per lane, split into reserve and limit */
#define DTM_SLICE_DESCS(lanes, lane_descs) \
  ((uint32_t)(lanes) * ((uint32_t)(lane_descs) - 16u))
#define DTM_DESC_RESERVE_RESET(ports, lanes, lane_descs) \
  ((614u * (uint32_t)(ports) < 3u * DTM_SLICE_DESCS(lanes, lane_descs) / 4u) ? \
   614u * (uint32_t)(ports) : 3u * DTM_SLICE_DESCS(lanes, lane_descs) / 4u)
#define DTM_SLICE_DESC_LIMIT_RESET(ports, lanes, lane_descs) \
  (DTM_SLICE_DESCS(lanes, lane_descs) - DTM_DESC_RESERVE_RESET(ports, lanes, lane_descs))
#define DTM_PORT_DESC_LIMIT_RESET(ports, lanes, lane_descs) \
  (DTM_SLICE_DESC_LIMIT_RESET(ports, lanes, lane_descs) / 2u)

#define DTM_COMMIT_RESET            0u
#define DTM_XON_HYST_RESET          32u
#define DTM_EGR_CFG_RESET           0x33u
#define DTM_WRED_WEIGHT_RESET       4u
#define DTM_CLASS_CFG_RESET         0u
#define DTM_QUANTUM_RESET           2048u
#define DTM_QUEUE_DT_RESET          1u
#define DTM_PG_MIN_RESET            DTM_FULL_PG_MIN_RESET
#define DTM_PG_DT_RESET             1u
#define DTM_PG_XOFF_RESET           DTM_FULL_PG_XOFF_RESET
#define DTM_PG_HEADROOM_RESET       420u
#define DTM_PORT_CFG_RESET          0u
#define DTM_PORT_CT_RESET           0u
#define DTM_PORT_CT_START_RESET     2u
#define DTM_WRED_MIN_RESET          0u
#define DTM_WRED_MAX_RESET          0u
#define DTM_WRED_SLOPE_RESET        0u
#define DTM_RATE_RESET              0u
#define DTM_BURST_RESET             16384u

/* -----------------------------------------------------------------------------
 * Builds
 * -------------------------------------------------------------------------- */

#define DTM_FULL_PORTS              16u
#define DTM_FULL_BANKS              16u
#define DTM_FULL_ROWS               2048u
#define DTM_FULL_LANES              8u
#define DTM_FULL_LANE_DESCS         2048u
#define DTM_FULL_MC_GROUPS          4096u

#define DTM_REDUCED_PORTS           4u
#define DTM_REDUCED_BANKS           4u
#define DTM_REDUCED_ROWS            256u
#define DTM_REDUCED_LANES           8u
#define DTM_REDUCED_LANE_DESCS      64u
#define DTM_REDUCED_MC_GROUPS       256u

#define DTM_FULL_BUILD_VALUE \
  DTM_BUILD_VALUE(DTM_FULL_PORTS, DTM_FULL_BANKS, DTM_FULL_ROWS)
#define DTM_FULL_FREE_CELLS_RESET   (DTM_FULL_BANKS * DTM_FULL_ROWS)
#define DTM_FULL_SHARED_SIZE_RESET \
  DTM_SHARED_SIZE_RESET(DTM_FULL_PORTS, DTM_FULL_BANKS, DTM_FULL_ROWS)
#define DTM_FULL_PG_MIN_RESET \
  DTM_PG_MIN_RESET_OF(DTM_FULL_PORTS, DTM_FULL_BANKS, DTM_FULL_ROWS)
#define DTM_FULL_PG_XOFF_RESET \
  DTM_PG_XOFF_RESET_OF(DTM_FULL_PORTS, DTM_FULL_BANKS, DTM_FULL_ROWS)
#define DTM_FULL_DESC_RESERVE_RESET \
  DTM_DESC_RESERVE_RESET(DTM_FULL_PORTS, DTM_FULL_LANES, DTM_FULL_LANE_DESCS)
#define DTM_FULL_SLICE_DESC_LIMIT_RESET \
  DTM_SLICE_DESC_LIMIT_RESET(DTM_FULL_PORTS, DTM_FULL_LANES, DTM_FULL_LANE_DESCS)
#define DTM_FULL_PORT_DESC_LIMIT_RESET \
  DTM_PORT_DESC_LIMIT_RESET(DTM_FULL_PORTS, DTM_FULL_LANES, DTM_FULL_LANE_DESCS)

#define DTM_REDUCED_BUILD_VALUE \
  DTM_BUILD_VALUE(DTM_REDUCED_PORTS, DTM_REDUCED_BANKS, DTM_REDUCED_ROWS)
#define DTM_REDUCED_FREE_CELLS_RESET (DTM_REDUCED_BANKS * DTM_REDUCED_ROWS)
#define DTM_REDUCED_SHARED_SIZE_RESET \
  DTM_SHARED_SIZE_RESET(DTM_REDUCED_PORTS, DTM_REDUCED_BANKS, DTM_REDUCED_ROWS)
#define DTM_REDUCED_PG_MIN_RESET \
  DTM_PG_MIN_RESET_OF(DTM_REDUCED_PORTS, DTM_REDUCED_BANKS, DTM_REDUCED_ROWS)
#define DTM_REDUCED_PG_XOFF_RESET \
  DTM_PG_XOFF_RESET_OF(DTM_REDUCED_PORTS, DTM_REDUCED_BANKS, DTM_REDUCED_ROWS)
#define DTM_REDUCED_DESC_RESERVE_RESET \
  DTM_DESC_RESERVE_RESET(DTM_REDUCED_PORTS, DTM_REDUCED_LANES, DTM_REDUCED_LANE_DESCS)
#define DTM_REDUCED_SLICE_DESC_LIMIT_RESET \
  DTM_SLICE_DESC_LIMIT_RESET(DTM_REDUCED_PORTS, DTM_REDUCED_LANES, DTM_REDUCED_LANE_DESCS)
#define DTM_REDUCED_PORT_DESC_LIMIT_RESET \
  DTM_PORT_DESC_LIMIT_RESET(DTM_REDUCED_PORTS, DTM_REDUCED_LANES, DTM_REDUCED_LANE_DESCS)

/* -----------------------------------------------------------------------------
 * Register table
 * -------------------------------------------------------------------------- */

/* RO64 is a read-only 64-bit counter whose high word follows the low word.
 * WM is a watermark, read-only but set to the present value by any write.
 * WO reads as zero and acts on any write. RW_TABLE is read-write with no
 * reset value (a RAM), so its reset field carries no meaning. */
#define DTM_ACCESS_RO               0u
#define DTM_ACCESS_RW               1u
#define DTM_ACCESS_RW1C             2u
#define DTM_ACCESS_RO64             3u
#define DTM_ACCESS_WM               4u
#define DTM_ACCESS_WO               5u
#define DTM_ACCESS_RW_TABLE         6u

typedef struct {
  const char *name;
  uint32_t    offset;
  uint32_t    access;
  uint32_t    reset;
  uint32_t    writable;
} dtm_reg_info_t;

#if defined(__GNUC__)
#define DTM_MAYBE_UNUSED __attribute__((unused))
#else
#define DTM_MAYBE_UNUSED
#endif

/*
 * Scalars and the first instance of every array. Reset values that depend on
 * the build (BUILD, FREE_CELLS, SHARED_SIZE, SLICE_DESC_LIMIT, DESC_RESERVE,
 * PORT_DESC_LIMIT) are those of the full build. PORT_CT and MC_GROUP hold one
 * bit per port, so only their low 4 bits are writable in the reduced build.
 * COMMIT reads as zero, so none of its bits reads back.
 */
static const dtm_reg_info_t dtm_reg_table[] DTM_MAYBE_UNUSED = {
  {"ID",                     DTM_REG_ID,                     DTM_ACCESS_RO,       DTM_ID_VALUE,                    0u},
  {"BUILD",                  DTM_REG_BUILD,                  DTM_ACCESS_RO,       DTM_FULL_BUILD_VALUE,            0u},
  {"COMMIT",                 DTM_REG_COMMIT,                 DTM_ACCESS_RW,       DTM_COMMIT_RESET,                0u},
  {"INT_STATUS",             DTM_REG_INT_STATUS,             DTM_ACCESS_RW1C,     0u,                              DTM_INT_MASK},
  {"INT_ENABLE",             DTM_REG_INT_ENABLE,             DTM_ACCESS_RW,       0u,                              DTM_INT_MASK},
  {"FREE_CELLS",             DTM_REG_FREE_CELLS,             DTM_ACCESS_RO,       DTM_FULL_FREE_CELLS_RESET,       0u},
  {"ECC_SBE_COUNT",          DTM_REG_ECC_SBE_COUNT,          DTM_ACCESS_RO,       0u,                              0u},
  {"ECC_DBE_COUNT",          DTM_REG_ECC_DBE_COUNT,          DTM_ACCESS_RO,       0u,                              0u},
  {"ECC_LOG_STATUS",         DTM_REG_ECC_LOG_STATUS,         DTM_ACCESS_RO,       0u,                              0u},
  {"ECC_LOG_ENTRY",          DTM_REG_ECC_LOG_ENTRY,          DTM_ACCESS_RO,       0u,                              0u},
  {"ECC_LOG_POP",            DTM_REG_ECC_LOG_POP,            DTM_ACCESS_WO,       0u,                              0u},
  {"SHARED_WATERMARK",       DTM_REG_SHARED_WATERMARK,       DTM_ACCESS_WM,       0u,                              0u},
  {"SHARED_SIZE",            DTM_REG_SHARED_SIZE,            DTM_ACCESS_RW,       DTM_FULL_SHARED_SIZE_RESET,      DTM_SHARED_SIZE_MASK},
  {"SLICE_DESC_LIMIT",       DTM_REG_SLICE_DESC_LIMIT,       DTM_ACCESS_RW,       DTM_FULL_SLICE_DESC_LIMIT_RESET, DTM_SLICE_DESC_LIMIT_MASK},
  {"XON_HYST",               DTM_REG_XON_HYST,               DTM_ACCESS_RW,       DTM_XON_HYST_RESET,              DTM_XON_HYST_MASK},
  {"EGR_CFG",                DTM_REG_EGR_CFG,                DTM_ACCESS_RW,       DTM_EGR_CFG_RESET,               DTM_EGR_CFG_LOW_MASK | DTM_EGR_CFG_START_MASK},
  {"WRED_WEIGHT",            DTM_REG_WRED_WEIGHT,            DTM_ACCESS_RW,       DTM_WRED_WEIGHT_RESET,           DTM_WRED_WEIGHT_MASK},
  {"DESC_RESERVE",           DTM_REG_DESC_RESERVE,           DTM_ACCESS_RW,       DTM_FULL_DESC_RESERVE_RESET,     DTM_DESC_RESERVE_MASK},
  {"PORT_DESC_LIMIT",        DTM_REG_PORT_DESC_LIMIT,        DTM_ACCESS_RW,       DTM_FULL_PORT_DESC_LIMIT_RESET,  DTM_PORT_DESC_LIMIT_MASK},
  {"CLASS_CFG[0]",           DTM_REG_CLASS_CFG(0),           DTM_ACCESS_RW,       DTM_CLASS_CFG_RESET,             DTM_CLASS_CFG_MASK},
  {"QUANTUM[0]",             DTM_REG_QUANTUM(0),             DTM_ACCESS_RW,       DTM_QUANTUM_RESET,               DTM_QUANTUM_MASK},
  {"QUEUE_DT[0]",            DTM_REG_QUEUE_DT(0),            DTM_ACCESS_RW,       DTM_QUEUE_DT_RESET,              DTM_QUEUE_DT_MASK},
  {"PG_MIN[0]",              DTM_REG_PG_MIN(0),              DTM_ACCESS_RW,       DTM_PG_MIN_RESET,                DTM_PG_MIN_MASK},
  {"PG_DT[0]",               DTM_REG_PG_DT(0),               DTM_ACCESS_RW,       DTM_PG_DT_RESET,                 DTM_PG_DT_MASK},
  {"PG_XOFF[0]",             DTM_REG_PG_XOFF(0),             DTM_ACCESS_RW,       DTM_PG_XOFF_RESET,               DTM_PG_XOFF_MASK},
  {"PG_HEADROOM[0]",         DTM_REG_PG_HEADROOM(0),         DTM_ACCESS_RW,       DTM_PG_HEADROOM_RESET,           DTM_PG_HEADROOM_MASK},
  {"PORT_CFG[0]",            DTM_REG_PORT_CFG(0),            DTM_ACCESS_RW,       DTM_PORT_CFG_RESET,              DTM_PORT_CFG_SPEED_MASK},
  {"PORT_CT[0]",             DTM_REG_PORT_CT(0),             DTM_ACCESS_RW,       DTM_PORT_CT_RESET,               DTM_PORT_CT_MASK},
  {"PORT_CT_START[0]",       DTM_REG_PORT_CT_START(0),       DTM_ACCESS_RW,       DTM_PORT_CT_START_RESET,         DTM_PORT_CT_START_MASK},
  {"WRED_MIN[0]",            DTM_REG_WRED_MIN(0),            DTM_ACCESS_RW,       DTM_WRED_MIN_RESET,              DTM_WRED_MIN_MASK},
  {"WRED_MAX[0]",            DTM_REG_WRED_MAX(0),            DTM_ACCESS_RW,       DTM_WRED_MAX_RESET,              DTM_WRED_MAX_MASK},
  {"WRED_SLOPE[0]",          DTM_REG_WRED_SLOPE(0),          DTM_ACCESS_RW,       DTM_WRED_SLOPE_RESET,            DTM_WRED_SLOPE_MASK},
  {"RX_PKTS[0]",             DTM_REG_RX_PKTS(0),             DTM_ACCESS_RO64,     0u,                              0u},
  {"RX_BYTES[0]",            DTM_REG_RX_BYTES(0),            DTM_ACCESS_RO64,     0u,                              0u},
  {"RX_DROP[0]",             DTM_REG_RX_DROP(0),             DTM_ACCESS_RO64,     0u,                              0u},
  {"RX_ERR[0]",              DTM_REG_RX_ERR(0),              DTM_ACCESS_RO64,     0u,                              0u},
  {"TX_PKTS[0]",             DTM_REG_TX_PKTS(0),             DTM_ACCESS_RO64,     0u,                              0u},
  {"TX_BYTES[0]",            DTM_REG_TX_BYTES(0),            DTM_ACCESS_RO64,     0u,                              0u},
  {"TX_ERR[0]",              DTM_REG_TX_ERR(0),              DTM_ACCESS_RO,       0u,                              0u},
  {"TX_UNDERRUN[0]",         DTM_REG_TX_UNDERRUN(0),         DTM_ACCESS_RO,       0u,                              0u},
  {"TX_DISCARD[0]",          DTM_REG_TX_DISCARD(0),          DTM_ACCESS_RO,       0u,                              0u},
  {"Q_DEPTH[0]",             DTM_REG_Q_DEPTH(0),             DTM_ACCESS_RO,       0u,                              0u},
  {"Q_WATERMARK[0]",         DTM_REG_Q_WATERMARK(0),         DTM_ACCESS_WM,       0u,                              0u},
  {"Q_ENQ_PKTS[0]",          DTM_REG_Q_ENQ_PKTS(0),          DTM_ACCESS_RO64,     0u,                              0u},
  {"Q_ENQ_BYTES[0]",         DTM_REG_Q_ENQ_BYTES(0),         DTM_ACCESS_RO64,     0u,                              0u},
  {"Q_DEQ_PKTS[0]",          DTM_REG_Q_DEQ_PKTS(0),          DTM_ACCESS_RO64,     0u,                              0u},
  {"Q_DEQ_BYTES[0]",         DTM_REG_Q_DEQ_BYTES(0),         DTM_ACCESS_RO64,     0u,                              0u},
  {"Q_DROP_SHARED[0]",       DTM_REG_Q_DROP_SHARED(0),       DTM_ACCESS_RO,       0u,                              0u},
  {"Q_DROP_QUEUE[0]",        DTM_REG_Q_DROP_QUEUE(0),        DTM_ACCESS_RO,       0u,                              0u},
  {"Q_DROP_DESC[0]",         DTM_REG_Q_DROP_DESC(0),         DTM_ACCESS_RO,       0u,                              0u},
  {"Q_DROP_WRED[0]",         DTM_REG_Q_DROP_WRED(0),         DTM_ACCESS_RO,       0u,                              0u},
  {"Q_DROP_LOSSLESS[0]",     DTM_REG_Q_DROP_LOSSLESS(0),     DTM_ACCESS_RO,       0u,                              0u},
  {"Q_ECN_MARKED[0]",        DTM_REG_Q_ECN_MARKED(0),        DTM_ACCESS_RO,       0u,                              0u},
  {"PG_WATERMARK[0][0]",     DTM_REG_PG_WATERMARK(0, 0),     DTM_ACCESS_WM,       0u,                              0u},
  {"PG_HR_WATERMARK[0][0]",  DTM_REG_PG_HR_WATERMARK(0, 0),  DTM_ACCESS_WM,       0u,                              0u},
  {"PG_LOSSLESS_DROP[0][0]", DTM_REG_PG_LOSSLESS_DROP(0, 0), DTM_ACCESS_RO,       0u,                              0u},
  {"MC_GROUP[0]",            DTM_REG_MC_GROUP(0),            DTM_ACCESS_RW_TABLE, 0u,                              DTM_MC_GROUP_MASK},
  {"CLASS_MAX_RATE[0][0]",   DTM_REG_CLASS_MAX_RATE(0, 0),   DTM_ACCESS_RW,       DTM_RATE_RESET,                  DTM_RATE_MASK},
  {"CLASS_MAX_BURST[0][0]",  DTM_REG_CLASS_MAX_BURST(0, 0),  DTM_ACCESS_RW,       DTM_BURST_RESET,                 DTM_BURST_MASK},
  {"CLASS_MIN_RATE[0][0]",   DTM_REG_CLASS_MIN_RATE(0, 0),   DTM_ACCESS_RW,       DTM_RATE_RESET,                  DTM_RATE_MASK},
  {"CLASS_MIN_BURST[0][0]",  DTM_REG_CLASS_MIN_BURST(0, 0),  DTM_ACCESS_RW,       DTM_BURST_RESET,                 DTM_BURST_MASK},
  {"PORT_MAX_RATE[0]",       DTM_REG_PORT_MAX_RATE(0),       DTM_ACCESS_RW,       DTM_RATE_RESET,                  DTM_RATE_MASK},
  {"PORT_MAX_BURST[0]",      DTM_REG_PORT_MAX_BURST(0),      DTM_ACCESS_RW,       DTM_BURST_RESET,                 DTM_BURST_MASK},
  {"PORT_MIN_RATE[0]",       DTM_REG_PORT_MIN_RATE(0),       DTM_ACCESS_RW,       DTM_RATE_RESET,                  DTM_RATE_MASK},
  {"PORT_MIN_BURST[0]",      DTM_REG_PORT_MIN_BURST(0),      DTM_ACCESS_RW,       DTM_BURST_RESET,                 DTM_BURST_MASK},
};

#define DTM_REG_TABLE_SIZE (sizeof(dtm_reg_table) / sizeof(dtm_reg_table[0]))

#ifdef __cplusplus
}
#endif

#endif /* DTM_REGS_H */
