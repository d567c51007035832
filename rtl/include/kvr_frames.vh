// Bus and ring frame fields, frame types and bit timing.

// FRAME FIELDS
localparam KVR_FTYPE_W = 4;
localparam KVR_FID_W = 8;  // {index, epoch} or nonce[7:0]
localparam KVR_PAYLOAD_W = 24;
localparam KVR_CRC_W = 8;
localparam KVR_CRC_POLY = 8'h07;  // x^8 + x^2 + x + 1
localparam KVR_CRC_INIT = 8'hff;
localparam KVR_FRAME_BITS = 1 + KVR_FTYPE_W + KVR_FID_W + KVR_PAYLOAD_W + KVR_CRC_W;
localparam KVR_ERR_WINDOW_BITS = 2;
localparam KVR_END_BITS = 1;
localparam KVR_IDLE_BITS = 3;  // recessive bit times that make the bus idle
localparam KVR_BIT_CYCLES_W = 8;
localparam KVR_BIT_CYCLES_DEFAULT = 8'd24;
localparam KVR_BIT_CYCLES_MIN = 10;  // below this the sample point leaves the first half
localparam KVR_FRAME_DATA_W = KVR_FTYPE_W + KVR_FID_W + KVR_PAYLOAD_W;  // type, id, payload

// BIT POSITIONS IN A FRAME, start bit is 0
localparam KVR_BIT_INDEX_W = 6;
localparam KVR_BIT_ARB_LAST = KVR_FRAME_DATA_W;  // last bit compared in arbitration
localparam KVR_BIT_CRC_LAST = KVR_FRAME_BITS - 1;
localparam KVR_BIT_WINDOW_LAST = KVR_FRAME_BITS + KVR_ERR_WINDOW_BITS - 1;
localparam KVR_SAMPLE_LEAD = 2;  // sample point, cycles ahead of mid-bit
localparam KVR_QUIET_W = 10;  // recessive cycle count, holds three bit times
localparam KVR_CLEAR_W = 11;  // recessive cycle count, holds seven bit times
localparam KVR_TIMED_QUIET_BITS = 6;  // recessive line ahead of a timed start bit
localparam KVR_TIMED_CLEAR_BITS = 7;  // recessive line before a timed request

// PROBE AFTER A CUT-OFF RECEIVER
localparam KVR_INTERVAL_W = 16;  // SHARE_INTERVAL, units of 256 cycles
localparam KVR_PROBE_QUARTER_W = 6;  // a quarter interval is SHARE_INTERVAL x 2^6 cycles
localparam KVR_PROBE_FLOOR_W = 8;  // the wait lasts at least 2^8 bit times
localparam KVR_PROBE_BOUND_W = 14;  // and at most 2^14 bit times
localparam KVR_PROBE_WAIT_W = KVR_PROBE_BOUND_W + KVR_BIT_CYCLES_W;  // cycles, up to the bound

// BUS FRAME TYPES, lowest wins arbitration
localparam [KVR_FTYPE_W-1:0] KVR_FT_FAULT = 4'd0;
localparam [KVR_FTYPE_W-1:0] KVR_FT_CONFIG = 4'd1;
localparam [KVR_FTYPE_W-1:0] KVR_FT_ACK = 4'd2;
localparam [KVR_FTYPE_W-1:0] KVR_FT_START = 4'd3;
localparam [KVR_FTYPE_W-1:0] KVR_FT_SKIP = 4'd4;
localparam [KVR_FTYPE_W-1:0] KVR_FT_CHARGE = 4'd5;
localparam [KVR_FTYPE_W-1:0] KVR_FT_LEADER_CLAIM = 4'd6;
localparam [KVR_FTYPE_W-1:0] KVR_FT_ANNOUNCE = 4'd7;
localparam [KVR_FTYPE_W-1:0] KVR_FT_ENUM = 4'd8;
localparam [KVR_FTYPE_W-1:0] KVR_FT_GRANT = 4'd9;
localparam [KVR_FTYPE_W-1:0] KVR_FT_JOIN = 4'd10;
localparam [KVR_FTYPE_W-1:0] KVR_FT_CLAIM = 4'd11;
localparam [KVR_FTYPE_W-1:0] KVR_FT_SHARE = 4'd12;
localparam [KVR_FTYPE_W-1:0] KVR_FT_TABLE = 4'd13;
localparam [KVR_FTYPE_W-1:0] KVR_FT_REPORT = 4'd14;
localparam [KVR_FTYPE_W-1:0] KVR_FT_ACTIVE = 4'd15;

// RING FRAME TYPES
localparam [KVR_FTYPE_W-1:0] KVR_RT_TOKEN = 4'd0;

// ID FIELD
localparam KVR_FID_INDEX_LSB = 5;  // id[7:5] index, id[4:0] epoch

// TRANSMIT PORTS OF THE LINK, lowest is served first
localparam KVR_TX_PORTS = 4;
localparam KVR_TX_PROT = 0;
localparam KVR_TX_ENUM = 1;
localparam KVR_TX_SEQ = 2;
localparam KVR_TX_SHARE = 3;

