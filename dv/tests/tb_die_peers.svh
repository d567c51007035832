// OTHER DIES OF A STACK
// The testbench plays the dies around the one under test. It drives RIN in
// place of ROUT and sends their frames on DATA with the frame encoder. The
// starter it plays has index 0 and no live phase, so the die takes index 1,
// global phase 0 and every slot.
localparam logic [31:0] PEER_NONCE = 32'h0012_3456;
localparam logic [11:0] PEER_TAG = PEER_NONCE[11:0];
localparam logic [23:0] PEER_FAULT_PAYLOAD = 24'h10_0000;
localparam int PEER_QUIET_BITS = 4;  // recessive bit times before a frame of the testbench
localparam int PEER_START_WAIT = 2000;  // from the last CHARGE frame to START
localparam logic [15:0] PEER_SHARE_INTERVAL = 16'h0400;  // no heartbeat runs out in a test

logic [17:0] peer_charge[$];  // charge times of the die's phases, by global phase
longint peer_run_at;

// Flags shared with forked loops are kept at module level (see FAULTS BEFORE
// AN INDEX).
bit error_hold = 1'b0;
bit error_holding = 1'b0;
logic signed [8:0] error_hold_value = '0;

// ERROR HOLD
// Every error sample takes the held value until the hold is dropped.
task automatic hold_error(input logic signed [8:0] value);
  error_hold_value = value;
  if (error_holding) return;
  error_hold = 1'b1;
  error_holding = 1'b1;
  fork
    begin
      while (error_hold) u_adc.inject(error_hold_value);
      error_holding = 1'b0;
    end
  join_none
endtask

task automatic release_error();
  error_hold = 1'b0;
  wait (!error_holding);
endtask

