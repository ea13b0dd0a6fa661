/* Vulpecula-TRG register map */

#ifndef VT_REGS_H
#define VT_REGS_H

/* Build size, VT_BUILD_SMALL selects the small build */
#ifdef VT_BUILD_SMALL
#define VT_NUM_TOWERS 4u
#define VT_NUM_PAIRS 8u
#define VT_NUM_TILES 32u
#define VT_GRID_COLUMNS 2u
#define VT_NUM_DIST_CLASSES 2u
#else
#define VT_NUM_TOWERS 16u
#define VT_NUM_PAIRS 12u
#define VT_NUM_TILES 96u
#define VT_GRID_COLUMNS 4u
#define VT_NUM_DIST_CLASSES 9u
#endif
#define VT_NUM_EXT 8u
#define VT_NUM_BUSY 4u
#define VT_NUM_ENGINES 16u

/* Channel numbering */
#define VT_NUM_TRK_LINES (VT_NUM_TOWERS * VT_NUM_PAIRS * 2u)
#define VT_NUM_LINES (VT_NUM_TRK_LINES + 2u * VT_NUM_TILES + VT_NUM_EXT)
#define VT_TRK_BASE 0u
#define VT_ACD_LO_BASE VT_NUM_TRK_LINES
#define VT_ACD_HI_BASE (VT_ACD_LO_BASE + VT_NUM_TILES)
#define VT_EXT_BASE (VT_ACD_HI_BASE + VT_NUM_TILES)
#define VT_TRK_CHANNEL(tower, pair, plane) (((tower) * VT_NUM_PAIRS + (pair)) * 2u + (plane))

/* Local registers, byte offsets */
#define VT_REG_ID 0x000u
#define VT_REG_BUILD 0x004u
#define VT_REG_VERSION 0x008u
#define VT_REG_CFG_UPSET_FLAGS 0x00Cu
#define VT_REG_CFG_CMD 0x010u
#define VT_REG_CFG_KEY 0x014u
#define VT_REG_CFG_CRC 0x018u
#define VT_REG_CFG_BOUND 0x01Cu
#define VT_REG_CFG_STATUS 0x020u
#define VT_REG_CFG_LAST_CRC 0x024u
#define VT_REG_SCRUB_CTRL 0x028u
#define VT_REG_SCRUB_STATUS 0x02Cu
#define VT_REG_INJ_DATA 0x030u
#define VT_REG_INJ_CHECK 0x034u
#define VT_REG_INJ_CTRL 0x038u
#define VT_REG_CFG_UPSETS 0x03Cu
#define VT_REG_TIME_LO 0x040u
#define VT_REG_TIME_HI 0x044u
#define VT_REG_FLY_PERIOD 0x048u
#define VT_REG_TIME_STATUS 0x04Cu
#define VT_REG_SNAP_COUNT 0x050u
#define VT_REG_CAL_STATUS 0x054u
#define VT_REG_CAL_ERRORS 0x058u
#define VT_REG_SNAP_LAST 0x060u
#define VT_REG_SNAP_PREV 0x0A0u
#define VT_REG_EVT_SEQ 0x0E0u
#define VT_REG_EVT_LEVEL 0x0E4u
#define VT_REG_IRQ_STATUS 0x0F0u
#define VT_REG_IRQ_ENABLE 0x0F4u
#define VT_REG_MON_CTRL 0x100u
#define VT_REG_MON_PROPOSALS 0x104u
#define VT_REG_MON_THRESHOLD 0x110u
#define VT_REG_SPW_CTRL 0x120u
#define VT_REG_SPW_RATE 0x124u
#define VT_REG_SPW_CREDIT_TO 0x128u
#define VT_REG_SPW_STATUS 0x12Cu
#define VT_REG_SPW_ERRORS0 0x130u
#define VT_REG_SPW_ERRORS1 0x134u
#define VT_REG_SPW_ERRORS2 0x138u
#define VT_REG_SPW_RESENT 0x13Cu
#define VT_REG_SPW_PACKETS 0x140u
#define VT_REG_SPW_TC_CTRL 0x144u
#define VT_REG_SPW_TC_TX 0x148u
#define VT_REG_SPW_TC_RX 0x14Cu
#define VT_REG_SPW_TC_TIME_LO 0x150u
#define VT_REG_SPW_TC_TIME_HI 0x154u
#define VT_REG_SPW_TC_CODE 0x158u
#define VT_REG_SPW_TC_COUNT0 0x15Cu
#define VT_REG_SPW_TC_COUNT1 0x160u
#define VT_REG_SPW_TC_COUNT2 0x164u
#define VT_REG_RMAP_CTRL 0x168u
#define VT_REG_RMAP_STATUS 0x16Cu
#define VT_REG_RMAP_COUNT0 0x170u
#define VT_REG_RMAP_COUNT1 0x174u
#define VT_REG_RMAP_COUNT2 0x178u

