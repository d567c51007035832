// Charge-time estimation and the slot permutation.
module kvr_seq #(
    parameter PHASES_PER_DIE = 4,
    parameter MAX_DIES = 8
) (
    clk,
    rst_n,
    charge_ontime_i,
    charge_threshold_i,
    settle_cycles_i,
    charge_timeout_i,
    verr_i,
    verr_valid_i,
    enum_charge_start_i,
    enum_charge_abort_i,
    enum_leader_i,
    enum_index_i,
    enum_phases_i,
    enum_first_phase_i,
    enum_live_mask_i,
    rx_valid_i,
    rx_type_i,
    rx_id_i,
    rx_payload_i,
    tx_req_o,
    tx_type_o,
    tx_id_o,
    tx_payload_o,
    tx_done_i,
    enum_epoch_i,
    ripple_duty_i,
    dpwm_frame_start_i,
    enum_cfg_start_i,
    enum_cfg_members_i,
    enum_cfg_switch_i,
    enum_cfg_active_i,
    enum_cfg_leader_i,
    enum_table_send_i,
    enum_joining_i,
    enum_join_add_i,
    enum_join_index_i,
    enum_join_live_i,
    seq_table_sent_o,
    seq_charge_o,
    seq_discharge_o,
    seq_done_o,
    seq_slot_o,
    seq_slot_valid_o,
    seq_local_charge_o,
    seq_phases_o,
    seq_table_sum_o,
    seq_next_phases_o,
    seq_next_slot_o,
    seq_next_slot_valid_o,
    seq_next_ready_o,
    seq_move_o,
    lock_full_switch_i,
    enum_cfg_cancel_i,
    seq_full_phases_o,
    seq_full_slot_o,
    seq_full_slot_valid_o,
    seq_full_held_o
);
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"

  localparam MAX_PHASES = PHASES_PER_DIE * MAX_DIES;
  localparam TABLE_ADDR_W = (MAX_PHASES > 16) ? 5 : (MAX_PHASES > 8) ? 4 :
      (MAX_PHASES > 4) ? 3 : (MAX_PHASES > 2) ? 2 : 1;
  localparam LOCAL_W = (PHASES_PER_DIE > 2) ? 2 : 1;
  localparam ENTRY_W = KVR_DIE_W + KVR_CHARGE_W;  // owner die and charge time
  localparam SUM_W = 8;
  localparam [SUM_W-1:0] SUM_POLY = 8'h07;
  localparam [SUM_W-1:0] SUM_INIT = 8'hff;
  localparam [LOCAL_W:0] PUBLISH_LAST = PHASES_PER_DIE[LOCAL_W:0] - 1'b1;

  // SEQUENCER STATES
  localparam SEQ_STATE_W = 4;
  localparam [SEQ_STATE_W-1:0] SEQ_IDLE = 4'd0;
  localparam [SEQ_STATE_W-1:0] SEQ_WALK = 4'd1;
  localparam [SEQ_STATE_W-1:0] SEQ_RANK = 4'd2;
  localparam [SEQ_STATE_W-1:0] SEQ_PUBLISH = 4'd3;
  localparam [SEQ_STATE_W-1:0] SEQ_DONE = 4'd4;
  localparam [SEQ_STATE_W-1:0] SEQ_COUNT = 4'd5;
  localparam [SEQ_STATE_W-1:0] SEQ_SEARCH = 4'd6;
  localparam [SEQ_STATE_W-1:0] SEQ_SHED = 4'd7;
  localparam [SEQ_STATE_W-1:0] SEQ_MEDIAN = 4'd8;
  localparam [SEQ_STATE_W-1:0] SEQ_APPEND = 4'd9;
  localparam [SEQ_STATE_W-1:0] SEQ_SEND = 4'd10;

  input wire clk;
  input wire rst_n;

  // SETTINGS
  // The DPWM takes the charge on-time from the register itself.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [KVR_COUNT_W-1:0] charge_ontime_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input signed [KVR_VERR_W-1:0] charge_threshold_i;
  input wire [15:0] settle_cycles_i;
  input wire [15:0] charge_timeout_i;  // units of 16 cycles

  // ERROR SAMPLES
  input signed [KVR_VERR_W-1:0] verr_i;
  input wire verr_valid_i;

  // STACK
  input wire enum_charge_start_i;
  input wire enum_charge_abort_i;  // die state left CHARGE or START for anything but RUN
  input wire enum_leader_i;
  input wire [KVR_DIE_W-1:0] enum_index_i;
  input wire [KVR_NPHASE_W-1:0] enum_phases_i;  // N
  input wire [KVR_PHASE_W-1:0] enum_first_phase_i;
  input wire [PHASES_PER_DIE-1:0] enum_live_mask_i;
  input wire [KVR_EPOCH_W-1:0] enum_epoch_i;

  // CONFIGURATION COMMIT
  input wire [7:0] ripple_duty_i;  // nominal duty, 1/256
  input wire dpwm_frame_start_i;
  input wire enum_cfg_start_i;
  input wire [MAX_DIES-1:0] enum_cfg_members_i;
  input wire enum_cfg_switch_i;
  input wire [KVR_NPHASE_W-1:0] enum_cfg_active_i;  // A, 0 for every live phase
  input wire [KVR_DIE_W-1:0] enum_cfg_leader_i;

  // TABLE TRANSFER AND JOIN
  input wire enum_table_send_i;
  input wire enum_joining_i;
  input wire enum_join_add_i;
  input wire [KVR_DIE_W-1:0] enum_join_index_i;
  input wire [KVR_NPHASE_W-1:0] enum_join_live_i;
  output wire seq_table_sent_o;

  // BUS
  input wire rx_valid_i;
  input wire [KVR_FTYPE_W-1:0] rx_type_i;
  // A frame counts whatever epoch its id carries.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [KVR_FID_W-1:0] rx_id_i;
  input wire [KVR_PAYLOAD_W-1:0] rx_payload_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire tx_req_o;
  output wire [KVR_FTYPE_W-1:0] tx_type_o;
  output wire [KVR_FID_W-1:0] tx_id_o;
  output wire [KVR_PAYLOAD_W-1:0] tx_payload_o;
  input wire tx_done_i;

  // CHANNEL REQUESTS
  output wire [PHASES_PER_DIE-1:0] seq_charge_o;
  output wire [PHASES_PER_DIE-1:0] seq_discharge_o;

  // RESULTS
  output wire seq_done_o;
  output wire [PHASES_PER_DIE*KVR_PHASE_W-1:0] seq_slot_o;
  output wire [PHASES_PER_DIE-1:0] seq_slot_valid_o;
  output wire [PHASES_PER_DIE*KVR_CHARGE_W-1:0] seq_local_charge_o;
  output wire [KVR_NPHASE_W-1:0] seq_phases_o;  // M in force
  output wire [SUM_W-1:0] seq_table_sum_o;

  // PENDING CONFIGURATION
  output wire [KVR_NPHASE_W-1:0] seq_next_phases_o;
  output wire [PHASES_PER_DIE*KVR_PHASE_W-1:0] seq_next_slot_o;
  output wire [PHASES_PER_DIE-1:0] seq_next_slot_valid_o;
  output wire seq_next_ready_o;
  output wire seq_move_o;  // pending slots move into force at this frame start

  // FULL SET OF THE MEMBERS IN FORCE
  input wire lock_full_switch_i;  // frame start of a full switch
  input wire enum_cfg_cancel_i;  // pending configuration dropped at a full switch
  output wire [KVR_NPHASE_W-1:0] seq_full_phases_o;
  output wire [PHASES_PER_DIE*KVR_PHASE_W-1:0] seq_full_slot_o;
  output wire [PHASES_PER_DIE-1:0] seq_full_slot_valid_o;
  output wire seq_full_held_o;

  reg [SEQ_STATE_W-1:0] seq_state_q;
  reg [SEQ_STATE_W-1:0] seq_state_d;
  reg seq_rd_phase_q;  // table read select, one-hot with the three below or none
  reg seq_rd_search_q;
  reg seq_rd_shed_q;
  reg seq_rd_median_q;
  reg seq_start_prev_q;
  reg [KVR_NPHASE_W-1:0] seq_phases_q;  // N, entries in the table
  reg [KVR_NPHASE_W-1:0] seq_last_q;
  reg [KVR_NPHASE_W-1:0] seq_phase_q;  // global phase being measured, counted or sent
  reg [PHASES_PER_DIE-1:0] seq_live_q;
  reg [PHASES_PER_DIE*KVR_NPHASE_W-1:0] seq_global_q;
  reg seq_started_q;
  reg seq_rank_start_q;
  reg seq_search_start_q;
  reg seq_shed_start_q;
  reg seq_median_start_q;
  reg [LOCAL_W:0] seq_publish_q;

  // COUNT WALK
  reg [7:0] seq_members_q;
  reg [KVR_NPHASE_W-1:0] seq_active_q;
  reg [KVR_DIE_W-1:0] seq_leader_q;
  reg seq_next_q;  // count, ranking and search are for a pending configuration
  reg seq_sum_only_q;  // count for the checksum alone
  reg [KVR_NPHASE_W-1:0] seq_present_q;
  reg [KVR_CHARGE_W-1:0] seq_shortest_q;
  reg [SUM_W-1:0] seq_sum_q;

  // RESULTS
  wire seq_done;
  wire seq_move;
  wire seq_cfg_pending;

  // CHARGE WALK
  wire [PHASES_PER_DIE-1:0] seq_local_match;
  wire seq_meas_start;
  wire seq_advance;
  wire [KVR_DIE_W-1:0] seq_rx_owner;
  wire [KVR_CHARGE_W-1:0] seq_rx_time;
  wire seq_load_charge;
  wire seq_load_skip;
  wire [KVR_CHARGE_W-1:0] seq_meas_time;

  // ORDERING
  wire [TABLE_ADDR_W-1:0] seq_rank_rd_addr;
  wire seq_rank_wr_en;
  wire [TABLE_ADDR_W-1:0] seq_rank_wr_addr;
  wire [KVR_PHASE_W-1:0] seq_rank_wr_slot;
  wire seq_rank_wr_valid;
  wire seq_rank_done;
  wire [TABLE_ADDR_W-1:0] seq_search_time_addr;
  wire [TABLE_ADDR_W-1:0] seq_search_perm_rd_addr;
  wire seq_search_perm_wr_en;
  wire [TABLE_ADDR_W-1:0] seq_search_perm_wr_addr;
  wire [KVR_PHASE_W:0] seq_search_perm_wr;
  wire seq_search_done;
  wire [TABLE_ADDR_W-1:0] seq_shed_rd_addr;
  wire seq_shed_wr_en;
  wire [TABLE_ADDR_W-1:0] seq_shed_wr_addr;
  wire seq_shed_wr;
  wire seq_shed_done;
  wire seq_shed_none;
  wire seq_shed_rd;
  wire [TABLE_ADDR_W-1:0] seq_median_rd_addr;
  wire seq_median_done;
  wire [KVR_CHARGE_W-1:0] seq_median_value;
  wire [KVR_PHASE_W:0] seq_perm_rd_data;

  // TABLE TRANSFER AND JOIN
  wire seq_tx_req;
  wire seq_join_rise;
  wire seq_rx_table;
  wire [KVR_PHASE_W-1:0] seq_rx_table_phase;
  wire [KVR_CHARGE_W-1:0] seq_rx_table_time;
  wire seq_rx_table_last;
  wire seq_serve_add;
  wire seq_serve_sum;
  wire seq_serve_send;
  wire seq_serve_cfg;
  wire seq_append_end;
  wire seq_append_write;
  wire seq_load_table;
  wire seq_send_finish;
  wire [ENTRY_W-1:0] seq_table_rd;

  // START
  wire seq_idle = (seq_state_q == SEQ_IDLE) || (seq_state_q == SEQ_DONE);
  wire seq_start = enum_charge_start_i && !seq_start_prev_q && (seq_idle || seq_next_q);

  // WALK ABORT
  // A voided or left enumeration stops the walk at once. A walk left running
  // would send CHARGE frames for a stack that no longer exists and ignore the
  // charge start of the next enumeration.
  wire seq_abort = enum_charge_abort_i && (seq_state_q == SEQ_WALK) && !seq_start;

  // CONFIGURATION START
  // A start that arrives while the table is being extended or sent waits
  // for the end of it, so the frames already promised are all sent.
  wire seq_table_busy = (seq_state_q == SEQ_MEDIAN) || (seq_state_q == SEQ_APPEND) ||
      (seq_state_q == SEQ_SEND);
  wire seq_cfg_take = enum_cfg_start_i && (seq_done || enum_joining_i) && !seq_start &&
      !seq_join_rise;
  wire seq_cfg_defer = seq_cfg_take && seq_table_busy;

  // Global numbers of the live local phases, in local index order
  reg [PHASES_PER_DIE*KVR_NPHASE_W-1:0] seq_global_start;
  reg [KVR_NPHASE_W-1:0] seq_global_next;
  integer ph;
  always @(*) begin
    seq_global_next = {1'b0, enum_first_phase_i};
    for (ph = 0; ph < PHASES_PER_DIE; ph = ph + 1) begin
      seq_global_start[ph*KVR_NPHASE_W+:KVR_NPHASE_W] = seq_global_next;
      seq_global_next = seq_global_next + {{(KVR_NPHASE_W - 1) {1'b0}}, enum_live_mask_i[ph]};
    end
  end

  // RECEIVED TABLE ENTRIES
  // An entry restarts a count, ranking or search in progress, and the
  // computation of a pending configuration even once it is ready, so a
  // result always belongs to the table as it stands. When idle it starts a
  // count for the checksum.
  wire seq_computing = (seq_state_q == SEQ_SHED) || (seq_state_q == SEQ_COUNT) ||
      (seq_state_q == SEQ_RANK) || (seq_state_q == SEQ_SEARCH) || (seq_state_q == SEQ_PUBLISH);
  wire [KVR_NPHASE_W-1:0] seq_rx_table_count = {1'b0, seq_rx_table_phase} + 1'b1;
  wire seq_recompute = seq_rx_table && (seq_computing || seq_idle) && !seq_cfg_take;
  wire seq_serve = seq_idle && !seq_start && !seq_join_rise && !seq_cfg_take && !seq_recompute;
  wire seq_cfg_start = (seq_cfg_take && !seq_cfg_defer) || seq_serve_cfg;
  wire seq_preempt = seq_start || seq_join_rise || seq_cfg_start || seq_recompute;
  wire seq_renew = seq_recompute && (seq_next_q || (seq_cfg_pending && !seq_move));

  wire seq_send = seq_state_q == SEQ_SEND;

  // TABLE ENTRY OF THE CONFIGURATION
  // A phase of a die outside the member map, or one that the active count
  // sheds, reads as absent. The read address is selected by flags registered
  // from the next state, to keep a state decode off the path through the
  // table into the search's squares.
  wire [TABLE_ADDR_W-1:0] seq_table_rd_addr =
      seq_rd_phase_q ? seq_phase_q[TABLE_ADDR_W-1:0] :
      seq_rd_search_q ? seq_search_time_addr :
      seq_rd_shed_q ? seq_shed_rd_addr :
      seq_rd_median_q ? seq_median_rd_addr : seq_rank_rd_addr;
  wire [KVR_DIE_W-1:0] seq_table_owner = seq_table_rd[KVR_CHARGE_W+:KVR_DIE_W];
  wire [KVR_CHARGE_W-1:0] seq_table_time = seq_table_rd[KVR_CHARGE_W-1:0];
  wire seq_member = seq_members_q[seq_table_owner] && !(seq_next_q && seq_shed_rd);
  wire [KVR_CHARGE_W-1:0] seq_member_time = seq_member ? seq_table_time : KVR_CHARGE_ABSENT;
  wire seq_member_present = seq_member_time != KVR_CHARGE_ABSENT;
  wire seq_count_end = !seq_preempt && (seq_state_q == SEQ_COUNT) && (seq_phase_q == seq_phases_q);

  // TABLE CHECKSUM, CRC-8 of the owner and time of each phase
  function [SUM_W-1:0] seq_sum_entry;
    input [SUM_W-1:0] crc;
    input [ENTRY_W-1:0] entry;
    reg [23:0] word;
    integer bit_index;
    begin
      word = {{(24 - ENTRY_W) {1'b0}}, entry};
      seq_sum_entry = crc;
      for (bit_index = 23; bit_index >= 0; bit_index = bit_index - 1) begin
        seq_sum_entry = {seq_sum_entry[SUM_W-2:0], 1'b0} ^
            ((seq_sum_entry[SUM_W-1] ^ word[bit_index]) ? SUM_POLY : {SUM_W{1'b0}});
      end
    end
  endfunction

  // MEMBER MAP, one bit for every die index
  wire [7:0] seq_members_in;
  generate
    if (MAX_DIES < 8) begin : g_members_pad
      assign seq_members_in = {{(8 - MAX_DIES) {1'b0}}, enum_cfg_members_i};
    end else begin : g_members_full
      assign seq_members_in = enum_cfg_members_i[7:0];
    end
  endgenerate

  // NEXT STATE
  always @(*) begin
    seq_state_d = seq_state_q;
    if (seq_start) begin
      seq_state_d = (enum_phases_i == {KVR_NPHASE_W{1'b0}}) ? SEQ_COUNT : SEQ_WALK;
    end else if (seq_abort) begin
      seq_state_d = SEQ_IDLE;
    end else if (seq_join_rise) begin
      seq_state_d = seq_done ? SEQ_DONE : SEQ_IDLE;
    end else if (enum_cfg_cancel_i && seq_next_q && !seq_cfg_start) begin
      seq_state_d = SEQ_DONE;
    end else if (seq_cfg_start || seq_renew) begin
      seq_state_d = SEQ_SHED;
    end else if (seq_recompute) begin
      seq_state_d = SEQ_COUNT;
    end else if (seq_serve_add) begin
      seq_state_d = SEQ_MEDIAN;
    end else if (seq_serve_sum) begin
      seq_state_d = SEQ_COUNT;
    end else if (seq_serve_send) begin
      seq_state_d = SEQ_SEND;
    end else begin
      case (seq_state_q)
        SEQ_WALK: begin
          if (seq_advance && (seq_phase_q == seq_last_q)) begin
            seq_state_d = SEQ_COUNT;
          end
        end

        SEQ_SHED: begin
          if (seq_shed_done && !seq_shed_start_q) begin
            seq_state_d = SEQ_COUNT;
          end
        end

        SEQ_COUNT: begin
          if (seq_count_end) begin
            seq_state_d = !seq_sum_only_q ? SEQ_RANK : seq_done ? SEQ_DONE : SEQ_IDLE;
          end
        end

        SEQ_RANK: begin
          if (seq_rank_done && !seq_rank_start_q) begin
            seq_state_d = (seq_present_q == {KVR_NPHASE_W{1'b0}}) ? SEQ_PUBLISH : SEQ_SEARCH;
          end
        end

        SEQ_SEARCH: begin
          if (seq_search_done && !seq_search_start_q) begin
            seq_state_d = SEQ_PUBLISH;
          end
        end

        SEQ_PUBLISH: begin
          if (seq_publish_q == PUBLISH_LAST) begin
            seq_state_d = SEQ_DONE;
          end
        end

        SEQ_MEDIAN: begin
          if (seq_median_done && !seq_median_start_q) begin
            seq_state_d = SEQ_APPEND;
          end
        end

        SEQ_APPEND: begin
          if (seq_append_end) begin
            seq_state_d = SEQ_COUNT;
          end
        end

        SEQ_SEND: begin
          if (seq_send_finish) begin
            seq_state_d = SEQ_DONE;
          end
        end

        default: begin
        end
      endcase
    end
  end

  // SEQUENCER STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q <= SEQ_IDLE;
      seq_rd_phase_q <= 1'b0;
      seq_rd_search_q <= 1'b0;
      seq_rd_shed_q <= 1'b0;
      seq_rd_median_q <= 1'b0;
      seq_start_prev_q <= 1'b0;
      seq_phases_q <= {KVR_NPHASE_W{1'b0}};
      seq_last_q <= {KVR_NPHASE_W{1'b0}};
      seq_phase_q <= {KVR_NPHASE_W{1'b0}};
      seq_started_q <= 1'b0;
      seq_rank_start_q <= 1'b0;
      seq_search_start_q <= 1'b0;
      seq_shed_start_q <= 1'b0;
      seq_median_start_q <= 1'b0;
      seq_publish_q <= {(LOCAL_W + 1) {1'b0}};
      seq_next_q <= 1'b0;
      seq_sum_only_q <= 1'b0;
      seq_present_q <= {KVR_NPHASE_W{1'b0}};
      seq_shortest_q <= {KVR_CHARGE_W{1'b0}};
      seq_sum_q <= SUM_INIT;
    end else begin
      seq_state_q <= seq_state_d;
      seq_rd_phase_q <= (seq_state_d == SEQ_COUNT) || (seq_state_d == SEQ_SEND);
      seq_rd_search_q <= seq_state_d == SEQ_SEARCH;
      seq_rd_shed_q <= seq_state_d == SEQ_SHED;
      seq_rd_median_q <= seq_state_d == SEQ_MEDIAN;

      seq_start_prev_q <= enum_charge_start_i;
      seq_rank_start_q <= 1'b0;
      seq_search_start_q <= 1'b0;
      seq_shed_start_q <= 1'b0;
      seq_median_start_q <= 1'b0;

      if (seq_meas_start) begin
        seq_started_q <= 1'b1;
      end

      if (seq_rx_table) begin
        if (seq_rx_table_last || (seq_rx_table_count > seq_phases_q)) begin
          seq_phases_q <= seq_rx_table_count;
        end
      end

      if (seq_start || seq_cfg_start || seq_recompute || seq_serve_sum || seq_append_end) begin
        seq_present_q <= {KVR_NPHASE_W{1'b0}};
        seq_shortest_q <= KVR_CHARGE_ABSENT;
        seq_sum_q <= SUM_INIT;
      end

      if (seq_start) begin
        seq_phases_q <= enum_phases_i;
        seq_last_q <= enum_phases_i - 1'b1;
        seq_phase_q <= {KVR_NPHASE_W{1'b0}};
        seq_started_q <= 1'b0;
        seq_next_q <= 1'b0;
        seq_sum_only_q <= 1'b0;
      end else if (seq_abort) begin
        seq_phase_q   <= {KVR_NPHASE_W{1'b0}};
        seq_started_q <= 1'b0;
      end else if (seq_join_rise) begin
        seq_phases_q <= {KVR_NPHASE_W{1'b0}};
        seq_next_q <= 1'b0;
        seq_sum_only_q <= 1'b0;
      end else if (enum_cfg_cancel_i && seq_next_q && !seq_cfg_start) begin
        seq_next_q <= 1'b0;
      end else if (seq_cfg_start || seq_renew) begin
        seq_next_q <= 1'b1;
        seq_sum_only_q <= 1'b0;
        seq_shed_start_q <= 1'b1;
      end else if (seq_recompute) begin
        seq_phase_q <= {KVR_NPHASE_W{1'b0}};
        if (seq_idle) begin
          seq_sum_only_q <= 1'b1;
        end
      end else if (seq_serve_add) begin
        seq_median_start_q <= 1'b1;
      end else if (seq_serve_sum) begin
        seq_phase_q <= {KVR_NPHASE_W{1'b0}};
        seq_sum_only_q <= 1'b1;
      end else if (seq_serve_send) begin
        seq_phase_q <= {KVR_NPHASE_W{1'b0}};
      end else begin
        case (seq_state_q)
          SEQ_WALK: begin
            if (seq_advance) begin
              seq_phase_q   <= seq_phase_q + 1'b1;
              seq_started_q <= 1'b0;
              if (seq_phase_q == seq_last_q) begin
                seq_phase_q <= {KVR_NPHASE_W{1'b0}};
              end
            end
          end

          SEQ_SHED: begin
            if (seq_shed_done && !seq_shed_start_q) begin
              seq_phase_q <= {KVR_NPHASE_W{1'b0}};
            end
          end

          // present phases, shortest time and checksum, one entry a cycle
          SEQ_COUNT: begin
            seq_phase_q <= seq_phase_q + 1'b1;
            if (seq_count_end) begin
              if (seq_sum_only_q) begin
                seq_sum_only_q <= 1'b0;
              end else begin
                seq_rank_start_q <= 1'b1;
              end
            end else begin
              seq_sum_q <= seq_sum_entry(seq_sum_q, seq_table_rd);
              if (seq_member_present) begin
                seq_present_q <= seq_present_q + 1'b1;
                if (seq_member_time < seq_shortest_q) begin
                  seq_shortest_q <= seq_member_time;
                end
              end
            end
          end

          SEQ_RANK: begin
            if (seq_rank_done && !seq_rank_start_q) begin
              if (seq_present_q == {KVR_NPHASE_W{1'b0}}) begin
                seq_publish_q <= {(LOCAL_W + 1) {1'b0}};
              end else begin
                seq_search_start_q <= 1'b1;
              end
            end
          end

          SEQ_SEARCH: begin
            if (seq_search_done && !seq_search_start_q) begin
              seq_publish_q <= {(LOCAL_W + 1) {1'b0}};
            end
          end

          SEQ_PUBLISH: begin
            seq_publish_q <= seq_publish_q + 1'b1;
            if (seq_publish_q == PUBLISH_LAST) begin
              seq_next_q <= 1'b0;
            end
          end

          // entries of the new die, then the checksum
          SEQ_APPEND: begin
            if (seq_append_end) begin
              seq_phase_q <= {KVR_NPHASE_W{1'b0}};
              seq_sum_only_q <= 1'b1;
            end else if (seq_append_write) begin
              seq_phases_q <= seq_phases_q + 1'b1;
            end
          end

          SEQ_SEND: begin
            if (seq_load_table) begin
              seq_phase_q <= seq_phase_q + 1'b1;
            end
          end

          default: begin
          end
        endcase
      end
    end
  end

  // CONFIGURATION OF THE COMPUTATION
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_members_q <= 8'h00;
      seq_active_q <= {KVR_NPHASE_W{1'b0}};
      seq_leader_q <= {KVR_DIE_W{1'b0}};
      seq_live_q <= {PHASES_PER_DIE{1'b0}};
      seq_global_q <= {(PHASES_PER_DIE * KVR_NPHASE_W) {1'b0}};
    end else begin
      if (seq_start || seq_join_rise || seq_cfg_take) begin
        seq_live_q   <= enum_live_mask_i;
        seq_global_q <= seq_global_start;
      end
      if (seq_start) begin
        seq_members_q <= 8'hff;
      end else if (seq_cfg_take) begin
        seq_members_q <= seq_members_in;
        seq_active_q  <= enum_cfg_active_i;
        seq_leader_q  <= enum_cfg_leader_i;
      end
    end
  end

  // PUBLISH
  wire seq_publish = seq_state_q == SEQ_PUBLISH;
  wire seq_publish_end = seq_publish && (seq_publish_q == PUBLISH_LAST) && !seq_preempt;

  reg [LOCAL_W-1:0] seq_publish_phase;
  always @(*) begin
    seq_publish_phase = seq_publish_q[LOCAL_W-1:0];
  end

  kvr_seq_result #(
      .PHASES_PER_DIE(PHASES_PER_DIE),
      .SUM_W         (SUM_W)
  ) u_result (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .result_start_i          (seq_start),
      .result_join_i           (seq_join_rise),
      .result_cfg_take_i       (seq_cfg_take),
      .result_renew_i          (seq_renew),
      .result_next_i           (seq_next_q),
      .result_count_end_i      (seq_count_end),
      .result_sum_i            (seq_sum_q),
      .result_publish_i        (seq_publish && !seq_preempt),
      .result_publish_end_i    (seq_publish_end),
      .result_publish_phase_i  (seq_publish_phase),
      .result_perm_i           (seq_perm_rd_data),
      .result_live_i           (seq_live_q),
      .result_global_i         (seq_global_q),
      .result_phases_i         (seq_phases_q),
      .result_present_i        (seq_present_q),
      .result_walk_wr_i        (seq_advance),
      .result_walk_match_i     (seq_local_match),
      .result_walk_time_i      (seq_rx_time),
      .result_rx_table_i       (seq_rx_table),
      .result_rx_phase_i       (seq_rx_table_phase),
      .result_rx_time_i        (seq_rx_table_time),
      .result_shed_end_i       ((seq_state_q == SEQ_SHED) && seq_shed_done && !seq_shed_start_q),
      .result_shed_none_i      (seq_shed_none),
      .dpwm_frame_start_i      (dpwm_frame_start_i),
      .enum_cfg_switch_i       (enum_cfg_switch_i),
      .enum_cfg_cancel_i       (enum_cfg_cancel_i),
      .lock_full_switch_i      (lock_full_switch_i),
      .result_move_o           (seq_move),
      .result_cfg_pending_o    (seq_cfg_pending),
      .result_done_o           (seq_done),
      .result_slot_o           (seq_slot_o),
      .result_slot_valid_o     (seq_slot_valid_o),
      .result_local_charge_o   (seq_local_charge_o),
      .result_phases_o         (seq_phases_o),
      .result_table_sum_o      (seq_table_sum_o),
      .result_next_phases_o    (seq_next_phases_o),
      .result_next_slot_o      (seq_next_slot_o),
      .result_next_slot_valid_o(seq_next_slot_valid_o),
      .result_next_ready_o     (seq_next_ready_o),
      .result_full_phases_o    (seq_full_phases_o),
      .result_full_slot_o      (seq_full_slot_o),
      .result_full_slot_valid_o(seq_full_slot_valid_o),
      .result_full_held_o      (seq_full_held_o)
  );

  kvr_seq_walk #(
      .PHASES_PER_DIE(PHASES_PER_DIE)
  ) u_walk (
      .clk               (clk),
      .rst_n             (rst_n),
      .charge_threshold_i(charge_threshold_i),
      .settle_cycles_i   (settle_cycles_i),
      .charge_timeout_i  (charge_timeout_i),
      .verr_i            (verr_i),
      .verr_valid_i      (verr_valid_i),
      .enum_leader_i     (enum_leader_i),
      .rx_valid_i        (rx_valid_i),
      .rx_type_i         (rx_type_i),
      .rx_id_i           (rx_id_i),
      .rx_payload_i      (rx_payload_i),
      .walk_start_i      (seq_start),
      .walk_abort_i      (seq_abort),
      .walk_active_i     ((seq_state_q == SEQ_WALK) && !seq_abort),
      .walk_phase_i      (seq_phase_q),
      .walk_live_i       (seq_live_q),
      .walk_global_i     (seq_global_q),
      .walk_started_i    (seq_started_q),
      .walk_tx_busy_i    (seq_tx_req),
      .walk_match_o      (seq_local_match),
      .walk_meas_start_o (seq_meas_start),
      .walk_advance_o    (seq_advance),
      .walk_owner_o      (seq_rx_owner),
      .walk_time_o       (seq_rx_time),
      .walk_load_charge_o(seq_load_charge),
      .walk_load_skip_o  (seq_load_skip),
      .walk_charge_time_o(seq_meas_time),
      .walk_charge_o     (seq_charge_o),
      .walk_discharge_o  (seq_discharge_o)
  );

  kvr_seq_table #(
      .MAX_PHASES(MAX_PHASES),
      .ADDR_W    (TABLE_ADDR_W)
  ) u_table (
      .clk                 (clk),
      .rst_n               (rst_n),
      .table_start_i       (seq_start),
      .table_abort_i       (seq_abort),
      .table_done_i        (seq_done),
      .table_walk_i        (seq_state_q == SEQ_WALK),
      .table_append_i      (seq_state_q == SEQ_APPEND),
      .table_send_i        (seq_send),
      .table_serve_i       (seq_serve),
      .table_cfg_start_i   (seq_cfg_start),
      .table_cfg_defer_i   (seq_cfg_defer),
      .table_recompute_i   (seq_recompute),
      .table_phase_i       (seq_phase_q),
      .table_phases_i      (seq_phases_q),
      .table_join_rise_o   (seq_join_rise),
      .table_rx_o          (seq_rx_table),
      .table_rx_phase_o    (seq_rx_table_phase),
      .table_rx_time_o     (seq_rx_table_time),
      .table_rx_last_o     (seq_rx_table_last),
      .table_serve_add_o   (seq_serve_add),
      .table_serve_sum_o   (seq_serve_sum),
      .table_serve_send_o  (seq_serve_send),
      .table_serve_cfg_o   (seq_serve_cfg),
      .table_append_end_o  (seq_append_end),
      .table_append_write_o(seq_append_write),
      .table_load_o        (seq_load_table),
      .table_send_finish_o (seq_send_finish),
      .table_sent_o        (seq_table_sent_o),
      .table_walk_wr_i     (seq_advance),
      .table_walk_entry_i  ({seq_rx_owner, seq_rx_time}),
      .table_add_time_i    (seq_median_value),
      .table_rd_addr_i     (seq_table_rd_addr),
      .table_rd_o          (seq_table_rd),
      .table_load_charge_i (seq_load_charge),
      .table_load_skip_i   (seq_load_skip),
      .table_charge_time_i (seq_meas_time),
      .enum_joining_i      (enum_joining_i),
      .enum_join_add_i     (enum_join_add_i),
      .enum_join_index_i   (enum_join_index_i),
      .enum_join_live_i    (enum_join_live_i),
      .enum_table_send_i   (enum_table_send_i),
      .enum_index_i        (enum_index_i),
      .enum_epoch_i        (enum_epoch_i),
      .rx_valid_i          (rx_valid_i),
      .rx_type_i           (rx_type_i),
      .rx_id_i             (rx_id_i),
      .rx_payload_i        (rx_payload_i),
      .tx_req_o            (seq_tx_req),
      .tx_type_o           (tx_type_o),
      .tx_id_o             (tx_id_o),
      .tx_payload_o        (tx_payload_o),
      .tx_done_i           (tx_done_i)
  );

  kvr_seq_shed #(
      .MAX_PHASES(MAX_PHASES),
      .ADDR_W    (TABLE_ADDR_W)
  ) u_shed (
      .clk            (clk),
      .rst_n          (rst_n),
      .shed_start_i   (seq_shed_start_q),
      .shed_phases_i  (seq_phases_q),
      .shed_members_i (seq_members_q),
      .shed_leader_i  (seq_leader_q),
      .shed_active_i  (seq_active_q),
      .shed_rd_addr_o (seq_shed_rd_addr),
      .shed_rd_owner_i(seq_table_owner),
      .shed_rd_time_i (seq_table_time),
      .shed_wr_en_o   (seq_shed_wr_en),
      .shed_wr_addr_o (seq_shed_wr_addr),
      .shed_wr_shed_o (seq_shed_wr),
      .shed_none_o    (seq_shed_none),
      .shed_done_o    (seq_shed_done)
  );

  // SHED TABLE, one bit for each global phase of the pending configuration
  kvr_regfile #(
      .WIDTH (1),
      .DEPTH (MAX_PHASES),
      .ADDR_W(TABLE_ADDR_W)
  ) u_shed_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .rf_wr_en_i  (seq_shed_wr_en && (seq_state_q == SEQ_SHED)),
      .rf_wr_addr_i(seq_shed_wr_addr),
      .rf_wr_data_i(seq_shed_wr),
      .rf_rd_addr_i(seq_table_rd_addr),
      .rf_rd_data_o(seq_shed_rd)
  );

  kvr_seq_median #(
      .ADDR_W(TABLE_ADDR_W)
  ) u_median (
      .clk             (clk),
      .rst_n           (rst_n),
      .median_start_i  (seq_median_start_q),
      .median_phases_i (seq_phases_q),
      .median_rd_addr_o(seq_median_rd_addr),
      .median_rd_time_i(seq_table_time),
      .median_done_o   (seq_median_done),
      .median_value_o  (seq_median_value)
  );

  kvr_seq_rank #(
      .ADDR_W(TABLE_ADDR_W)
  ) u_rank (
      .clk            (clk),
      .rst_n          (rst_n),
      .rank_start_i   (seq_rank_start_q),
      .rank_phases_i  (seq_phases_q),
      .rank_pairs_i   (seq_present_q[KVR_NPHASE_W-1:1]),
      .rank_rd_addr_o (seq_rank_rd_addr),
      .rank_rd_data_i (seq_member_time),
      .rank_wr_en_o   (seq_rank_wr_en),
      .rank_wr_addr_o (seq_rank_wr_addr),
      .rank_wr_slot_o (seq_rank_wr_slot),
      .rank_wr_valid_o(seq_rank_wr_valid),
      .rank_done_o    (seq_rank_done)
  );

  kvr_seq_search #(
      .ADDR_W(TABLE_ADDR_W),
      .DEPTH (MAX_PHASES)
  ) u_search (
      .clk                  (clk),
      .rst_n                (rst_n),
      .search_start_i       (seq_search_start_q),
      .search_clear_i       (seq_preempt),
      .search_phases_i      (seq_phases_q),
      .search_present_i     (seq_present_q),
      .search_shortest_i    (seq_shortest_q),
      .search_duty_i        (ripple_duty_i),
      .search_time_addr_o   (seq_search_time_addr),
      .search_time_i        (seq_member_time),
      .search_perm_rd_addr_o(seq_search_perm_rd_addr),
      .search_perm_rd_i     (seq_perm_rd_data),
      .search_perm_wr_en_o  (seq_search_perm_wr_en),
      .search_perm_wr_addr_o(seq_search_perm_wr_addr),
      .search_perm_wr_o     (seq_search_perm_wr),
      .search_done_o        (seq_search_done)
  );

  // PERMUTATION, slot and valid bit of each global phase
  wire seq_perm_search = seq_state_q == SEQ_SEARCH;
  wire seq_perm_wr_en = seq_perm_search ? seq_search_perm_wr_en :
      (seq_rank_wr_en && (seq_state_q == SEQ_RANK) && !seq_rank_start_q);
  wire [TABLE_ADDR_W-1:0] seq_perm_wr_addr = seq_perm_search ? seq_search_perm_wr_addr :
      seq_rank_wr_addr;
  wire [KVR_PHASE_W:0] seq_perm_wr_data = seq_perm_search ? seq_search_perm_wr :
      {seq_rank_wr_valid, seq_rank_wr_slot};
  wire [TABLE_ADDR_W-1:0] seq_perm_rd_addr = seq_perm_search ? seq_search_perm_rd_addr :
      seq_global_q[seq_publish_phase*KVR_NPHASE_W+:TABLE_ADDR_W];

  kvr_regfile #(
      .WIDTH (KVR_PHASE_W + 1),
      .DEPTH (MAX_PHASES),
      .ADDR_W(TABLE_ADDR_W)
  ) u_perm_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .rf_wr_en_i  (seq_perm_wr_en),
      .rf_wr_addr_i(seq_perm_wr_addr),
      .rf_wr_data_i(seq_perm_wr_data),
      .rf_rd_addr_i(seq_perm_rd_addr),
      .rf_rd_data_o(seq_perm_rd_data)
  );

  // OUTPUTS
  assign tx_req_o   = seq_tx_req;
  assign seq_done_o = seq_done;
  assign seq_move_o = seq_move;

endmodule