// PAYLOAD FIELDS, bit 23 is sent first
// CLAIM    [23:0] nonce[31:8]
// ANNOUNCE [23:19] first global phase, [18:16] live count, [15:12] live mask,
//          [11:0] starter nonce tag
// ENUM     [23:20] D, [19:14] N, [11:0] starter nonce tag
// CHARGE   [23:19] global phase, [18:1] charge time or absent code
// SKIP     [23:19] global phase
// START    [23:20] D, [19:14] N, [11:0] starter nonce tag
// CONFIG   id {leader index, new epoch}, [23] GO, [22:15] member map,
//          [14:7] table checksum, [6:0] F[9:3]
// ACK      [23:19] epoch acknowledged, [18:16] leader index
// LEADER_CLAIM [23:19] newest epoch used or heard
// ACTIVE   id {leader index, new epoch}, sent ahead of every CONFIG without
//          GO: [23:18] active count A (0 for every live phase of the members),
//          [17:0] leader on-time, 10.8 counts
// JOIN     id nonce[7:0]; [23:20] live mask, [19:0] nonce[27:8]
// GRANT    id {leader index, epoch}; [23:16] joiner nonce[7:0],
//          [15:13] granted index, [12:8] first global phase, [7:0] see protocol
// TABLE    id {owner index, epoch}; [23:19] global phase, [18:1] charge time or
//          absent code, [0] last entry of the table
// REPORT   id {own index, epoch}; [23:16] table checksum, [15:12] live mask
// SHARE    [23:12] die current sum, [11:9] active count, [8:6] live count,
//          [5] timed start
// FAULT    [23:20] fault code, 15 is the probe of a cut-off receiver
// TOKEN    [23:20] die count, [19:14] phase count, [13:0] nonce[21:8]
localparam KVR_NONCE_TAG_W = 12;  // starter nonce[11:0] in ANNOUNCE, ENUM, START
localparam KVR_FAULT_OV = 4'd1;
localparam KVR_FAULT_CODE_W = 4;
localparam [KVR_FAULT_CODE_W-1:0] KVR_FAULT_PROBE = 4'd15;  // never delivered
localparam [KVR_FRAME_DATA_W-1:0] KVR_PROBE_FRAME = {
  KVR_FT_FAULT, {KVR_FID_W{1'b0}}, KVR_FAULT_PROBE, {(KVR_PAYLOAD_W - KVR_FAULT_CODE_W) {1'b0}}
};
localparam KVR_PL_EPOCH_LSB = 19;  // ACK and LEADER_CLAIM epoch
localparam KVR_PL_ACK_LEADER_LSB = 16;
localparam KVR_PL_ACK_READD = 15;  // a deaf die hears the line again
localparam KVR_PL_CONFIG_GO = 23;
localparam KVR_PL_CONFIG_MEMBERS_LSB = 15;
localparam KVR_PL_CONFIG_SUM_LSB = 7;
localparam KVR_PL_CONFIG_FRAME_LSB = 0;  // F[9:3], F is a multiple of 8
localparam KVR_TABLE_SUM_W = 8;
localparam KVR_PL_ACTIVE_COUNT_LSB = 18;
localparam KVR_PL_ACTIVE_ONTIME_LSB = 0;
localparam KVR_PL_JOIN_LIVE_LSB = 20;
localparam KVR_PL_GRANT_NONCE_LSB = 16;
localparam KVR_PL_GRANT_INDEX_LSB = 13;
localparam KVR_PL_GRANT_FIRST_LSB = 8;
localparam KVR_PL_TABLE_PHASE_LSB = 19;
localparam KVR_PL_TABLE_TIME_LSB = 1;
localparam KVR_PL_TABLE_LAST = 0;
localparam KVR_PL_REPORT_SUM_LSB = 16;
localparam KVR_PL_REPORT_LIVE_LSB = 12;
localparam KVR_PL_SHARE_LIVE_LSB = 6;
localparam KVR_PL_SHARE_TIMED = 5;

// TIMED SHARE
localparam KVR_TIMED_COUNT = 128;  // leader frame count of a timed request
localparam KVR_TIMED_LATENCY = 6;  // timed count to the receiver's start stamp, less the line delay

// COMMIT LEAD, in frames at the shortest period of 283.33 cycles
localparam KVR_COMMIT_SEARCH = 528;  // permutation search, 147,510 cycles at N = 32
localparam KVR_COMMIT_GO = 16;  // GO frame behind one frame in flight
localparam KVR_COMMIT_ACKS = 128;  // CONFIG, ACKs and repeats
localparam KVR_COMMIT_LEAD = KVR_COMMIT_ACKS + KVR_COMMIT_SEARCH + KVR_COMMIT_GO;

// RING
localparam KVR_RING_TOGGLE_CYCLES = 64;  // ROUT half period while listening