/* Image windows, one 32-bit word per image word */
#define VT_IMG_STAGING 0x1000u
#define VT_IMG_ACTIVE 0x1800u
#define VT_IMG_LASTGOOD 0x2000u
#define VT_IMG_WORD(window, addr) ((window) + 4u * (addr))

/* Rate monitor windows, one 32-bit counter per word */
#define VT_MON_LAST 0x4000u
#define VT_MON_PREV 0x6000u
#define VT_MON_WINDOW_WORDS 2048u
#define VT_MON_CHANNEL_WORD(window, channel) ((window) + 4u * (channel))
#define VT_MON_SELECT_WORD(window, engine) ((window) + 4u * (VT_NUM_LINES + (engine)))
#define VT_MON_ACCEPT_WORD(window, engine)                                                \
  ((window) + 4u * (VT_NUM_LINES + VT_NUM_ENGINES + (engine)))
#define VT_MON_CAL_LO_WORD(window) ((window) + 4u * (VT_NUM_LINES + 2u * VT_NUM_ENGINES))
#define VT_MON_CAL_HI_WORD(window) ((window) + 4u * (VT_NUM_LINES + 2u * VT_NUM_ENGINES + 1u))

/* Reset values */
#define VT_ID_VALUE 0x56544731u
#define VT_VERSION_VALUE 0x00000107u
#define VT_CFG_BOUND_RESET 0x400u
#define VT_CFG_STATUS_RESET 0x10u
#define VT_SCRUB_CTRL_RESET 0x1u
#define VT_FLY_PERIOD_RESET 480000480u
#define VT_SPW_RATE_RESET 48u
#define VT_SPW_CREDIT_TO_RESET 48000u
#define VT_RMAP_CTRL_RESET 0x0000FE01u

/* VERSION, release 1.7 */
#define VT_VERSION_MINOR_SHIFT 0u
#define VT_VERSION_MAJOR_SHIFT 8u
#define VT_VERSION_FIELD_MASK 0xFFu

/* BUILD */
#define VT_BUILD_TOWERS_SHIFT 0u
#define VT_BUILD_PAIRS_SHIFT 8u
#define VT_BUILD_TILES_SHIFT 16u
#define VT_BUILD_EXT_SHIFT 24u
#define VT_BUILD_FIELD_MASK 0xFFu
#define VT_BUILD_VALUE                                                                    \
  ((VT_NUM_EXT << VT_BUILD_EXT_SHIFT) | (VT_NUM_TILES << VT_BUILD_TILES_SHIFT) |          \
   (VT_NUM_PAIRS << VT_BUILD_PAIRS_SHIFT) | (VT_NUM_TOWERS << VT_BUILD_TOWERS_SHIFT))

/* CFG_CMD and CFG_KEY */
#define VT_CMD_ARM 1u
#define VT_CMD_DISARM 2u
#define VT_CMD_ROLLBACK 3u
#define VT_COMMIT_KEY 0x5654434Bu

/* CFG_BOUND */
#define VT_CFG_BOUND_MASK 0xFFFFu

/* CFG_STATUS */
#define VT_STATUS_ARMED (1u << 0)
#define VT_STATUS_ARMING (1u << 1)
#define VT_STATUS_PENDING (1u << 2)
#define VT_STATUS_HOLD (1u << 3)
#define VT_STATUS_LASTGOOD_VALID (1u << 4)
#define VT_STATUS_ACTIVE_DERR (1u << 5)
#define VT_STATUS_VERIFYING (1u << 6)
#define VT_STATUS_LOCKED (1u << 7)
#define VT_STATUS_ERROR_SHIFT 8u
#define VT_STATUS_ERROR_MASK (0xFu << VT_STATUS_ERROR_SHIFT)
#define VT_STATUS_EPOCH_SHIFT 16u
#define VT_STATUS_EPOCH_MASK (0xFFFFu << VT_STATUS_EPOCH_SHIFT)

