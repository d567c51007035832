module tb_seq #(
    parameter PHASES_PER_DIE = 4,
    parameter MAX_DIES = 8,
    parameter DUTS = 1
);
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"
  import tb_seq_model_pkg::*;

  localparam P = PHASES_PER_DIE;
  localparam MAX_PHASES = PHASES_PER_DIE * MAX_DIES;
  localparam TIME_MAX = 32'h3fffe;
  localparam THRESHOLD = 64;
  localparam ADC_PERIOD = 16;

  // SCENARIOS
  localparam TEST_SINGLE = 0;
  localparam TEST_LOCAL = 1;
  localparam TEST_REMOTE = 2;
  localparam TEST_TIMEOUT = 3;
  localparam TEST_SKIP = 4;
  localparam TEST_TIES = 5;
  localparam TEST_RANDOM = 6;
  localparam TEST_ODD = 7;
  localparam TEST_RESET = 8;
  localparam TEST_JOIN = 9;
  localparam TEST_UNKNOWN = -1;

  string scenario;
  int test;

  function automatic int test_number(input string name);
    case (name)
      "single": return TEST_SINGLE;
      "local": return TEST_LOCAL;
      "remote": return TEST_REMOTE;
      "timeout": return TEST_TIMEOUT;
      "skip": return TEST_SKIP;
      "ties": return TEST_TIES;
      "random": return TEST_RANDOM;
      "odd": return TEST_ODD;
      "reset": return TEST_RESET;
      "join": return TEST_JOIN;
      default: return TEST_UNKNOWN;
    endcase
  endfunction

  logic clk;
  always begin
    clk = 1'b0;
    #5;
    clk = 1'b1;
    #5;
  end

  // STIMULUS, driven only by the test sequence
  logic [DUTS-1:0] rst_n;
  logic [DUTS-1:0] charge_start;
  logic [DUTS-1:0] leader;
  logic [DUTS-1:0][P-1:0] live_mask;
  logic [DUTS-1:0][KVR_PHASE_W-1:0] first_phase;
  logic [KVR_NPHASE_W-1:0] phases;
  logic [KVR_EPOCH_W-1:0] epoch;
  logic [15:0] settle_cycles;
  logic [15:0] charge_timeout;
  logic [7:0] duty;
  logic adc_jitter;
  logic noise_en;
  logic skip_timing_check;
  int plan_die[32];  // owner die, -1 for a remote phase
  int plan_local[32];
  int plan_samples[32];  // charge samples to the threshold, 0 never
  int plan_return[32];  // discharge samples to the start level, 0 never
  int plan_remote_time[32];
  int plan_silent[32];
  int plan_delay[32];
  logic frame_start;
  logic [DUTS-1:0] cfg_start;
  logic [MAX_DIES-1:0] cfg_members;
  logic cfg_switch;
  logic [KVR_NPHASE_W-1:0] cfg_active;
  logic [KVR_DIE_W-1:0] cfg_leader;
  logic [DUTS-1:0] table_send;
  logic [DUTS-1:0] joining;
  logic [DUTS-1:0] join_add;
  logic [KVR_DIE_W-1:0] join_index;
  logic [KVR_NPHASE_W-1:0] join_live;

  // BUS AND OUTPUT, driven by the models
  logic rx_valid;
  logic [KVR_FTYPE_W-1:0] rx_type;
  logic [KVR_FID_W-1:0] rx_id;
  logic [KVR_PAYLOAD_W-1:0] rx_payload;
  logic [DUTS-1:0] tx_done;
  logic signed [KVR_VERR_W-1:0] verr;
  logic verr_valid;

  // DUT OUTPUTS
  logic [DUTS-1:0] tx_req;
  logic [DUTS-1:0][KVR_FTYPE_W-1:0] tx_type;
  logic [DUTS-1:0][KVR_FID_W-1:0] tx_id;
  logic [DUTS-1:0][KVR_PAYLOAD_W-1:0] tx_payload;
  logic [DUTS-1:0][P-1:0] seq_charge;
  logic [DUTS-1:0][P-1:0] seq_discharge;
  logic [DUTS-1:0] seq_done;
  logic [DUTS-1:0][P*KVR_PHASE_W-1:0] seq_slot;
  logic [DUTS-1:0][P-1:0] seq_slot_valid;
  logic [DUTS-1:0][P*KVR_CHARGE_W-1:0] seq_local_charge;
  logic [DUTS-1:0][KVR_NPHASE_W-1:0] seq_phases;
  logic [DUTS-1:0][7:0] seq_table_sum;
  logic [DUTS-1:0] table_sent;
  logic [DUTS-1:0][KVR_NPHASE_W-1:0] seq_next_phases;
  logic [DUTS-1:0][P*KVR_PHASE_W-1:0] seq_next_slot;
  logic [DUTS-1:0][P-1:0] seq_next_slot_valid;
  logic [DUTS-1:0] seq_next_ready;

  genvar die;
  generate
    for (die = 0; die < DUTS; die = die + 1) begin : g_die
      kvr_seq #(
          .PHASES_PER_DIE(PHASES_PER_DIE),
          .MAX_DIES      (MAX_DIES)
      ) u_dut (
          .clk                  (clk),
          .rst_n                (rst_n[die]),
          .charge_ontime_i      (10'd64),
          .charge_threshold_i   (9'(THRESHOLD)),
          .settle_cycles_i      (settle_cycles),
          .charge_timeout_i     (charge_timeout),
          .verr_i               (verr),
          .verr_valid_i         (verr_valid),
          .enum_charge_start_i  (charge_start[die]),
          .enum_charge_abort_i  (1'b0),
          .enum_leader_i        (leader[die]),
          .enum_index_i         (3'(die)),
          .enum_phases_i        (phases),
          .enum_first_phase_i   (first_phase[die]),
          .enum_live_mask_i     (live_mask[die]),
          .rx_valid_i           (rx_valid),
          .rx_type_i            (rx_type),
          .rx_id_i              (rx_id),
          .rx_payload_i         (rx_payload),
          .tx_req_o             (tx_req[die]),
          .tx_type_o            (tx_type[die]),
          .tx_id_o              (tx_id[die]),
          .tx_payload_o         (tx_payload[die]),
          .tx_done_i            (tx_done[die]),
          .enum_epoch_i         (epoch),
          .ripple_duty_i        (duty),
          .dpwm_frame_start_i   (frame_start),
          .enum_cfg_start_i     (cfg_start[die]),
          .enum_cfg_members_i   (cfg_members),
          .enum_cfg_switch_i    (cfg_switch),
          .enum_cfg_active_i    (cfg_active),
          .enum_cfg_leader_i    (cfg_leader),
          .enum_table_send_i    (table_send[die]),
          .enum_joining_i       (joining[die]),
          .enum_join_add_i      (join_add[die]),
          .enum_join_index_i    (join_index),
          .enum_join_live_i     (join_live),
          .seq_table_sent_o     (table_sent[die]),
          .seq_charge_o         (seq_charge[die]),
          .seq_discharge_o      (seq_discharge[die]),
          .seq_done_o           (seq_done[die]),
          .seq_slot_o           (seq_slot[die]),
          .seq_slot_valid_o     (seq_slot_valid[die]),
          .seq_local_charge_o   (seq_local_charge[die]),
          .seq_phases_o         (seq_phases[die]),
          .seq_table_sum_o      (seq_table_sum[die]),
          .seq_next_phases_o    (seq_next_phases[die]),
          .seq_next_slot_o      (seq_next_slot[die]),
          .seq_next_slot_valid_o(seq_next_slot_valid[die]),
          .seq_next_ready_o     (seq_next_ready[die]),
          .seq_move_o           (),
          .lock_full_switch_i   (1'b0),
          .enum_cfg_cancel_i    (1'b0),
          .seq_full_phases_o    (),
          .seq_full_slot_o      (),
          .seq_full_slot_valid_o(),
          .seq_full_held_o      ()
      );
    end
  endgenerate

  // MODEL STATE, owned by the negedge process
  int model_errors;
  int cycle;
  int ref_phase;
  bit ref_walking;
  int ref_table[32];
  int ref_from_die[32];
  int ref_owner[32];  // index field of the CHARGE frame, 0 for SKIP
  int expect_time[32];
  bit expect_valid[32];
  int last_frame_cycle;
  int skips_seen;
  int walk_start_cycle;
  int edge_count;  // clock edges, free of the negedge ordering
  always @(posedge clk) edge_count++;

  // TABLE TRANSFER MODEL
  int table_entries;  // entries of the reference table
  bit table_expect;
  int table_sender;
  int table_seen;
  int table_sent_count;
  int table_sum_edge;  // edge after which the receivers' checksums are due
  logic [DUTS-1:0] table_sum_dies;
  int done_cycle[DUTS];

  task automatic model_fail(input string text);
    model_errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  // OUTPUT AND ADC MODEL
  // The output is described by sample counts: while a phase charges, its
  // planned sample is the first at or below the threshold, and while it
  // discharges, its planned sample is the first back at the start level.
  int adc_wait;
  int idle_level;
  int last_sample;
  int start_level;
  int charge_cycles;
  int charge_samples;
  int discharge_samples;
  bit reached_seen;
  bit returned_seen;
  bit was_charging;
  bit was_discharging;
  int active_die;
  int active_local;
  int discharge_fall_cycle;
  int charge_fall_cycle;
  bit charge_timed_out;
  int watch_die;
  logic [DUTS-1:0] tx_req_prev;

  function automatic int owner_die(input int phase);
    return plan_die[phase];
  endfunction

  task automatic find_active(output int found_die, output int found_local, output int count);
    count = 0;
    found_die = -1;
    found_local = -1;
    for (int d = 0; d < DUTS; d++) begin
      for (int p = 0; p < P; p++) begin
        if (rst_n[d] && (seq_charge[d][p] || seq_discharge[d][p])) begin
          count++;
          found_die   = d;
          found_local = p;
        end
      end
    end
  endtask

  // BUS MODEL
  typedef enum int {
    BUS_IDLE,
    BUS_WAIT,
    BUS_SEND
  } bus_state_t;
  bus_state_t bus_state;
  int bus_count;
  int bus_winner;  // DUT number, or DUTS for the injector
  logic [KVR_FTYPE_W+KVR_FID_W+KVR_PAYLOAD_W-1:0] bus_frame;
  int done_delay;
  int done_die;
  bit inject_pending;
  logic [KVR_FTYPE_W+KVR_FID_W+KVR_PAYLOAD_W-1:0] inject_frame;
  int inject_wait;
  bit inject_armed;
  int noise_wait;

  function automatic logic [KVR_FTYPE_W+KVR_FID_W+KVR_PAYLOAD_W-1:0] charge_frame(
      input int type_code, input int index, input int phase, input int charge_time);
    logic [KVR_PAYLOAD_W-1:0] payload;
    payload = {5'(phase), 18'(charge_time), 1'b0};
    return {4'(type_code), 3'(index), epoch, payload};
  endfunction

  // REFERENCE PERMUTATION, from the ordering search of the model package
  int ref_slot[32];
  bit ref_has_slot[32];
  int ref_present;
  search_result_t ref_result;

  task automatic reference_permutation(input int count);
    phase_array_t times;
    phase_array_t slots;
    bit member[32];
    for (int g = 0; g < 32; g++) begin
      times[g]  = (g < count) ? ref_table[g] : ABSENT;
      member[g] = 1;
    end
    slots = search_table(times, member, count, duty, ref_result);
    ref_present = 0;
    for (int g = 0; g < 32; g++) begin
      ref_slot[g] = slots[g];
      ref_has_slot[g] = slots[g] >= 0;
      ref_present += ref_has_slot[g];
    end
  endtask

  // Cycles from the last frame to done, with the candidate count of the model.
  function automatic int done_latency(input int count);
    int cycles;
    cycles = count * (count + 3) + P + 2 + count + 1;
    if (ref_present > 0)
      cycles += 3 * count + 15 * ref_present + (ref_result.natural ? count : ref_present) + 7 +
          build_cycles(count, ref_present, ref_result) + ref_result.candidates * walk_cycles(
          ref_present, duty
      );
    return cycles;
  endfunction

  function automatic bit [7:0] reference_sum(input int count);
    bit [ 7:0] crc;
    bit [23:0] word;
    crc = 8'hff;
    for (int g = 0; g < count; g++) begin
      word = {3'b000, 3'(ref_owner[g]), 18'(ref_table[g])};
      for (int b = 23; b >= 0; b--) crc = {crc[6:0], 1'b0} ^ ((crc[7] ^ word[b]) ? 8'h07 : 8'h00);
    end
    return crc;
  endfunction

  // NEGEDGE MODELS
  always @(negedge clk) begin
    int count;
    int found_die;
    int found_local;
    bit any_reset;
    logic [KVR_FTYPE_W+KVR_FID_W+KVR_PAYLOAD_W-1:0] candidate;
    int phase_field;
    int sample;

    cycle++;
    any_reset = 1'b0;
    for (int d = 0; d < DUTS; d++) any_reset |= !rst_n[d];

    // walk start seen on any die
    if (|charge_start && !ref_walking) begin
      ref_walking = 1;
      ref_phase = 0;
      skips_seen = 0;
      walk_start_cycle = cycle;
      idle_level = 100 + $urandom_range(100);
      for (int g = 0; g < 32; g++) begin
        ref_table[g] = -1;
        expect_valid[g] = 0;
        ref_from_die[g] = -1;
      end
      inject_armed = 0;
    end

    // ONE ACTIVE PHASE, AND IT OWNS THE CURRENT GLOBAL PHASE
    find_active(found_die, found_local, count);
    if (count > 1) model_fail("more than one phase active");
    if (count == 1) begin
      if (!ref_walking || ref_phase >= phases) model_fail("phase active outside the walk");
      else if (plan_die[ref_phase] != found_die || plan_local[ref_phase] != found_local)
        model_fail($sformatf(
                   "die %0d phase %0d active while global phase %0d is current",
                   found_die,
                   found_local,
                   ref_phase
                   ));
    end

    // CHARGE AND DISCHARGE EDGES
    if (count == 1 && seq_charge[found_die][found_local]) begin
      if (!was_charging) begin
        start_level = last_sample;
        charge_cycles = 0;
        charge_samples = 0;
        reached_seen = 0;
        active_die = found_die;
        active_local = found_local;
      end
      if (reached_seen) model_fail("charge continued after the threshold sample");
      charge_cycles++;
      if (charge_cycles > 16 * charge_timeout && charge_timeout != 0)
        model_fail("charge ran past the timeout");
      was_charging = 1;
    end else if (was_charging) begin
      was_charging = 0;
      charge_fall_cycle = cycle;
      charge_timed_out = !reached_seen;
      if (ref_walking && ref_phase < phases) begin
        if (reached_seen) begin
          expect_time[ref_phase]  = (charge_cycles > TIME_MAX) ? TIME_MAX : charge_cycles;
          expect_valid[ref_phase] = 1;
        end else if (charge_cycles == 16 * charge_timeout) begin
          expect_time[ref_phase]  = ABSENT;
          expect_valid[ref_phase] = 1;
          if (count != 0) model_fail("discharge after a timeout");
        end
      end
    end

    if (count == 1 && seq_discharge[found_die][found_local]) begin
      if (!was_discharging) begin
        discharge_samples = 0;
        returned_seen = 0;
        if (!reached_seen) model_fail("discharge without a threshold sample");
      end
      if (returned_seen) model_fail("discharge continued after the return sample");
      was_discharging = 1;
    end else if (was_discharging) begin
      was_discharging = 0;
      discharge_fall_cycle = cycle;
    end

    // SETTLE AND REQUEST TIMING
    for (int d = 0; d < DUTS; d++) begin
      if (tx_req[d] && !tx_req_prev[d] && rst_n[d]) begin
        if (tx_type[d] == KVR_FT_CHARGE && d == active_die) begin
          if (!charge_timed_out && cycle - discharge_fall_cycle != settle_cycles + 2)
            model_fail($sformatf(
                       "CHARGE requested %0d cycles after the discharge, settle %0d",
                       cycle - discharge_fall_cycle,
                       settle_cycles
                       ));
          if (charge_timed_out && cycle - charge_fall_cycle != 1)
            model_fail("absent CHARGE not requested at once after the timeout");
        end
        if (tx_type[d] == KVR_FT_SKIP) begin
          if (!leader[d]) model_fail("SKIP from a die that is not the leader");
          if (skip_timing_check &&
              cycle - last_frame_cycle != 2 * 16 * charge_timeout + settle_cycles + 4096 + 2)
            model_fail($sformatf(
                       "SKIP requested %0d cycles after the last frame", cycle - last_frame_cycle));
        end
      end
    end
    tx_req_prev = tx_req;

    // ADC
    verr_valid  = 1'b0;
    if (adc_wait <= 1) begin
      adc_wait = adc_jitter ? 1 + $urandom_range(30) : ADC_PERIOD;
      if (count == 1 && seq_charge[found_die][found_local]) begin
        charge_samples++;
        if (plan_samples[ref_phase] != 0 && charge_samples >= plan_samples[ref_phase]) begin
          sample = THRESHOLD - $urandom_range(3);
          reached_seen = 1;
        end else begin
          sample = THRESHOLD + 1 + $urandom_range(20);
        end
      end else if (count == 1 && seq_discharge[found_die][found_local]) begin
        discharge_samples++;
        if (plan_return[ref_phase] != 0 && discharge_samples >= plan_return[ref_phase]) begin
          sample = start_level + $urandom_range(2);
          if (sample > 255) sample = 255;
          returned_seen = 1;
        end else begin
          sample = start_level - 1 - $urandom_range(8);
        end
      end else begin
        sample = idle_level;
      end
      verr = 9'(sample);
      verr_valid = 1'b1;
      last_sample = sample;
    end else begin
      adc_wait--;
    end

    // INJECTED REMOTE FRAMES
    if (ref_walking && !inject_armed && ref_phase < phases && plan_die[ref_phase] < 0 &&
        !plan_silent[ref_phase]) begin
      inject_armed = 1;
      inject_wait  = plan_delay[ref_phase];
    end
    if (inject_armed && !inject_pending) begin
      if (inject_wait == 0) begin
        inject_pending = 1;
        inject_armed = 0;
        inject_frame = charge_frame(KVR_FT_CHARGE, 7, ref_phase, plan_remote_time[ref_phase]);
        // stop the injector from arming again for this phase
        inject_wait = -1;
      end else if (inject_wait > 0) begin
        inject_wait--;
      end
    end
    noise_wait--;
    if (noise_en && !inject_pending && ref_walking && noise_wait <= 0) begin
      noise_wait = 200 + $urandom_range(2000);
      inject_pending = 1;
      case ($urandom_range(
          2
      ))
        0: inject_frame = charge_frame(KVR_FT_SHARE, 6, ref_phase, 123);
        1: inject_frame = charge_frame(KVR_FT_ANNOUNCE, 6, ref_phase, 77);
        default: inject_frame = charge_frame(KVR_FT_CHARGE, 6, (ref_phase + 31) % 32, 55);
      endcase
    end

    // TABLE SENT, the cycle after the last frame's done
    for (int d = 0; d < DUTS; d++) begin
      if (table_sent[d] && rst_n[d]) begin
        table_sent_count++;
        if (!table_expect || d != table_sender) model_fail($sformatf("die %0d table sent", d));
        else if (table_seen != table_entries)
          model_fail($sformatf("table sent after %0d of %0d frames", table_seen, table_entries));
        else if (done_cycle[d] != cycle - 1) model_fail("table sent not the cycle after done");
      end
    end

    // TABLE CHECKSUMS OF THE RECEIVERS
    if (table_expect && edge_count == table_sum_edge) begin
      for (int d = 0; d < DUTS; d++) begin
        if (table_sum_dies[d] && seq_table_sum[d] != reference_sum(table_entries))
          model_fail($sformatf(
                     "die %0d table sum %02x at the stated edge, expected %02x",
                     d,
                     seq_table_sum[d],
                     reference_sum(
                         table_entries
                     )
                     ));
      end
    end

    // ARBITRATION AND DELIVERY
    rx_valid = 1'b0;
    tx_done  = '0;
    if (done_delay > 0) begin
      done_delay--;
      if (done_delay == 0) tx_done[done_die] = 1'b1;
    end
    if (&(~rst_n)) begin
      bus_state = BUS_IDLE;
      inject_pending = 0;
      done_delay = 0;
    end else begin
      case (bus_state)
        BUS_IDLE: begin
          if ((|(tx_req & rst_n)) || inject_pending) begin
            bus_count = 2 + $urandom_range(30);
            bus_state = BUS_WAIT;
          end
        end
        BUS_WAIT: begin
          bus_count--;
          if (bus_count <= 0) begin
            bus_winner = -1;
            for (int d = 0; d <= DUTS; d++) begin
              if (d < DUTS) begin
                if (!(tx_req[d] && rst_n[d]) || (done_delay > 0 && done_die == d)) continue;
                candidate = {tx_type[d], tx_id[d], tx_payload[d]};
              end else begin
                if (!inject_pending) continue;
                candidate = inject_frame;
              end
              if (bus_winner < 0 || candidate < bus_frame) begin
                bus_winner = d;
                bus_frame  = candidate;
              end
            end
            if (bus_winner < 0) begin
              bus_state = BUS_IDLE;
            end else begin
              bus_count = 10 + $urandom_range(300);
              bus_state = BUS_SEND;
            end
          end
        end
        default: begin
          bus_count--;
          if (bus_count <= 0) begin
            bus_state = BUS_IDLE;
            // a sender reset in the middle of its frame loses the frame
            if (bus_winner == DUTS || (tx_req[bus_winner] && rst_n[bus_winner])) begin
              if (bus_winner < DUTS &&
                  {tx_type[bus_winner], tx_id[bus_winner], tx_payload[bus_winner]} != bus_frame)
                model_fail("frame changed during transmission");
              rx_valid = 1'b1;
              {rx_type, rx_id, rx_payload} = bus_frame;
              if (bus_winner == DUTS) begin
                inject_pending = 0;
              end else begin
                done_delay = $urandom_range(2);
                done_die   = bus_winner;
                if (done_delay == 0) tx_done[bus_winner] = 1'b1;
              end
            end
          end
        end
      endcase
    end

    for (int d = 0; d < DUTS; d++) if (tx_done[d]) done_cycle[d] = cycle;

    // TABLE FRAMES, in global order from the leader
    if (rx_valid && rx_type == KVR_FT_TABLE) begin
      if (!table_expect || table_seen >= table_entries) begin
        model_fail("TABLE frame not expected");
      end else begin
        if (bus_winner != table_sender) model_fail($sformatf("die %0d sent TABLE", bus_winner));
        if (rx_payload[23:19] != 5'(table_seen) || rx_payload[18:1] != 18'(ref_table[table_seen]) ||
            rx_id != {3'(ref_owner[table_seen]), epoch} ||
            rx_payload[0] != (table_seen == table_entries - 1))
          model_fail($sformatf(
                     "TABLE frame %0d id %02x payload %06x, expected time %0d owner %0d",
                     table_seen,
                     rx_id,
                     rx_payload,
                     ref_table[table_seen],
                     ref_owner[table_seen]
                     ));
        table_seen++;
        if (table_seen == table_entries) table_sum_edge = edge_count + table_entries + 2;
      end
    end

    // REFERENCE WALK
    if (rx_valid && ref_walking) begin
      phase_field = rx_payload[23:19];
      if (bus_winner < DUTS && rx_type == KVR_FT_CHARGE) begin
        if (rx_id != {3'(bus_winner), epoch}) model_fail("CHARGE id is not {index, epoch}");
        if (rx_payload[0] != 1'b0) model_fail("CHARGE payload bit 0 set");
      end
      if ((rx_type == KVR_FT_CHARGE || rx_type == KVR_FT_SKIP) && phase_field == ref_phase &&
          ref_phase < phases) begin
        if (rx_type == KVR_FT_SKIP) begin
          skips_seen++;
          if (rx_payload[18:0] != 0) model_fail("SKIP payload has bits below the phase");
          if (plan_die[ref_phase] < 0 && !plan_silent[ref_phase])
            model_fail($sformatf("SKIP for phase %0d, whose owner sent its frame", ref_phase));
          ref_table[ref_phase] = ABSENT;
        end else begin
          ref_table[ref_phase] = rx_payload[18:1];
          if (bus_winner < DUTS) begin
            if (bus_winner != plan_die[ref_phase])
              model_fail($sformatf("die %0d sent CHARGE for phase %0d", bus_winner, ref_phase));
            else if (!expect_valid[ref_phase])
              model_fail($sformatf("CHARGE for phase %0d without a finished measurement", ref_phase
                         ));
            else if (rx_payload[18:1] != 18'(expect_time[ref_phase]))
              model_fail($sformatf(
                         "phase %0d charge time %0d, expected %0d",
                         ref_phase,
                         rx_payload[18:1],
                         expect_time[ref_phase]
                         ));
          end else if (plan_die[ref_phase] >= 0) begin
            model_fail("injected frame for a local phase");
          end
        end
        ref_from_die[ref_phase] = bus_winner;
        ref_owner[ref_phase] = (rx_type == KVR_FT_SKIP) ? 0 : int'(rx_id[7:5]);
        ref_phase++;
        last_frame_cycle = cycle;
        inject_armed = 0;
        idle_level = 100 + $urandom_range(100);
        was_charging = 0;
        was_discharging = 0;
        if (ref_phase >= phases) ref_walking = 0;
      end
    end

    if (any_reset && &(~rst_n)) begin
      ref_walking = 0;
      was_charging = 0;
      was_discharging = 0;
    end
  end

  // TEST SEQUENCE
  int seed;
  int walks;
  int errors;

  task automatic fail(input string text);
    errors++;
    $display("ERROR at %0t: %s", $time, text);
  endtask

  task automatic clear_plan();
    for (int g = 0; g < 32; g++) begin
      plan_die[g] = -1;
      plan_local[g] = -1;
      plan_samples[g] = 1 + $urandom_range(5);
      plan_return[g] = 1 + $urandom_range(2);
      plan_remote_time[g] = 16 * (1 + $urandom_range(5));
      plan_silent[g] = 0;
      plan_delay[g] = 50 + $urandom_range(400);
    end
    for (int d = 0; d < DUTS; d++) begin
      live_mask[d] = '0;
      first_phase[d] = '0;
      leader[d] = (d == 0);
    end
  endtask

  // Give die d the live mask and first phase, and record its phases in the plan.
  task automatic place_die(input int d, input int first, input logic [P-1:0] mask);
    int g;
    first_phase[d] = 5'(first);
    live_mask[d] = mask;
    g = first;
    for (int p = 0; p < P; p++) begin
      if (mask[p]) begin
        plan_die[g]   = d;
        plan_local[g] = p;
        g++;
      end
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic start_walk();
    epoch = 5'($urandom);
    @(negedge clk);
    for (int d = 0; d < DUTS; d++) charge_start[d] = rst_n[d];
    @(negedge clk);
    charge_start = '0;
  endtask

  // Wait for every die out of reset to finish, then check its slots.
  task automatic finish_walk(input int limit, input bit all_local, input logic [DUTS-1:0] dies);
    int waited;
    int done_cycle;
    int latency;
    int slot_owner [32];
    waited = 0;
    while (((seq_done & dies) != dies) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    done_cycle = cycle;
    if ((seq_done & dies) != dies) begin
      fail($sformatf("walk of %0d phases did not finish, reference at phase %0d", phases, ref_phase
           ));
      return;
    end
    if (ref_phase != phases) fail("done before every phase had a frame");
    latency = done_cycle - last_frame_cycle;
    reference_permutation(phases);
    if (latency != done_latency(phases))
      fail($sformatf(
           "done %0d cycles after the last frame, expected %0d", latency, done_latency(phases)));
    $display("walk N=%0d present=%0d duty=%0d skips=%0d cycles=%0d done_latency=%0d candidates=%0d",
             phases, ref_present_count(), duty, skips_seen, done_cycle - walk_start_cycle, latency,
             ref_result.candidates);
    for (int d = 0; d < DUTS; d++) begin
      if (!dies[d]) continue;
      if (seq_phases[d] != ref_present)
        fail($sformatf("die %0d seq_phases_o %0d, expected %0d", d, seq_phases[d], ref_present));
      if (seq_table_sum[d] != reference_sum(phases))
        fail($sformatf(
             "die %0d table sum %02x, expected %02x", d, seq_table_sum[d], reference_sum(phases)));
    end
    for (int s = 0; s < 32; s++) slot_owner[s] = -1;
    for (int d = 0; d < DUTS; d++) begin
      if (!dies[d]) continue;
      for (int p = 0; p < P; p++) begin
        int g;
        g = first_phase[d] + local_offset(live_mask[d], p);
        if (!live_mask[d][p] || g >= phases) begin
          if (seq_slot_valid[d][p]) fail($sformatf("die %0d phase %0d has a slot", d, p));
          continue;
        end
        if (seq_local_charge[d][p*KVR_CHARGE_W+:KVR_CHARGE_W] != 18'(ref_table[g]))
          fail($sformatf(
               "die %0d phase %0d local charge time %0d, expected %0d",
               d,
               p,
               seq_local_charge[d][p*KVR_CHARGE_W+:KVR_CHARGE_W],
               ref_table[g]
               ));
        if (seq_slot_valid[d][p] != ref_has_slot[g])
          fail($sformatf(
               "die %0d phase %0d (global %0d) slot valid %0b, expected %0b",
               d,
               p,
               g,
               seq_slot_valid[d][p],
               ref_has_slot[g]
               ));
        else if (ref_has_slot[g]) begin
          int slot;
          slot = seq_slot[d][p*KVR_PHASE_W+:KVR_PHASE_W];
          if (slot != ref_slot[g])
            fail($sformatf("global phase %0d slot %0d, expected %0d", g, slot, ref_slot[g]));
          if (slot_owner[slot] >= 0) fail($sformatf("slot %0d given twice", slot));
          slot_owner[slot] = g;
        end
      end
    end
    if (all_local) begin
      for (int s = 0; s < ref_present; s++) begin
        if (slot_owner[s] < 0) fail($sformatf("slot %0d not given", s));
      end
      for (int s = ref_present; s < 32; s++) begin
        if (slot_owner[s] >= 0) fail($sformatf("slot %0d beyond the present count", s));
      end
    end
  endtask

  function automatic int local_offset(input logic [P-1:0] mask, input int p);
    int n;
    n = 0;
    for (int q = 0; q < p; q++) n += mask[q];
    return n;
  endfunction

  function automatic int ref_present_count();
    int n;
    n = 0;
    for (int g = 0; g < phases; g++) n += (ref_table[g] != ABSENT);
    return n;
  endfunction

  task automatic reset_dies(input logic [DUTS-1:0] dies);
    rst_n = rst_n & ~dies;
    #1;
    for (int d = 0; d < DUTS; d++) begin
      if (dies[d] && (tx_req[d] || seq_charge[d] != 0 || seq_discharge[d] != 0 || seq_done[d] ||
                      seq_slot_valid[d] != 0))
        fail($sformatf("die %0d outputs not cleared by reset", d));
    end
    wait_cycles(3 + $urandom_range(5));
    rst_n = rst_n | dies;
  endtask

  // JOIN AND COMMITS

  // Append the entries of a new die with the median time of the present ones.
  task automatic reference_join(input int index, input int live);
    phase_array_t times;
    int median;
    for (int g = 0; g < 32; g++) times[g] = (g < table_entries) ? ref_table[g] : ABSENT;
    median = median_time(times, table_entries);
    for (int k = 0; k < live; k++) begin
      ref_table[table_entries] = median;
      ref_owner[table_entries] = index;
      table_entries++;
    end
  endtask

  // Slots of the reference table for a member map, active count and leader.
  task automatic reference_commit(input logic [MAX_DIES-1:0] members, input int active,
                                  input int leader, output phase_array_t slots,
                                  output int present, output int latency);
    phase_array_t times;
    phase_array_t owners;
    phase_array_t kept;
    bit die_member[8];
    bit member[32];
    search_result_t result;
    for (int d = 0; d < 8; d++) die_member[d] = (d < MAX_DIES) ? members[d] : 1'b0;
    for (int g = 0; g < 32; g++) begin
      times[g]  = (g < table_entries) ? ref_table[g] : ABSENT;
      owners[g] = (g < table_entries) ? ref_owner[g] : 0;
    end
    kept = active_set(times, owners, die_member, leader, active, table_entries);
    for (int g = 0; g < 32; g++) member[g] = kept[g];
    slots = search_table(times, member, table_entries, duty, result);
    present = 0;
    for (int g = 0; g < 32; g++) present += (slots[g] >= 0);
    latency = table_entries * (table_entries + 3) + P + 2 + table_entries + 1 +
        shed_cycles(table_entries, MAX_PHASES);
    if (present > 0)
      latency += 3 * table_entries + 15 * present + (result.natural ? table_entries : present) + 7 +
          build_cycles(table_entries, present, result) +
          result.candidates * walk_cycles(present, duty);
  endtask

  // Check the pending or the slots in force of some dies against the reference.
  task automatic check_config(input logic [DUTS-1:0] dies, input bit next,
                              input phase_array_t slots, input int present, input string what);
    bit used[32];
    int g;
    int slot;
    bit valid;
    for (int s = 0; s < 32; s++) used[s] = 0;
    for (int d = 0; d < DUTS; d++) begin
      if (!dies[d]) continue;
      if ((next ? seq_next_phases[d] : seq_phases[d]) != present)
        fail($sformatf("%s: die %0d phase count %0d, expected %0d", what, d,
                       next ? seq_next_phases[d] : seq_phases[d], present));
      for (int p = 0; p < P; p++) begin
        g = first_phase[d] + local_offset(live_mask[d], p);
        valid = next ? seq_next_slot_valid[d][p] : seq_slot_valid[d][p];
        slot = next ? seq_next_slot[d][p*KVR_PHASE_W+:KVR_PHASE_W] :
            seq_slot[d][p*KVR_PHASE_W+:KVR_PHASE_W];
        if (!live_mask[d][p] || g >= table_entries) begin
          if (valid) fail($sformatf("%s: die %0d phase %0d has a slot", what, d, p));
        end else if (valid != (slots[g] >= 0)) begin
          fail($sformatf("%s: die %0d phase %0d (global %0d) valid %0b, expected slot %0d", what,
                         d, p, g, valid, slots[g]));
        end else if (valid) begin
          if (slot != slots[g])
            fail($sformatf("%s: global phase %0d slot %0d, expected %0d", what, g, slot, slots[g]));
          if (used[slot]) fail($sformatf("%s: slot %0d given twice", what, slot));
          used[slot] = 1;
        end
      end
    end
  endtask

  // Commit on every die, check the pending slots and their latency, and switch.
  task automatic commit_and_switch(input logic [MAX_DIES-1:0] members, input int active,
                                   input int leader);
    phase_array_t slots;
    int present;
    int latency;
    int start_edge;
    int waited;
    logic [DUTS-1:0] dies;
    dies = rst_n;
    reference_commit(members, active, leader, slots, present, latency);
    cfg_members = members;
    cfg_active = KVR_NPHASE_W'(active);
    cfg_leader = KVR_DIE_W'(leader);
    start_edge = edge_count;
    cfg_start = dies;
    @(negedge clk);
    cfg_start = '0;
    waited = 0;
    while ((seq_next_ready & dies) != dies && waited < 400000) begin
      if ((seq_next_ready & dies) != '0) begin
        fail($sformatf("dies ready at different cycles, %b of %b", seq_next_ready, dies));
        break;
      end
      @(negedge clk);
      waited++;
    end
    if ((seq_next_ready & dies) != dies) begin
      fail("pending configuration never ready");
      return;
    end
    if (edge_count - start_edge - 1 != latency)
      fail($sformatf("ready %0d cycles after the commit start, expected %0d",
                     edge_count - start_edge - 1, latency));
    $display("commit members %02x A=%0d leader %0d: %0d of %0d entries active, latency %0d",
             members, active, leader, present, table_entries, latency);
    check_config(dies, 1, slots, present, "pending");
    frame_start = 1'b1;
    cfg_switch  = 1'b1;
    @(negedge clk);
    frame_start = 1'b0;
    cfg_switch  = 1'b0;
    check_config(dies, 0, slots, present, "in force");
    for (int s = 0; s < present; s++) begin
      bit found;
      found = 0;
      for (int g = 0; g < table_entries; g++) found |= (slots[g] == s);
      if (!found) fail($sformatf("reference leaves slot %0d empty", s));
    end
  endtask

  // Spread count phases over the dies, each die taking up to P of them.
  task automatic spread_phases(input int count);
    int left;
    int first;
    int take;
    logic [P-1:0] mask;
    left  = count;
    first = 0;
    for (int d = 0; d < DUTS; d++) begin
      take = (d == DUTS - 1) ? left : $urandom_range((left < P) ? left : P);
      if (left - take > (DUTS - 1 - d) * P) take = left - (DUTS - 1 - d) * P;
      if (take > P) take = P;
      mask = '0;
      while ($countones(mask) < take) mask[$urandom_range(P-1)] = 1'b1;
      place_die(d, first, mask);
      first += take;
      left -= take;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "";
    test = test_number(scenario);
    void'($urandom(seed));
    rst_n = '0;
    charge_start = '0;
    phases = '0;
    epoch = '0;
    settle_cycles = 16'd8;
    charge_timeout = 16'd40;
    duty = 8'd15;
    adc_jitter = 1'b0;
    noise_en = 1'b0;
    skip_timing_check = 1'b0;
    frame_start = 1'b0;
    cfg_start = '0;
    cfg_members = '0;
    cfg_switch = 1'b0;
    cfg_active = '0;
    cfg_leader = '0;
    table_send = '0;
    joining = '0;
    join_add = '0;
    join_index = '0;
    join_live = '0;
    table_expect = 0;
    table_entries = 0;
    clear_plan();
    wait_cycles(5);
    rst_n = '1;
    wait_cycles(3);

    case (test)
      TEST_SINGLE: begin
        // one die with one phase, twice, the second time from done
        for (walks = 0; walks < 3; walks++) begin
          clear_plan();
          settle_cycles = 16'($urandom_range(40));
          place_die(0, 0, 1'b1);
          plan_samples[0] = 2 + $urandom_range(10);
          plan_return[0] = 1 + $urandom_range(3);
          phases = 6'd1;
          adc_jitter = (walks == 2);
          start_walk();
          finish_walk(20000, 1, '1);
          if (seq_slot[0][KVR_PHASE_W-1:0] != 0 || !seq_slot_valid[0][0])
            fail("single phase not in slot 0");
        end
      end

      TEST_LOCAL, TEST_TIES: begin
        for (walks = 0; walks < 4; walks++) begin
          clear_plan();
          if (DUTS == 1) place_die(0, 0, {P{1'b1}});
          else spread_phases(DUTS * P);
          phases = 6'(DUTS * P);
          for (int g = 0; g < phases; g++) begin
            plan_samples[g] = (test == TEST_TIES) ? 3 : 1 + $urandom_range(2);
          end
          adc_jitter = (test == TEST_LOCAL) && walks[0];
          start_walk();
          finish_walk(200000, 1, '1);
          if (test == TEST_TIES) begin
            // equal times rank by global index
            for (int g = 0; g < phases; g++) begin
              if (ref_table[g] != 48) fail("tie plan did not give equal times");
            end
          end
        end
      end

      TEST_REMOTE: begin
        for (walks = 0; walks < 4; walks++) begin
          int count;
          clear_plan();
          count = (walks == 0) ? 8 : (walks == 3) ? MAX_PHASES : 9 + $urandom_range(MAX_PHASES - 9);
          leader[0] = 1'b0;
          place_die(0, 5, 4'b1011);
          phases   = 6'(count);
          noise_en = 1'b1;
          for (int g = 0; g < count; g++) begin
            if (plan_die[g] >= 0) continue;
            case ($urandom_range(
                5
            ))
              0: plan_remote_time[g] = ABSENT;
              1: plan_remote_time[g] = TIME_MAX;
              2: plan_remote_time[g] = $urandom_range(TIME_MAX);
              default: plan_remote_time[g] = 16 * (1 + $urandom_range(5));
            endcase
          end
          start_walk();
          finish_walk(400000, 0, '1);
        end
      end

      TEST_TIMEOUT: begin
        for (walks = 0; walks < 3; walks++) begin
          clear_plan();
          charge_timeout = 16'(4 + $urandom_range(4));
          place_die(0, 0, {P{1'b1}});
          phases = 6'(P);
          plan_samples[$urandom_range(P-1)] = 0;
          if (walks == 2) plan_samples[(walks+1)%P] = 0;
          start_walk();
          finish_walk(200000, 1, '1);
        end
      end

      TEST_SKIP: begin
        // die 0 leads, die 1 follows, the rest of the stack is remote
        clear_plan();
        charge_timeout = 16'd8;
        settle_cycles = 16'd5;
        skip_timing_check = 1'b1;
        place_die(0, 0, {P{1'b1}});
        place_die(1, P, {P{1'b1}});
        phases = 6'(2 * P + 3);
        plan_return[P-1] = 0;  // leader's own phase never returns
        plan_return[P] = 0;  // follower's phase never returns
        plan_silent[2*P+1] = 1;  // remote owner silent
        start_walk();
        finish_walk(100000, 0, '1);
        if (skips_seen != 3) fail($sformatf("%0d SKIP frames, expected 3", skips_seen));
      end

      TEST_RANDOM, TEST_ODD: begin
        int sizes[$];
        if (test == TEST_ODD) sizes = '{3, MAX_PHASES - 1, 3, MAX_PHASES - 1};
        else for (int n = 1; n <= MAX_PHASES; n++) sizes.push_back(n);
        foreach (sizes[i]) begin
          clear_plan();
          settle_cycles = 16'($urandom_range(20));
          spread_phases(sizes[i]);
          phases = 6'(sizes[i]);
          duty = 8'(1 + $urandom_range(254));
          adc_jitter = $urandom_range(1);
          for (int g = 0; g < phases; g++) begin
            plan_samples[g] = ($urandom_range(19) == 0) ? 0 :
                1 + $urandom_range(adc_jitter ? 8 : 4);
          end
          start_walk();
          finish_walk(400000, 1, '1);
        end
      end

      TEST_RESET: begin
        // both dies reset at a random point of each activity, then a full walk
        for (walks = 0; walks < 5; walks++) begin
          int stage;
          clear_plan();
          place_die(0, 0, {P{1'b1}});
          place_die(1, P, {P{1'b1}});
          phases = 6'(2 * P);
          stage  = walks;
          start_walk();
          case (stage)
            0: wait (|seq_charge);
            1: wait (|seq_discharge);
            2: wait (|tx_req);
            3: wait (ref_phase == phases);
            default: wait_cycles($urandom_range(3000));
          endcase
          wait_cycles($urandom_range(5));
          @(posedge clk);
          #2;
          reset_dies('1);
          // start in the first cycle after reset, with foreign frames on the bus
          clear_plan();
          place_die(0, 0, {P{1'b1}});
          place_die(1, P, {P{1'b1}});
          noise_en = 1'b1;
          charge_start = '1;
          @(negedge clk);
          charge_start = '0;
          finish_walk(300000, 1, '1);
          noise_en = 1'b0;
        end

        // die 1 alone reset in its own charge, die 0 finishes with SKIPs
        clear_plan();
        charge_timeout = 16'd8;
        settle_cycles  = 16'd3;
        place_die(0, 0, {P{1'b1}});
        place_die(1, P, {P{1'b1}});
        phases = 6'(2 * P);
        for (int g = P; g < 2 * P; g++) plan_silent[g] = 1;
        start_walk();
        wait (|seq_charge[DUTS-1]);
        wait_cycles($urandom_range(10));
        reset_dies(2'b10);
        finish_walk(300000, 0, 2'b01);
        if (skips_seen != P) fail($sformatf("%0d SKIP frames, expected %0d", skips_seen, P));
      end

      TEST_JOIN: begin
        // the last die joins a stack that walked without it, once with an
        // even and once with an odd present count
        for (walks = 0; walks < 2; walks++) begin
          int joiner;
          int first;
          int live;
          int active;
          logic [P-1:0] mask;
          logic [MAX_DIES-1:0] members;
          phase_array_t slots;
          int present;
          int latency;
          joiner = DUTS - 1;
          clear_plan();
          rst_n[joiner] = 1'b0;
          first = 0;
          for (int d = 0; d < joiner; d++) begin
            mask = '0;
            while (mask == '0) mask = P'($urandom);
            place_die(d, first, mask);
            first += $countones(mask);
          end
          phases = 6'(first);
          if ((first % 2) != walks) plan_samples[$urandom_range(first-1)] = 0;
          start_walk();
          finish_walk(400000, 1, ~(DUTS'(1) << joiner));
          if (ref_present_count() % 2 != walks)
            fail($sformatf("walk %0d left %0d present phases", walks, ref_present_count()));
          table_entries = first;

          // grant, join add and table transfer
          rst_n[joiner] = 1'b1;
          wait_cycles(3);
          mask = '0;
          while (mask == '0) mask = P'($urandom);
          live = $countones(mask);
          first_phase[joiner] = 5'(table_entries);
          live_mask[joiner] = mask;
          joining[joiner] = 1'b1;
          wait_cycles(2);
          reference_join(joiner, live);
          $display("join of die %0d with %0d phases, median %0d of %0d present", joiner, live,
                   ref_table[table_entries-1], ref_present_count());
          table_seen = 0;
          table_sent_count = 0;
          table_sender = 0;
          table_sum_edge = -1;
          table_sum_dies = '0;
          for (int d = 1; d < DUTS; d++) table_sum_dies[d] = 1'b1;
          table_expect = 1;
          join_index = KVR_DIE_W'(joiner);
          join_live = KVR_NPHASE_W'(live);
          join_add[0] = 1'b1;
          table_send[0] = 1'b1;
          @(negedge clk);
          join_add[0] = 1'b0;
          table_send[0] = 1'b0;

          // On the second join die 1 computes a configuration through the
          // transfer and die 0 is asked for one while it sends.
          members = '0;
          for (int d = 0; d < DUTS; d++) members[d] = 1'b1;
          active = 1 + $urandom_range(table_entries - 1);
          if (walks == 1) begin
            wait (table_seen == 1);
            table_sum_dies[1] = 1'b0;
            cfg_members = members;
            cfg_active = KVR_NPHASE_W'(active);
            cfg_leader = 3'd0;
            @(negedge clk);
            cfg_start[1:0] = 2'b11;
            @(negedge clk);
            cfg_start = '0;
          end
          while (table_sent_count == 0 && cycle < 150000000) @(negedge clk);
          wait_cycles(3 * table_entries + 200);
          if (table_sent_count != 1)
            fail($sformatf("%0d table sent pulses", table_sent_count));
          if (table_seen != table_entries)
            fail($sformatf("%0d TABLE frames, expected %0d", table_seen, table_entries));
          if (walks == 1) begin
            while ((seq_next_ready & 2'b11) != 2'b11) @(negedge clk);
            reference_commit(members, active, 0, slots, present, latency);
            check_config(2'b11, 1, slots, present, "pending through the transfer");
          end
          for (int d = 0; d < DUTS; d++) begin
            if (seq_table_sum[d] != reference_sum(table_entries))
              fail($sformatf("die %0d table sum %02x, expected %02x", d, seq_table_sum[d],
                             reference_sum(table_entries)));
          end
          for (int p = 0; p < P; p++) begin
            if (live_mask[joiner][p] &&
                seq_local_charge[joiner][p*KVR_CHARGE_W+:KVR_CHARGE_W] != 18'(ref_table[table_entries-1]))
              fail($sformatf("joiner phase %0d charge time %0d, expected %0d", p,
                             seq_local_charge[joiner][p*KVR_CHARGE_W+:KVR_CHARGE_W],
                             ref_table[table_entries-1]));
          end
          table_expect = 0;

          // the joiner's first configuration, then shed and member changes
          commit_and_switch(members, active, $urandom_range(joiner));
          if (!seq_done[joiner]) fail("joiner not done after its first switch");
          joining[joiner] = 1'b0;
          commit_and_switch(members, 0, $urandom_range(joiner));
          commit_and_switch(members, 1, joiner);
          members[$urandom_range(joiner)] = 1'b0;
          commit_and_switch(members, 2 + $urandom_range(4), $urandom_range(joiner));
          commit_and_switch(members, 40, 0);
        end
      end

      default:
        if (scenario == "") fail("no +scenario=NAME plusarg");
        else fail($sformatf("no scenario named %s", scenario));
    endcase

    wait_cycles(20);
    if (errors == 0 && model_errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED with %0d errors", errors + model_errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #200000000;
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

endmodule
