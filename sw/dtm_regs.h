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
#define DTM_REG_INT_STATUS          0x000Cu
#define DTM_REG_INT_ENABLE          0x0010u
#define DTM_REG_FREE_CELLS          0x0014u
#define DTM_REG_ECC_SBE_COUNT       0x0018u
#define DTM_REG_ECC_DBE_COUNT       0x001Cu
#define DTM_REG_SHARED_SIZE         0x0040u
#define DTM_REG_SLICE_DESC_LIMIT    0x0044u
#define DTM_REG_XON_HYST            0x0048u
#define DTM_REG_EGR_CFG             0x004Cu

/* -----------------------------------------------------------------------------
 * Register arrays
 * -------------------------------------------------------------------------- */

#define DTM_CLASSES                 8u
#define DTM_PGS                     8u

#define DTM_CLASS_STRIDE            0x10u
#define DTM_PG_STRIDE               0x10u
#define DTM_PORT_STRIDE             0x10u
#define DTM_PORT_COUNT_STRIDE       0x40u
#define DTM_QUEUE_STRIDE            0x10u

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

#define DTM_REG_RX_PKTS(p)          (0x1000u + DTM_PORT_COUNT_STRIDE * (uint32_t)(p))
#define DTM_REG_RX_BYTES(p)         (0x1004u + DTM_PORT_COUNT_STRIDE * (uint32_t)(p))
#define DTM_REG_RX_DROP(p)          (0x1008u + DTM_PORT_COUNT_STRIDE * (uint32_t)(p))
#define DTM_REG_RX_ERR(p)           (0x100Cu + DTM_PORT_COUNT_STRIDE * (uint32_t)(p))
#define DTM_REG_TX_PKTS(p)          (0x1010u + DTM_PORT_COUNT_STRIDE * (uint32_t)(p))
#define DTM_REG_TX_BYTES(p)         (0x1014u + DTM_PORT_COUNT_STRIDE * (uint32_t)(p))
#define DTM_REG_TX_ERR(p)           (0x1018u + DTM_PORT_COUNT_STRIDE * (uint32_t)(p))

/* Queue q = 8 * port + class */
#define DTM_QUEUE(p, c)             ((uint32_t)(p) * DTM_CLASSES + (uint32_t)(c))
#define DTM_REG_Q_DEPTH(q)          (0x2000u + DTM_QUEUE_STRIDE * (uint32_t)(q))
#define DTM_REG_Q_DROP(q)           (0x2004u + DTM_QUEUE_STRIDE * (uint32_t)(q))

/* -----------------------------------------------------------------------------
 * Fields
 * -------------------------------------------------------------------------- */

#define DTM_BUILD_PORTS_SHIFT       0u
#define DTM_BUILD_PORTS_MASK        0x000000FFu
#define DTM_BUILD_BANKS_SHIFT       8u
#define DTM_BUILD_BANKS_MASK        0x0000FF00u
#define DTM_BUILD_ROWS_SHIFT        16u
#define DTM_BUILD_ROWS_MASK         0xFFFF0000u

#define DTM_INT_ECC_SBE             0x00000001u
#define DTM_INT_ECC_DBE             0x00000002u
#define DTM_INT_LOSSLESS_DROP       0x00000004u
#define DTM_INT_UNDERRUN            0x00000008u
#define DTM_INT_MASK                0x0000000Fu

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

/* -----------------------------------------------------------------------------
 * Reset values
 * -------------------------------------------------------------------------- */

#define DTM_ID_VALUE                0x44544D01u

#define DTM_BUILD_VALUE(ports, banks, rows) \
  (((uint32_t)(rows) << DTM_BUILD_ROWS_SHIFT) | ((uint32_t)(banks) << DTM_BUILD_BANKS_SHIFT) | \
   ((uint32_t)(ports) << DTM_BUILD_PORTS_SHIFT))

/* Buffer less one 72-cell frame per port and the default minimums */
#define DTM_SHARED_SIZE_RESET(ports, banks, rows) \
  ((uint32_t)(banks) * (uint32_t)(rows) - 72u * (uint32_t)(ports) - \
   8u * 16u * (uint32_t)(ports))

#define DTM_SLICE_DESC_LIMIT_RESET(lanes, lane_descs) \
  ((uint32_t)(lanes) * ((uint32_t)(lane_descs) - 16u))