/* Last-error codes */
#define VT_ERR_NONE 0u
#define VT_ERR_CRC_MISMATCH 1u
#define VT_ERR_STAGING_ECC 2u
#define VT_ERR_BAD_COMMAND 3u
#define VT_ERR_BAD_KEY 4u
#define VT_ERR_NOT_ARMED 5u
#define VT_ERR_BUSY 6u
#define VT_ERR_NO_LASTGOOD 7u
#define VT_ERR_LASTGOOD_ECC 8u

/* SCRUB_CTRL and SCRUB_STATUS */
#define VT_SCRUB_ENABLE (1u << 0)
#define VT_SCRUB_FIXED_SHIFT 0u
#define VT_SCRUB_FIXED_MASK 0xFFFFu
#define VT_SCRUB_FAILED_SHIFT 16u
#define VT_SCRUB_FAILED_MASK (0xFFFFu << VT_SCRUB_FAILED_SHIFT)

/* INJ_CHECK and INJ_CTRL */
#define VT_INJ_CHECK_MASK 0x7Fu
#define VT_INJ_ADDR_SHIFT 0u
#define VT_INJ_ADDR_MASK 0x1FFu
#define VT_INJ_IMAGE_SHIFT 12u
#define VT_INJ_IMAGE_MASK (0x3u << VT_INJ_IMAGE_SHIFT)
#define VT_INJ_COPIES_SHIFT 16u
#define VT_INJ_COPIES_MASK (0x7u << VT_INJ_COPIES_SHIFT)
#define VT_INJ_START (1u << 31)

/* CFG_UPSET_FLAGS: unit u (VT_UPSET_*) in bits 4u + image up to the readout, the calorimeter
   sum in bits 29 + image and the configuration master in bit 28 */
#define VT_UPSET_IN 0u
#define VT_UPSET_TRK 1u
#define VT_UPSET_ACD 2u
#define VT_UPSET_PU 3u
#define VT_UPSET_L2 4u
#define VT_UPSET_MENU 5u
#define VT_UPSET_RO 6u
#define VT_UPSET_CAL 7u
#define VT_NUM_UPSET_UNITS 8u
#define VT_UPSET_CAL_SHIFT 29u
#define VT_UPSET_FLAG(unit, image)                                                        \
  ((unit) == VT_UPSET_CAL ? (1u << (VT_UPSET_CAL_SHIFT + (image)))                         \
                          : (1u << (4u * (unit) + (image))))
#define VT_UPSET_CFG (1u << 28)
#define VT_UPSET_FLAGS_MASK 0xF7777777u

/* CFG_UPSETS */
#define VT_UPSETS_COUNT_MASK 0xFFFFu

/* Image selectors */
#define VT_IMAGE_STAGING 0u
#define VT_IMAGE_ACTIVE 1u
#define VT_IMAGE_LASTGOOD 2u

/* TIME_STATUS */
#define VT_TIME_STATUS_FLYWHEEL (1u << 0)

/* Snapshot set, word offsets from SNAP_LAST or SNAP_PREV */
#define VT_SNAP_TIME_LO 0x00u
#define VT_SNAP_TIME_HI 0x04u
#define VT_SNAP_LIVE 0x08u
#define VT_SNAP_DEAD_WINDOW 0x0Cu
#define VT_SNAP_DEAD_BUSY 0x10u
#define VT_SNAP_DEAD_FIFO 0x14u
#define VT_SNAP_DEAD_CONFIG 0x18u
#define VT_SNAP_LOST_WINDOW 0x1Cu
#define VT_SNAP_LOST_BUSY 0x20u
#define VT_SNAP_LOST_FIFO 0x24u
#define VT_SNAP_FILTERED 0x28u
#define VT_NUM_SNAP_WORDS 11u

