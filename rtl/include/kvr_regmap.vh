// Register offsets, fields and reset values of the APB port.

// OFFSETS
localparam [11:0] KVR_REG_ID = 12'h000;  // RO
localparam [11:0] KVR_REG_CTRL = 12'h004;
localparam [11:0] KVR_REG_PERIOD = 12'h008;
localparam [11:0] KVR_REG_MIN_TIME = 12'h00c;
localparam [11:0] KVR_REG_KP = 12'h010;
localparam [11:0] KVR_REG_KI = 12'h014;
localparam [11:0] KVR_REG_KD = 12'h018;
localparam [11:0] KVR_REG_STEP_WINDOW = 12'h01c;
localparam [11:0] KVR_REG_STEP_CTRL = 12'h020;
localparam [11:0] KVR_REG_SOFTSTART = 12'h024;
localparam [11:0] KVR_REG_SHARE = 12'h028;
localparam [11:0] KVR_REG_SHED = 12'h02c;
localparam [11:0] KVR_REG_BUS = 12'h030;
localparam [11:0] KVR_REG_LOCK = 12'h034;
localparam [11:0] KVR_REG_LOCK_BIN = 12'h038;
localparam [11:0] KVR_REG_CHARGE = 12'h03c;
localparam [11:0] KVR_REG_CHARGE_TIME = 12'h040;
localparam [11:0] KVR_REG_PROT = 12'h044;
localparam [11:0] KVR_REG_PROT_COUNT = 12'h048;
localparam [11:0] KVR_REG_SHED_DWELL = 12'h04c;
localparam [11:0] KVR_REG_STATUS = 12'h080;  // RO
localparam [11:0] KVR_REG_STACK = 12'h084;  // RO
localparam [11:0] KVR_REG_FRAME_NUM = 12'h088;  // RO
localparam [11:0] KVR_REG_SLOTS = 12'h08c;  // RO
localparam [11:0] KVR_REG_FAULT = 12'h090;  // W1C
localparam [11:0] KVR_REG_ONTIME = 12'h094;  // RO
localparam [11:0] KVR_REG_LOCAL_CHARGE0 = 12'h098;  // RO
localparam [11:0] KVR_REG_LOCAL_CHARGE1 = 12'h09c;  // RO
localparam [11:0] KVR_REG_LOCAL_CHARGE2 = 12'h0a0;  // RO
localparam [11:0] KVR_REG_LOCAL_CHARGE3 = 12'h0a4;  // RO
localparam [11:0] KVR_REG_EVENTS = 12'h0a8;  // RO
localparam [11:0] KVR_REG_LOCK_STATUS = 12'h0ac;  // RO
localparam [11:0] KVR_REG_STACK_EVENTS = 12'h0b0;  // RO

// ID
localparam [31:0] KVR_ID_VALUE = 32'h4b56_5201;

// CTRL
localparam KVR_CTRL_ENABLE = 0;  // die may join or start a stack
localparam KVR_CTRL_PHASE_EN_LSB = 4;  // local phase enables
localparam KVR_CTRL_PHASE_EN_W = 4;
localparam [31:0] KVR_CTRL_WMASK = 32'h0000_00f1;
localparam [31:0] KVR_CTRL_RESET = 32'h0000_00f1;

// PERIOD, 10.8 counts, the written field clamped to MIN and MAX
localparam KVR_PERIOD_VALUE_LSB = 0;
localparam KVR_PERIOD_VALUE_W = 18;
localparam [31:0] KVR_PERIOD_WMASK = 32'h0003_ffff;
localparam [31:0] KVR_PERIOD_RESET = 32'h0002_1340;  // 531.25, 800 kHz
localparam [31:0] KVR_PERIOD_MIN = 32'h0001_1b55;  // 283.33, 1.5 MHz
localparam [31:0] KVR_PERIOD_MAX = 32'h0002_c455;  // 708.33, 600 kHz

// MIN_TIME, cycles
localparam KVR_MIN_TIME_ON_LSB = 0;
localparam KVR_MIN_TIME_ON_W = 8;
localparam KVR_MIN_TIME_OFF_LSB = 8;
localparam KVR_MIN_TIME_OFF_W = 8;
localparam [31:0] KVR_MIN_TIME_WMASK = 32'h0000_ffff;
localparam [31:0] KVR_MIN_TIME_RESET = 32'h0000_0a08;

