/* Offsets and reset values of the software register header, handed to the register-map bench. */
#include <string.h>
#include "../../../sw/mzg_regs.h"

struct entry {
  const char *name;
  unsigned value;
};

static const struct entry table[] = {
  {"ID", MZG_ID},
  {"ID_VALUE", MZG_ID_VALUE},
  {"VERSION", MZG_VERSION},
  {"LATENCY", MZG_LATENCY},
  {"ORBIT_LEN", MZG_ORBIT_LEN},
  {"ORBIT_LEN_RESET", MZG_ORBIT_LEN_RESET},
  {"ALIGN_DEPTH", MZG_ALIGN_DEPTH},
  {"ALIGN_DEPTH_MAX", MZG_ALIGN_DEPTH_MAX},
  {"TIMING_STATUS", MZG_TIMING_STATUS},
  {"CROSSING", MZG_CROSSING},
  {"ORBIT_COUNT", MZG_ORBIT_COUNT},
  {"LANE_MASK0", MZG_LANE_MASK0},
  {"LANE_MASK1", MZG_LANE_MASK1},
  {"LANE_LOCK0", MZG_LANE_LOCK0},
  {"LANE_LOCK1", MZG_LANE_LOCK1},
  {"LANE_SKEW_ERR0", MZG_LANE_SKEW_ERR0},
  {"LANE_SKEW_ERR1", MZG_LANE_SKEW_ERR1},
  {"LANE_SKEW0", MZG_LANE_SKEW(0)},
  {"LANE_SKEW5", MZG_LANE_SKEW(5)},
  {"SEED_THR", MZG_SEED_THR},
  {"NOISE_THR", MZG_NOISE_THR},
  {"HT_THR", MZG_HT_THR},
  {"WP_SEL", MZG_WP_SEL},
  {"STATUS", MZG_STATUS},
  {"IRQ_ENABLE", MZG_IRQ_ENABLE},
  {"TAG_ERR_COUNT", MZG_TAG_ERR_COUNT},
  {"MISPLACED_MARKER_COUNT", MZG_MISPLACED_MARKER_COUNT},
  {"COUNTER_CLEAR", MZG_COUNTER_CLEAR},
  {"RATE_COUNT0", MZG_RATE_COUNT(0)},
  {"RATE_COUNT3", MZG_RATE_COUNT(3)},
  {"CALIB_FACTOR_0_0", MZG_CALIB_FACTOR(0, 0)},
  {"CALIB_FACTOR_23_15", MZG_CALIB_FACTOR(23, 15)},
  {"CALIB_FACTOR_ONE", MZG_CALIB_FACTOR_ONE},
  {"BIN_EDGE0", MZG_BIN_EDGE(0)},
  {"BIN_EDGE14", MZG_BIN_EDGE(14)},
  {"LANE_ERR_COUNT_0_0", MZG_LANE_ERR_COUNT(0, MZG_CLASS_LOST)},
  {"LANE_ERR_COUNT_47_4", MZG_LANE_ERR_COUNT(47, MZG_CLASS_CORRUPTED)},
  {"MODEL_NODE_0_0", MZG_MODEL_NODE(0, 0)},
  {"MODEL_NODE_31_30", MZG_MODEL_NODE(31, 30)},
  {"MODEL_WP0", MZG_MODEL_WP(0)},
  {"MODEL_WP3", MZG_MODEL_WP(3)},
  {"MODEL_LEAF_0_0", MZG_MODEL_LEAF(0, 0)},
  {"MODEL_LEAF_31_31", MZG_MODEL_LEAF(31, 31)},
  {"MODEL_STATUS", MZG_MODEL_STATUS},
  {"MODEL_EXPECTED_CRC", MZG_MODEL_EXPECTED_CRC},
  {"MODEL_CHECK", MZG_MODEL_CHECK},
  {"MODEL_COMPUTED_CRC", MZG_MODEL_COMPUTED_CRC},
  {"MODEL_SWAP", MZG_MODEL_SWAP},
  {"MODEL_CANCEL", MZG_MODEL_CANCEL},
  {"NODE_WORD_5_1234", MZG_NODE_WORD(5, 0x1234)},
};

/* Returns the header's value of a name, or 0xFFFFFFFF for a name the header lacks */
#ifdef __cplusplus
extern "C"
#endif
unsigned mzg_header_value(const char *name) {
  for (unsigned i = 0; i < sizeof(table) / sizeof(table[0]); i++) {
    if (strcmp(table[i].name, name) == 0) {
      return table[i].value;
    }
  }
  return 0xFFFFFFFFu;
}