/* CAL_STATUS and CAL_ERRORS */
#define VT_CAL_STATUS_LINK_UP (1u << 0)
#define VT_CAL_STATUS_SUM_SHIFT 16u
#define VT_CAL_STATUS_SUM_MASK (0xFFFFu << VT_CAL_STATUS_SUM_SHIFT)
#define VT_CAL_ERRORS_BAD_SHIFT 0u
#define VT_CAL_ERRORS_BAD_MASK 0xFFFFu
#define VT_CAL_ERRORS_LOSS_SHIFT 16u
#define VT_CAL_ERRORS_LOSS_MASK (0xFFFFu << VT_CAL_ERRORS_LOSS_SHIFT)

/* EVT_LEVEL */
#define VT_EVT_MSG_LEVEL_SHIFT 0u
#define VT_EVT_MSG_LEVEL_MASK 0xFu
#define VT_EVT_REC_LEVEL_SHIFT 8u
#define VT_EVT_REC_LEVEL_MASK (0xFu << VT_EVT_REC_LEVEL_SHIFT)

/* MON_CTRL and MON_THRESHOLD, one threshold word per channel class */
#define VT_MON_DETECT_ENABLE (1u << 0)
#define VT_MON_THRESHOLD_WORD(class) (VT_REG_MON_THRESHOLD + 4u * (class))

/* SPW_CTRL, SPW_RATE and SPW_CREDIT_TO */
#define VT_SPW_ENABLE (1u << 0)
#define VT_SPW_ADDR_ENABLE (1u << 1)
#define VT_SPW_PID_ENABLE (1u << 2)
#define VT_SPW_ADDR_SHIFT 8u
#define VT_SPW_ADDR_MASK (0xFFu << VT_SPW_ADDR_SHIFT)
#define VT_SPW_ROUTE_SHIFT 16u
#define VT_SPW_ROUTE_MASK (0x3u << VT_SPW_ROUTE_SHIFT)
#define VT_SPW_PID_SHIFT 24u
#define VT_SPW_PID_MASK (0xFFu << VT_SPW_PID_SHIFT)
#define VT_SPW_RATE_MASK 0xFFu
#define VT_SPW_CREDIT_TO_MASK 0xFFFFFFu

/* Message protocol identifiers that SPW_CTRL accepts with its enable set */
#define VT_SPW_PID_FIRST 0xF0u
#define VT_SPW_PID_LAST 0xFEu

/* Routes of a message, 0 acting as the stream port alone */
#define VT_SPW_ROUTE_STREAM 1u
#define VT_SPW_ROUTE_LINK 2u
#define VT_SPW_ROUTE_BOTH 3u

/* SPW_STATUS */
#define VT_SPW_STATE_SHIFT 0u
#define VT_SPW_STATE_MASK 0x7u
#define VT_SPW_TX_CREDIT_SHIFT 8u
#define VT_SPW_TX_CREDIT_MASK (0x3Fu << VT_SPW_TX_CREDIT_SHIFT)
#define VT_SPW_RX_CREDIT_SHIFT 16u
#define VT_SPW_RX_CREDIT_MASK (0x3Fu << VT_SPW_RX_CREDIT_SHIFT)

/* Link states */
#define VT_SPW_STATE_ERROR_RESET 0u
#define VT_SPW_STATE_ERROR_WAIT 1u
#define VT_SPW_STATE_READY 2u
#define VT_SPW_STATE_STARTED 3u
#define VT_SPW_STATE_CONNECTING 4u
#define VT_SPW_STATE_RUN 5u

/* Events of the port. The first ten are counted, two to a word from SPW_ERRORS0, and the last
   two only set the interrupt. */
#define VT_SPW_DISCONNECT 0u
#define VT_SPW_PARITY 1u
#define VT_SPW_ESCAPE 2u
#define VT_SPW_CREDIT 3u
#define VT_SPW_SEQUENCE 4u
#define VT_SPW_START_TIMEOUT 5u
#define VT_SPW_RESENT 6u
#define VT_SPW_ABANDONED 7u
#define VT_SPW_RECEIVED 8u
#define VT_SPW_SENT 9u
#define VT_SPW_CREDIT_TIMEOUT 10u
#define VT_SPW_LEFT_RUN 11u
#define VT_SPW_NUM_COUNTS 10u

