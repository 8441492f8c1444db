/* Register header values for the register map test */

#include <stddef.h>
#include <string.h>

#include "bn_ntb_regs.h"

struct regmap_entry {
  const char *name;
  unsigned int value;
  int compared;
};

#define ENTRY(macro) {#macro, (unsigned int)(macro), 0}

static struct regmap_entry entries[] = {
    ENTRY(BN_NTB_BAR0_BYTES),
    ENTRY(BN_NTB_PEER_BASE),
    ENTRY(BN_NTB_NUM_DOORBELLS),
    ENTRY(BN_NTB_NUM_SPADS),
    ENTRY(BN_NTB_NUM_MSGS),
    ENTRY(BN_NTB_ID),
    ENTRY(BN_NTB_CAP),
    ENTRY(BN_NTB_CTRL),
    ENTRY(BN_NTB_STATUS),
    ENTRY(BN_NTB_BAR2_XLAT_LO),
    ENTRY(BN_NTB_BAR2_XLAT_HI),
    ENTRY(BN_NTB_BAR2_LIMIT),
    ENTRY(BN_NTB_BAR_SIZE),
    ENTRY(BN_NTB_CPL_TIMEOUT),
    ENTRY(BN_NTB_L1_HYST),
    ENTRY(BN_NTB_COALESCE),
    ENTRY(BN_NTB_ERR_STATUS),
    ENTRY(BN_NTB_CNT_UR),
    ENTRY(BN_NTB_CNT_MALFORMED),
    ENTRY(BN_NTB_CNT_POISONED),
    ENTRY(BN_NTB_CNT_PEER_DROP),
    ENTRY(BN_NTB_CNT_UNEXP_CPL),
    ENTRY(BN_NTB_CNT_TIMEOUT),
    ENTRY(BN_NTB_DB_STATUS),
    ENTRY(BN_NTB_DB_MASK),
    ENTRY(BN_NTB_DB_MASK_SET),
    ENTRY(BN_NTB_DB_MASK_CLR),
    ENTRY(BN_NTB_MSG_STATUS),
    ENTRY(BN_NTB_VEC_MAP_BASE),
    ENTRY(BN_NTB_VEC_MAP_STRIDE),
    ENTRY(BN_NTB_SPAD_BASE),
    ENTRY(BN_NTB_SPAD_STRIDE),
    ENTRY(BN_NTB_MSG_IN_BASE),
    ENTRY(BN_NTB_MSG_IN_STRIDE),
    ENTRY(BN_NTB_SEG_BASE),
    ENTRY(BN_NTB_SEG_STRIDE),
    ENTRY(BN_NTB_RID_BASE),
    ENTRY(BN_NTB_RID_STRIDE),
    ENTRY(BN_NTB_PEER_DB_SET),
    ENTRY(BN_NTB_PEER_SPAD_BASE),
    ENTRY(BN_NTB_PEER_SPAD_STRIDE),
    ENTRY(BN_NTB_PEER_MSG_BASE),
    ENTRY(BN_NTB_PEER_MSG_STRIDE),
    ENTRY(BN_NTB_ID_VALUE),
    ENTRY(BN_NTB_CTRL_RESET),
    ENTRY(BN_NTB_BAR_SIZE_RESET),
    ENTRY(BN_NTB_CPL_TIMEOUT_RESET),
    ENTRY(BN_NTB_L1_HYST_RESET),
    ENTRY(BN_NTB_CAP_NUM_SEGS_SHIFT),
    ENTRY(BN_NTB_CAP_NUM_SEGS_MASK),
    ENTRY(BN_NTB_CAP_NUM_RIDS_SHIFT),
    ENTRY(BN_NTB_CAP_NUM_RIDS_MASK),
    ENTRY(BN_NTB_CAP_MAX_TAG_SHIFT),
    ENTRY(BN_NTB_CAP_MAX_TAG_MASK),
    ENTRY(BN_NTB_CTRL_FWD_EN_SHIFT),
    ENTRY(BN_NTB_CTRL_FWD_EN_MASK),
    ENTRY(BN_NTB_CTRL_BAR2_EN_SHIFT),
    ENTRY(BN_NTB_CTRL_BAR2_EN_MASK),
    ENTRY(BN_NTB_CTRL_BAR4_EN_SHIFT),
    ENTRY(BN_NTB_CTRL_BAR4_EN_MASK),
    ENTRY(BN_NTB_CTRL_POISON_DROP_SHIFT),
    ENTRY(BN_NTB_CTRL_POISON_DROP_MASK),
    ENTRY(BN_NTB_CTRL_RID_CHECK_EN_SHIFT),
    ENTRY(BN_NTB_CTRL_RID_CHECK_EN_MASK),
    ENTRY(BN_NTB_STATUS_LINK_SHIFT),
    ENTRY(BN_NTB_STATUS_LINK_MASK),
    ENTRY(BN_NTB_STATUS_PEER_DOWN_SHIFT),
    ENTRY(BN_NTB_STATUS_PEER_DOWN_MASK),
    ENTRY(BN_NTB_LINK_L0),
    ENTRY(BN_NTB_LINK_L1),
    ENTRY(BN_NTB_LINK_DOWN),
    ENTRY(BN_NTB_BAR2_XLAT_LO_BASE_SHIFT),
    ENTRY(BN_NTB_BAR2_XLAT_LO_BASE_MASK),
    ENTRY(BN_NTB_BAR_SIZE_BAR2_LOG2_SHIFT),
    ENTRY(BN_NTB_BAR_SIZE_BAR2_LOG2_MASK),
    ENTRY(BN_NTB_BAR_SIZE_BAR4_LOG2_SHIFT),
    ENTRY(BN_NTB_BAR_SIZE_BAR4_LOG2_MASK),
    ENTRY(BN_NTB_CPL_TIMEOUT_PRESCALE_SHIFT),
    ENTRY(BN_NTB_CPL_TIMEOUT_PRESCALE_MASK),
    ENTRY(BN_NTB_L1_HYST_CYCLES_SHIFT),
    ENTRY(BN_NTB_L1_HYST_CYCLES_MASK),
    ENTRY(BN_NTB_COALESCE_CYCLES_SHIFT),
    ENTRY(BN_NTB_COALESCE_CYCLES_MASK),
    ENTRY(BN_NTB_ERR_STATUS_OVERFLOW_SHIFT),
    ENTRY(BN_NTB_ERR_STATUS_OVERFLOW_MASK),
    ENTRY(BN_NTB_MSG_STATUS_FULL_SHIFT),
    ENTRY(BN_NTB_MSG_STATUS_FULL_MASK),
    ENTRY(BN_NTB_VEC_MAP_VECTOR_SHIFT),
    ENTRY(BN_NTB_VEC_MAP_VECTOR_MASK),
    ENTRY(BN_NTB_SEG_LO_EN_SHIFT),
    ENTRY(BN_NTB_SEG_LO_EN_MASK),
    ENTRY(BN_NTB_SEG_LO_BASE_SHIFT),
    ENTRY(BN_NTB_SEG_LO_BASE_MASK),
    ENTRY(BN_NTB_RID_ID_SHIFT),
    ENTRY(BN_NTB_RID_ID_MASK),
    ENTRY(BN_NTB_RID_VALID_SHIFT),
    ENTRY(BN_NTB_RID_VALID_MASK),
    ENTRY(BN_NTB_VEC_MSG),
    ENTRY(BN_NTB_VEC_LINK),
    ENTRY(BN_NTB_VEC_ERR),
    ENTRY(BN_NTB_ERR_UR),
    ENTRY(BN_NTB_ERR_MALFORMED),
    ENTRY(BN_NTB_ERR_POISONED),
    ENTRY(BN_NTB_ERR_UNEXP_CPL),
    ENTRY(BN_NTB_ERR_CPL_TIMEOUT),
    ENTRY(BN_NTB_ERR_PEER_DROP),
};

