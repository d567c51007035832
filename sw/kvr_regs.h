#ifndef KVR_REGS_H
#define KVR_REGS_H

/* OFFSETS, bytes from the APB base */
#define KVR_REG_ID                       0x000u
#define KVR_REG_CTRL                     0x004u
#define KVR_REG_PERIOD                   0x008u
#define KVR_REG_MIN_TIME                 0x00cu
#define KVR_REG_KP                       0x010u
#define KVR_REG_KI                       0x014u
#define KVR_REG_KD                       0x018u
#define KVR_REG_STEP_WINDOW              0x01cu
#define KVR_REG_STEP_CTRL                0x020u
#define KVR_REG_SOFTSTART                0x024u
#define KVR_REG_SHARE                    0x028u
#define KVR_REG_SHED                     0x02cu
#define KVR_REG_BUS                      0x030u
#define KVR_REG_LOCK                     0x034u
#define KVR_REG_LOCK_BIN                 0x038u
#define KVR_REG_CHARGE                   0x03cu
#define KVR_REG_CHARGE_TIME              0x040u
#define KVR_REG_PROT                     0x044u
#define KVR_REG_PROT_COUNT               0x048u
#define KVR_REG_SHED_DWELL               0x04cu
#define KVR_REG_STATUS                   0x080u
#define KVR_REG_STACK                    0x084u
#define KVR_REG_FRAME_NUM                0x088u
#define KVR_REG_SLOTS                    0x08cu
#define KVR_REG_FAULT                    0x090u
#define KVR_REG_ONTIME                   0x094u
#define KVR_REG_LOCAL_CHARGE0            0x098u
#define KVR_REG_LOCAL_CHARGE1            0x09cu
#define KVR_REG_LOCAL_CHARGE2            0x0a0u
#define KVR_REG_LOCAL_CHARGE3            0x0a4u
#define KVR_REG_EVENTS                   0x0a8u
#define KVR_REG_LOCK_STATUS              0x0acu
#define KVR_REG_STACK_EVENTS             0x0b0u

/* ID */
#define KVR_ID_VALUE                     0x4b565201u

/* CTRL */
#define KVR_CTRL_ENABLE                  0u
#define KVR_CTRL_ENABLE_MASK             0x00000001u
#define KVR_CTRL_PHASE_EN_LSB            4u
#define KVR_CTRL_PHASE_EN_W              4u
#define KVR_CTRL_PHASE_EN_MASK           0x000000f0u
#define KVR_CTRL_WMASK                   0x000000f1u
#define KVR_CTRL_RESET                   0x000000f1u

/* PERIOD, 10.8 counts, the written field clamped to MIN and MAX */
#define KVR_PERIOD_VALUE_LSB             0u
#define KVR_PERIOD_VALUE_W               18u
#define KVR_PERIOD_VALUE_MASK            0x0003ffffu
#define KVR_PERIOD_WMASK                 0x0003ffffu
#define KVR_PERIOD_RESET                 0x00021340u
#define KVR_PERIOD_MIN                   0x00011b55u
#define KVR_PERIOD_MAX                   0x0002c455u

/* MIN_TIME, cycles */
#define KVR_MIN_TIME_ON_LSB              0u
#define KVR_MIN_TIME_ON_W                8u
#define KVR_MIN_TIME_ON_MASK             0x000000ffu
#define KVR_MIN_TIME_OFF_LSB             8u
#define KVR_MIN_TIME_OFF_W               8u
#define KVR_MIN_TIME_OFF_MASK            0x0000ff00u
#define KVR_MIN_TIME_WMASK               0x0000ffffu
#define KVR_MIN_TIME_RESET               0x00000a08u

/* KP, KI, KD, unsigned, 2^-12 count per error LSB */
#define KVR_GAIN_VALUE_LSB               0u
#define KVR_GAIN_VALUE_W                 16u
#define KVR_GAIN_VALUE_MASK              0x0000ffffu
#define KVR_KP_WMASK                     0x0000ffffu
#define KVR_KP_RESET                     0x00000800u
#define KVR_KI_WMASK                     0x0000ffffu
#define KVR_KI_RESET                     0x00000040u
#define KVR_KD_WMASK                     0x0000ffffu
#define KVR_KD_RESET                     0x00000400u