/* SPW_ERRORS0 to SPW_PACKETS, saturating 16-bit counts */
#define VT_SPW_COUNT_REG(event) (VT_REG_SPW_ERRORS0 + 4u * ((event) / 2u))
#define VT_SPW_COUNT_SHIFT(event) (16u * ((event) % 2u))
#define VT_SPW_COUNT_MASK 0xFFFFu

/* SPW_TC_CTRL, SPW_TC_TX, SPW_TC_RX and SPW_TC_CODE */
#define VT_SPW_TC_MASTER (1u << 0)
#define VT_SPW_TC_TIME_MASK 0x3Fu
#define VT_SPW_TC_LAST_SHIFT 8u
#define VT_SPW_TC_LAST_MASK (0xFFu << VT_SPW_TC_LAST_SHIFT)
#define VT_SPW_TC_CODE_MASK 0xFFu

/* A time code's data character: control flags [7:6], time value [5:0], flags 0 for a tick */
#define VT_SPW_TC_FLAGS_SHIFT 6u
#define VT_SPW_TC_FLAGS_MASK (0x3u << VT_SPW_TC_FLAGS_SHIFT)

/* Time-code events, counted two to a word from SPW_TC_COUNT0 in saturating 16-bit counts */
#define VT_SPW_TC_TICK 0u
#define VT_SPW_TC_OUT_OF_STEP 1u
#define VT_SPW_TC_RESERVED 2u
#define VT_SPW_TC_SENT 3u
#define VT_SPW_TC_LOST 4u
#define VT_SPW_TC_NUM_COUNTS 5u
#define VT_SPW_TC_COUNT_REG(event) (VT_REG_SPW_TC_COUNT0 + 4u * ((event) / 2u))
#define VT_SPW_TC_COUNT_SHIFT(event) (16u * ((event) % 2u))

/* RMAP_CTRL */
#define VT_RMAP_ENABLE (1u << 0)
#define VT_RMAP_ADDR_SHIFT 8u
#define VT_RMAP_ADDR_MASK (0xFFu << VT_RMAP_ADDR_SHIFT)
#define VT_RMAP_KEY_SHIFT 16u
#define VT_RMAP_KEY_MASK (0xFFu << VT_RMAP_KEY_SHIFT)

/* RMAP_STATUS: status of the last command and its transaction identifier */
#define VT_RMAP_STATUS_SHIFT 0u
#define VT_RMAP_STATUS_MASK 0xFFu
#define VT_RMAP_TID_SHIFT 16u
#define VT_RMAP_TID_MASK (0xFFFFu << VT_RMAP_TID_SHIFT)

/* Command statuses of the RMAP standard that the target answers */
#define VT_RMAP_OK 0u
#define VT_RMAP_BAD_COMMAND 2u
#define VT_RMAP_BAD_KEY 3u
#define VT_RMAP_BAD_DATA_CRC 4u
#define VT_RMAP_EARLY_EOP 5u
#define VT_RMAP_TOO_MUCH_DATA 6u
#define VT_RMAP_EEP 7u
#define VT_RMAP_NOT_POSSIBLE 10u

/* Target events, counted two to a word from RMAP_COUNT0 in saturating 16-bit counts */
#define VT_RMAP_DONE 0u
#define VT_RMAP_ERROR 1u
#define VT_RMAP_HEADER_ERROR 2u
#define VT_RMAP_DISCARDED 3u
#define VT_RMAP_REPLY_SENT 4u
#define VT_RMAP_REPLY_DROPPED 5u
#define VT_RMAP_NUM_COUNTS 6u
#define VT_RMAP_COUNT_REG(event) (VT_REG_RMAP_COUNT0 + 4u * ((event) / 2u))
#define VT_RMAP_COUNT_SHIFT(event) (16u * ((event) % 2u))

/* Latched pairs over RMAP. The target has its own latch for TIME_HI and for SPW_TC_TIME_HI with
 * SPW_TC_CODE, apart from the APB's, but every RMAP transaction shares it. Read a pair with one
 * incrementing read from its low word (8 bytes for TIME_LO, 12 for SPW_TC_TIME_LO), so no other
 * transaction of the initiator can latch between the words. */

