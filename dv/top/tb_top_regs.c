/* Register offsets for the top-level testbench, taken from the software register header */
#include <string.h>

#include "../../sw/include/hnd_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

struct reg_name {
  const char *name;
  unsigned int offset;
};

static const struct reg_name plain_regs[] = {
  {"ID", HND_REG_ID},
  {"BUILD", HND_REG_BUILD},
  {"CTRL", HND_REG_CTRL},
  {"COMMIT", HND_REG_COMMIT},
  {"TABLE_COUNT", HND_REG_TABLE_COUNT},
  {"MARGIN_THRESH", HND_REG_MARGIN_THRESH},
  {"MSTOP_BOUNDS", HND_REG_MSTOP_BOUNDS},
  {"STATUS", HND_REG_STATUS},
  {"IRQ_ENABLE", HND_REG_IRQ_ENABLE},
  {"IRQ_PENDING", HND_REG_IRQ_PENDING},
  {"SLOT_COUNT", HND_REG_SLOT_COUNT},
  {"BUS_ERR_STATUS", HND_REG_BUS_ERR_STATUS},
  {"DESC_BASE_LO", HND_REG_DESC_BASE_LO},
  {"DESC_BASE_HI", HND_REG_DESC_BASE_HI},
  {"DESC_SIZE_LOG", HND_REG_DESC_SIZE_LOG},
  {"DESC_WR_IDX", HND_REG_DESC_WR_IDX},
  {"DESC_RD_IDX", HND_REG_DESC_RD_IDX},
  {"STAT_BASE_LO", HND_REG_STAT_BASE_LO},
  {"STAT_BASE_HI", HND_REG_STAT_BASE_HI},
  {"STAT_SIZE_LOG", HND_REG_STAT_SIZE_LOG},
  {"STAT_WR_IDX", HND_REG_STAT_WR_IDX},
  {"STAT_RD_IDX", HND_REG_STAT_RD_IDX},
  {"CNT_SLOT", HND_REG_CNT_SLOT},
  {"CNT_JOBS", HND_REG_CNT_JOBS},
  {"CNT_MERGED", HND_REG_CNT_MERGED},
  {"CNT_DETECTED", HND_REG_CNT_DETECTED},
  {"CNT_EARLY", HND_REG_CNT_EARLY},
  {"CNT_DROPPED", HND_REG_CNT_DROPPED},
  {"CNT_INVALID", HND_REG_CNT_INVALID},
  {"CNT_MISSING", HND_REG_CNT_MISSING},
  {"CNT_ESCALATED", HND_REG_CNT_ESCALATED},
  {"CNT_SCREENED", HND_REG_CNT_SCREENED},
  {"ERR_FRAMING", HND_REG_ERR_FRAMING},
  {"ERR_STROBE", HND_REG_ERR_STROBE},
  {"ERR_DESC_OVF", HND_REG_ERR_DESC_OVF},
  {"ERR_STAT_OVF", HND_REG_ERR_STAT_OVF},
  {"ERR_BUS", HND_REG_ERR_BUS},
  {"ERR_SLOT_LOST", HND_REG_ERR_SLOT_LOST},
};

/* Byte offset of a named register, or 0xFFFFFFFF for an unknown name.
   ENTRY takes the register index, MSTOP_TABLE the table and the register index, GATE_THRESH
   and SCREEN_THRESH the table, CAR_* the carrier and the RNTI index, RAW the offset itself. */
unsigned int tb_top_reg_offset(const char *name, int i, int j) {
  unsigned int k;

  for (k = 0; k < sizeof(plain_regs) / sizeof(plain_regs[0]); k++) {
    if (strcmp(name, plain_regs[k].name) == 0) {
      return plain_regs[k].offset;
    }
  }
  if (strcmp(name, "RAW") == 0) return (unsigned int)i;
  if (strcmp(name, "ENTRY") == 0) return HND_REG_ENTRY(i);
  if (strcmp(name, "MSTOP_TABLE") == 0) return HND_REG_MSTOP_TABLE(i, j);
  if (strcmp(name, "GATE_THRESH") == 0) return HND_REG_GATE_THRESH(i);
  if (strcmp(name, "SCREEN_THRESH") == 0) return HND_REG_SCREEN_THRESH(i);
  if (strcmp(name, "CAR_RNTI") == 0) return HND_REG_CAR_RNTI(i, j);
  if (strcmp(name, "CAR_RNTI_VALID") == 0) return HND_REG_CAR_RNTI_VALID(i);
  if (strcmp(name, "CAR_SIZES") == 0) return HND_REG_CAR_SIZES(i);
  if (strcmp(name, "CAR_CCE_BASE") == 0) return HND_REG_CAR_CCE_BASE(i);
  if (strcmp(name, "CAR_CCE_COUNT") == 0) return HND_REG_CAR_CCE_COUNT(i);
  return 0xFFFFFFFFu;
}

unsigned int tb_top_id_value(void) { return HND_ID_VALUE; }

#ifdef __cplusplus
}
#endif
