// Keynsham-VR controller die.
module kvr_top #(
    parameter PHASES_PER_DIE = 4,
    parameter MAX_DIES = 8,
    parameter DITHER_BITS = 4
) (
    clk,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    prdata,
    pready,
    pslverr,
    pwm_o,
    isense_i,
    isense_valid_i,
    verr_i,
    verr_valid_i,
    data_i,
    data_pull_o,
    sync_i,
    sync_pull_o,
    alert_i,
    alert_pull_o,
    rin_i,
    rout_o
);
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"
  `include "kvr_states.vh"
  `include "kvr_regmap.vh"

  localparam P = PHASES_PER_DIE;
  localparam [7:0] RIPPLE_DUTY = 8'd15;  // 0.7 V from 12 V, in 1/256

  input wire clk;
  input wire rst_n;

  // APB
  input wire [KVR_APB_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [KVR_APB_DATA_W-1:0] pwdata;
  output wire [KVR_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // POWER STAGES AND ADC
  output wire [2*P-1:0] pwm_o;
  input wire [P*KVR_ISENSE_W-1:0] isense_i;
  input wire [P-1:0] isense_valid_i;
  input signed [KVR_VERR_W-1:0] verr_i;
  input wire verr_valid_i;

  // SHARED LINES
  input wire data_i;
  output wire data_pull_o;
  input wire sync_i;
  output wire sync_pull_o;
  input wire alert_i;
  output wire alert_pull_o;
  input wire rin_i;
  output wire rout_o;

  // RESET AND LINE SYNCHRONIZERS
  wire core_rst_n;
  wire data_sync;
  wire sync_sync;
  wire alert_sync;
  wire rin_sync;

  kvr_rst_sync u_rst_sync (
      .clk    (clk),
      .rst_n_i(rst_n),
      .rst_n_o(core_rst_n)
  );

  kvr_sync #(
      .RESET_VALUE(1'b1)
  ) u_sync_data (
      .clk     (clk),
      .rst_n   (core_rst_n),
      .sync_d_i(data_i),
      .sync_q_o(data_sync)
  );

  kvr_sync #(
      .RESET_VALUE(1'b1)
  ) u_sync_sync (
      .clk     (clk),
      .rst_n   (core_rst_n),
      .sync_d_i(sync_i),
      .sync_q_o(sync_sync)
  );

  kvr_sync #(
      .RESET_VALUE(1'b1)
  ) u_sync_alert (
      .clk     (clk),
      .rst_n   (core_rst_n),
      .sync_d_i(alert_i),
      .sync_q_o(alert_sync)
  );

  kvr_sync #(
      .RESET_VALUE(1'b1)
  ) u_sync_rin (
      .clk     (clk),
      .rst_n   (core_rst_n),
      .sync_d_i(rin_i),
      .sync_q_o(rin_sync)
  );

  // REGISTERS
  wire [31:0] regs_ctrl;
  wire [31:0] regs_period;
  wire [31:0] regs_min_time;
  wire [31:0] regs_kp;
  wire [31:0] regs_ki;
  wire [31:0] regs_kd;
  wire [31:0] regs_step_window;
  wire [31:0] regs_step_ctrl;
  wire [31:0] regs_softstart;
  wire [31:0] regs_share;
  wire [31:0] regs_shed;
  wire [31:0] regs_bus;
  wire [31:0] regs_lock;
  wire [31:0] regs_lock_bin;
  wire [31:0] regs_charge;
  wire [31:0] regs_charge_time;
  wire [31:0] regs_prot;
  wire [31:0] regs_prot_count;
  wire [31:0] regs_shed_dwell;
  wire [6:0] regs_fault_clear;
  wire [31:0] status_word;
  wire [31:0] stack_word;
  wire [31:0] frame_num_word;
  wire [31:0] slots_word;
  wire [31:0] ontime_word;
  wire [127:0] local_charge_word;

  // UNIT NETS
  wire dpwm_frame_start;
  wire [KVR_COUNT_W-1:0] dpwm_frame_count;
  wire [P-1:0] dpwm_high;
  wire [P*KVR_TIME_W-1:0] dpwm_ontime_s5;

  wire [KVR_TIME_W-1:0] vloop_ontime_s4;
  wire vloop_force_on;
  wire vloop_skip;
  wire vloop_regulating;
  wire vloop_step_event;
  wire vloop_release_event;

  wire [KVR_TX_PORTS-1:0] link_tx_req;
  wire [KVR_TX_PORTS*KVR_FTYPE_W-1:0] link_tx_type;
  wire [KVR_TX_PORTS*KVR_FID_W-1:0] link_tx_id;
  wire [KVR_TX_PORTS*KVR_PAYLOAD_W-1:0] link_tx_payload;
  wire [KVR_TX_PORTS-1:0] link_tx_done;
  wire link_rx_valid;
  wire [KVR_FTYPE_W-1:0] link_rx_type;
  wire [KVR_FID_W-1:0] link_rx_id;
  wire [KVR_PAYLOAD_W-1:0] link_rx_payload;
  wire link_rx_own;
  wire link_bus_idle;
  wire link_bus_active;
  wire link_bus_clear;
  wire link_rx_sync;
  wire link_rx_quiet;
  wire link_retry_event;
  wire link_flag_event;
  wire link_own_fail;
  wire link_ring_tx_done;
  wire link_ring_rx_valid;
  wire [KVR_FID_W-1:0] link_ring_rx_id;
  wire [KVR_PAYLOAD_W-1:0] link_ring_rx_payload;

  wire enum_ring_toggle;
  wire enum_ring_tx_req;
  wire [KVR_FID_W-1:0] enum_ring_tx_id;
  wire [KVR_PAYLOAD_W-1:0] enum_ring_tx_payload;
  wire enum_frame_align;
  wire enum_charge_start;
  wire enum_charge_abort;
  wire [KVR_STATE_W-1:0] enum_state;
  wire [KVR_DIE_W-1:0] enum_index;
  wire enum_index_valid;
  wire enum_leader;
  wire [KVR_NDIE_W-1:0] enum_dies;
  wire [KVR_NPHASE_W-1:0] enum_phases;
  wire [KVR_PHASE_W-1:0] enum_first_phase;
  wire [P-1:0] enum_live_mask;
  wire [P-1:0] enum_active_mask;
  wire [KVR_EPOCH_W-1:0] enum_epoch;
  wire [KVR_FRAME_NUM_W-1:0] enum_frame_num;
  wire enum_run;
  wire enum_softstart;
  wire enum_sync_en;
  wire enum_sync_off;

  // COMMIT
  wire enum_cfg_start;
  wire [MAX_DIES-1:0] enum_cfg_members;
  wire enum_cfg_switch;

  wire [KVR_TIME_W-1:0] lock_period;
  wire signed [KVR_COUNT_W-1:0] lock_adjust;
  wire lock_adjust_valid;
  wire [P*KVR_TIME_W-1:0] lock_offset;
  wire [P-1:0] lock_slot_valid;
  wire lock_load;
  wire [KVR_COUNT_W-1:0] lock_load_count;
  wire lock_locked;
  wire lock_fallback;
  wire signed [KVR_TIME_W-1:0] lock_trim;
  wire lock_timed;

  wire [P-1:0] share_absent;
  wire [P*KVR_ISENSE_W-1:0] share_phase_avg;
  wire signed [KVR_SHARE_ERR_W-1:0] share_err;
  wire [P*KVR_TRIM_W-1:0] share_trim;
  wire share_heartbeat;
  wire share_shed_req;
  wire [KVR_NPHASE_W-1:0] share_shed_count;

  wire [P-1:0] seq_charge;
  wire [P-1:0] seq_discharge;
  wire seq_done;
  wire [P*KVR_PHASE_W-1:0] seq_slot;
  wire [P-1:0] seq_slot_valid;
  wire [P*KVR_CHARGE_W-1:0] seq_local_charge;
  wire [KVR_NPHASE_W-1:0] seq_phases;
  wire [KVR_NPHASE_W-1:0] seq_next_phases;
  wire [P*KVR_PHASE_W-1:0] seq_next_slot;
  wire [P-1:0] seq_next_slot_valid;
  wire seq_next_ready;
  wire seq_move;
  wire [KVR_TABLE_SUM_W-1:0] seq_table_sum;
  wire seq_table_sent;

  wire [P-1:0] prot_cut;
  wire [P-1:0] prot_phase_fault;
  wire prot_force_low;
  wire prot_uv;
  wire [6:0] prot_fault;
  wire prot_cut_start;

  // SHED AND JOIN
  wire [KVR_NPHASE_W-1:0] enum_cfg_active;
  wire [KVR_DIE_W-1:0] enum_cfg_leader;
  wire [KVR_TIME_W-1:0] enum_cfg_ontime;
  wire [KVR_NPHASE_W-1:0] enum_active_count;
  wire [MAX_DIES-1:0] enum_members;
  wire [KVR_DIE_W-1:0] enum_leader_index;
  wire enum_commit_busy;
  wire enum_table_send;
  wire enum_joining;
  wire enum_acquire;
  wire enum_join_add;
  wire [KVR_DIE_W-1:0] enum_join_index;
  wire [KVR_NPHASE_W-1:0] enum_join_live;

  // FULL SWITCH
  wire lock_full_switch;
  wire lock_hold;
  wire lock_mark_ready;
  wire share_shed_full;
  wire lock_due_end;
  wire enum_cfg_cancel;
  wire enum_exchange;
  wire enum_shed_held;
  wire [KVR_NPHASE_W-1:0] seq_full_phases;
  wire [P*KVR_PHASE_W-1:0] seq_full_slot;
  wire [P-1:0] seq_full_slot_valid;
  wire seq_full_held;

  // STATUS SOURCES
  wire enum_commit = enum_cfg_switch && dpwm_frame_start;
  wire link_grant = link_rx_valid && (link_rx_type == KVR_FT_GRANT);

  kvr_regs u_regs (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .regs_ctrl_o       (regs_ctrl),
      .regs_period_o     (regs_period),
      .regs_min_time_o   (regs_min_time),
      .regs_kp_o         (regs_kp),
      .regs_ki_o         (regs_ki),
      .regs_kd_o         (regs_kd),
      .regs_step_window_o(regs_step_window),
      .regs_step_ctrl_o  (regs_step_ctrl),
      .regs_softstart_o  (regs_softstart),
      .regs_share_o      (regs_share),
      .regs_shed_o       (regs_shed),
      .regs_bus_o        (regs_bus),
      .regs_lock_o       (regs_lock),
      .regs_lock_bin_o   (regs_lock_bin),
      .regs_charge_o     (regs_charge),
      .regs_charge_time_o(regs_charge_time),
      .regs_prot_o       (regs_prot),
      .regs_prot_count_o (regs_prot_count),
      .regs_shed_dwell_o (regs_shed_dwell),
      .regs_fault_clear_o(regs_fault_clear),
      .status_i          (status_word),
      .stack_i           (stack_word),
      .frame_num_i       (frame_num_word),
      .slots_i           (slots_word),
      .fault_i           (prot_fault),
      .ontime_i          (ontime_word),
      .local_charge_i    (local_charge_word),
      .lock_trim_i       (lock_trim),
      .lock_locked_i     (lock_locked),
      .lock_fallback_i   (lock_fallback),
      .vloop_step_i      (vloop_step_event),
      .vloop_release_i   (vloop_release_event),
      .link_retry_i      (link_retry_event),
      .link_flag_i       (link_flag_event),
      .enum_commit_i     (enum_commit),
      .link_grant_i      (link_grant),
      .prot_cut_start_i  (prot_cut_start)
  );

  // CHANNEL REQUESTS
  // A shed or faulted phase is tri-stated, and only switching phases skip
  // pulses, so a load release never turns on the low side of an idle stage.
  // A phase that was absent at charging has no slot, so it neither switches
  // nor takes the load-step force-on. A phase switches only on an offset
  // the lock has in force, so a configuration switch moves it at once.

  // A joiner reaches RUN, and its active mask, up to two cycles after its
  // switch frame start. Its phases are enabled from the switch frame start
  // instead, so a phase whose new slot is at offset 0 still turns on in
  // that frame.
  wire join_switch = enum_joining && enum_cfg_switch && dpwm_frame_start;
  reg [P-1:0] join_enable_q;
  wire [P-1:0] join_enable = join_switch ? (enum_live_mask & lock_slot_valid) : join_enable_q;

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      join_enable_q <= {P{1'b0}};
    end else if (join_switch) begin
      join_enable_q <= enum_live_mask & lock_slot_valid;
    end else begin
      join_enable_q <= {P{1'b0}};
    end
  end

  // A phase whose old pulse, or the minimum off time after it, runs into a
  // switch frame could turn on only late at an early new slot, by up to the
  // minimum off time. It is held low while that time lasts, which drops the
  // turn-on of that frame instead. Force on is left alone, so a cut still
  // holds it off until the next frame start.
  wire [P-1:0] switch_hold;

  genvar off_phase;
  generate
    for (off_phase = 0; off_phase < P; off_phase = off_phase + 1) begin : g_switch_hold
      reg [KVR_MIN_TIME_W-1:0] off_run_q;  // cycles the pin has not been high
      reg hold_q;
      wire off_short = !dpwm_high[off_phase] && (off_run_q < regs_min_time[15:8]);

      always @(posedge clk or negedge core_rst_n) begin
        if (!core_rst_n) begin
          off_run_q <= {KVR_MIN_TIME_W{1'b0}};
          hold_q <= 1'b0;
        end else begin
          if (dpwm_high[off_phase]) begin
            off_run_q <= {{(KVR_MIN_TIME_W - 1) {1'b0}}, 1'b1};
          end else if (off_run_q != {KVR_MIN_TIME_W{1'b1}}) begin
            off_run_q <= off_run_q + 1'b1;
          end
          if (dpwm_frame_start) begin
            hold_q <= (enum_commit || lock_full_switch) && (dpwm_high[off_phase] || off_short);
          end
        end
      end

      assign switch_hold[off_phase] = hold_q && off_short;
    end
  endgenerate

  wire [P-1:0] ch_present;
  wire [P-1:0] run_enable = enum_active_mask & lock_slot_valid;
  wire [P-1:0] ch_enable = run_enable | join_enable;
  wire [P-1:0] ch_force_on = {P{vloop_force_on && enum_run}} & ch_present & ~prot_phase_fault;
  wire [P-1:0] ch_force_low = ({P{vloop_skip}} & ch_enable) |
                              (switch_hold & ch_enable & ~ch_force_on) | seq_discharge |
                              ({P{prot_force_low}} & enum_live_mask);
  wire [P-1:0] ch_force_tri = {P{prot_uv}} | prot_phase_fault | ~(enum_live_mask | join_enable);

  kvr_dpwm #(
      .PHASES_PER_DIE(P),
      .DITHER_BITS   (DITHER_BITS)
  ) u_dpwm (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .lock_period_i      (lock_period),
      .lock_adjust_i      (lock_adjust),
      .lock_adjust_valid_i(lock_adjust_valid),
      .enum_frame_align_i (enum_frame_align),
      .lock_load_i        (lock_load),
      .lock_load_count_i  (lock_load_count),
      .dpwm_frame_start_o (dpwm_frame_start),
      .dpwm_frame_count_o (dpwm_frame_count),
      .lock_offset_i      (lock_offset),
      .vloop_ontime_s4_i  (vloop_ontime_s4),
      .share_trim_i       (share_trim),
      .charge_ontime_i    ({regs_charge[KVR_COUNT_W-1:0], {KVR_FRAC_W{1'b0}}}),
      .min_on_i           (regs_min_time[7:0]),
      .min_off_i          (regs_min_time[15:8]),
      .ch_enable_i        (ch_enable),
      .ch_charge_i        (seq_charge),
      .ch_force_on_i      (ch_force_on),
      .ch_force_low_i     (ch_force_low),
      .ch_force_tri_i     (ch_force_tri),
      .ch_cut_i           (prot_cut),
      .pwm_o              (pwm_o),
      .dpwm_high_o        (dpwm_high),
      .dpwm_ontime_s5_o   (dpwm_ontime_s5)
  );

  // PRELOAD
  // A die whose first phase becomes active at a switch starts its loop from
  // the leader's on-time. A joiner enters RUN two cycles after its switch,
  // and the loop ignores a preload outside RUN, so the request waits for
  // RUN. The on-time of the configuration is held until the next CONFIG.
  // The lock already enables the new slots in the switch cycle, so the old
  // active set is taken from the sequencer's slots, which move at its end.
  // The same set holds the integrator of a die whose phases are all shed,
  // or held off by the lock after a full switch the die could not see.
  wire [P-1:0] ch_active = enum_active_mask & seq_slot_valid & ~{P{lock_hold}};
  wire preload_at_switch = enum_cfg_switch && dpwm_frame_start && !(|ch_active) &&
      (|(seq_next_slot_valid & ch_present));
  reg preload_due_q;
  wire vloop_preload = preload_due_q && enum_run;

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      preload_due_q <= 1'b0;
    end else if (preload_at_switch) begin
      preload_due_q <= 1'b1;
    end else if (vloop_preload) begin
      preload_due_q <= 1'b0;
    end
  end

  kvr_vloop u_vloop (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .verr_i               (verr_i),
      .verr_valid_i         (verr_valid_i),
      .kp_i                 (regs_kp[15:0]),
      .ki_i                 (regs_ki[15:0]),
      .kd_i                 (regs_kd[15:0]),
      .step_window_i        (regs_step_window[7:0]),
      .release_window_i     (regs_step_window[23:16]),
      .step_limit_i         (regs_step_ctrl[15:0]),
      .step_bump_i          (regs_step_ctrl[31:16]),
      .softstart_step_i     (regs_softstart[15:0]),
      .period_i             (lock_period),
      .enum_run_i           (enum_run),
      .enum_softstart_i     (enum_softstart),
      .share_err_i          (share_err),
      .integ_hold_i         (~|ch_active),
      .vloop_preload_i      (vloop_preload),
      .vloop_preload_value_i(enum_cfg_ontime),
      .alert_sync_i         (alert_sync),
      .alert_pull_o         (alert_pull_o),
      .vloop_ontime_s4_o    (vloop_ontime_s4),
      .vloop_force_on_o     (vloop_force_on),
      .vloop_skip_o         (vloop_skip),
      .vloop_regulating_o   (vloop_regulating),
      .vloop_step_event_o   (vloop_step_event),
      .vloop_release_event_o(vloop_release_event)
  );

  kvr_link u_link (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .bit_cycles_i      (regs_bus[7:0]),
      .share_interval_i  (regs_bus[31:16]),
      .enum_run_i        (enum_run),
      .data_sync_i       (data_sync),
      .data_pull_o       (data_pull_o),
      .tx_req_i          (link_tx_req),
      .tx_type_i         (link_tx_type),
      .tx_id_i           (link_tx_id),
      .tx_payload_i      (link_tx_payload),
      .tx_done_o         (link_tx_done),
      .rx_valid_o        (link_rx_valid),
      .rx_type_o         (link_rx_type),
      .rx_id_o           (link_rx_id),
      .rx_payload_o      (link_rx_payload),
      .rx_own_o          (link_rx_own),
      .link_bus_idle_o   (link_bus_idle),
      .link_bus_active_o (link_bus_active),
      .link_bus_clear_o  (link_bus_clear),
      .link_rx_sync_o    (link_rx_sync),
      .link_rx_quiet_o   (link_rx_quiet),
      .link_retry_event_o(link_retry_event),
      .link_flag_event_o (link_flag_event),
      .link_own_fail_o   (link_own_fail),
      .rin_sync_i        (rin_sync),
      .rout_o            (rout_o),
      .ring_toggle_i     (enum_ring_toggle),
      .ring_tx_req_i     (enum_ring_tx_req),
      .ring_tx_id_i      (enum_ring_tx_id),
      .ring_tx_payload_i (enum_ring_tx_payload),
      .ring_tx_done_o    (link_ring_tx_done),
      .ring_rx_valid_o   (link_ring_rx_valid),
      .ring_rx_id_o      (link_ring_rx_id),
      .ring_rx_payload_o (link_ring_rx_payload)
  );

  kvr_enum #(
      .PHASES_PER_DIE(P),
      .MAX_DIES      (MAX_DIES)
  ) u_enum (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .enable_i           (regs_ctrl[KVR_CTRL_ENABLE]),
      .phase_en_i         (regs_ctrl[KVR_CTRL_PHASE_EN_LSB+:P]),
      .share_absent_i     (share_absent),
      .prot_phase_fault_i (prot_phase_fault),
      .isense_i           (isense_i),
      .isense_valid_i     (isense_valid_i),
      .rx_valid_i         (link_rx_valid),
      .rx_type_i          (link_rx_type),
      .rx_id_i            (link_rx_id),
      .rx_payload_i       (link_rx_payload),
      .rx_own_i           (link_rx_own),
      .link_own_fail_i    (link_own_fail),
      .link_bus_idle_i    (link_bus_idle),
      .link_bus_active_i  (link_bus_active),
      .tx_req_o           (link_tx_req[KVR_TX_ENUM]),
      .tx_type_o          (link_tx_type[KVR_TX_ENUM*KVR_FTYPE_W+:KVR_FTYPE_W]),
      .tx_id_o            (link_tx_id[KVR_TX_ENUM*KVR_FID_W+:KVR_FID_W]),
      .tx_payload_o       (link_tx_payload[KVR_TX_ENUM*KVR_PAYLOAD_W+:KVR_PAYLOAD_W]),
      .tx_done_i          (link_tx_done[KVR_TX_ENUM]),
      .rin_sync_i         (rin_sync),
      .ring_toggle_o      (enum_ring_toggle),
      .ring_tx_req_o      (enum_ring_tx_req),
      .ring_tx_id_o       (enum_ring_tx_id),
      .ring_tx_payload_o  (enum_ring_tx_payload),
      .ring_tx_done_i     (link_ring_tx_done),
      .ring_rx_valid_i    (link_ring_rx_valid),
      .ring_rx_id_i       (link_ring_rx_id),
      .ring_rx_payload_i  (link_ring_rx_payload),
      .dpwm_frame_start_i (dpwm_frame_start),
      .enum_frame_align_o (enum_frame_align),
      .seq_charge_start_o (enum_charge_start),
      .seq_charge_abort_o (enum_charge_abort),
      .seq_done_i         (seq_done),
      .seq_phases_i       (seq_phases),
      .seq_next_phases_i  (seq_next_phases),
      .seq_table_sum_i    (seq_table_sum),
      .seq_table_sent_i   (seq_table_sent),
      .seq_local_charge_i (seq_local_charge),
      .share_interval_i   (regs_bus[31:16]),
      .share_shed_req_i   (share_shed_req),
      .share_shed_count_i (share_shed_count),
      .vloop_ontime_i     (vloop_ontime_s4),
      .lock_locked_i      (lock_locked),
      .enum_acquire_o     (enum_acquire),
      .enum_state_o       (enum_state),
      .enum_index_o       (enum_index),
      .enum_index_valid_o (enum_index_valid),
      .enum_leader_o      (enum_leader),
      .enum_dies_o        (enum_dies),
      .enum_phases_o      (enum_phases),
      .enum_first_phase_o (enum_first_phase),
      .enum_live_mask_o   (enum_live_mask),
      .enum_active_mask_o (enum_active_mask),
      .enum_epoch_o       (enum_epoch),
      .enum_frame_num_o   (enum_frame_num),
      .enum_run_o         (enum_run),
      .enum_softstart_o   (enum_softstart),
      .enum_cfg_start_o   (enum_cfg_start),
      .enum_cfg_members_o (enum_cfg_members),
      .enum_cfg_switch_o  (enum_cfg_switch),
      .enum_cfg_active_o  (enum_cfg_active),
      .enum_cfg_leader_o  (enum_cfg_leader),
      .enum_cfg_ontime_o  (enum_cfg_ontime),
      .enum_active_count_o(enum_active_count),
      .enum_members_o     (enum_members),
      .enum_commit_busy_o (enum_commit_busy),
      .enum_leader_index_o(enum_leader_index),
      .lock_full_switch_i (lock_full_switch),
      .seq_full_phases_i  (seq_full_phases),
      .enum_cfg_cancel_o  (enum_cfg_cancel),
      .enum_exchange_o    (enum_exchange),
      .enum_shed_held_o   (enum_shed_held),
      .enum_sync_off_o    (enum_sync_off),
      .enum_table_send_o  (enum_table_send),
      .enum_joining_o     (enum_joining),
      .enum_join_add_o    (enum_join_add),
      .enum_join_index_o  (enum_join_index),
      .enum_join_live_o   (enum_join_live)
  );

  // SYNC runs from the first aligned frame
  assign enum_sync_en = (enum_state == KVR_ST_RUN);

  // a deaf leader releases SYNC
  wire lock_sync_en = enum_sync_en && !enum_sync_off;

  kvr_lock #(
      .PHASES_PER_DIE(P)
  ) u_lock (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .period_i             (regs_period[KVR_TIME_W-1:0]),
      .sync_width_i         (regs_lock[31:24]),
      .line_delay_i         (regs_bus[15:8]),
      .capture_window_i     (regs_lock[15:8]),
      .max_slew_i           (regs_lock[23:16]),
      .log2_m_i             (regs_lock[3:0]),
      .loss_count_i         (regs_lock[7:4]),
      .zero_bin_i           (regs_lock_bin[7:0]),
      .fallback_bin_i       (regs_lock_bin[15:8]),
      .blackout_i           (regs_lock_bin[23:16]),
      .enum_leader_i        (enum_leader),
      .enum_sync_en_i       (lock_sync_en),
      .enum_phases_i        (enum_phases),
      .enum_cfg_switch_i    (enum_cfg_switch),
      .enum_acquire_i       (enum_acquire),
      .enum_leader_index_i  (enum_leader_index),
      .seq_slot_i           (seq_slot),
      .seq_slot_valid_i     (seq_slot_valid),
      .seq_next_phases_i    (seq_next_phases),
      .seq_next_slot_i      (seq_next_slot),
      .seq_next_slot_valid_i(seq_next_slot_valid),
      .seq_next_ready_i     (seq_next_ready),
      .seq_move_i           (seq_move),
      .seq_full_phases_i    (seq_full_phases),
      .seq_full_slot_i      (seq_full_slot),
      .seq_full_slot_valid_i(seq_full_slot_valid),
      .seq_full_held_i      (seq_full_held),
      .share_full_i         (share_shed_full),
      .enum_exchange_i      (enum_exchange),
      .enum_shed_held_i     (enum_shed_held),
      .dpwm_frame_start_i   (dpwm_frame_start),
      .dpwm_frame_count_i   (dpwm_frame_count),
      .sync_sync_i          (sync_sync),
      .sync_pull_o          (sync_pull_o),
      .link_rx_sync_i       (link_rx_sync),
      .link_rx_quiet_i      (link_rx_quiet),
      .rx_valid_i           (link_rx_valid),
      .rx_type_i            (link_rx_type),
      .rx_timed_i           (link_rx_payload[KVR_PL_SHARE_TIMED]),
      .rx_own_i             (link_rx_own),
      .lock_period_o        (lock_period),
      .lock_adjust_o        (lock_adjust),
      .lock_adjust_valid_o  (lock_adjust_valid),
      .lock_offset_o        (lock_offset),
      .lock_slot_valid_o    (lock_slot_valid),
      .lock_load_o          (lock_load),
      .lock_load_count_o    (lock_load_count),
      .lock_locked_o        (lock_locked),
      .lock_fallback_o      (lock_fallback),
      .lock_trim_o          (lock_trim),
      .lock_timed_o         (lock_timed),
      .lock_mark_ready_o    (lock_mark_ready),
      .lock_full_switch_o   (lock_full_switch),
      .lock_due_end_o       (lock_due_end),
      .lock_hold_o          (lock_hold)
  );

  // PRESENT PHASES
  // A phase owns a table entry when it is live and was present at charging.
  // Shed phases are present, so they take the load-step force-on.
  genvar live_phase;
  generate
    for (live_phase = 0; live_phase < P; live_phase = live_phase + 1) begin : g_live
      assign ch_present[live_phase] = enum_live_mask[live_phase] &&
          (seq_local_charge[live_phase*KVR_CHARGE_W+:KVR_CHARGE_W] != KVR_CHARGE_ABSENT);
    end
  endgenerate

  // A phase leaves the share count at its OC latch, ahead of the entry write
  // that takes it out of the table.
  wire [P-1:0] share_live = ch_present & ~prot_phase_fault;
  wire [P-1:0] share_active = ch_active & ~prot_phase_fault;

  kvr_share #(
      .PHASES_PER_DIE(P),
      .MAX_DIES      (MAX_DIES)
  ) u_share (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .share_gain_i       (regs_share[7:0]),
      .ki_i               (regs_ki[15:0]),
      .trim_gain_i        (regs_share[15:8]),
      .trim_limit_i       (regs_share[16+:KVR_TRIM_W]),
      .share_interval_i   (regs_bus[31:16]),
      .shed_drop_i        (regs_shed[11:0]),
      .shed_add_i         (regs_shed[27:16]),
      .shed_dwell_i       (regs_shed_dwell[15:0]),
      .isense_i           (isense_i),
      .isense_valid_i     (isense_valid_i),
      .dpwm_frame_start_i (dpwm_frame_start),
      .enum_run_i         (enum_run),
      .enum_index_i       (enum_index),
      .enum_epoch_i       (enum_epoch),
      .active_mask_i      (share_active),
      .live_mask_i        (share_live),
      .enum_leader_i      (enum_leader),
      .enum_members_i     (enum_members),
      .enum_commit_busy_i (enum_commit_busy),
      .enum_active_count_i(enum_active_count),
      .vloop_all_on_i     (vloop_force_on),
      .lock_timed_i       (lock_timed),
      .link_bus_clear_i   (link_bus_clear),
      .rx_valid_i         (link_rx_valid),
      .rx_type_i          (link_rx_type),
      .rx_id_i            (link_rx_id),
      .rx_payload_i       (link_rx_payload),
      .tx_req_o           (link_tx_req[KVR_TX_SHARE]),
      .tx_type_o          (link_tx_type[KVR_TX_SHARE*KVR_FTYPE_W+:KVR_FTYPE_W]),
      .tx_id_o            (link_tx_id[KVR_TX_SHARE*KVR_FID_W+:KVR_FID_W]),
      .tx_payload_o       (link_tx_payload[KVR_TX_SHARE*KVR_PAYLOAD_W+:KVR_PAYLOAD_W]),
      .tx_done_i          (link_tx_done[KVR_TX_SHARE]),
      .share_absent_o     (share_absent),
      .share_phase_avg_o  (share_phase_avg),
      .share_err_o        (share_err),
      .share_trim_o       (share_trim),
      .share_heartbeat_o  (share_heartbeat),
      .share_shed_req_o   (share_shed_req),
      .share_shed_count_o (share_shed_count),
      .lock_mark_ready_i  (lock_mark_ready),
      .lock_full_switch_i (lock_full_switch),
      .lock_due_end_i     (lock_due_end),
      .share_shed_full_o  (share_shed_full)
  );

  kvr_seq #(
      .PHASES_PER_DIE(P),
      .MAX_DIES      (MAX_DIES)
  ) u_seq (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .charge_ontime_i      (regs_charge[KVR_COUNT_W-1:0]),
      .charge_threshold_i   (regs_charge[16+:KVR_VERR_W]),
      .settle_cycles_i      (regs_charge_time[15:0]),
      .charge_timeout_i     (regs_charge_time[31:16]),
      .verr_i               (verr_i),
      .verr_valid_i         (verr_valid_i),
      .enum_charge_start_i  (enum_charge_start),
      .enum_charge_abort_i  (enum_charge_abort),
      .enum_leader_i        (enum_leader),
      .enum_index_i         (enum_index),
      .enum_phases_i        (enum_phases),
      .enum_first_phase_i   (enum_first_phase),
      .enum_live_mask_i     (enum_live_mask),
      .rx_valid_i           (link_rx_valid),
      .rx_type_i            (link_rx_type),
      .rx_id_i              (link_rx_id),
      .rx_payload_i         (link_rx_payload),
      .tx_req_o             (link_tx_req[KVR_TX_SEQ]),
      .tx_type_o            (link_tx_type[KVR_TX_SEQ*KVR_FTYPE_W+:KVR_FTYPE_W]),
      .tx_id_o              (link_tx_id[KVR_TX_SEQ*KVR_FID_W+:KVR_FID_W]),
      .tx_payload_o         (link_tx_payload[KVR_TX_SEQ*KVR_PAYLOAD_W+:KVR_PAYLOAD_W]),
      .tx_done_i            (link_tx_done[KVR_TX_SEQ]),
      .enum_epoch_i         (enum_epoch),
      .ripple_duty_i        (RIPPLE_DUTY),
      .dpwm_frame_start_i   (dpwm_frame_start),
      .enum_cfg_start_i     (enum_cfg_start),
      .enum_cfg_members_i   (enum_cfg_members),
      .enum_cfg_switch_i    (enum_cfg_switch),
      .enum_cfg_active_i    (enum_cfg_active),
      .enum_cfg_leader_i    (enum_cfg_leader),
      .enum_table_send_i    (enum_table_send),
      .enum_joining_i       (enum_joining),
      .enum_join_add_i      (enum_join_add),
      .enum_join_index_i    (enum_join_index),
      .enum_join_live_i     (enum_join_live),
      .seq_table_sent_o     (seq_table_sent),
      .seq_charge_o         (seq_charge),
      .seq_discharge_o      (seq_discharge),
      .seq_done_o           (seq_done),
      .seq_slot_o           (seq_slot),
      .seq_slot_valid_o     (seq_slot_valid),
      .seq_local_charge_o   (seq_local_charge),
      .seq_phases_o         (seq_phases),
      .seq_table_sum_o      (seq_table_sum),
      .seq_next_phases_o    (seq_next_phases),
      .seq_next_slot_o      (seq_next_slot),
      .seq_next_slot_valid_o(seq_next_slot_valid),
      .seq_next_ready_o     (seq_next_ready),
      .seq_move_o           (seq_move),
      .lock_full_switch_i   (lock_full_switch),
      .enum_cfg_cancel_i    (enum_cfg_cancel),
      .seq_full_phases_o    (seq_full_phases),
      .seq_full_slot_o      (seq_full_slot),
      .seq_full_slot_valid_o(seq_full_slot_valid),
      .seq_full_held_o      (seq_full_held)
  );

  kvr_prot #(
      .PHASES_PER_DIE(P)
  ) u_prot (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .oc_limit_i        (regs_prot[9:0]),
      .oc_count_i        (regs_prot_count[3:0]),
      .ov_limit_i        (regs_prot[20:12]),
      .uv_limit_i        (regs_prot[31:23]),
      .uv_count_i        (regs_prot_count[15:8]),
      .fault_clear_i     (regs_fault_clear),
      .isense_i          (isense_i),
      .isense_valid_i    (isense_valid_i),
      .verr_i            (verr_i),
      .verr_valid_i      (verr_valid_i),
      .vloop_regulating_i(vloop_regulating),
      .enum_run_i        (enum_run),
      .enum_index_i      (enum_index),
      .enum_epoch_i      (enum_epoch),
      .dpwm_frame_start_i(dpwm_frame_start),
      .dpwm_high_i       (dpwm_high),
      .rx_valid_i        (link_rx_valid),
      .rx_type_i         (link_rx_type),
      .rx_id_i           (link_rx_id),
      .rx_payload_i      (link_rx_payload),
      .rx_own_i          (link_rx_own),
      .tx_req_o          (link_tx_req[KVR_TX_PROT]),
      .tx_type_o         (link_tx_type[KVR_TX_PROT*KVR_FTYPE_W+:KVR_FTYPE_W]),
      .tx_id_o           (link_tx_id[KVR_TX_PROT*KVR_FID_W+:KVR_FID_W]),
      .tx_payload_o      (link_tx_payload[KVR_TX_PROT*KVR_PAYLOAD_W+:KVR_PAYLOAD_W]),
      .tx_done_i         (link_tx_done[KVR_TX_PROT]),
      .prot_cut_o        (prot_cut),
      .prot_phase_fault_o(prot_phase_fault),
      .prot_force_low_o  (prot_force_low),
      .prot_uv_o         (prot_uv),
      .prot_fault_o      (prot_fault),
      .prot_cut_start_o  (prot_cut_start)
  );

  // STATUS WORDS
  wire [3:0] live_nibble = {{(4 - P) {1'b0}}, enum_live_mask};
  wire [3:0] active_nibble = {{(4 - P) {1'b0}}, ch_enable};
  wire [19:0] slots_packed = {{(4 - P) * KVR_PHASE_W{1'b0}}, seq_slot};
  wire [4*KVR_CHARGE_W-1:0] charge_packed = {{(4 - P) * KVR_CHARGE_W{1'b0}}, seq_local_charge};

  assign status_word = {
    8'd0,
    active_nibble,
    live_nibble,
    2'd0,
    vloop_skip,
    vloop_force_on,
    vloop_regulating,
    lock_fallback,
    lock_locked,
    enum_leader,
    enum_index_valid,
    enum_index,
    1'b0,
    enum_state
  };
  assign stack_word = {
    6'd0, enum_active_count, 1'b0, enum_leader_index, seq_done, enum_epoch, enum_phases, enum_dies
  };
  assign frame_num_word = {16'd0, enum_frame_num};
  assign slots_word = {
    3'd0,
    slots_packed[19:15],
    3'd0,
    slots_packed[14:10],
    3'd0,
    slots_packed[9:5],
    3'd0,
    slots_packed[4:0]
  };
  assign ontime_word = {{(32 - KVR_TIME_W) {1'b0}}, vloop_ontime_s4};
  assign local_charge_word = {
    {(32 - KVR_CHARGE_W) {1'b0}},
    charge_packed[3*KVR_CHARGE_W+:KVR_CHARGE_W],
    {(32 - KVR_CHARGE_W) {1'b0}},
    charge_packed[2*KVR_CHARGE_W+:KVR_CHARGE_W],
    {(32 - KVR_CHARGE_W) {1'b0}},
    charge_packed[KVR_CHARGE_W+:KVR_CHARGE_W],
    {(32 - KVR_CHARGE_W) {1'b0}},
    charge_packed[0+:KVR_CHARGE_W]
  };

endmodule