/* Interrupt bits */
#define VT_IRQ_ARM_DONE (1u << 0)
#define VT_IRQ_ARM_FAIL (1u << 1)
#define VT_IRQ_SWITCH (1u << 2)
#define VT_IRQ_CMD_ERR (1u << 3)
#define VT_IRQ_ACTIVE_ECC (1u << 4)
#define VT_IRQ_LASTGOOD_ECC (1u << 5)
#define VT_IRQ_FALLBACK (1u << 6)
#define VT_IRQ_SCRUB_FIX (1u << 7)
#define VT_IRQ_STROBE (1u << 8)
#define VT_IRQ_FLYWHEEL (1u << 9)
#define VT_IRQ_UPSET (1u << 10)
#define VT_IRQ_CAL (1u << 11)
#define VT_IRQ_SPW (1u << 12)
#define VT_IRQ_TIME_CODE (1u << 13)
#define VT_IRQ_RMAP (1u << 14)
#define VT_IRQ_ALL 0x7FFFu

/* Image word addresses */
#define VT_IMG_WORDS 512u
#define VT_IMG_RO_CTRL 0x000u
#define VT_IMG_PU_CTRL 0x001u
#define VT_IMG_ACD_CTRL 0x002u
#define VT_IMG_MENU_CTRL 0x003u
#define VT_IMG_L2_CTRL 0x004u
#define VT_IMG_RO_TOWERS 0x005u
#define VT_IMG_L2_LIMIT_BASE 0x006u
#define VT_IMG_IN_CLASS_BASE 0x010u
#define VT_IMG_CAL_THRESHOLD 0x014u
#define VT_IMG_CAL_CTRL 0x015u
#define VT_IMG_TRK_BASE 0x020u
#define VT_IMG_ENGINE_BASE 0x030u
#define VT_IMG_MASK_BASE 0x040u
#define VT_IMG_DELAY_BASE 0x080u
#define VT_IMG_TABLE_BASE 0x100u
#define VT_IMG_MAP_BASE 0x180u

#define VT_NUM_IN_CLASSES 4u
#define VT_NUM_MASK_WORDS ((VT_NUM_LINES + 31u) / 32u)
#define VT_NUM_DELAY_WORDS ((VT_NUM_LINES + 7u) / 8u)
#define VT_MAP_WORDS_PER_TOWER ((VT_NUM_TILES + 31u) / 32u)
#define VT_NUM_MAP_WORDS (VT_NUM_TOWERS * VT_MAP_WORDS_PER_TOWER)
#define VT_NUM_TABLE_WORDS 128u
#define VT_NUM_ECC_WORDS (VT_NUM_TABLE_WORDS + VT_NUM_MAP_WORDS)
#define VT_NUM_DEFINED_WORDS                                                               \
  (12u + VT_NUM_DIST_CLASSES + VT_NUM_TOWERS + VT_NUM_ENGINES + VT_NUM_MASK_WORDS +          \
   VT_NUM_DELAY_WORDS + VT_NUM_ECC_WORDS)

/* Channel settings words */
#define VT_MASK_WORD(channel) (VT_IMG_MASK_BASE + (channel) / 32u)
#define VT_MASK_BIT(channel) ((channel) % 32u)
#define VT_DELAY_WORD(channel) (VT_IMG_DELAY_BASE + (channel) / 8u)
#define VT_DELAY_SHIFT(channel) (4u * ((channel) % 8u))
#define VT_DELAY_MASK 0xFu
#define VT_MAP_WORD(tower, tile) (VT_IMG_MAP_BASE + (tower) * VT_MAP_WORDS_PER_TOWER + (tile) / 32u)
#define VT_MAP_BIT(tile) ((tile) % 32u)
#define VT_TABLE_WORD(cond) (VT_IMG_TABLE_BASE + (cond) / 2u)
#define VT_TABLE_SHIFT(cond) (16u * ((cond) % 2u))
#define VT_L2_LIMIT_WORD(dist_class) (VT_IMG_L2_LIMIT_BASE + (dist_class))

/* RO_CTRL */
#define VT_RO_WINDOW_LEN_SHIFT 0u
#define VT_RO_WINDOW_LEN_MASK 0xFFFFu
#define VT_RO_BUSY_ENABLE_SHIFT 16u
#define VT_RO_BUSY_ENABLE_MASK (0xFu << VT_RO_BUSY_ENABLE_SHIFT)
#define VT_RO_TOWER_STEP_SHIFT 20u
#define VT_RO_TOWER_STEP_MASK (0xFFFu << VT_RO_TOWER_STEP_SHIFT)