#define DTM_XON_HYST_RESET          32u
#define DTM_EGR_CFG_RESET           0x23u
#define DTM_CLASS_CFG_RESET         0u
#define DTM_QUANTUM_RESET           2048u
#define DTM_QUEUE_DT_RESET          1u
#define DTM_PG_MIN_RESET            16u
#define DTM_PG_DT_RESET             1u
#define DTM_PG_XOFF_RESET           1024u
#define DTM_PG_HEADROOM_RESET       420u
#define DTM_PORT_CFG_RESET          0u
#define DTM_PORT_CT_RESET           0u
#define DTM_PORT_CT_START_RESET     2u

/* -----------------------------------------------------------------------------
 * Builds
 * -------------------------------------------------------------------------- */

#define DTM_FULL_PORTS              16u
#define DTM_FULL_BANKS              16u
#define DTM_FULL_ROWS               2048u
#define DTM_FULL_LANES              8u
#define DTM_FULL_LANE_DESCS         1024u

#define DTM_REDUCED_PORTS           4u
#define DTM_REDUCED_BANKS           4u
#define DTM_REDUCED_ROWS            256u
#define DTM_REDUCED_LANES           8u
#define DTM_REDUCED_LANE_DESCS      64u

#define DTM_FULL_BUILD_VALUE \
  DTM_BUILD_VALUE(DTM_FULL_PORTS, DTM_FULL_BANKS, DTM_FULL_ROWS)
#define DTM_FULL_FREE_CELLS_RESET   (DTM_FULL_BANKS * DTM_FULL_ROWS)
#define DTM_FULL_SHARED_SIZE_RESET \
  DTM_SHARED_SIZE_RESET(DTM_FULL_PORTS, DTM_FULL_BANKS, DTM_FULL_ROWS)
#define DTM_FULL_SLICE_DESC_LIMIT_RESET \
  DTM_SLICE_DESC_LIMIT_RESET(DTM_FULL_LANES, DTM_FULL_LANE_DESCS)

#define DTM_REDUCED_BUILD_VALUE \
  DTM_BUILD_VALUE(DTM_REDUCED_PORTS, DTM_REDUCED_BANKS, DTM_REDUCED_ROWS)
#define DTM_REDUCED_FREE_CELLS_RESET (DTM_REDUCED_BANKS * DTM_REDUCED_ROWS)
#define DTM_REDUCED_SHARED_SIZE_RESET \
  DTM_SHARED_SIZE_RESET(DTM_REDUCED_PORTS, DTM_REDUCED_BANKS, DTM_REDUCED_ROWS)
#define DTM_REDUCED_SLICE_DESC_LIMIT_RESET \
  DTM_SLICE_DESC_LIMIT_RESET(DTM_REDUCED_LANES, DTM_REDUCED_LANE_DESCS)

/* -----------------------------------------------------------------------------
 * Register table
 * -------------------------------------------------------------------------- */

#define DTM_ACCESS_RO               0u
#define DTM_ACCESS_RW               1u
#define DTM_ACCESS_RW1C             2u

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
 * the build (BUILD, FREE_CELLS, SHARED_SIZE, SLICE_DESC_LIMIT) are those of
 * the full build. PORT_CT holds one bit per port, so only its low 4 bits are
 * writable in the reduced build.
 */
