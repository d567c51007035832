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
localparam [11:0] KVR_REG_EVENTS = 12'h0a8;  // RO, event counters

// ID
localparam [31:0] KVR_ID_VALUE = 32'h4b56_5201;

// CTRL
localparam KVR_CTRL_ENABLE = 0;  // die may join or start a stack
localparam KVR_CTRL_PHASE_EN_LSB = 4;  // [7:4] local phase enables
localparam [31:0] KVR_CTRL_RESET = 32'h0000_00f1;

// PERIOD, 10.8 counts
localparam [31:0] KVR_PERIOD_RESET = 32'h0002_1340;  // 531.25
localparam [31:0] KVR_PERIOD_MIN = 32'h0001_1b55;  // 283.33
localparam [31:0] KVR_PERIOD_MAX = 32'h0002_c455;  // 708.33

// MIN_TIME, [7:0] minimum on, [15:8] minimum off, cycles
localparam [31:0] KVR_MIN_TIME_RESET = 32'h0000_0a08;

// GAINS, [15:0] each
localparam [31:0] KVR_KP_RESET = 32'h0000_0800;
localparam [31:0] KVR_KI_RESET = 32'h0000_0040;
localparam [31:0] KVR_KD_RESET = 32'h0000_0400;

// STEP_WINDOW, [7:0] step window, [23:16] release window, error LSB
localparam [31:0] KVR_STEP_WINDOW_RESET = 32'h0028_0028;

// STEP_CTRL, [15:0] all-on limit in cycles, [31:16] integrator bump, on-time LSB
localparam [31:0] KVR_STEP_CTRL_RESET = 32'h0400_0800;

// SOFTSTART, [15:0] offset decrement per sample, 2^-8 error LSB
localparam [31:0] KVR_SOFTSTART_RESET = 32'h0000_0010;

// SHARE, [7:0] share gain, [15:8] trim gain, [27:16] trim limit
localparam [31:0] KVR_SHARE_RESET = 32'h0200_0404;

// SHED, [11:0] drop threshold, [27:16] add threshold, die current sum LSB
localparam [31:0] KVR_SHED_RESET = 32'h0000_0000;

// BUS, [7:0] bit cycles, [15:8] line delay in cycles, [31:16] share interval / 256
localparam [31:0] KVR_BUS_RESET = 32'h0080_0518;

// LOCK, [3:0] log2 M, [7:4] K, [15:8] capture half window, [23:16] max slew, [31:24] SYNC width
localparam [31:0] KVR_LOCK_RESET = 32'h1008_2024;

// LOCK_BIN, [7:0] zero-error bin, [15:8] fallback bin, [23:16] blackout cycles
localparam [31:0] KVR_LOCK_BIN_RESET = 32'h0008_0201;

// CHARGE, [9:0] charge on-time in counts, [24:16] threshold, error LSB signed
localparam [31:0] KVR_CHARGE_RESET = 32'h0040_0040;

// CHARGE_TIME, [15:0] settle cycles, [31:16] charge timeout / 16
localparam [31:0] KVR_CHARGE_TIME_RESET = 32'h1000_0400;

// PROT, [9:0] OC limit, [20:12] OV limit (negative error), [31:23] UV limit
localparam [31:0] KVR_PROT_RESET = 32'h7f9c_03ff;

// PROT_COUNT, [3:0] OC periods, [15:8] UV samples
localparam [31:0] KVR_PROT_COUNT_RESET = 32'h0000_1004;

// STATUS, [2:0] state, [6:4] index, [7] index valid, [8] leader, [9] locked,
// [10] fallback, [11] soft-start done, [12] all-on, [13] release skip,
// [19:16] live mask, [23:20] active mask
// STACK, [3:0] D, [9:4] N, [14:10] epoch, [15] permutation valid
// SLOTS, [4:0] slot of local phase 0, [12:8] phase 1, [20:16] phase 2, [28:24] phase 3
// FAULT, W1C, [3:0] OC latched per phase, [4] OV, [5] UV, [6] remote fault
// ONTIME, [17:0] voltage loop on-time, 10.8
// LOCAL_CHARGEn, [17:0] charge time of local phase n
// EVENTS, [7:0] load steps, [15:8] load releases, [23:16] frames retried, [31:24] error flags seen
localparam KVR_FAULT_OV_BIT = 4;
localparam KVR_FAULT_UV_BIT = 5;
localparam KVR_FAULT_REMOTE_BIT = 6;