/* RO_TOWERS, one enable bit per tower */
#define VT_RO_TOWERS_MASK ((1u << VT_NUM_TOWERS) - 1u)

/* PU_CTRL */
#define VT_PU_PRE_WINDOW_MASK 0x3FFu

/* ACD_CTRL */
#define VT_ACD_CNO_MIN_MASK 0x7Fu

/* MENU_CTRL */
#define VT_MENU_REQUEST_MASK_SHIFT 0u
#define VT_MENU_REQUEST_MASK_MASK 0xFFu
#define VT_MENU_SPARE_ENABLE_SHIFT 8u
#define VT_MENU_SPARE_ENABLE_MASK (0xFu << VT_MENU_SPARE_ENABLE_SHIFT)
#define VT_MENU_CAL_LO_SOURCE_SHIFT 12u
#define VT_MENU_CAL_LO_SOURCE_MASK (0x3u << VT_MENU_CAL_LO_SOURCE_SHIFT)
#define VT_MENU_CAL_HI_SOURCE_SHIFT 14u
#define VT_MENU_CAL_HI_SOURCE_MASK (0x3u << VT_MENU_CAL_HI_SOURCE_SHIFT)

/* Sources of the CAL_LO and CAL_HI condition bits */
#define VT_CAL_SRC_LINE 0u
#define VT_CAL_SRC_SUM 1u
#define VT_CAL_SRC_OR 2u
#define VT_CAL_SRC_AND 3u

/* L2_CTRL */
#define VT_L2_SAMPLE_SHIFT 0u
#define VT_L2_SAMPLE_MASK 0xFFFFu
#define VT_L2_SETTLE_SHIFT 16u
#define VT_L2_SETTLE_MASK (0xFu << VT_L2_SETTLE_SHIFT)

/* L2_LIMIT, one word per distance class */
#define VT_L2_MIN_DIFF_SHIFT 0u
#define VT_L2_MIN_DIFF_MASK 0xFu
#define VT_L2_MAX_DIFF_SHIFT 8u
#define VT_L2_MAX_DIFF_MASK (0xFu << VT_L2_MAX_DIFF_SHIFT)

/* IN_CLASS, classes 0 tracker, 1 shield low, 2 shield high, 3 external */
#define VT_CLASS_TRK 0u
#define VT_CLASS_ACD_LO 1u
#define VT_CLASS_ACD_HI 2u
#define VT_CLASS_EXT 3u
#define VT_IN_STRETCH_SHIFT 0u
#define VT_IN_STRETCH_MASK 0x1FFu
#define VT_IN_FILTER_SHIFT 9u
#define VT_IN_FILTER_MASK (0x3u << VT_IN_FILTER_SHIFT)
#define VT_IN_STALE_SHIFT 12u
#define VT_IN_STALE_MASK (0x1FFu << VT_IN_STALE_SHIFT)

/* CAL_THRESHOLD */
#define VT_CAL_LOW_SHIFT 0u
#define VT_CAL_LOW_MASK 0xFFFFu
#define VT_CAL_HIGH_SHIFT 16u
#define VT_CAL_HIGH_MASK (0xFFFFu << VT_CAL_HIGH_SHIFT)

/* CAL_CTRL, the sum length field holds K - 1 */
#define VT_CAL_SAMPLES_SHIFT 0u
#define VT_CAL_SAMPLES_MASK 0x3u
#define VT_CAL_DELAY_SHIFT 4u
#define VT_CAL_DELAY_MASK (0xFu << VT_CAL_DELAY_SHIFT)
#define VT_CAL_STRETCH_SHIFT 8u
#define VT_CAL_STRETCH_MASK (0x7Fu << VT_CAL_STRETCH_SHIFT)
#define VT_CAL_TIMEOUT_SHIFT 16u
#define VT_CAL_TIMEOUT_MASK (0x3FFu << VT_CAL_TIMEOUT_SHIFT)
#define VT_CAL_PEAK_SPAN_SHIFT 26u
#define VT_CAL_PEAK_SPAN_MASK (0x3Fu << VT_CAL_PEAK_SPAN_SHIFT)