/* STEP_WINDOW, error LSB */
#define KVR_STEP_WINDOW_STEP_LSB         0u
#define KVR_STEP_WINDOW_STEP_W           8u
#define KVR_STEP_WINDOW_STEP_MASK        0x000000ffu
#define KVR_STEP_WINDOW_RELEASE_LSB      16u
#define KVR_STEP_WINDOW_RELEASE_W        8u
#define KVR_STEP_WINDOW_RELEASE_MASK     0x00ff0000u
#define KVR_STEP_WINDOW_WMASK            0x00ff00ffu
#define KVR_STEP_WINDOW_RESET            0x00280028u

/* STEP_CTRL, all-on limit in cycles, integrator bump in on-time LSB */
#define KVR_STEP_CTRL_LIMIT_LSB          0u
#define KVR_STEP_CTRL_LIMIT_W            16u
#define KVR_STEP_CTRL_LIMIT_MASK         0x0000ffffu
#define KVR_STEP_CTRL_BUMP_LSB           16u
#define KVR_STEP_CTRL_BUMP_W             16u
#define KVR_STEP_CTRL_BUMP_MASK          0xffff0000u
#define KVR_STEP_CTRL_WMASK              0xffffffffu
#define KVR_STEP_CTRL_RESET              0x04000800u

/* SOFTSTART, offset decrement per sample, 2^-8 error LSB */
#define KVR_SOFTSTART_STEP_LSB           0u
#define KVR_SOFTSTART_STEP_W             16u
#define KVR_SOFTSTART_STEP_MASK          0x0000ffffu
#define KVR_SOFTSTART_WMASK              0x0000ffffu
#define KVR_SOFTSTART_RESET              0x00000010u

/* SHARE */
#define KVR_SHARE_GAIN_LSB               0u
#define KVR_SHARE_GAIN_W                 8u
#define KVR_SHARE_GAIN_MASK              0x000000ffu
#define KVR_SHARE_TRIM_GAIN_LSB          8u
#define KVR_SHARE_TRIM_GAIN_W            8u
#define KVR_SHARE_TRIM_GAIN_MASK         0x0000ff00u
#define KVR_SHARE_TRIM_LIMIT_LSB         16u
#define KVR_SHARE_TRIM_LIMIT_W           12u
#define KVR_SHARE_TRIM_LIMIT_MASK        0x0fff0000u
#define KVR_SHARE_WMASK                  0x0fffffffu
#define KVR_SHARE_RESET                  0x02000404u

/* SHED, die current sum LSB */
#define KVR_SHED_DROP_LSB                0u
#define KVR_SHED_DROP_W                  12u
#define KVR_SHED_DROP_MASK               0x00000fffu
#define KVR_SHED_ADD_LSB                 16u
#define KVR_SHED_ADD_W                   12u
#define KVR_SHED_ADD_MASK                0x0fff0000u
#define KVR_SHED_WMASK                   0x0fff0fffu
#define KVR_SHED_RESET                   0x00000000u

/* BUS, share interval in units of 256 cycles, writes that break a rule refused */
#define KVR_BUS_BIT_CYCLES_LSB           0u
#define KVR_BUS_BIT_CYCLES_W             8u
#define KVR_BUS_BIT_CYCLES_MASK          0x000000ffu
#define KVR_BUS_LINE_DELAY_LSB           8u
#define KVR_BUS_LINE_DELAY_W             8u
#define KVR_BUS_LINE_DELAY_MASK          0x0000ff00u
#define KVR_BUS_SHARE_INTERVAL_LSB       16u
#define KVR_BUS_SHARE_INTERVAL_W         16u
#define KVR_BUS_SHARE_INTERVAL_MASK      0xffff0000u
#define KVR_BUS_WMASK                    0xffffffffu
#define KVR_BUS_RESET                    0x00800418u
#define KVR_BUS_BIT_CYCLES_MARGIN        8u /* BIT_CYCLES at least 4 x LINE_DELAY + 8 */

