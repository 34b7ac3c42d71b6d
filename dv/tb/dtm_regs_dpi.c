/* =============================================================================
 * dtm_regs_dpi.c : register header table exported to the testbench
 * ============================================================================= */

#include <stdint.h>
#include <string.h>

#include "dtm_regs.h"

/* Verilator compiles this file as C++, so the exports need C linkage */
#ifdef __cplusplus
extern "C" {
#endif

static int in_range(int index) { return index >= 0 && index < (int)DTM_REG_TABLE_SIZE; }

int dtm_regs_count(void) { return (int)DTM_REG_TABLE_SIZE; }

const char *dtm_regs_name(int index) { return in_range(index) ? dtm_reg_table[index].name : ""; }

unsigned dtm_regs_offset(int index) { return in_range(index) ? dtm_reg_table[index].offset : 0u; }

int dtm_regs_access(int index) { return in_range(index) ? (int)dtm_reg_table[index].access : -1; }

unsigned dtm_regs_reset(int index) { return in_range(index) ? dtm_reg_table[index].reset : 0u; }

unsigned dtm_regs_mask(int index) { return in_range(index) ? dtm_reg_table[index].writable : 0u; }

/* -----------------------------------------------------------------------------
 * Header view for the register map test
 * -------------------------------------------------------------------------- */

int dtm_header_count(void) { return dtm_regs_count(); }

const char *dtm_header_name(int index) { return dtm_regs_name(index); }

unsigned dtm_header_offset(int index) { return dtm_regs_offset(index); }

int dtm_header_access(int index) { return dtm_regs_access(index); }

unsigned dtm_header_reset(int index) { return dtm_regs_reset(index); }

unsigned dtm_header_mask(int index) { return dtm_regs_mask(index); }

/* Access code of the header for a kind name, -1 when the header has none */
int dtm_header_access_code(const char *kind) {
  if (strcmp(kind, "RO") == 0) return (int)DTM_ACCESS_RO;
  if (strcmp(kind, "RW") == 0) return (int)DTM_ACCESS_RW;
  if (strcmp(kind, "RW1C") == 0) return (int)DTM_ACCESS_RW1C;
#ifdef DTM_ACCESS_RO64
  if (strcmp(kind, "RO64") == 0) return (int)DTM_ACCESS_RO64;
#endif
#ifdef DTM_ACCESS_RW_TABLE
  if (strcmp(kind, "RW_TABLE") == 0) return (int)DTM_ACCESS_RW_TABLE;
#endif
#ifdef DTM_ACCESS_WO
  if (strcmp(kind, "WO") == 0) return (int)DTM_ACCESS_WO;
#endif
#ifdef DTM_ACCESS_WM
  if (strcmp(kind, "WM") == 0) return (int)DTM_ACCESS_WM;
#endif
  return -1;
}

/* Reset values that depend on the build. 0: not build-dependent, 1: value
 * given for the build asked for, 2: build-dependent with no value here. */
static int build_pick(int reduced, uint32_t full, int have_reduced, uint32_t small, int *value) {
  if (!reduced) {
    *value = (int)full;
    return 1;
  }
  if (!have_reduced) return 2;
  *value = (int)small;
  return 1;
}

int dtm_header_build_value(const char *name, int reduced, int *value) {
  *value = 0;
  if (strcmp(name, "BUILD") == 0)
    return build_pick(reduced, DTM_FULL_BUILD_VALUE, 1, DTM_REDUCED_BUILD_VALUE, value);
  if (strcmp(name, "FREE_CELLS") == 0)
    return build_pick(reduced, DTM_FULL_FREE_CELLS_RESET, 1, DTM_REDUCED_FREE_CELLS_RESET, value);
  if (strcmp(name, "SHARED_SIZE") == 0)
    return build_pick(reduced, DTM_FULL_SHARED_SIZE_RESET, 1, DTM_REDUCED_SHARED_SIZE_RESET,
                      value);
  if (strcmp(name, "SLICE_DESC_LIMIT") == 0)
    return build_pick(reduced, DTM_FULL_SLICE_DESC_LIMIT_RESET, 1,
                      DTM_REDUCED_SLICE_DESC_LIMIT_RESET, value);
#if defined(DTM_FULL_DESC_RESERVE_RESET) && defined(DTM_REDUCED_DESC_RESERVE_RESET)
  if (strcmp(name, "DESC_RESERVE") == 0)
    return build_pick(reduced, DTM_FULL_DESC_RESERVE_RESET, 1, DTM_REDUCED_DESC_RESERVE_RESET,
                      value);
#else
  if (strcmp(name, "DESC_RESERVE") == 0) return 2;
#endif
#if defined(DTM_FULL_PG_MIN_RESET) && defined(DTM_REDUCED_PG_MIN_RESET)
  if (strncmp(name, "PG_MIN[", 7) == 0)
    return build_pick(reduced, DTM_FULL_PG_MIN_RESET, 1, DTM_REDUCED_PG_MIN_RESET, value);
#endif
#if defined(DTM_FULL_PG_XOFF_RESET) && defined(DTM_REDUCED_PG_XOFF_RESET)
  if (strncmp(name, "PG_XOFF[", 8) == 0)
    return build_pick(reduced, DTM_FULL_PG_XOFF_RESET, 1, DTM_REDUCED_PG_XOFF_RESET, value);
#endif
#if defined(DTM_FULL_PORT_DESC_LIMIT_RESET) && defined(DTM_REDUCED_PORT_DESC_LIMIT_RESET)
  if (strcmp(name, "PORT_DESC_LIMIT") == 0)
    return build_pick(reduced, DTM_FULL_PORT_DESC_LIMIT_RESET, 1,
                      DTM_REDUCED_PORT_DESC_LIMIT_RESET, value);
#else
  if (strcmp(name, "PORT_DESC_LIMIT") == 0) return 2;
#endif
  return 0;
}

#ifdef __cplusplus
}
#endif