/* TRK_CTRL */
#define VT_TRK_LAYER_MASK_SHIFT 0u
#define VT_TRK_LAYER_MASK_MASK 0xFFFFu
#define VT_TRK_OR_MODE (1u << 16)
#define VT_TRK_RUN_LEN_SHIFT 17u
#define VT_TRK_RUN_LEN_MASK (0x7u << VT_TRK_RUN_LEN_SHIFT)

/* ENGINE_CTRL */
#define VT_ENGINE_PRESCALE_SHIFT 0u
#define VT_ENGINE_PRESCALE_MASK 0xFFFFu
#define VT_ENGINE_MODE_SHIFT 16u
#define VT_ENGINE_MODE_MASK (0xFu << VT_ENGINE_MODE_SHIFT)
#define VT_ENGINE_INHIBIT (1u << 20)
#define VT_ENGINE_FILTER_MASK_SHIFT 21u
#define VT_ENGINE_FILTER_MASK_MASK (0xFu << VT_ENGINE_FILTER_MASK_SHIFT)
#define VT_ENGINE_SCOPE_SHIFT 25u
#define VT_ENGINE_SCOPE_MASK (0x3u << VT_ENGINE_SCOPE_SHIFT)

/* Readout scopes */
#define VT_SCOPE_ENABLED 0u
#define VT_SCOPE_SET 1u
#define VT_SCOPE_NEIGHBOURS 2u
#define VT_SCOPE_NONE 3u

/* Filter classes, one bit each in the engine's filter mask */
#define VT_FILTER_NO_TRACK 0u
#define VT_FILTER_SINGLE 1u
#define VT_FILTER_ALIGNED 2u
#define VT_FILTER_CROSSED 3u

/* Default image */
#define VT_DEFAULT_RO_CTRL 0x000F03C0u
#define VT_DEFAULT_PU_CTRL 0x00000000u
#define VT_DEFAULT_ACD_CTRL 0x00000001u
#define VT_DEFAULT_MENU_CTRL 0x00000F01u
#define VT_DEFAULT_L2_CTRL 0x00000000u
#define VT_DEFAULT_RO_TOWERS VT_RO_TOWERS_MASK
#define VT_DEFAULT_L2_LIMIT 0x00000F00u
#define VT_DEFAULT_IN_CLASS 0x001FF210u
#define VT_DEFAULT_CAL_THRESHOLD 0x00000000u
#define VT_DEFAULT_CAL_CTRL 0x01001000u
#define VT_DEFAULT_TRK_CTRL 0x00060000u
#define VT_DEFAULT_ENGINE_CTRL 0x00000000u
#define VT_DEFAULT_TABLE_WORD 0x00010001u
#define VT_DEFAULT_MAP_WORD 0x00000000u

/* Accept message beat 2 and record beat 7 */
#define VT_MSG_BEATS 3u
#define VT_READOUT_TOWERS_SHIFT 0u
#define VT_READOUT_TOWERS_MASK 0xFFFFull
#define VT_READOUT_WINDOW_SHIFT 16u
#define VT_READOUT_WINDOW_MASK (0xFFFFull << VT_READOUT_WINDOW_SHIFT)
#define VT_READOUT_CLASS_SHIFT 32u
#define VT_READOUT_CLASS_MASK (0x3ull << VT_READOUT_CLASS_SHIFT)
#define VT_READOUT_SAMPLE (1ull << 34)
#define VT_READOUT_CAL_DOWN (1ull << 35)

/* Energy, in record beat 7 only */
#define VT_READOUT_ENERGY_SHIFT 36u
#define VT_READOUT_ENERGY_MASK (0xFFFFull << VT_READOUT_ENERGY_SHIFT)

/* Condition word bits */
#define VT_COND_TKR (1u << 0)
#define VT_COND_ROI (1u << 1)
#define VT_COND_CAL_LO (1u << 2)
#define VT_COND_CAL_HI (1u << 3)
#define VT_COND_CNO (1u << 4)
#define VT_COND_PERIODIC (1u << 5)
#define VT_COND_SOLICITED (1u << 6)
#define VT_COND_EXTERNAL (1u << 7)

#endif