/* LOCK, M = 2^LOG2_M reference cycles, K missed SYNC edges for loss */
#define KVR_LOCK_LOG2_M_LSB              0u
#define KVR_LOCK_LOG2_M_W                4u
#define KVR_LOCK_LOG2_M_MASK             0x0000000fu
#define KVR_LOCK_LOG2_M_MIN              2u /* smaller writes refused */
#define KVR_LOCK_LOSS_COUNT_LSB          4u
#define KVR_LOCK_LOSS_COUNT_W            4u
#define KVR_LOCK_LOSS_COUNT_MASK         0x000000f0u
#define KVR_LOCK_CAPTURE_LSB             8u
#define KVR_LOCK_CAPTURE_W               8u
#define KVR_LOCK_CAPTURE_MASK            0x0000ff00u
#define KVR_LOCK_SLEW_LSB                16u
#define KVR_LOCK_SLEW_W                  8u
#define KVR_LOCK_SLEW_MASK               0x00ff0000u
#define KVR_LOCK_SYNC_WIDTH_LSB          24u
#define KVR_LOCK_SYNC_WIDTH_W            8u
#define KVR_LOCK_SYNC_WIDTH_MASK         0xff000000u
#define KVR_LOCK_WMASK                   0xffffffffu
#define KVR_LOCK_RESET                   0x10082024u

/* LOCK_BIN */
#define KVR_LOCK_BIN_ZERO_LSB            0u
#define KVR_LOCK_BIN_ZERO_W              8u
#define KVR_LOCK_BIN_ZERO_MASK           0x000000ffu
#define KVR_LOCK_BIN_FALLBACK_LSB        8u
#define KVR_LOCK_BIN_FALLBACK_W          8u
#define KVR_LOCK_BIN_FALLBACK_MASK       0x0000ff00u
#define KVR_LOCK_BIN_BLACKOUT_LSB        16u
#define KVR_LOCK_BIN_BLACKOUT_W          8u
#define KVR_LOCK_BIN_BLACKOUT_MASK       0x00ff0000u
#define KVR_LOCK_BIN_WMASK               0x00ffffffu
#define KVR_LOCK_BIN_RESET               0x00080201u

/* CHARGE, on-time in counts, signed threshold in error LSB */
#define KVR_CHARGE_ONTIME_LSB            0u
#define KVR_CHARGE_ONTIME_W              10u
#define KVR_CHARGE_ONTIME_MASK           0x000003ffu
#define KVR_CHARGE_THRESHOLD_LSB         16u
#define KVR_CHARGE_THRESHOLD_W           9u
#define KVR_CHARGE_THRESHOLD_MASK        0x01ff0000u
#define KVR_CHARGE_WMASK                 0x01ff03ffu
#define KVR_CHARGE_RESET                 0x00400040u

/* CHARGE_TIME, settle cycles, timeout in units of 16 cycles */
#define KVR_CHARGE_TIME_SETTLE_LSB       0u
#define KVR_CHARGE_TIME_SETTLE_W         16u
#define KVR_CHARGE_TIME_SETTLE_MASK      0x0000ffffu
#define KVR_CHARGE_TIME_TIMEOUT_LSB      16u
#define KVR_CHARGE_TIME_TIMEOUT_W        16u
#define KVR_CHARGE_TIME_TIMEOUT_MASK     0xffff0000u
#define KVR_CHARGE_TIME_WMASK            0xffffffffu
#define KVR_CHARGE_TIME_RESET            0x10000400u

