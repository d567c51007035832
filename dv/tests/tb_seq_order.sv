module tb_seq_order #(
    parameter PHASES_PER_DIE = 4,
    parameter MAX_DIES = 8
);
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"
  import tb_seq_model_pkg::*;

  localparam P = PHASES_PER_DIE;
  localparam DUTS = MAX_DIES;
  localparam MAX_PHASES = P * MAX_DIES;
  localparam string VECTOR_FILE = "dv/tests/cases/ordering_vectors.txt";
  localparam int DUTY_NOMINAL = 15;
  localparam real TARGET_RATIO = 1.1;
  localparam int WATCHDOG_CYCLES = 30_000_000;

  string scenario;

  // KINDS OF VECTOR CASE
  localparam KIND_TARGET = 0;
  localparam KIND_WORST = 2;

  logic clk;
  always begin
    clk = 1'b0;
    #5;
    clk = 1'b1;
    #5;
  end

  // STIMULUS
  logic rst_n;
  logic charge_start;
  logic [KVR_NPHASE_W-1:0] phases;
  logic [KVR_EPOCH_W-1:0] epoch;
  logic [7:0] duty;
  logic frame_start;
  logic cfg_start;
  logic [MAX_DIES-1:0] cfg_members;
  logic cfg_switch;
  logic [KVR_NPHASE_W-1:0] cfg_active;
  logic [KVR_DIE_W-1:0] cfg_leader;
  logic full_switch;
  logic cfg_cancel;
  logic rx_valid;
  logic [KVR_FTYPE_W-1:0] rx_type;
  logic [KVR_FID_W-1:0] rx_id;
  logic [KVR_PAYLOAD_W-1:0] rx_payload;

  // DUT OUTPUTS
  logic [DUTS-1:0] tx_req;
  logic [DUTS-1:0][P-1:0] seq_charge;
  logic [DUTS-1:0][P-1:0] seq_discharge;
  logic [DUTS-1:0] seq_done;
  logic [DUTS-1:0][P*KVR_PHASE_W-1:0] seq_slot;
  logic [DUTS-1:0][P-1:0] seq_slot_valid;
  logic [DUTS-1:0][KVR_NPHASE_W-1:0] seq_phases;
  logic [DUTS-1:0][7:0] seq_table_sum;
  logic [DUTS-1:0][KVR_NPHASE_W-1:0] seq_next_phases;
  logic [DUTS-1:0][P*KVR_PHASE_W-1:0] seq_next_slot;
  logic [DUTS-1:0][P-1:0] seq_next_slot_valid;
  logic [DUTS-1:0] seq_next_ready;

  // Every die owns P consecutive global phases and measures none of them,
  // because no error sample ever arrives. The frames come from the testbench.
  genvar die;
  generate
    for (die = 0; die < DUTS; die = die + 1) begin : g_die
      kvr_seq #(
          .PHASES_PER_DIE(PHASES_PER_DIE),
          .MAX_DIES      (MAX_DIES)
      ) u_dut (
          .clk                  (clk),
          .rst_n                (rst_n),
          .charge_ontime_i      (10'd64),
          .charge_threshold_i   (9'd64),
          .settle_cycles_i      (16'd8),
          .charge_timeout_i     (16'd40),
          .verr_i               (9'd0),
          .verr_valid_i         (1'b0),
          .enum_charge_start_i  (charge_start),
          .enum_charge_abort_i  (1'b0),
          .enum_leader_i        (1'b0),
          .enum_index_i         (3'(die)),
          .enum_phases_i        (phases),
          .enum_first_phase_i   (5'(die * P)),
          .enum_live_mask_i     ({P{1'b1}}),
          .rx_valid_i           (rx_valid),
          .rx_type_i            (rx_type),
          .rx_id_i              (rx_id),
          .rx_payload_i         (rx_payload),
          .tx_req_o             (tx_req[die]),
          .tx_type_o            (),
          .tx_id_o              (),
          .tx_payload_o         (),
          .tx_done_i            (1'b0),
          .enum_epoch_i         (epoch),
          .ripple_duty_i        (duty),
          .dpwm_frame_start_i   (frame_start),
          .enum_cfg_start_i     (cfg_start),
          .enum_cfg_members_i   (cfg_members),
          .enum_cfg_switch_i    (cfg_switch),
          .enum_cfg_active_i    (cfg_active),
          .enum_cfg_leader_i    (cfg_leader),
          .enum_table_send_i    (1'b0),
          .enum_joining_i       (1'b0),
          .enum_join_add_i      (1'b0),
          .enum_join_index_i    (3'd0),
          .enum_join_live_i     (6'd0),
          .seq_table_sent_o     (),
          .seq_charge_o         (seq_charge[die]),
          .seq_discharge_o      (seq_discharge[die]),
          .seq_done_o           (seq_done[die]),
          .seq_slot_o           (seq_slot[die]),
          .seq_slot_valid_o     (seq_slot_valid[die]),
          .seq_local_charge_o   (),
          .seq_phases_o         (seq_phases[die]),
          .seq_table_sum_o      (seq_table_sum[die]),
          .seq_next_phases_o    (seq_next_phases[die]),
          .seq_next_slot_o      (seq_next_slot[die]),
          .seq_next_slot_valid_o(seq_next_slot_valid[die]),
          .seq_next_ready_o     (seq_next_ready[die]),
          .seq_move_o           (),
          .lock_full_switch_i   (full_switch),
          .enum_cfg_cancel_i    (cfg_cancel),
          .seq_full_phases_o    (),
          .seq_full_slot_o      (),
          .seq_full_slot_valid_o(),
          .seq_full_held_o      ()
      );
    end
  endgenerate

  int cycle;
  int errors;
  int seed;
  always @(posedge clk) cycle++;

  task automatic fail(input string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  // CURRENT TABLE
  phase_array_t table_times;
  int table_count;
  int last_frame_cycle;

  function automatic int owner_of(input int g);
    return g / P;
  endfunction

  function automatic bit [7:0] table_sum(input int count);
    bit [ 7:0] crc;
    bit [23:0] word;
    crc = 8'hff;
    for (int g = 0; g < count; g++) begin
      word = {3'b000, (table_times[g] == ABSENT) ? 3'd0 : 3'(owner_of(g)), 18'(table_times[g])};
      for (int b = 23; b >= 0; b--) crc = {crc[6:0], 1'b0} ^ ((crc[7] ^ word[b]) ? 8'h07 : 8'h00);
    end
    return crc;
  endfunction

  // Same as the generator's latency, from the last frame or the commit start to the result.
  function automatic int result_latency(input int count, input search_result_t result,
                                        input int present, input int duty_value);
    int cycles;
    cycles = count * (count + 3) + P + 2 + count + 1;
    if (present > 0)
      cycles += 3 * count + 15 * present + (result.natural ? count : present) + 7 +
          build_cycles(count, present, result) + result.candidates * walk_cycles(
          present, duty_value
      );
    return cycles;
  endfunction

  task automatic pulse_charge_start();
    epoch = 5'($urandom);
    charge_start = 1'b1;
    @(negedge clk);
    charge_start = 1'b0;
  endtask

  // Send a frame for every global phase, a SKIP for an absent one.
  task automatic send_table(input int count);
    pulse_charge_start();
    for (int g = 0; g < count; g++) begin
      repeat (1 + $urandom_range(3)) @(negedge clk);
      rx_valid = 1'b1;
      if (table_times[g] == ABSENT) begin
        rx_type = KVR_FT_SKIP;
        rx_id = {3'd0, epoch};
        rx_payload = {5'(g), 19'd0};
      end else begin
        rx_type = KVR_FT_CHARGE;
        rx_id = {3'(owner_of(g)), epoch};
        rx_payload = {5'(g), 18'(table_times[g]), 1'b0};
      end
      last_frame_cycle = cycle;
      @(negedge clk);
      rx_valid = 1'b0;
    end
  endtask

  task automatic wait_done(input int limit, output int latency);
    int waited;
    waited = 0;
    while (seq_done != '1 && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    // clock edges from the one that takes the frame to the one that raises done
    latency = cycle - last_frame_cycle - 1;
    if (seq_done != '1) fail("search did not finish");
  endtask

  // SLOTS OF EVERY GLOBAL PHASE, -1 without a valid slot
  function automatic phase_array_t read_slots(input bit next);
    phase_array_t slots;
    for (int g = 0; g < 32; g++) slots[g] = -1;
    for (int g = 0; g < MAX_PHASES; g++) begin
      if (next ? seq_next_slot_valid[g/P][g%P] : seq_slot_valid[g/P][g%P])
        slots[g] = next ? seq_next_slot[g/P][(g%P)*KVR_PHASE_W+:KVR_PHASE_W] :
            seq_slot[g/P][(g%P)*KVR_PHASE_W+:KVR_PHASE_W];
    end
    return slots;
  endfunction

  task automatic check_slots(input phase_array_t slots, input phase_array_t expected,
                             input int present, input string what);
    bit used[32];
    for (int s = 0; s < 32; s++) used[s] = 0;
    for (int g = 0; g < MAX_PHASES; g++) begin
      if (slots[g] != expected[g])
        fail($sformatf("%s: phase %0d slot %0d, expected %0d", what, g, slots[g], expected[g]));
      if (slots[g] >= 0) begin
        if (slots[g] >= present || used[slots[g]])
          fail($sformatf("%s: slot %0d repeated or beyond %0d", what, slots[g], present));
        else used[slots[g]] = 1;
      end
    end
    for (int s = 0; s < present; s++)
      if (!used[s]) fail($sformatf("%s: slot %0d not given", what, s));
  endtask

  // TRUE RIPPLE of an order, as the model's floating-point cost
  function automatic real ripple(input real weight[32], input phase_array_t slots, input int count);
    real slot_weight[32];
    real span;
    real fraction;
    real total;
    real active;
    real value;
    real high;
    real low;
    real true_duty;
    int  whole;
    true_duty = 0.7 / 12.0;
    for (int g = 0; g < count; g++) slot_weight[slots[g]] = weight[g];
    span = true_duty * count;
    whole = int'($floor(span));
    fraction = span - whole;
    total = 0.0;
    for (int s = 0; s < count; s++) total += slot_weight[s];
    active = 0.0;
    for (int k = 1; k <= whole; k++) active += slot_weight[count-k];
    value = 0.0;
    high  = 0.0;
    low   = 0.0;
    for (int s = 0; s < count; s++) begin
      active += slot_weight[s];
      value += fraction * (active - true_duty * total);
      if (value > high) high = value;
      if (value < low) low = value;
      active -= slot_weight[(s-whole+count)%count];
      value += (1.0 - fraction) * (active - true_duty * total);
      if (value > high) high = value;
      if (value < low) low = value;
    end
    return high - low;
  endfunction

  // Run the walk for the current table and check the slots, M and the checksum.
  task automatic run_table(input int count, input phase_array_t expected,
                           input int latency_expected, output phase_array_t slots);
    int latency;
    int present;
    table_count = count;
    phases = 6'(count);
    send_table(count);
    wait_done(400000, latency);
    present = 0;
    for (int g = 0; g < count; g++) present += (table_times[g] != ABSENT);
    if (latency != latency_expected)
      fail($sformatf(
           "N=%0d done %0d cycles after the last frame, expected %0d",
           count,
           latency,
           latency_expected
           ));
    slots = read_slots(0);
    check_slots(slots, expected, present, "slots");
    for (int d = 0; d < DUTS; d++) begin
      if (seq_phases[d] != present)
        fail($sformatf("die %0d seq_phases_o %0d, expected %0d", d, seq_phases[d], present));
      if (seq_table_sum[d] != table_sum(count))
        fail($sformatf(
             "die %0d table sum %02x, expected %02x", d, seq_table_sum[d], table_sum(count)));
    end
  endtask

  // VECTORS FROM THE MODEL
  task automatic run_vectors();
    int fd;
    string line;
    int kind, count, duty_value, case_seed, draw, latency_expected;
    longint ripple_model, ripple_best, ripple_natural;
    int g, time_value, slot, weight_scaled;
    phase_array_t expected;
    phase_array_t slots;
    real weight[32];
    real chosen, best, natural, model_ripple;
    real worst;
    int  cases;
    int  targets;
    worst = 0.0;
    cases = 0;
    targets = 0;
    fd = $fopen(VECTOR_FILE, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", VECTOR_FILE));
      return;
    end
    while ($fgets(
        line, fd
    )) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if (line.substr(0, 3) == "case") begin
        if ($sscanf(
                line,
                "case %d %d %d %d %d %d %d %d %d",
                kind,
                count,
                duty_value,
                case_seed,
                draw,
                ripple_model,
                ripple_best,
                ripple_natural,
                latency_expected
            ) != 9)
          fail($sformatf("unparsed line: %s", line));
        for (int k = 0; k < 32; k++) begin
          expected[k] = -1;
          table_times[k] = ABSENT;
        end
      end else if (line.substr(0, 4) == "phase") begin
        if ($sscanf(line, "phase %d %d %d %d", g, time_value, slot, weight_scaled) != 4)
          fail($sformatf("unparsed line: %s", line));
        table_times[g] = time_value;
        expected[g] = slot;
        weight[g] = weight_scaled / 1.0e9;
      end else if (line.substr(0, 2) == "end") begin
        duty = 8'(duty_value);
        run_table(count, expected, latency_expected, slots);
        cases++;
        if (kind == KIND_TARGET) begin
          targets++;
          chosen = ripple(weight, slots, count);
          model_ripple = ripple_model / 1.0e12;
          best = ripple_best / 1.0e12;
          natural = ripple_natural / 1.0e12;
          if (chosen > best * TARGET_RATIO)
            fail($sformatf(
                 "seed %0d draw %0d ripple %f is %f times the best",
                 case_seed,
                 draw,
                 chosen,
                 chosen / best
                 ));
          if (chosen > natural * (1.0 + 1.0e-6))
            fail($sformatf(
                 "seed %0d draw %0d ripple %f above the natural order's %f",
                 case_seed,
                 draw,
                 chosen,
                 natural
                 ));
          if (chosen > model_ripple * (1.0 + 1.0e-6) || chosen < model_ripple * (1.0 - 1.0e-6))
            fail($sformatf(
                 "seed %0d draw %0d ripple %f, model %f", case_seed, draw, chosen, model_ripple));
          if (chosen / best > worst) worst = chosen / best;
        end
        if (kind == KIND_WORST)
          $display(
              "worst case N=%0d duty %0d: done %0d cycles after the last frame",
              count,
              duty_value,
              latency_expected
          );
      end else begin
        fail($sformatf("unparsed line: %s", line));
      end
    end
    $fclose(fd);
    $display("%0d cases, %0d target draws, worst ratio to the exhaustive best %f", cases, targets,
             worst);
    if (targets != 150) fail($sformatf("%0d target draws, expected 150", targets));
  endtask

  // RANDOM TABLE, times near the nominal charge time
  task automatic draw_table(input int count, input int absent_one_in);
    for (int g = 0; g < 32; g++) table_times[g] = ABSENT;
    for (int g = 0; g < count; g++) begin
      if (absent_one_in > 0 && $urandom_range(absent_one_in - 1) == 0) table_times[g] = ABSENT;
      else if ($urandom_range(7) == 0) table_times[g] = 16 * (200 + $urandom_range(10));
      else table_times[g] = 16 * (210 + $urandom_range(100));
    end
  endtask

  function automatic phase_array_t expected_slots(
      input bit member[32], input int count, output search_result_t result, output int present);
    phase_array_t slots;
    slots   = search_table(table_times, member, count, duty, result);
    present = 0;
    for (int g = 0; g < count; g++) present += (slots[g] >= 0);
    return slots;
  endfunction

  task automatic initial_walk(input int count);
    bit member[32];
    search_result_t result;
    phase_array_t expected;
    phase_array_t slots;
    int present;
    for (int g = 0; g < 32; g++) member[g] = 1;
    expected = expected_slots(member, count, result, present);
    run_table(count, expected, result_latency(count, result, present, duty), slots);
  endtask

  // COMMITS
  task automatic commit_start(input logic [MAX_DIES-1:0] members, input int active = 0,
                              input int leader = 0);
    cfg_members = members;
    cfg_active  = KVR_NPHASE_W'(active);
    cfg_leader  = KVR_DIE_W'(leader);
    cfg_start   = 1'b1;
    @(negedge clk);
    cfg_start = 1'b0;
  endtask

  task automatic frame(input bit switch_high);
    frame_start = 1'b1;
    cfg_switch  = switch_high;
    @(negedge clk);
    frame_start = 1'b0;
    cfg_switch  = 1'b0;
  endtask

  // Start a commit, wait for ready and check the pending slots against the model.
  task automatic commit_ready(input logic [MAX_DIES-1:0] members, output phase_array_t expected,
                              output int present, input int active = 0, input int leader = 0);
    bit member[32];
    bit die_member[8];
    phase_array_t owners;
    phase_array_t kept;
    search_result_t result;
    int start_cycle;
    int waited;
    int latency;
    phase_array_t earlier;
    for (int d = 0; d < 8; d++) die_member[d] = (d < MAX_DIES) ? members[d] : 1'b0;
    for (int g = 0; g < 32; g++) owners[g] = (table_times[g] == ABSENT) ? 0 : owner_of(g);
    kept = active_set(table_times, owners, die_member, leader, active, table_count);
    for (int g = 0; g < 32; g++) member[g] = kept[g];
    expected = expected_slots(member, table_count, result, present);
    earlier = read_slots(0);
    start_cycle = cycle;
    commit_start(members, active, leader);
    waited = 0;
    while (seq_next_ready != '1 && waited < 400000) begin
      if (seq_next_ready != '0) fail("dies ready at different cycles");
      @(negedge clk);
      waited++;
    end
    if (seq_next_ready != '1) fail("pending configuration never ready");
    latency = result_latency(table_count, result, present, duty) +
        shed_cycles(table_count, MAX_PHASES);
    if (cycle - start_cycle - 1 != latency)
      fail($sformatf(
           "ready %0d cycles after the commit start, expected %0d", cycle - start_cycle - 1, latency
           ));
    check_slots(read_slots(1), expected, present, "pending slots");
    for (int d = 0; d < DUTS; d++) begin
      if (seq_next_phases[d] != present)
        fail($sformatf("die %0d seq_next_phases_o %0d, expected %0d", d, seq_next_phases[d], present
             ));
    end
    if (read_slots(0) != earlier) fail("slots in force changed before the switch");
  endtask

  task automatic check_in_force(input phase_array_t expected, input int present);
    check_slots(read_slots(0), expected, present, "slots after the switch");
    for (int d = 0; d < DUTS; d++) begin
      if (seq_phases[d] != present)
        fail($sformatf(
             "die %0d seq_phases_o %0d after the switch, expected %0d", d, seq_phases[d], present));
    end
    if (seq_next_ready != '0) fail("ready still high after the switch");
  endtask

  task automatic run_commits();
    phase_array_t expected;
    phase_array_t none;
    int present;
    logic [MAX_DIES-1:0] members;
    for (int g = 0; g < 32; g++) none[g] = -1;
    for (int walk = 0; walk < 6; walk++) begin
      int count;
      count = (walk == 0) ? MAX_PHASES : 1 + $urandom_range(MAX_PHASES - 1);
      duty  = (walk == 1) ? 8'd255 : 8'(DUTY_NOMINAL);
      draw_table(count, (walk == 2) ? 4 : 0);
      initial_walk(count);

      // commit with a random member set, switched a while after ready
      members = MAX_DIES'($urandom);
      commit_ready(members, expected, present);
      repeat ($urandom_range(50)) @(negedge clk);
      frame(0);
      if (seq_next_ready != '1) fail("ready fell at a frame start without the switch");
      frame(1);
      check_in_force(expected, present);

      // a second commit supersedes the first before it is ready
      commit_start(MAX_DIES'($urandom));
      repeat (1 + $urandom_range(2 * table_count)) @(negedge clk);
      members = MAX_DIES'($urandom);
      commit_ready(members, expected, present);
      frame(1);
      check_in_force(expected, present);

      // a switch before ready leaves every phase without a slot until ready
      members = {MAX_DIES{1'b1}};
      commit_start(members);
      frame(1);
      check_slots(read_slots(0), none, 0, "slots after an early switch");
      while (seq_next_ready != '1) @(negedge clk);
      check_slots(read_slots(0), none, 0, "slots after an early switch");
      repeat ($urandom_range(20)) @(negedge clk);
      begin
        bit member[32];
        search_result_t result;
        for (int g = 0; g < 32; g++) member[g] = 1;
        expected = expected_slots(member, table_count, result, present);
      end
      check_slots(read_slots(1), expected, present, "pending slots after an early switch");
      frame(0);
      check_in_force(expected, present);

      // a charge start during a commit's search begins a new walk
      if (walk == 3) begin
        commit_start(MAX_DIES'($urandom));
        repeat (table_count * (table_count + 3) + 200) @(negedge clk);
        draw_table(count, 0);
        initial_walk(count);
        if (seq_next_ready != '0) fail("ready after a new walk");
      end
    end
  endtask

  // ACTIVE SETS
  // Several active counts, leaders and member maps on each table, each
  // switched into force.
  task automatic run_active();
    phase_array_t expected;
    int present;
    int live;
    int active;
    int leader;
    int count;
    logic [MAX_DIES-1:0] members;
    for (int walk = 0; walk < 5; walk++) begin
      count = (walk == 0) ? MAX_PHASES : 2 + $urandom_range(MAX_PHASES - 2);
      duty  = 8'(DUTY_NOMINAL);
      draw_table(count, (walk >= 2) ? 5 : 0);
      initial_walk(count);
      for (int commit = 0; commit < 6; commit++) begin
        members = (commit < 2) ? {MAX_DIES{1'b1}} : MAX_DIES'($urandom);
        live = 0;
        for (int g = 0; g < count; g++) live += (table_times[g] != ABSENT) && members[owner_of(g)];
        case (commit)
          0: active = live;
          1: active = 1;
          2: active = 0;
          3: active = live + 1;
          default: active = (live > 0) ? 1 + $urandom_range(live - 1) : 0;
        endcase
        leader = $urandom_range(MAX_DIES - 1);
        commit_ready(members, expected, present, active, leader);
        if (present != ((active == 0 || active > live) ? live : active))
          fail($sformatf("model kept %0d of %0d live phases for A=%0d", present, live, active));
        frame(1);
        check_in_force(expected, present);
      end
    end
  endtask

  // BIJECTION AT EVERY COUNT
  task automatic run_sweep();
    for (int count = 1; count <= MAX_PHASES; count++) begin
      duty = 8'(1 + $urandom_range(254));
      draw_table(count, (count % 3 == 0) ? 5 : 0);
      initial_walk(count);
    end
    // equal times keep the natural order
    for (int count = 1; count <= MAX_PHASES; count += 10) begin
      duty = 8'(DUTY_NOMINAL);
      for (int g = 0; g < 32; g++) table_times[g] = (g < count) ? 4192 : ABSENT;
      initial_walk(count);
      for (int g = 0; g < count; g++) begin
        if (seq_slot[g/P][(g%P)*KVR_PHASE_W+:KVR_PHASE_W] != g)
          fail($sformatf("equal times: phase %0d not in its own slot", g));
      end
    end
  endtask

  // FULL SWITCH AND CANCEL
  task automatic full_frame();
    frame_start = 1'b1;
    full_switch = 1'b1;
    @(negedge clk);
    frame_start = 1'b0;
    full_switch = 1'b0;
  endtask

  task automatic cancel();
    cfg_cancel = 1'b1;
    @(negedge clk);
    cfg_cancel = 1'b0;
  endtask

  // Cycles from a commit start to ready, as commit_ready expects them.
  function automatic int pending_cycles(input logic [MAX_DIES-1:0] members, input int active,
                                        input int leader);
    bit member[32];
    bit die_member[8];
    phase_array_t owners;
    phase_array_t kept;
    search_result_t result;
    int present;
    for (int d = 0; d < 8; d++) die_member[d] = (d < MAX_DIES) ? members[d] : 1'b0;
    for (int g = 0; g < 32; g++) owners[g] = (table_times[g] == ABSENT) ? 0 : owner_of(g);
    kept = active_set(table_times, owners, die_member, leader, active, table_count);
    for (int g = 0; g < 32; g++) member[g] = kept[g];
    void'(expected_slots(member, table_count, result, present));
    return result_latency(table_count, result, present, duty) +
        shed_cycles(table_count, MAX_PHASES);
  endfunction

  task automatic check_full(input phase_array_t expected, input int present, input string what);
    check_slots(read_slots(0), expected, present, what);
    for (int d = 0; d < DUTS; d++) begin
      if (seq_phases[d] != present)
        fail($sformatf("%s: die %0d seq_phases_o %0d, expected %0d", what, d, seq_phases[d], present
             ));
    end
    if (seq_next_ready != '0) fail($sformatf("%s: ready high", what));
  endtask

  // A shed commit is switched in and the full switch restores the walk's
  // result. Two later shed commits are cancelled, one when ready and one
  // during its search, and neither may reach the slots in force.
  task automatic run_full();
    phase_array_t full_slots;
    phase_array_t expected;
    search_result_t result;
    bit member[32];
    int full_present;
    int present;
    int live;
    int active;
    int leader;
    int count;
    int limit;
    logic [MAX_DIES-1:0] members;
    members = {MAX_DIES{1'b1}};
    for (int g = 0; g < 32; g++) member[g] = 1;
    for (int walk = 0; walk < 2; walk++) begin
      count = (walk == 0) ? MAX_PHASES : 4 + $urandom_range(MAX_PHASES - 4);
      duty  = 8'(DUTY_NOMINAL);
      do begin
        draw_table(count, (walk == 1) ? 5 : 0);
        live = 0;
        for (int g = 0; g < count; g++) live += (table_times[g] != ABSENT);
      end while (live < 3);
      initial_walk(count);
      full_slots = expected_slots(member, count, result, full_present);

      // shed commit switched into force
      active = 1 + $urandom_range(live - 2);
      leader = $urandom_range(MAX_DIES - 1);
      commit_ready(members, expected, present, active, leader);
      if (present != active)
        fail($sformatf("model kept %0d of %0d live phases for A=%0d", present, live, active));
      frame(1);
      check_in_force(expected, present);

      // full switch
      repeat ($urandom_range(20)) @(negedge clk);
      full_frame();
      check_full(full_slots, full_present, "slots after the full switch");
      frame(0);
      check_full(full_slots, full_present, "slots a frame after the full switch");

      // cancel when ready
      active = 1 + $urandom_range(live - 2);
      leader = $urandom_range(MAX_DIES - 1);
      commit_ready(members, expected, present, active, leader);
      repeat ($urandom_range(20)) @(negedge clk);
      cancel();
      if (seq_next_ready != '0) fail("ready still high after a cancel");
      frame(0);
      repeat (50) @(negedge clk);
      frame(0);
      check_full(full_slots, full_present, "slots after a cancel when ready");

      // cancel during the search
      active = 1 + $urandom_range(live - 2);
      leader = $urandom_range(MAX_DIES - 1);
      limit  = pending_cycles(members, active, leader);
      commit_start(members, active, leader);
      repeat (1 + $urandom_range(limit / 2)) @(negedge clk);
      cancel();
      for (int waited = 0; waited < limit + 100; waited++) begin
        if (seq_next_ready != '0) fail("ready after a cancel during the search");
        @(negedge clk);
      end
      frame(0);
      check_full(full_slots, full_present, "slots after a cancel during the search");

      // a later commit still moves into force
      commit_ready(members, expected, present, 0, 0);
      frame(1);
      check_in_force(full_slots, full_present);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    charge_start = 1'b0;
    phases = '0;
    epoch = '0;
    duty = 8'(DUTY_NOMINAL);
    frame_start = 1'b0;
    cfg_start = 1'b0;
    cfg_members = '0;
    cfg_switch = 1'b0;
    cfg_active = '0;
    cfg_leader = '0;
    full_switch = 1'b0;
    cfg_cancel = 1'b0;
    rx_valid = 1'b0;
    rx_type = '0;
    rx_id = '0;
    rx_payload = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    if (!$value$plusargs("scenario=%s", scenario)) scenario = "";
    case (scenario)
      "vectors": run_vectors();
      "commit": run_commits();
      "sweep": run_sweep();
      "active": run_active();
      "full": run_full();
      "": fail("no +scenario=NAME plusarg");
      default: fail($sformatf("no scenario named %s", scenario));
    endcase

    repeat (20) @(negedge clk);
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog at %0d cycles", WATCHDOG_CYCLES);
    $fatal(1);
  end

endmodule