// KP, KI, KD, unsigned, 2^-12 count per error LSB
localparam KVR_GAIN_VALUE_LSB = 0;
localparam KVR_GAIN_VALUE_W = 16;
localparam [31:0] KVR_KP_WMASK = 32'h0000_ffff;
localparam [31:0] KVR_KP_RESET = 32'h0000_0800;
localparam [31:0] KVR_KI_WMASK = 32'h0000_ffff;
localparam [31:0] KVR_KI_RESET = 32'h0000_0040;
localparam [31:0] KVR_KD_WMASK = 32'h0000_ffff;
localparam [31:0] KVR_KD_RESET = 32'h0000_0400;

// STEP_WINDOW, error LSB
localparam KVR_STEP_WINDOW_STEP_LSB = 0;
localparam KVR_STEP_WINDOW_STEP_W = 8;
localparam KVR_STEP_WINDOW_RELEASE_LSB = 16;
localparam KVR_STEP_WINDOW_RELEASE_W = 8;
localparam [31:0] KVR_STEP_WINDOW_WMASK = 32'h00ff_00ff;
localparam [31:0] KVR_STEP_WINDOW_RESET = 32'h0028_0028;

// STEP_CTRL, all-on limit in cycles, integrator bump in on-time LSB
localparam KVR_STEP_CTRL_LIMIT_LSB = 0;
localparam KVR_STEP_CTRL_LIMIT_W = 16;
localparam KVR_STEP_CTRL_BUMP_LSB = 16;
localparam KVR_STEP_CTRL_BUMP_W = 16;
localparam [31:0] KVR_STEP_CTRL_WMASK = 32'hffff_ffff;
localparam [31:0] KVR_STEP_CTRL_RESET = 32'h0400_0800;

// SOFTSTART, offset decrement per sample, 2^-8 error LSB
localparam KVR_SOFTSTART_STEP_LSB = 0;
localparam KVR_SOFTSTART_STEP_W = 16;
localparam [31:0] KVR_SOFTSTART_WMASK = 32'h0000_ffff;
localparam [31:0] KVR_SOFTSTART_RESET = 32'h0000_0010;

// SHARE
localparam KVR_SHARE_GAIN_LSB = 0;
localparam KVR_SHARE_GAIN_W = 8;
localparam KVR_SHARE_TRIM_GAIN_LSB = 8;
localparam KVR_SHARE_TRIM_GAIN_W = 8;
localparam KVR_SHARE_TRIM_LIMIT_LSB = 16;
localparam KVR_SHARE_TRIM_LIMIT_W = 12;
localparam [31:0] KVR_SHARE_WMASK = 32'h0fff_ffff;
localparam [31:0] KVR_SHARE_RESET = 32'h0200_0404;

// SHED, die current sum LSB
localparam KVR_SHED_DROP_LSB = 0;
localparam KVR_SHED_DROP_W = 12;
localparam KVR_SHED_ADD_LSB = 16;
localparam KVR_SHED_ADD_W = 12;
localparam [31:0] KVR_SHED_WMASK = 32'h0fff_0fff;
localparam [31:0] KVR_SHED_RESET = 32'h0000_0000;

// BUS, share interval in units of 256 cycles, writes that break a rule refused
localparam KVR_BUS_BIT_CYCLES_LSB = 0;
localparam KVR_BUS_BIT_CYCLES_W = 8;
localparam KVR_BUS_LINE_DELAY_LSB = 8;
localparam KVR_BUS_LINE_DELAY_W = 8;
localparam KVR_BUS_SHARE_INTERVAL_LSB = 16;
localparam KVR_BUS_SHARE_INTERVAL_W = 16;
localparam [31:0] KVR_BUS_WMASK = 32'hffff_ffff;
localparam [31:0] KVR_BUS_RESET = 32'h0080_0418;
localparam KVR_BUS_BIT_CYCLES_MARGIN = 8;  // BIT_CYCLES at least 4 x LINE_DELAY + 8