// DATA AND RING
task automatic bus_quiet(input int bits);
  int quiet;
  quiet = 0;
  while (quiet < bits * int'(bit_cycles)) begin
    @(posedge clk);
    quiet = (data_line === 1'b1) ? quiet + 1 : 0;
  end
endtask

task automatic peer_send(input logic [3:0] ftype, input logic [7:0] id, input logic [23:0] payload);
  bus_quiet(PEER_QUIET_BITS);
  u_encoder.send(ftype, id, payload, int'(bit_cycles));
endtask

// Looks for the first frame of a type from an index at or after a cycle.
task automatic find_frame_from(input logic [3:0] ftype, input logic [2:0] index,
                               input longint since, input longint timeout, output frame_t frame,
                               output bit found);
  longint limit;
  limit = cycle + timeout;
  found = 1'b0;
  while (!found && cycle < limit) begin
    foreach (data_frames[i])
    if (!found && data_frames[i].ftype == ftype && data_frames[i].id[7:5] == index &&
          data_frames[i].start_cycle >= since) begin
      frame = data_frames[i];
      found = 1'b1;
    end
    if (!found) @(posedge clk);
  end
endtask

// RIN toggles every 64 cycles, as ROUT of a die in LISTEN, and ends on a
// rise at the clock edge before the return.
task automatic ring_toggle(input int cycles);
  int elapsed;
  tb_ring_drive = 1'b1;
  elapsed = 0;
  while (elapsed < cycles || tb_ring_level) begin
    @(posedge clk);
    tb_ring_level <= !tb_ring_level;
    repeat (KVR_RING_TOGGLE_CYCLES - 1) @(posedge clk);
    elapsed += KVR_RING_TOGGLE_CYCLES;
  end
  @(posedge clk);
  tb_ring_level <= 1'b1;
endtask

// The token starts with its start fall after exactly high_cycles cycles of
// high RIN, counted from the rise that ring_toggle ends on.
task automatic ring_token(input int high_cycles, input logic [7:0] id, input logic [23:0] payload);
  repeat (high_cycles - 1) @(posedge clk);
  u_ring_encoder.send(KVR_RT_TOKEN, id, payload, int'(bit_cycles));
endtask

// TABLE CHECKSUM
// CRC-8 of one 24-bit word a global phase: three zero bits, the owner and
// the charge time (sequencer specification, Table checksum).
function automatic logic [7:0] table_checksum(input logic [2:0] owner);
  logic [ 7:0] crc;
  logic [23:0] word;
  crc = 8'hff;
  foreach (peer_charge[g]) begin
    word = {3'b000, owner, peer_charge[g]};
    for (int i = 23; i >= 0; i--)
    crc = (crc[7] ^ word[i]) ? {crc[6:0], 1'b0} ^ 8'h07 : {crc[6:0], 1'b0};
  end
  return crc;
endfunction

// START-UP BEHIND THE STARTER
// The testbench claims, sends the token and its own ANNOUNCE, and gives ENUM
// once the die has announced. START follows the die's last CHARGE frame.
task automatic peer_startup(output bit reached);
  frame_t frame;
  bit found;
  longint since, at;
  logic [31:0] status;
  int live;
  reached = 1'b0;
  peer_charge.delete();
  write_reg(KVR_REG_BUS, {PEER_SHARE_INTERVAL, KVR_BUS_RESET[15:0]});
  tb_ring_drive = 1'b1;
  wait_cycles(400);
  since = cycle;
  peer_send(KVR_FT_CLAIM, PEER_NONCE[7:0], PEER_NONCE[31:8]);
  wait_cycles(100);
  read_reg(KVR_REG_STATUS, status);
  check(status[2:0] == KVR_ST_FOLLOW, "peer_claim_followed", $sformatf("STATUS 0x%08h", status));

  // token, after more than 3 bit times of high RIN
  u_ring_encoder.send(KVR_RT_TOKEN, PEER_NONCE[7:0], {4'd1, 6'd0, PEER_NONCE[21:8]},
                      int'(bit_cycles));
  peer_send(KVR_FT_ANNOUNCE, 8'h00, {5'd0, 3'd0, 4'd0, PEER_TAG});
  find_frame_from(KVR_FT_ANNOUNCE, 3'd1, since, 8000, frame, found);
  live = found ? int'(frame.payload[18:16]) : 0;
  check(
      found && frame.crc_ok && frame.payload[23:19] == 5'd0 && live == live_count &&
            frame.payload[11:0] == PEER_TAG,
      "peer_announce", found ? $sformatf("id 0x%02h payload 0x%06h", frame.id, frame.payload
      ) : "none");
  if (!found) return;

  // ENUM, then the charge walk of the die's phases
  peer_send(KVR_FT_ENUM, 8'h00, {4'd2, 6'(live), 2'b00, PEER_TAG});
  since = cycle;
  for (int g = 0; g < live; g++) begin
    find_frame_from(KVR_FT_CHARGE, 3'd1, since, 400000, frame, found);
    while (found && frame.payload[23:19] != 5'(g)) begin
      since = frame.start_cycle + 1;
      find_frame_from(KVR_FT_CHARGE, 3'd1, since, 400000, frame, found);
    end
    check(found && frame.crc_ok && frame.payload[18:1] != KVR_CHARGE_ABSENT, $sformatf(
          "peer_charge_g%0d", g), found ? $sformatf("payload 0x%06h", frame.payload) : "none");
    if (!found) return;
    peer_charge.push_back(frame.payload[18:1]);
    since = frame.start_cycle + 1;
  end

  wait_cycles(PEER_START_WAIT);
  peer_send(KVR_FT_START, 8'h00, {4'd2, 6'(live), 2'b00, PEER_TAG});
  wait_status(32'h0000_0007, 32'(KVR_ST_RUN), 4000, reached, at);
  read_reg(KVR_REG_STATUS, status);
  check(reached && status[6:4] == 3'd1 && status[8] == 1'b0, "peer_run", $sformatf(
        "STATUS 0x%08h, RUN at index 1 as a follower", status));
  peer_run_at = at;
endtask

// A commit of the leader that the testbench plays: ACTIVE, then CONFIG.
task automatic peer_commit(input logic [4:0] epoch, input logic [7:0] members,
                           input logic [7:0] checksum, input logic [15:0] frame_f, input bit go);
  logic [31:0] ontime;
  read_reg(KVR_REG_ONTIME, ontime);
  if (!go) peer_send(KVR_FT_ACTIVE, {3'd0, epoch}, {6'd0, ontime[17:0]});
  peer_send(KVR_FT_CONFIG, {3'd0, epoch}, {go, members, checksum, frame_f[9:3]});
endtask

// First multiple of 8 at least lead frames after the die's frame number
task automatic commit_frame(input int lead, output logic [15:0] frame_f);
  logic [31:0] number;
  read_reg(KVR_REG_FRAME_NUM, number);
  frame_f = (number[15:0] + 16'(lead) + 16'd7) & ~16'd7;
endtask

// A RUN DIE SENT TO JOIN
// A CONFIG that leaves the die out, or that carries another table checksum,
// sends it to JOIN. Its live mask is then 0, so a remote FAULT 8,000 cycles
// later, before its first JOIN frame, must leave every phase tri-stated.
task automatic run_join_live(input bit other_sum);
  string name;
  bit reached;
  longint at, config_end;
  logic [31:0] status, fault;
  logic [15:0] frame_f;
  logic [ 7:0] checksum;
  int driven, before_fault;
  frame_t frame;
  bit found;
  name = other_sum ? "join_checksum" : "join_left_out";
  peer_startup(reached);
  if (!reached) return;
  wait_cycles(3000);
  read_reg(KVR_REG_STATUS, status);
  check(status[19:16] == 4'((1 << live_count) - 1), {name, "_live_in_run"}, $sformatf(
        "STATUS 0x%08h", status));

  checksum = table_checksum(3'd1);
  commit_frame(64, frame_f);
  peer_commit(5'd1, other_sum ? 8'b0000_0011 : 8'b0000_0001, other_sum ? ~checksum : checksum,
              frame_f, 1'b0);
  config_end = cycle;
  wait_status(32'h0000_0007, 32'(KVR_ST_JOIN), 2000, reached, at);
  check(reached, {name, "_joins"}, "STATE JOIN after the CONFIG");

  // tri-stated in JOIN, then the FAULT of another die
  before_fault = 0;
  while (cycle < config_end + 8000) begin
    @(negedge clk);
    if (cycle > at + 4 && pwm !== '0) before_fault++;
  end
  find_frame(KVR_FT_JOIN, config_end, 1, frame, found);
  check(!found, {name, "_no_join_frame_yet"}, "no JOIN frame before the FAULT frame");
  peer_send(KVR_FT_FAULT, 8'h01, PEER_FAULT_PAYLOAD);
  wait_cycles(20);
  read_fault(fault);
  check(fault[6] == 1'b1, {name, "_remote_fault"}, $sformatf("FAULT 0x%08h", fault));
  read_reg(KVR_REG_STATUS, status);
  check(status[2:0] == KVR_ST_JOIN && status[19:16] == 4'd0, {name, "_live_cleared"}, $sformatf(
        "STATUS 0x%08h, LIVE %b in JOIN", status, status[19:16]));
  driven = 0;
  repeat (3 * FRAME_CYCLES) begin
    @(negedge clk);
    if (pwm !== '0) driven++;
  end
  check(before_fault == 0 && driven == 0, {name, "_tristate"}, $sformatf(
        "%0d cycles with a phase not tri-stated in JOIN, %0d in three frames under the remote FAULT, pins %b",
        before_fault,
        driven,
        pwm
        ));
  write_reg(KVR_REG_FAULT, 32'h40, 1'b0);
endtask

// COMMIT WITHOUT GO
// The die owns every slot and acknowledges a commit whose GO never comes.
// From the frame start that begins F it must hold its phases off, so no
// phase turns on in frame F. The output has no load, so that no load step
// forces the held phases on.
task automatic run_commit_no_go();
  bit reached, found;
  longint at, before_f, at_f;
  logic [31:0] number, status;
  logic [15:0] frame_f;
  int late_ons, early_ons, driven;
  frame_t frame;
  peer_startup(reached);
  if (!reached) return;
  wait_status(32'h0000_0800, 32'h0000_0800, 300000, reached, at);
  check(reached, "no_go_regulating", "soft-start done");
  wait_cycles(4 * FRAME_CYCLES);

  commit_frame(24, frame_f);
  at = cycle;
  peer_commit(5'd1, 8'b0000_0011, table_checksum(3'd1), frame_f, 1'b0);
  find_frame_from(KVR_FT_ACK, 3'd1, at, 8000, frame, found);
  check(found && frame.crc_ok && frame.id == 8'h20 && frame.payload[23:16] == 8'h08,
        "no_go_acknowledged", found ? $sformatf("id 0x%02h payload 0x%06h", frame.id, frame.payload
        ) : "none");
  $display("commit of epoch 1 with F %0d, no GO", frame_f);

  // frame F located by FRAME_NUM, read back to back
  before_f = -1;
  at_f = -1;
  while (at_f < 0 && cycle < at + 40 * FRAME_CYCLES) begin
    read_reg(KVR_REG_FRAME_NUM, number);
    if (number[15:0] == frame_f - 16'd1) before_f = cycle;
    if (number[15:0] == frame_f) at_f = cycle;
  end
  check(before_f >= 0 && at_f >= 0, "no_go_frame_f", $sformatf(
        "FRAME_NUM read F - 1 up to %0d and F from %0d", before_f, at_f));
  if (at_f < 0) return;
  wait_cycles(2 * FRAME_CYCLES);

  early_ons = 0;
  late_ons  = 0;
  foreach (phase_ons[i]) begin
    if (phase_ons[i].at >= before_f - FRAME_CYCLES && phase_ons[i].at < before_f - 8) early_ons++;
    if (phase_ons[i].at >= before_f - 8) begin
      late_ons++;
      $display("phase %0d turned on at %0d, FRAME_NUM read F - 1 at %0d and F at %0d",
               phase_ons[i].phase, phase_ons[i].at, before_f, at_f);
    end
  end
  check(early_ons > 0, "no_go_switching_before_f", $sformatf(
        "%0d turn-ons in the frame before F", early_ons));
  check(late_ons == 0, "no_go_no_pulse_at_f", $sformatf(
        "%0d turn-ons from the frame start of F over two frames", late_ons));
  driven = 0;
  repeat (FRAME_CYCLES) begin
    @(negedge clk);
    if (pwm !== '0) driven++;
  end
  read_reg(KVR_REG_STATUS, status);
  check(driven == 0 && status[23:20] == 4'd0, "no_go_tristate", $sformatf(
        "%0d cycles not tri-stated in the third frame after F, STATUS 0x%08h", driven, status));
endtask

// RING TOKEN AT THE IDLE BOUND
// The token of the previous die starts once RIN has been high for 3 bit
// times, so a die must take a token whose start fall ends exactly 3 bit
// times of high RIN, in LISTEN and when it follows the starter's CLAIM.
task automatic ring_edge_case(input bit claimed, input logic [3:0] dies, input logic [5:0] phases);
  string name;
  logic [31:0] status;
  logic [23:0] payload;
  logic [3:0] index;
  longint since, at;
  bit reached, found;
  frame_t frame;
  name = claimed ? "ring_edge_follow" : "ring_edge_listen";
  payload = {dies, phases, PEER_NONCE[21:8]};
  tb_ring_drive = 1'b1;
  if (claimed)
    fork
      begin
        wait_cycles(300);
        peer_send(KVR_FT_CLAIM, PEER_NONCE[7:0], PEER_NONCE[31:8]);
        wait_cycles(100);
        read_reg(KVR_REG_STATUS, status);
        check(status[2:0] == KVR_ST_FOLLOW, {name, "_claim_followed"}, $sformatf(
              "STATUS 0x%08h", status));
      end
    join_none
  ring_toggle(claimed ? 3000 : 1000);
  since = cycle;
  ring_token(IDLE_BITS * int'(bit_cycles), PEER_NONCE[7:0], payload);
  $display("%s: token of %0d dies after %0d cycles of high RIN, from cycle %0d", name, dies,
           IDLE_BITS * bit_cycles, since);

  // taken after its hold of at most 2,040 cycles, and sent on
  index = dies;
  wait_status(32'h0000_01f7, {23'd0, 1'b0, 1'b1, index[2:0], 1'b0, KVR_ST_RING}, 4000, reached, at);
  read_reg(KVR_REG_STATUS, status);
  check(reached, {name, "_taken"}, $sformatf(
        "STATUS 0x%08h, RING at index %0d as a follower expected", status, dies));
  find_frame(KVR_RT_TOKEN, since + 48 * bit_cycles, 6000, frame, found, 1'b1);
  check(
      found && frame.crc_ok && frame.id == PEER_NONCE[7:0] &&
            frame.payload == {dies + 4'd1, phases + 6'(live_count), PEER_NONCE[21:8]},
      {name, "_forwarded"}, found ? $sformatf(
      "ROUT token id 0x%02h payload 0x%06h", frame.id, frame.payload) : "no token on ROUT");
endtask

task automatic run_ring_edge();
  ring_edge_case(1'b0, 4'd1, 6'd1);
  apply_reset(20, ACCESS_READ_HELD);
  configure();
  ring_edge_case(1'b1, 4'd3, 6'd5);
endtask
