/* Register header constants for the testbench */

#include <string.h>

#include "../../sw/vt_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

int vt_tb_const(const char *name);
long long vt_tb_const64(const char *name);

struct vt_tb_named {
  const char *name;
  unsigned long long value;
};

static const struct vt_tb_named vt_tb_table[] = {
    /* local registers */
    {"ID", VT_REG_ID},
    {"BUILD", VT_REG_BUILD},
    {"VERSION", VT_REG_VERSION},
    {"CFG_CMD", VT_REG_CFG_CMD},
    {"CFG_KEY", VT_REG_CFG_KEY},
    {"CFG_CRC", VT_REG_CFG_CRC},
    {"CFG_BOUND", VT_REG_CFG_BOUND},
    {"CFG_STATUS", VT_REG_CFG_STATUS},
    {"CFG_LAST_CRC", VT_REG_CFG_LAST_CRC},
    {"SCRUB_CTRL", VT_REG_SCRUB_CTRL},
    {"SCRUB_STATUS", VT_REG_SCRUB_STATUS},
    {"INJ_DATA", VT_REG_INJ_DATA},
    {"INJ_CHECK", VT_REG_INJ_CHECK},
    {"INJ_CTRL", VT_REG_INJ_CTRL},
    {"TIME_LO", VT_REG_TIME_LO},
    {"TIME_HI", VT_REG_TIME_HI},
    {"FLY_PERIOD", VT_REG_FLY_PERIOD},
    {"TIME_STATUS", VT_REG_TIME_STATUS},
    {"SNAP_COUNT", VT_REG_SNAP_COUNT},
    {"SNAP_LAST", VT_REG_SNAP_LAST},
    {"SNAP_PREV", VT_REG_SNAP_PREV},
    {"EVT_SEQ", VT_REG_EVT_SEQ},
    {"EVT_LEVEL", VT_REG_EVT_LEVEL},
    {"CFG_UPSET_FLAGS", VT_REG_CFG_UPSET_FLAGS},
    {"CFG_UPSETS", VT_REG_CFG_UPSETS},
    {"IRQ_STATUS", VT_REG_IRQ_STATUS},
    {"IRQ_ENABLE", VT_REG_IRQ_ENABLE},
    {"IMG_STAGING", VT_IMG_STAGING},
    {"IMG_ACTIVE", VT_IMG_ACTIVE},
    {"IMG_LASTGOOD", VT_IMG_LASTGOOD},

    /* commands */
    {"CMD_ARM", VT_CMD_ARM},
    {"CMD_DISARM", VT_CMD_DISARM},
    {"CMD_ROLLBACK", VT_CMD_ROLLBACK},
    {"COMMIT_KEY", VT_COMMIT_KEY},

    /* CFG_STATUS fields */
    {"CFG_STATUS_ARMED", VT_STATUS_ARMED},
    {"CFG_STATUS_ARMING", VT_STATUS_ARMING},
    {"CFG_STATUS_PENDING", VT_STATUS_PENDING},
    {"CFG_STATUS_HOLD", VT_STATUS_HOLD},
    {"CFG_STATUS_LG_VALID", VT_STATUS_LASTGOOD_VALID},
    {"CFG_STATUS_ACTIVE_DBE", VT_STATUS_ACTIVE_DERR},
    {"CFG_STATUS_VERIFYING", VT_STATUS_VERIFYING},
    {"CFG_STATUS_LOCKED", VT_STATUS_LOCKED},
    {"CFG_STATUS_ERROR", VT_STATUS_ERROR_MASK},
    {"CFG_STATUS_EPOCH", VT_STATUS_EPOCH_MASK},
    {"ERR_BUSY", VT_ERR_BUSY},
    {"ERR_NO_LASTGOOD", VT_ERR_NO_LASTGOOD},

    /* scrubber and injection */
    {"SCRUB_FIXED", VT_SCRUB_FIXED_MASK},
    {"SCRUB_FAILED", VT_SCRUB_FAILED_MASK},
    {"INJ_CTRL_ADDR", VT_INJ_ADDR_MASK},
    {"INJ_CTRL_IMAGE", VT_INJ_IMAGE_MASK},
    {"INJ_CTRL_COPIES", VT_INJ_COPIES_MASK},
    {"INJ_CTRL_START", VT_INJ_START},
    {"IMAGE_STAGING", VT_IMAGE_STAGING},
    {"IMAGE_ACTIVE", VT_IMAGE_ACTIVE},
    {"IMAGE_LASTGOOD", VT_IMAGE_LASTGOOD},

    /* copy upsets */
    {"UPSET_CFG", VT_UPSET_CFG},
    {"UPSET_FLAGS_MASK", VT_UPSET_FLAGS_MASK},
    {"UPSETS_COUNT_MASK", VT_UPSETS_COUNT_MASK},

    /* time and snapshots */
    {"TIME_STATUS_FLYWHEEL", VT_TIME_STATUS_FLYWHEEL},
    {"SNAP_LIVE", VT_SNAP_LIVE},
    {"SNAP_DEAD_WINDOW", VT_SNAP_DEAD_WINDOW},
    {"SNAP_DEAD_BUSY", VT_SNAP_DEAD_BUSY},
    {"SNAP_DEAD_FIFO", VT_SNAP_DEAD_FIFO},
    {"SNAP_DEAD_CONFIG", VT_SNAP_DEAD_CONFIG},
    {"SNAP_LOST_WINDOW", VT_SNAP_LOST_WINDOW},
    {"SNAP_LOST_BUSY", VT_SNAP_LOST_BUSY},
    {"SNAP_LOST_FIFO", VT_SNAP_LOST_FIFO},
    {"SNAP_FILTERED", VT_SNAP_FILTERED},

    /* interrupts */
    {"IRQ_ARM_DONE", VT_IRQ_ARM_DONE},
    {"IRQ_SWITCH", VT_IRQ_SWITCH},
    {"IRQ_CMD_ERR", VT_IRQ_CMD_ERR},
    {"IRQ_ACTIVE_ECC", VT_IRQ_ACTIVE_ECC},
    {"IRQ_LASTGOOD_ECC", VT_IRQ_LASTGOOD_ECC},
    {"IRQ_FALLBACK", VT_IRQ_FALLBACK},
    {"IRQ_SCRUB_FIX", VT_IRQ_SCRUB_FIX},
    {"IRQ_STROBE", VT_IRQ_STROBE},
    {"IRQ_FLYWHEEL", VT_IRQ_FLYWHEEL},
    {"IRQ_UPSET", VT_IRQ_UPSET},
    {"IRQ_ALL", VT_IRQ_ALL},

#ifdef VT_REG_MON_CTRL
    /* rate monitor */
    {"MON_CTRL", VT_REG_MON_CTRL},
    {"MON_PROPOSALS", VT_REG_MON_PROPOSALS},
    {"MON_THRESHOLD", VT_REG_MON_THRESHOLD},
    {"MON_LAST", VT_MON_LAST},
    {"MON_PREV", VT_MON_PREV},
    {"MON_DETECT_ENABLE", VT_MON_DETECT_ENABLE},
#endif

    /* image layout, checked against the testbench's own */
    {"IMG_TRK_BASE", VT_IMG_TRK_BASE},
    {"IMG_ENGINE_BASE", VT_IMG_ENGINE_BASE},
    {"IMG_MASK_BASE", VT_IMG_MASK_BASE},
    {"IMG_DELAY_BASE", VT_IMG_DELAY_BASE},
    {"IMG_TABLE_BASE", VT_IMG_TABLE_BASE},
    {"IMG_MAP_BASE", VT_IMG_MAP_BASE},
    {"IN_FILTER_MASK", VT_IN_FILTER_MASK},
    {"IN_STALE_MASK", VT_IN_STALE_MASK},
    {"TRK_RUN_LEN_MASK", VT_TRK_RUN_LEN_MASK},
    {"ENGINE_INHIBIT", VT_ENGINE_INHIBIT},
    {"IMG_L2_CTRL", VT_IMG_L2_CTRL},
    {"IMG_L2_LIMIT_BASE", VT_IMG_L2_LIMIT_BASE},
    {"L2_SETTLE_MASK", VT_L2_SETTLE_MASK},
    {"L2_MAX_DIFF_MASK", VT_L2_MAX_DIFF_MASK},
    {"ENGINE_FILTER_MASK", VT_ENGINE_FILTER_MASK_MASK},

    /* build the header was compiled for; Verilator passes no define to the C side */
#ifdef VT_BUILD_SMALL
    {"BUILD_SMALL", 1},
#else
    {"BUILD_SMALL", 0},
#endif
    {"NUM_TOWERS", VT_NUM_TOWERS},
    {"NUM_DEFINED_WORDS", VT_NUM_DEFINED_WORDS},
    {"NUM_ECC_WORDS", VT_NUM_ECC_WORDS},

    /* partial readout */
    {"VERSION_VALUE", VT_VERSION_VALUE},
    {"IMG_RO_CTRL", VT_IMG_RO_CTRL},
    {"IMG_RO_TOWERS", VT_IMG_RO_TOWERS},
    {"RO_WINDOW_LEN_MASK", VT_RO_WINDOW_LEN_MASK},
    {"RO_BUSY_ENABLE_MASK", VT_RO_BUSY_ENABLE_MASK},
    {"RO_TOWER_STEP_SHIFT", VT_RO_TOWER_STEP_SHIFT},
    {"RO_TOWER_STEP_MASK", VT_RO_TOWER_STEP_MASK},
    {"RO_TOWERS_MASK", VT_RO_TOWERS_MASK},
    {"DEFAULT_RO_CTRL", VT_DEFAULT_RO_CTRL},
    {"DEFAULT_RO_TOWERS", VT_DEFAULT_RO_TOWERS},
    {"DEFAULT_ENGINE_CTRL", VT_DEFAULT_ENGINE_CTRL},
    {"ENGINE_SCOPE_SHIFT", VT_ENGINE_SCOPE_SHIFT},
    {"ENGINE_SCOPE_MASK", VT_ENGINE_SCOPE_MASK},
    {"SCOPE_ENABLED", VT_SCOPE_ENABLED},
    {"SCOPE_SET", VT_SCOPE_SET},
    {"SCOPE_NEIGHBOURS", VT_SCOPE_NEIGHBOURS},
    {"SCOPE_NONE", VT_SCOPE_NONE},
    {"MSG_BEATS", VT_MSG_BEATS},
    {"READOUT_TOWERS_SHIFT", VT_READOUT_TOWERS_SHIFT},
    {"READOUT_TOWERS_MASK", VT_READOUT_TOWERS_MASK},
    {"READOUT_WINDOW_SHIFT", VT_READOUT_WINDOW_SHIFT},
    {"READOUT_WINDOW_MASK", VT_READOUT_WINDOW_MASK},
    {"READOUT_CLASS_SHIFT", VT_READOUT_CLASS_SHIFT},
    {"READOUT_CLASS_MASK", VT_READOUT_CLASS_MASK},
    {"READOUT_SAMPLE", VT_READOUT_SAMPLE},
};

/* Look a constant up by name; -1 when the header has none of that name */
long long vt_tb_const64(const char *name) {
  unsigned i;
  for (i = 0; i < sizeof vt_tb_table / sizeof vt_tb_table[0]; i++)
    if (strcmp(vt_tb_table[i].name, name) == 0) return (long long)vt_tb_table[i].value;
  return -1;
}

/* Low 32 bits of a constant, for register offsets, codes and fields of a 32-bit word */
int vt_tb_const(const char *name) {
  long long value = vt_tb_const64(name);
  return value == -1 ? -1 : (int)(unsigned)value;
}

#ifdef __cplusplus
}
#endif