// LOCK, M = 2^LOG2_M reference cycles, K missed SYNC edges for loss
localparam KVR_LOCK_LOG2_M_LSB = 0;
localparam KVR_LOCK_LOG2_M_W = 4;
localparam KVR_LOCK_LOG2_M_MIN = 2;  // smaller writes refused
localparam KVR_LOCK_LOSS_COUNT_LSB = 4;
localparam KVR_LOCK_LOSS_COUNT_W = 4;
localparam KVR_LOCK_CAPTURE_LSB = 8;
localparam KVR_LOCK_CAPTURE_W = 8;
localparam KVR_LOCK_SLEW_LSB = 16;
localparam KVR_LOCK_SLEW_W = 8;
localparam KVR_LOCK_SYNC_WIDTH_LSB = 24;
localparam KVR_LOCK_SYNC_WIDTH_W = 8;
localparam [31:0] KVR_LOCK_WMASK = 32'hffff_ffff;
localparam [31:0] KVR_LOCK_RESET = 32'h1008_2024;

// LOCK_BIN
localparam KVR_LOCK_BIN_ZERO_LSB = 0;
localparam KVR_LOCK_BIN_ZERO_W = 8;
localparam KVR_LOCK_BIN_FALLBACK_LSB = 8;
localparam KVR_LOCK_BIN_FALLBACK_W = 8;
localparam KVR_LOCK_BIN_BLACKOUT_LSB = 16;
localparam KVR_LOCK_BIN_BLACKOUT_W = 8;
localparam [31:0] KVR_LOCK_BIN_WMASK = 32'h00ff_ffff;
localparam [31:0] KVR_LOCK_BIN_RESET = 32'h0008_0201;

// CHARGE, on-time in counts, signed threshold in error LSB
localparam KVR_CHARGE_ONTIME_LSB = 0;
localparam KVR_CHARGE_ONTIME_W = 10;
localparam KVR_CHARGE_THRESHOLD_LSB = 16;
localparam KVR_CHARGE_THRESHOLD_W = 9;
localparam [31:0] KVR_CHARGE_WMASK = 32'h01ff_03ff;
localparam [31:0] KVR_CHARGE_RESET = 32'h0040_0040;

// CHARGE_TIME, settle cycles, timeout in units of 16 cycles
localparam KVR_CHARGE_TIME_SETTLE_LSB = 0;
localparam KVR_CHARGE_TIME_SETTLE_W = 16;
localparam KVR_CHARGE_TIME_TIMEOUT_LSB = 16;
localparam KVR_CHARGE_TIME_TIMEOUT_W = 16;
localparam [31:0] KVR_CHARGE_TIME_WMASK = 32'hffff_ffff;
localparam [31:0] KVR_CHARGE_TIME_RESET = 32'h1000_0400;

// PROT, OC 960, OV -128, UV +128
localparam KVR_PROT_OC_LSB = 0;
localparam KVR_PROT_OC_W = 10;
localparam KVR_PROT_OV_LSB = 12;
localparam KVR_PROT_OV_W = 9;
localparam KVR_PROT_UV_LSB = 23;
localparam KVR_PROT_UV_W = 9;
localparam [31:0] KVR_PROT_WMASK = 32'hff9f_f3ff;
localparam [31:0] KVR_PROT_RESET = 32'h4018_03c0;

// PROT_COUNT, OC in frames, UV in samples
localparam KVR_PROT_COUNT_OC_LSB = 0;
localparam KVR_PROT_COUNT_OC_W = 4;
localparam KVR_PROT_COUNT_UV_LSB = 8;
localparam KVR_PROT_COUNT_UV_W = 8;
localparam [31:0] KVR_PROT_COUNT_WMASK = 32'h0000_ff0f;
localparam [31:0] KVR_PROT_COUNT_RESET = 32'h0000_1004;

// SHED_DWELL, frames between shed decisions
localparam KVR_SHED_DWELL_DWELL_LSB = 0;
localparam KVR_SHED_DWELL_DWELL_W = 16;
localparam [31:0] KVR_SHED_DWELL_WMASK = 32'h0000_ffff;
localparam [31:0] KVR_SHED_DWELL_RESET = 32'h0000_0100;