/* PROT, OC 960, OV -128, UV +128 */
#define KVR_PROT_OC_LSB                  0u
#define KVR_PROT_OC_W                    10u
#define KVR_PROT_OC_MASK                 0x000003ffu
#define KVR_PROT_OV_LSB                  12u
#define KVR_PROT_OV_W                    9u
#define KVR_PROT_OV_MASK                 0x001ff000u
#define KVR_PROT_UV_LSB                  23u
#define KVR_PROT_UV_W                    9u
#define KVR_PROT_UV_MASK                 0xff800000u
#define KVR_PROT_WMASK                   0xff9ff3ffu
#define KVR_PROT_RESET                   0x401803c0u

/* PROT_COUNT, OC in frames, UV in samples */
#define KVR_PROT_COUNT_OC_LSB            0u
#define KVR_PROT_COUNT_OC_W              4u
#define KVR_PROT_COUNT_OC_MASK           0x0000000fu
#define KVR_PROT_COUNT_UV_LSB            8u
#define KVR_PROT_COUNT_UV_W              8u
#define KVR_PROT_COUNT_UV_MASK           0x0000ff00u
#define KVR_PROT_COUNT_WMASK             0x0000ff0fu
#define KVR_PROT_COUNT_RESET             0x00001004u

/* SHED_DWELL, frames between shed decisions */
#define KVR_SHED_DWELL_DWELL_LSB         0u
#define KVR_SHED_DWELL_DWELL_W           16u
#define KVR_SHED_DWELL_DWELL_MASK        0x0000ffffu
#define KVR_SHED_DWELL_WMASK             0x0000ffffu
#define KVR_SHED_DWELL_RESET             0x00000100u

/* STATUS */
#define KVR_STATUS_STATE_LSB             0u
#define KVR_STATUS_STATE_W               3u
#define KVR_STATUS_STATE_MASK            0x00000007u
#define KVR_STATUS_INDEX_LSB             4u
#define KVR_STATUS_INDEX_W               3u
#define KVR_STATUS_INDEX_MASK            0x00000070u
#define KVR_STATUS_INDEX_VALID           7u
#define KVR_STATUS_INDEX_VALID_MASK      0x00000080u
#define KVR_STATUS_LEADER                8u
#define KVR_STATUS_LEADER_MASK           0x00000100u
#define KVR_STATUS_LOCKED                9u
#define KVR_STATUS_LOCKED_MASK           0x00000200u
#define KVR_STATUS_FALLBACK              10u
#define KVR_STATUS_FALLBACK_MASK         0x00000400u
#define KVR_STATUS_REGULATING            11u
#define KVR_STATUS_REGULATING_MASK       0x00000800u
#define KVR_STATUS_ALL_ON                12u
#define KVR_STATUS_ALL_ON_MASK           0x00001000u
#define KVR_STATUS_SKIP                  13u
#define KVR_STATUS_SKIP_MASK             0x00002000u
#define KVR_STATUS_LIVE_LSB              16u
#define KVR_STATUS_LIVE_W                4u
#define KVR_STATUS_LIVE_MASK             0x000f0000u
#define KVR_STATUS_ACTIVE_LSB            20u
#define KVR_STATUS_ACTIVE_W              4u
#define KVR_STATUS_ACTIVE_MASK           0x00f00000u

/* STACK */
#define KVR_STACK_DIES_LSB               0u
#define KVR_STACK_DIES_W                 4u
#define KVR_STACK_DIES_MASK              0x0000000fu
#define KVR_STACK_PHASES_LSB             4u
#define KVR_STACK_PHASES_W               6u
#define KVR_STACK_PHASES_MASK            0x000003f0u
#define KVR_STACK_EPOCH_LSB              10u
#define KVR_STACK_EPOCH_W                5u
#define KVR_STACK_EPOCH_MASK             0x00007c00u
#define KVR_STACK_PERM_VALID             15u
#define KVR_STACK_PERM_VALID_MASK        0x00008000u
#define KVR_STACK_LEADER_LSB             16u
#define KVR_STACK_LEADER_W               3u
#define KVR_STACK_LEADER_MASK            0x00070000u
#define KVR_STACK_ACTIVE_COUNT_LSB       20u
#define KVR_STACK_ACTIVE_COUNT_W         6u
#define KVR_STACK_ACTIVE_COUNT_MASK      0x03f00000u