static const dtm_reg_info_t dtm_reg_table[] DTM_MAYBE_UNUSED = {
  {"ID",               DTM_REG_ID,               DTM_ACCESS_RO,   DTM_ID_VALUE,                    0u},
  {"BUILD",            DTM_REG_BUILD,            DTM_ACCESS_RO,   DTM_FULL_BUILD_VALUE,            0u},
  {"INT_STATUS",       DTM_REG_INT_STATUS,       DTM_ACCESS_RW1C, 0u,                              DTM_INT_MASK},
  {"INT_ENABLE",       DTM_REG_INT_ENABLE,       DTM_ACCESS_RW,   0u,                              DTM_INT_MASK},
  {"FREE_CELLS",       DTM_REG_FREE_CELLS,       DTM_ACCESS_RO,   DTM_FULL_FREE_CELLS_RESET,       0u},
  {"ECC_SBE_COUNT",    DTM_REG_ECC_SBE_COUNT,    DTM_ACCESS_RO,   0u,                              0u},
  {"ECC_DBE_COUNT",    DTM_REG_ECC_DBE_COUNT,    DTM_ACCESS_RO,   0u,                              0u},
  {"SHARED_SIZE",      DTM_REG_SHARED_SIZE,      DTM_ACCESS_RW,   DTM_FULL_SHARED_SIZE_RESET,      DTM_SHARED_SIZE_MASK},
  {"SLICE_DESC_LIMIT", DTM_REG_SLICE_DESC_LIMIT, DTM_ACCESS_RW,   DTM_FULL_SLICE_DESC_LIMIT_RESET, DTM_SLICE_DESC_LIMIT_MASK},
  {"XON_HYST",         DTM_REG_XON_HYST,         DTM_ACCESS_RW,   DTM_XON_HYST_RESET,              DTM_XON_HYST_MASK},
  {"EGR_CFG",          DTM_REG_EGR_CFG,          DTM_ACCESS_RW,   DTM_EGR_CFG_RESET,               DTM_EGR_CFG_LOW_MASK | DTM_EGR_CFG_START_MASK},
  {"CLASS_CFG[0]",     DTM_REG_CLASS_CFG(0),     DTM_ACCESS_RW,   DTM_CLASS_CFG_RESET,             DTM_CLASS_CFG_MASK},
  {"QUANTUM[0]",       DTM_REG_QUANTUM(0),       DTM_ACCESS_RW,   DTM_QUANTUM_RESET,               DTM_QUANTUM_MASK},
  {"QUEUE_DT[0]",      DTM_REG_QUEUE_DT(0),      DTM_ACCESS_RW,   DTM_QUEUE_DT_RESET,              DTM_QUEUE_DT_MASK},
  {"PG_MIN[0]",        DTM_REG_PG_MIN(0),        DTM_ACCESS_RW,   DTM_PG_MIN_RESET,                DTM_PG_MIN_MASK},
  {"PG_DT[0]",         DTM_REG_PG_DT(0),         DTM_ACCESS_RW,   DTM_PG_DT_RESET,                 DTM_PG_DT_MASK},
  {"PG_XOFF[0]",       DTM_REG_PG_XOFF(0),       DTM_ACCESS_RW,   DTM_PG_XOFF_RESET,               DTM_PG_XOFF_MASK},
  {"PG_HEADROOM[0]",   DTM_REG_PG_HEADROOM(0),   DTM_ACCESS_RW,   DTM_PG_HEADROOM_RESET,           DTM_PG_HEADROOM_MASK},
  {"PORT_CFG[0]",      DTM_REG_PORT_CFG(0),      DTM_ACCESS_RW,   DTM_PORT_CFG_RESET,              DTM_PORT_CFG_SPEED_MASK},
  {"PORT_CT[0]",       DTM_REG_PORT_CT(0),       DTM_ACCESS_RW,   DTM_PORT_CT_RESET,               DTM_PORT_CT_MASK},
  {"PORT_CT_START[0]", DTM_REG_PORT_CT_START(0), DTM_ACCESS_RW,   DTM_PORT_CT_START_RESET,         DTM_PORT_CT_START_MASK},
  {"RX_PKTS[0]",       DTM_REG_RX_PKTS(0),       DTM_ACCESS_RO,   0u,                              0u},
  {"RX_BYTES[0]",      DTM_REG_RX_BYTES(0),      DTM_ACCESS_RO,   0u,                              0u},
  {"RX_DROP[0]",       DTM_REG_RX_DROP(0),       DTM_ACCESS_RO,   0u,                              0u},
  {"RX_ERR[0]",        DTM_REG_RX_ERR(0),        DTM_ACCESS_RO,   0u,                              0u},
  {"TX_PKTS[0]",       DTM_REG_TX_PKTS(0),       DTM_ACCESS_RO,   0u,                              0u},
  {"TX_BYTES[0]",      DTM_REG_TX_BYTES(0),      DTM_ACCESS_RO,   0u,                              0u},
  {"TX_ERR[0]",        DTM_REG_TX_ERR(0),        DTM_ACCESS_RO,   0u,                              0u},
  {"Q_DEPTH[0]",       DTM_REG_Q_DEPTH(0),       DTM_ACCESS_RO,   0u,                              0u},
  {"Q_DROP[0]",        DTM_REG_Q_DROP(0),        DTM_ACCESS_RO,   0u,                              0u},
};

#define DTM_REG_TABLE_SIZE (sizeof(dtm_reg_table) / sizeof(dtm_reg_table[0]))

#ifdef __cplusplus
}
#endif

#endif /* DTM_REGS_H */