// STATUS
localparam KVR_STATUS_STATE_LSB = 0;
localparam KVR_STATUS_STATE_W = 3;
localparam KVR_STATUS_INDEX_LSB = 4;
localparam KVR_STATUS_INDEX_W = 3;
localparam KVR_STATUS_INDEX_VALID = 7;
localparam KVR_STATUS_LEADER = 8;
localparam KVR_STATUS_LOCKED = 9;
localparam KVR_STATUS_FALLBACK = 10;
localparam KVR_STATUS_REGULATING = 11;
localparam KVR_STATUS_ALL_ON = 12;
localparam KVR_STATUS_SKIP = 13;
localparam KVR_STATUS_LIVE_LSB = 16;
localparam KVR_STATUS_LIVE_W = 4;
localparam KVR_STATUS_ACTIVE_LSB = 20;
localparam KVR_STATUS_ACTIVE_W = 4;

// STACK
localparam KVR_STACK_DIES_LSB = 0;
localparam KVR_STACK_DIES_W = 4;
localparam KVR_STACK_PHASES_LSB = 4;
localparam KVR_STACK_PHASES_W = 6;
localparam KVR_STACK_EPOCH_LSB = 10;
localparam KVR_STACK_EPOCH_W = 5;
localparam KVR_STACK_PERM_VALID = 15;
localparam KVR_STACK_LEADER_LSB = 16;
localparam KVR_STACK_LEADER_W = 3;
localparam KVR_STACK_ACTIVE_COUNT_LSB = 20;
localparam KVR_STACK_ACTIVE_COUNT_W = 6;

// FRAME_NUM
localparam KVR_FRAME_NUM_VALUE_LSB = 0;
localparam KVR_FRAME_NUM_VALUE_W = 16;

// SLOTS, one byte a local phase
localparam KVR_SLOTS_SLOT_W = 5;
localparam KVR_SLOTS_STRIDE = 8;

// FAULT
localparam KVR_FAULT_OC_LSB = 0;
localparam KVR_FAULT_OC_W = 4;
localparam KVR_FAULT_OV_BIT = 4;
localparam KVR_FAULT_UV_BIT = 5;
localparam KVR_FAULT_REMOTE_BIT = 6;
localparam KVR_FAULT_W = 7;
localparam [31:0] KVR_FAULT_WMASK = 32'h0000_007f;

// ONTIME and LOCAL_CHARGEn
localparam KVR_ONTIME_VALUE_LSB = 0;
localparam KVR_ONTIME_VALUE_W = 18;
localparam KVR_LOCAL_CHARGE_VALUE_LSB = 0;
localparam KVR_LOCAL_CHARGE_VALUE_W = 18;

// EVENTS, saturating counts
localparam KVR_EVENTS_STEPS_LSB = 0;
localparam KVR_EVENTS_STEPS_W = 8;
localparam KVR_EVENTS_RELEASES_LSB = 8;
localparam KVR_EVENTS_RELEASES_W = 8;
localparam KVR_EVENTS_RETRIES_LSB = 16;
localparam KVR_EVENTS_RETRIES_W = 8;
localparam KVR_EVENTS_FLAGS_LSB = 24;
localparam KVR_EVENTS_FLAGS_W = 8;

// LOCK_STATUS, trim signed 10.8 counts, saturating loss count
localparam KVR_LOCK_STATUS_TRIM_LSB = 0;
localparam KVR_LOCK_STATUS_TRIM_W = 18;
localparam KVR_LOCK_STATUS_LOCKED = 20;
localparam KVR_LOCK_STATUS_FALLBACK = 21;
localparam KVR_LOCK_STATUS_SYNC_LOSSES_LSB = 24;
localparam KVR_LOCK_STATUS_SYNC_LOSSES_W = 8;

// STACK_EVENTS, saturating counts
localparam KVR_STACK_EVENTS_COMMITS_LSB = 0;
localparam KVR_STACK_EVENTS_COMMITS_W = 8;
localparam KVR_STACK_EVENTS_JOINS_LSB = 8;
localparam KVR_STACK_EVENTS_JOINS_W = 8;
localparam KVR_STACK_EVENTS_OC_CUTS_LSB = 16;
localparam KVR_STACK_EVENTS_OC_CUTS_W = 8;