#define NUM_ENTRIES (sizeof(entries) / sizeof(entries[0]))

/* Look up a plain macro by name, 0 when the header lacks it */
int bn_regmap_lookup(const char *name, unsigned int *value) {
  size_t index;

  for (index = 0; index < NUM_ENTRIES; index++) {
    if (strcmp(entries[index].name, name) == 0) {
      entries[index].compared = 1;
      *value = entries[index].value;
      return 1;
    }
  }
  *value = 0;
  return 0;
}

/* Evaluate a table macro at one index, 0 when the header lacks it */
int bn_regmap_indexed(const char *name, unsigned int index, unsigned int *value) {
  if (strcmp(name, "BN_NTB_VEC_MAP") == 0) {
    *value = BN_NTB_VEC_MAP(index);
  } else if (strcmp(name, "BN_NTB_SPAD") == 0) {
    *value = BN_NTB_SPAD(index);
  } else if (strcmp(name, "BN_NTB_MSG_IN") == 0) {
    *value = BN_NTB_MSG_IN(index);
  } else if (strcmp(name, "BN_NTB_SEG_LO") == 0) {
    *value = BN_NTB_SEG_LO(index);
  } else if (strcmp(name, "BN_NTB_SEG_HI") == 0) {
    *value = BN_NTB_SEG_HI(index);
  } else if (strcmp(name, "BN_NTB_RID") == 0) {
    *value = BN_NTB_RID(index);
  } else if (strcmp(name, "BN_NTB_PEER_SPAD") == 0) {
    *value = BN_NTB_PEER_SPAD(index);
  } else if (strcmp(name, "BN_NTB_PEER_MSG") == 0) {
    *value = BN_NTB_PEER_MSG(index);
  } else {
    *value = 0;
    return 0;
  }
  return 1;
}

/* Count the plain macros that no comparison looked up */
int bn_regmap_uncompared(void) {
  size_t index;
  int count = 0;

  for (index = 0; index < NUM_ENTRIES; index++) {
    if (!entries[index].compared) {
      count++;
    }
  }
  return count;
}

/* Name of the n-th uncompared macro */
const char *bn_regmap_uncompared_name(int position) {
  size_t index;
  int count = 0;

  for (index = 0; index < NUM_ENTRIES; index++) {
    if (!entries[index].compared) {
      if (count == position) {
        return entries[index].name;
      }
      count++;
    }
  }
  return "";
}