/* FRAME_NUM */
#define KVR_FRAME_NUM_VALUE_LSB          0u
#define KVR_FRAME_NUM_VALUE_W            16u
#define KVR_FRAME_NUM_VALUE_MASK         0x0000ffffu

/* SLOTS, one byte a local phase */
#define KVR_SLOTS_SLOT_W                 5u
#define KVR_SLOTS_STRIDE                 8u

/* FAULT */
#define KVR_FAULT_OC_LSB                 0u
#define KVR_FAULT_OC_W                   4u
#define KVR_FAULT_OC_MASK                0x0000000fu
#define KVR_FAULT_OV_BIT                 4u
#define KVR_FAULT_OV_MASK                0x00000010u
#define KVR_FAULT_UV_BIT                 5u
#define KVR_FAULT_UV_MASK                0x00000020u
#define KVR_FAULT_REMOTE_BIT             6u
#define KVR_FAULT_REMOTE_MASK            0x00000040u
#define KVR_FAULT_W                      7u
#define KVR_FAULT_WMASK                  0x0000007fu

/* ONTIME and LOCAL_CHARGEn */
#define KVR_ONTIME_VALUE_LSB             0u
#define KVR_ONTIME_VALUE_W               18u
#define KVR_ONTIME_VALUE_MASK            0x0003ffffu
#define KVR_LOCAL_CHARGE_VALUE_LSB       0u
#define KVR_LOCAL_CHARGE_VALUE_W         18u
#define KVR_LOCAL_CHARGE_VALUE_MASK      0x0003ffffu

/* EVENTS, saturating counts */
#define KVR_EVENTS_STEPS_LSB             0u
#define KVR_EVENTS_STEPS_W               8u
#define KVR_EVENTS_STEPS_MASK            0x000000ffu
#define KVR_EVENTS_RELEASES_LSB          8u
#define KVR_EVENTS_RELEASES_W            8u
#define KVR_EVENTS_RELEASES_MASK         0x0000ff00u
#define KVR_EVENTS_RETRIES_LSB           16u
#define KVR_EVENTS_RETRIES_W             8u
#define KVR_EVENTS_RETRIES_MASK          0x00ff0000u
#define KVR_EVENTS_FLAGS_LSB             24u
#define KVR_EVENTS_FLAGS_W               8u
#define KVR_EVENTS_FLAGS_MASK            0xff000000u

/* LOCK_STATUS, trim signed 10.8 counts, saturating loss count */
#define KVR_LOCK_STATUS_TRIM_LSB         0u
#define KVR_LOCK_STATUS_TRIM_W           18u
#define KVR_LOCK_STATUS_TRIM_MASK        0x0003ffffu
#define KVR_LOCK_STATUS_LOCKED           20u
#define KVR_LOCK_STATUS_LOCKED_MASK      0x00100000u
#define KVR_LOCK_STATUS_FALLBACK         21u
#define KVR_LOCK_STATUS_FALLBACK_MASK    0x00200000u
#define KVR_LOCK_STATUS_SYNC_LOSSES_LSB  24u
#define KVR_LOCK_STATUS_SYNC_LOSSES_W    8u
#define KVR_LOCK_STATUS_SYNC_LOSSES_MASK 0xff000000u

/* STACK_EVENTS, saturating counts */
#define KVR_STACK_EVENTS_COMMITS_LSB     0u
#define KVR_STACK_EVENTS_COMMITS_W       8u
#define KVR_STACK_EVENTS_COMMITS_MASK    0x000000ffu
#define KVR_STACK_EVENTS_JOINS_LSB       8u
#define KVR_STACK_EVENTS_JOINS_W         8u
#define KVR_STACK_EVENTS_JOINS_MASK      0x0000ff00u
#define KVR_STACK_EVENTS_OC_CUTS_LSB     16u
#define KVR_STACK_EVENTS_OC_CUTS_W       8u
#define KVR_STACK_EVENTS_OC_CUTS_MASK    0x00ff0000u

#endif
