/* =============================================================================
 * dtm_regs_dpi.c : register header table exported to the testbench
 * ============================================================================= */

#include <stdint.h>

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

#ifdef __cplusplus
}
#endif
