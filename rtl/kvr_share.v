// SHARE frames, the stack table and the die share error.
module kvr_share #(
    parameter PHASES_PER_DIE = 4,
    parameter MAX_DIES = 8
) (
    clk,
    rst_n,
    share_gain_i,
    ki_i,
    trim_gain_i,
    trim_limit_i,
    share_interval_i,
    shed_drop_i,
    shed_add_i,
    shed_dwell_i,
    isense_i,
    isense_valid_i,
    dpwm_frame_start_i,
    enum_run_i,
    enum_index_i,
    enum_epoch_i,
    active_mask_i,
    live_mask_i,
    enum_leader_i,
    enum_members_i,
    enum_commit_busy_i,
    enum_active_count_i,
    vloop_all_on_i,
    lock_timed_i,
    link_bus_clear_i,
    rx_valid_i,
    rx_type_i,
    rx_id_i,
    rx_payload_i,
    tx_req_o,
    tx_type_o,
    tx_id_o,
    tx_payload_o,
    tx_done_i,
    share_absent_o,
    share_phase_avg_o,
    share_err_o,
    share_trim_o,
    share_heartbeat_o,
    share_shed_req_o,
    share_shed_count_o,
    lock_mark_ready_i,
    lock_full_switch_i,
    lock_due_end_i,
    share_shed_full_o
);
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"

  input wire clk;
  input wire rst_n;

  // SETTINGS
  input wire [7:0] share_gain_i;
  input wire [15:0] ki_i;  // voltage loop integral gain
  input wire [7:0] trim_gain_i;
  input wire [KVR_TRIM_W-1:0] trim_limit_i;
  input wire [15:0] share_interval_i;  // units of 256 cycles
  input wire [11:0] shed_drop_i;  // current code per remaining phase
  input wire [11:0] shed_add_i;  // current code per active phase
  input wire [15:0] shed_dwell_i;  // frames

  // CURRENT SAMPLES
  input wire [PHASES_PER_DIE*KVR_ISENSE_W-1:0] isense_i;
  input wire [PHASES_PER_DIE-1:0] isense_valid_i;

  // STACK
  input wire dpwm_frame_start_i;
  input wire enum_run_i;
  input wire [KVR_DIE_W-1:0] enum_index_i;
  input wire [KVR_EPOCH_W-1:0] enum_epoch_i;
  input wire [PHASES_PER_DIE-1:0] active_mask_i;  // phases of the configuration in force
  input wire [PHASES_PER_DIE-1:0] live_mask_i;  // phases that own a table entry
  input wire enum_leader_i;
  input wire [MAX_DIES-1:0] enum_members_i;
  input wire enum_commit_busy_i;
  input wire [KVR_NPHASE_W-1:0] enum_active_count_i;
  input wire vloop_all_on_i;
  input wire lock_timed_i;  // leader's timed request point
  input wire link_bus_clear_i;

  // BUS
  input wire rx_valid_i;
  input wire [KVR_FTYPE_W-1:0] rx_type_i;
  // SHARE uses the sender index and the top 15 payload bits only
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [KVR_FID_W-1:0] rx_id_i;
  input wire [KVR_PAYLOAD_W-1:0] rx_payload_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire tx_req_o;
  output wire [KVR_FTYPE_W-1:0] tx_type_o;
  output wire [KVR_FID_W-1:0] tx_id_o;
  output wire [KVR_PAYLOAD_W-1:0] tx_payload_o;
  input wire tx_done_i;

  // OUTPUTS
  output wire [PHASES_PER_DIE-1:0] share_absent_o;  // stage reports code 1023
  output wire [PHASES_PER_DIE*KVR_ISENSE_W-1:0] share_phase_avg_o;
  output signed [KVR_SHARE_ERR_W-1:0] share_err_o;
  output wire [PHASES_PER_DIE*KVR_TRIM_W-1:0] share_trim_o;
  output wire share_heartbeat_o;
  output wire share_shed_req_o;
  output wire [KVR_NPHASE_W-1:0] share_shed_count_o;
  input wire lock_mark_ready_i;
  input wire lock_full_switch_i;
  input wire lock_due_end_i;  // full switch with phases enabled, or the end of the wait
  output wire share_shed_full_o;

  localparam COUNT_W = 3;  // active phases of one die
  localparam ENTRY_W = KVR_CURRENT_SUM_W + COUNT_W;
  localparam WORD_W = ENTRY_W + COUNT_W;  // entry and live count
  localparam LIVE_LSB = KVR_PL_SHARE_LIVE_LSB;
  localparam TOTAL_SUM_W = KVR_CURRENT_SUM_W + KVR_DIE_W;
  localparam TOTAL_COUNT_W = COUNT_W + KVR_DIE_W;
  localparam FRACTION_W = 4;  // share difference in 2^-4 current code
  localparam MEAN_FX_W = KVR_ISENSE_W + FRACTION_W;
  localparam AVG_FX_W = TOTAL_SUM_W + FRACTION_W;
  localparam ERR_DIFF_W = AVG_FX_W + 1;
  localparam LIMIT_W = 13;  // difference limit, just under 256 codes
  localparam STEP_DIFF_W = LIMIT_W + 1;
  localparam GAIN_KI_W = 24;  // GAIN x KI
  localparam GAIN_KI_HALF = GAIN_KI_W / 2;
  localparam PARTIAL_W = LIMIT_W + GAIN_KI_HALF + 1;
  localparam INTEGRAL_PROD_W = LIMIT_W + GAIN_KI_W + 1;
  localparam PROP_PROD_W = STEP_DIFF_W + 9;
  localparam INTEGRAL_SHIFT = 9;  // GAIN x KI / 32 per code and sample
  localparam PROP_SHIFT = 7 - FRACTION_W;  // GAIN x 128 per code
  localparam INTEGRAL_W = INTEGRAL_PROD_W - INTEGRAL_SHIFT + 1;
  localparam ERR_SUM_W = INTEGRAL_W + 1;
  localparam DITHER_W = INTEGRAL_SHIFT;
  localparam SAMPLE_LOG2 = 4;  // error samples come every 16 cycles
  localparam DITHER_COUNT_W = DITHER_W + SAMPLE_LOG2;
  localparam TIMER_W = 24;
  localparam [TIMER_W-1:0] FIRST_LOAD = 24'd2047;  // first SHARE 2,048 cycles into RUN
  localparam [15:0] FIRST_INTERVAL_MIN = 16'd8;
  localparam WINDOW_W = 5;
  localparam [WINDOW_W-1:0] WINDOW_CYCLES = 16;  // one error sample period
  localparam TABLE_DEPTH = 1 << KVR_DIE_W;
  localparam [KVR_DIE_W:0] DIE_LIMIT = MAX_DIES[KVR_DIE_W:0];

  // FRAME AVERAGES, DIE REPORT AND TRIMS
  wire [KVR_CURRENT_SUM_W-1:0] share_report_sum;
  wire [COUNT_W-1:0] share_report_count;
  wire [MEAN_FX_W-1:0] share_report_mean_fx;

  kvr_share_avg #(
      .PHASES_PER_DIE(PHASES_PER_DIE)
  ) u_avg (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .trim_gain_i           (trim_gain_i),
      .trim_limit_i          (trim_limit_i),
      .isense_i              (isense_i),
      .isense_valid_i        (isense_valid_i),
      .dpwm_frame_start_i    (dpwm_frame_start_i),
      .enum_run_i            (enum_run_i),
      .active_mask_i         (active_mask_i),
      .share_absent_o        (share_absent_o),
      .share_phase_avg_o     (share_phase_avg_o),
      .share_trim_o          (share_trim_o),
      .share_report_sum_o    (share_report_sum),
      .share_report_count_o  (share_report_count),
      .share_report_mean_fx_o(share_report_mean_fx)
  );

  // GAINS
  reg [7:0] share_gain_q;  // gains enter the multipliers from a local flop
  reg [15:0] share_ki_q;
  reg [GAIN_KI_W-1:0] share_gain_ki_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_gain_q <= 8'd0;
      share_ki_q <= 16'd0;
      share_gain_ki_q <= {GAIN_KI_W{1'b0}};
    end else begin
      share_gain_q <= share_gain_i;
      share_ki_q <= ki_i;
      share_gain_ki_q <= share_gain_q * share_ki_q;
    end
  end

  // LIVE COUNT
  reg [COUNT_W-1:0] share_live_count;
  integer live_index;

  always @(*) begin
    share_live_count = {COUNT_W{1'b0}};
    for (live_index = 0; live_index < PHASES_PER_DIE; live_index = live_index + 1) begin
      share_live_count = share_live_count + {{(COUNT_W - 1) {1'b0}}, live_mask_i[live_index]};
    end
  end

  // SHARE FRAME
  reg [TIMER_W-1:0] share_timer_q;
  reg share_tx_req_q;
  reg [KVR_FID_W-1:0] share_tx_id_q;
  reg [KVR_PAYLOAD_W-1:0] share_tx_payload_q;
  reg share_heartbeat_q;
  reg [COUNT_W-1:0] share_live_count_q;

  wire share_timer_on = enum_run_i && (share_interval_i != 16'd0);
  wire [TIMER_W-1:0] share_timer_load = {share_interval_i - 16'd1, 8'hff};
  wire [TIMER_W-1:0] share_first_load = (share_interval_i < FIRST_INTERVAL_MIN) ?
      share_timer_load : FIRST_LOAD;
  wire share_timer_fire = share_timer_on && (share_timer_q == {TIMER_W{1'b0}});
  wire share_tx_done = share_tx_req_q && tx_done_i;

  // TIMED START
  // The leader holds its heartbeat for its next timed point, where a clear
  // bus lets the frame start at a known count. The heartbeats of all dies
  // leave at about the same time in every interval, so the wait can span
  // many frames. When the next interval ends first, or once the die no
  // longer leads, the frame goes out untimed at once.
  reg share_wait_q;

  wire share_timed_now = share_wait_q && lock_timed_i && link_bus_clear_i;
  wire share_give_up = share_wait_q && (!enum_leader_i || share_timer_fire);
  wire share_plain = share_timer_fire && !share_tx_req_q && !share_wait_q && !enum_leader_i;
  wire share_send = !share_tx_req_q && (share_timed_now || share_give_up || share_plain);
  wire share_send_timed = share_timed_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_timer_q <= {TIMER_W{1'b0}};
      share_tx_req_q <= 1'b0;
      share_tx_id_q <= {KVR_FID_W{1'b0}};
      share_tx_payload_q <= {KVR_PAYLOAD_W{1'b0}};
      share_heartbeat_q <= 1'b0;
      share_live_count_q <= {COUNT_W{1'b0}};
      share_wait_q <= 1'b0;
    end else begin
      share_heartbeat_q  <= share_tx_done;
      share_live_count_q <= share_live_count;

      // The first request comes early, because the dies' on-times drift
      // apart on their own ADC offsets until the share error starts.
      if (!share_timer_on) begin
        share_timer_q <= share_first_load;
      end else if (share_timer_fire) begin
        share_timer_q <= share_timer_load;
      end else begin
        share_timer_q <= share_timer_q - 1'b1;
      end

      // a request still waiting for the bus swallows the next interval
      if (share_tx_done) begin
        share_tx_req_q <= 1'b0;
      end else if (!enum_run_i) begin
        share_tx_req_q <= 1'b0;
      end else if (share_send) begin
        share_tx_req_q <= 1'b1;
        share_tx_id_q <= {enum_index_i, enum_epoch_i};
        share_tx_payload_q <= {
          share_report_sum,
          share_report_count,
          share_live_count_q,
          share_send_timed,
          {(LIVE_LSB - 1) {1'b0}}
        };
      end

      if (share_send || !enum_run_i) begin
        share_wait_q <= 1'b0;
      end else if (share_timer_fire && !share_tx_req_q) begin
        share_wait_q <= 1'b1;
      end
    end
  end

  // STACK TABLE
  // Entries of dies outside the member map are zeroed by a scan that visits
  // one index a cycle, so the totals lose them through the usual deltas.
  reg [TABLE_DEPTH-1:0] share_reported_q;
  reg [KVR_DIE_W-1:0] share_scan_q;

  wire [TABLE_DEPTH-1:0] share_members = {{(TABLE_DEPTH - MAX_DIES) {1'b0}}, enum_members_i};
  wire [KVR_DIE_W-1:0] share_rx_index = rx_id_i[KVR_FID_W-1:KVR_FID_INDEX_LSB];
  wire share_rx_hit = rx_valid_i && (rx_type_i == KVR_FT_SHARE) &&
      ({1'b0, share_rx_index} < DIE_LIMIT) && share_members[share_rx_index];
  wire [KVR_DIE_W-1:0] share_table_index = share_rx_hit ? share_rx_index : share_scan_q;
  wire [WORD_W-1:0] share_old_word;
  wire share_clear = !share_rx_hit && !share_members[share_scan_q] &&
      (share_old_word != {WORD_W{1'b0}});
  wire share_table_write = share_rx_hit || share_clear;
  wire [ENTRY_W-1:0] share_rx_entry = share_rx_hit ?
      rx_payload_i[KVR_PAYLOAD_W-1:KVR_PAYLOAD_W-ENTRY_W] : {ENTRY_W{1'b0}};
  wire [COUNT_W-1:0] share_rx_live = share_rx_hit ?
      rx_payload_i[LIVE_LSB+:COUNT_W] : {COUNT_W{1'b0}};
  wire [ENTRY_W-1:0] share_old_entry = share_old_word[WORD_W-1:COUNT_W];
  wire [COUNT_W-1:0] share_old_live = share_old_word[COUNT_W-1:0];

  kvr_regfile #(
      .WIDTH (WORD_W),
      .DEPTH (TABLE_DEPTH),
      .ADDR_W(KVR_DIE_W)
  ) u_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .rf_wr_en_i  (share_table_write),
      .rf_wr_addr_i(share_table_index),
      .rf_wr_data_i({share_rx_entry, share_rx_live}),
      .rf_rd_addr_i(share_table_index),
      .rf_rd_data_o(share_old_word)
  );

  // a die counts as reported in the cycle its entry reaches the totals
  reg [TABLE_DEPTH-1:0] share_report_hit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_report_hit_q <= {TABLE_DEPTH{1'b0}};
      share_reported_q <= {TABLE_DEPTH{1'b0}};
      share_scan_q <= {KVR_DIE_W{1'b0}};
    end else begin
      share_report_hit_q <= {{(TABLE_DEPTH - 1) {1'b0}}, share_rx_hit} << share_rx_index;
      share_reported_q <= (share_reported_q | share_report_hit_q) & share_members;
      share_scan_q <= share_scan_q + 1'b1;
    end
  end

  reg share_delta_valid_q;
  reg signed [KVR_CURRENT_SUM_W:0] share_delta_sum_q;
  reg signed [COUNT_W:0] share_delta_count_q;
  reg [TOTAL_SUM_W-1:0] share_total_sum_q;
  reg [TOTAL_COUNT_W-1:0] share_total_count_q;
  reg share_total_dirty_q;
  reg share_own_write_q;
  reg [COUNT_W-1:0] share_own_next_q;
  reg [COUNT_W-1:0] share_own_count_q;  // active count of the own entry in the totals

  wire share_own_write = share_table_write && (share_table_index == enum_index_i);

  // totals follow each table write as new minus old
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_delta_valid_q <= 1'b0;
      share_delta_sum_q   <= {(KVR_CURRENT_SUM_W + 1) {1'b0}};
      share_delta_count_q <= {(COUNT_W + 1) {1'b0}};
      share_total_sum_q   <= {TOTAL_SUM_W{1'b0}};
      share_total_count_q <= {TOTAL_COUNT_W{1'b0}};
    end else begin
      share_delta_valid_q <= share_table_write;
      if (share_table_write) begin
        share_delta_sum_q <= {1'b0, share_rx_entry[ENTRY_W-1:COUNT_W]} -
            {1'b0, share_old_entry[ENTRY_W-1:COUNT_W]};
        share_delta_count_q <= {1'b0, share_rx_entry[COUNT_W-1:0]} -
            {1'b0, share_old_entry[COUNT_W-1:0]};
      end
      if (share_delta_valid_q) begin
        share_total_sum_q <= share_total_sum_q +
            {{(TOTAL_SUM_W - KVR_CURRENT_SUM_W - 1) {share_delta_sum_q[KVR_CURRENT_SUM_W]}},
             share_delta_sum_q};
        share_total_count_q <= share_total_count_q +
            {{(TOTAL_COUNT_W - COUNT_W - 1) {share_delta_count_q[COUNT_W]}}, share_delta_count_q};
      end
    end
  end

  // OWN ENTRY
  // The own count moves in the cycle the own entry reaches the totals, so
  // the totals less the own count are the other dies' phases in every cycle.
  // The index changes only outside RUN, and the table holds no entry at the
  // new index when RUN starts.
  reg [KVR_DIE_W-1:0] share_own_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_own_index_q <= {KVR_DIE_W{1'b0}};
      share_own_write_q <= 1'b0;
      share_own_next_q  <= {COUNT_W{1'b0}};
      share_own_count_q <= {COUNT_W{1'b0}};
    end else begin
      share_own_index_q <= enum_index_i;
      share_own_write_q <= share_own_write;
      if (share_own_write) begin
        share_own_next_q <= share_rx_entry[COUNT_W-1:0];
      end
      if (enum_index_i != share_own_index_q) begin
        share_own_count_q <= {COUNT_W{1'b0}};
      end else if (share_own_write_q) begin
        share_own_count_q <= share_own_next_q;
      end
    end
  end

  // LIVE TOTALS
  reg signed [COUNT_W:0] share_delta_live_q;
  reg signed [1:0] share_delta_dies_q;
  reg [KVR_NPHASE_W-1:0] share_total_live_q;
  reg [KVR_NDIE_W-1:0] share_total_dies_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_delta_live_q <= {(COUNT_W + 1) {1'b0}};
      share_delta_dies_q <= 2'b00;
      share_total_live_q <= {KVR_NPHASE_W{1'b0}};
      share_total_dies_q <= {KVR_NDIE_W{1'b0}};
    end else begin
      if (share_table_write) begin
        share_delta_live_q <= {1'b0, share_rx_live} - {1'b0, share_old_live};
        share_delta_dies_q <= {1'b0, |share_rx_live} - {1'b0, |share_old_live};
      end
      if (share_delta_valid_q) begin
        share_total_live_q <= share_total_live_q +
            {{(KVR_NPHASE_W - COUNT_W - 1) {share_delta_live_q[COUNT_W]}}, share_delta_live_q};
        share_total_dies_q <= share_total_dies_q +
            {{(KVR_NDIE_W - 2) {share_delta_dies_q[1]}}, share_delta_dies_q};
      end
    end
  end

  // SHEDDING
  wire share_table_ready = (share_members != {TABLE_DEPTH{1'b0}}) &&
      ((share_reported_q & share_members) == share_members);

  kvr_share_shed u_shed (
      .clk                (clk),
      .rst_n              (rst_n),
      .shed_drop_i        (shed_drop_i),
      .shed_add_i         (shed_add_i),
      .shed_dwell_i       (shed_dwell_i),
      .dpwm_frame_start_i (dpwm_frame_start_i),
      .enum_run_i         (enum_run_i),
      .enum_leader_i      (enum_leader_i),
      .enum_commit_busy_i (enum_commit_busy_i),
      .enum_active_count_i(enum_active_count_i),
      .vloop_all_on_i     (vloop_all_on_i),
      .share_stack_sum_i  (share_total_sum_q),
      .share_live_total_i (share_total_live_q),
      .share_live_dies_i  (share_total_dies_q),
      .share_table_ready_i(share_table_ready),
      .lock_mark_ready_i  (lock_mark_ready_i),
      .lock_full_switch_i (lock_full_switch_i),
      .lock_due_end_i     (lock_due_end_i),
      .share_shed_req_o   (share_shed_req_o),
      .share_shed_count_o (share_shed_count_o),
      .share_shed_full_o  (share_shed_full_o)
  );

  // STACK AVERAGE
  reg share_stack_valid_q;
  reg [AVG_FX_W-1:0] share_stack_avg_q;

  wire share_stack_busy;
  wire share_stack_done;
  wire [AVG_FX_W-1:0] share_stack_quotient;
  wire share_stack_due = share_total_dirty_q && !share_stack_busy;
  wire share_stack_start = share_stack_due && (share_total_count_q != {TOTAL_COUNT_W{1'b0}});

  kvr_div #(
      .DIVIDEND_W(AVG_FX_W),
      .DIVISOR_W (TOTAL_COUNT_W)
  ) u_stack_div (
      .clk           (clk),
      .rst_n         (rst_n),
      .div_start_i   (share_stack_start),
      .div_dividend_i({share_total_sum_q, {FRACTION_W{1'b0}}}),
      .div_divisor_i (share_total_count_q),
      .div_busy_o    (share_stack_busy),
      .div_done_o    (share_stack_done),
      .div_quotient_o(share_stack_quotient)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_total_dirty_q <= 1'b0;
      share_stack_valid_q <= 1'b0;
      share_stack_avg_q   <= {AVG_FX_W{1'b0}};
    end else begin
      if (share_delta_valid_q) begin
        share_total_dirty_q <= 1'b1;
      end else if (share_stack_due) begin
        share_total_dirty_q <= 1'b0;
      end

      // a stale quotient is dropped when the totals moved during the divide
      if (share_stack_due && !share_stack_start) begin
        share_stack_valid_q <= 1'b0;
      end else if (share_stack_done) begin
        share_stack_avg_q   <= share_stack_quotient;
        share_stack_valid_q <= !share_total_dirty_q && !share_delta_valid_q;
      end
    end
  end

  // SHARE DIFFERENCE
  // The die's own mean of the latest frame is set against the stack average
  // of the table at every error sample. Only the stack average is as old as
  // the SHARE frames, and it moves with the load alone when the dies differ.
  reg signed [ERR_DIFF_W-1:0] share_diff_s1;
  reg signed [LIMIT_W-1:0] share_diff_s2;
  reg share_on_s1;
  reg share_on_s2;
  reg share_keep_s1;  // off for all-on alone
  reg share_keep_s2;

  wire share_others_active = share_total_count_q > {{(TOTAL_COUNT_W - COUNT_W) {1'b0}},
                                                    share_own_count_q};
  wire share_diff_high = !share_diff_s1[ERR_DIFF_W-1] && (|share_diff_s1[ERR_DIFF_W-2:LIMIT_W-1]);
  wire share_diff_low = share_diff_s1[ERR_DIFF_W-1] && !(&share_diff_s1[ERR_DIFF_W-2:LIMIT_W-1]);
  wire share_ready = enum_run_i && (|active_mask_i) && share_stack_valid_q && share_others_active &&
      (share_report_count != {COUNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_diff_s1 <= {ERR_DIFF_W{1'b0}};
      share_diff_s2 <= {LIMIT_W{1'b0}};
      share_on_s1   <= 1'b0;
      share_on_s2   <= 1'b0;
      share_keep_s1 <= 1'b0;
      share_keep_s2 <= 1'b0;
    end else begin
      share_diff_s1 <= $signed(
          {1'b0, share_stack_avg_q}
      ) - $signed(
          {{(ERR_DIFF_W - MEAN_FX_W) {1'b0}}, share_report_mean_fx}
      );
      share_on_s1 <= share_ready && !vloop_all_on_i;
      share_keep_s1 <= share_ready && vloop_all_on_i;

      if (share_diff_high) begin
        share_diff_s2 <= {1'b0, {(LIMIT_W - 1) {1'b1}}};
      end else if (share_diff_low) begin
        share_diff_s2 <= {1'b1, {(LIMIT_W - 2) {1'b0}}, 1'b1};
      end else begin
        share_diff_s2 <= share_diff_s1[LIMIT_W-1:0];
      end
      share_on_s2 <= share_on_s1 && enum_run_i;
      share_keep_s2 <= share_keep_s1 && enum_run_i;
    end
  end

  // PROPORTIONAL STEP
  // The voltage loop only integrates the share error, so the proportional
  // term reaches the integrator as the change of the difference, once for
  // one error sample. A change that comes while a step is applied waits
  // for the next window. All-on keeps the applied difference, because the
  // voltage loop's integrator holds through all-on with the steps already
  // sent, and sending the whole difference again would count it twice.
  reg signed [LIMIT_W-1:0] share_applied_q;
  reg signed [STEP_DIFF_W-1:0] share_step_q;
  reg [WINDOW_W-1:0] share_window_q;
  reg signed [PARTIAL_W-1:0] share_integral_low_s3;
  reg signed [PARTIAL_W-1:0] share_integral_high_s3;
  reg share_on_s3;

  wire share_window_open = share_window_q != {WINDOW_W{1'b0}};
  wire share_step_due = share_on_s2 && !share_window_open && (share_diff_s2 != share_applied_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_applied_q <= {LIMIT_W{1'b0}};
      share_step_q <= {STEP_DIFF_W{1'b0}};
      share_window_q <= {WINDOW_W{1'b0}};
      share_integral_low_s3 <= {PARTIAL_W{1'b0}};
      share_integral_high_s3 <= {PARTIAL_W{1'b0}};
      share_on_s3 <= 1'b0;
    end else begin
      // GAIN x KI is 24 bits wide, so the product is taken as two halves
      share_integral_low_s3 <= share_diff_s2 * $signed({1'b0, share_gain_ki_q[GAIN_KI_HALF-1:0]});
      share_integral_high_s3 <= share_diff_s2 *
          $signed({1'b0, share_gain_ki_q[GAIN_KI_W-1:GAIN_KI_HALF]});
      share_on_s3 <= share_on_s2 && enum_run_i;

      if (!share_on_s2) begin
        if (!share_keep_s2) begin
          share_applied_q <= {LIMIT_W{1'b0}};
        end
        share_window_q <= {WINDOW_W{1'b0}};
      end else if (share_step_due) begin
        share_step_q <= {share_diff_s2[LIMIT_W-1], share_diff_s2} -
            {share_applied_q[LIMIT_W-1], share_applied_q};
        share_applied_q <= share_diff_s2;
        share_window_q <= WINDOW_CYCLES;
      end else if (share_window_open) begin
        share_window_q <= share_window_q - 1'b1;
      end
    end
  end

  // INTEGRAL TERM AND SUM
  // The integral gain is a fraction of an integrator LSB. A dither that
  // steps once an error sample and visits every value in 128 samples makes
  // the applied mean exact, where a plain shift would leave a dead band.
  reg [DITHER_COUNT_W-1:0] share_dither_count_q;
  reg signed [INTEGRAL_W-1:0] share_integral_s4;
  reg signed [PROP_PROD_W-1:0] share_prop_s4;
  reg share_on_s4;
  reg signed [ERR_SUM_W-1:0] share_sum_s5;
  reg share_on_s5;
  reg signed [KVR_SHARE_ERR_W-1:0] share_err_q;

  reg [DITHER_W-1:0] share_dither;
  integer bit_index;

  always @(*) begin
    for (bit_index = 0; bit_index < DITHER_W; bit_index = bit_index + 1) begin
      share_dither[bit_index] = share_dither_count_q[DITHER_COUNT_W-1-bit_index];
    end
  end

  // the low bits fall to the shift after the dither is added
  wire signed [INTEGRAL_PROD_W:0] share_integral_low_wide = {
    {(INTEGRAL_PROD_W - PARTIAL_W + 1) {share_integral_low_s3[PARTIAL_W-1]}},
    share_integral_low_s3
  };
  wire signed [INTEGRAL_PROD_W:0] share_integral_high_wide = {
    {(INTEGRAL_PROD_W - PARTIAL_W - GAIN_KI_HALF + 1) {share_integral_high_s3[PARTIAL_W-1]}},
    share_integral_high_s3,
    {GAIN_KI_HALF{1'b0}}
  };
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [INTEGRAL_PROD_W:0] share_integral_dithered = share_integral_high_wide +
      share_integral_low_wide + $signed(
      {{(INTEGRAL_PROD_W - DITHER_W + 1) {1'b0}}, share_dither}
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ERR_SUM_W-1:0] share_prop_wide = {
    {(ERR_SUM_W - PROP_PROD_W - PROP_SHIFT) {share_prop_s4[PROP_PROD_W-1]}},
    share_prop_s4,
    {PROP_SHIFT{1'b0}}
  };
  wire signed [ERR_SUM_W-1:0] share_integral_wide = {
    share_integral_s4[INTEGRAL_W-1], share_integral_s4
  };
  wire share_err_high = !share_sum_s5[ERR_SUM_W-1] &&
      (|share_sum_s5[ERR_SUM_W-2:KVR_SHARE_ERR_W-1]);
  wire share_err_low = share_sum_s5[ERR_SUM_W-1] && !(&share_sum_s5[ERR_SUM_W-2:KVR_SHARE_ERR_W-1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_dither_count_q <= {DITHER_COUNT_W{1'b0}};
      share_integral_s4 <= {INTEGRAL_W{1'b0}};
      share_prop_s4 <= {PROP_PROD_W{1'b0}};
      share_on_s4 <= 1'b0;
      share_sum_s5 <= {ERR_SUM_W{1'b0}};
      share_on_s5 <= 1'b0;
      share_err_q <= {KVR_SHARE_ERR_W{1'b0}};
    end else begin
      share_dither_count_q <= share_dither_count_q + 1'b1;

      share_integral_s4 <= share_integral_dithered[INTEGRAL_PROD_W:INTEGRAL_SHIFT];
      if (share_window_open) begin
        share_prop_s4 <= share_step_q * $signed({1'b0, share_gain_q});
      end else begin
        share_prop_s4 <= {PROP_PROD_W{1'b0}};
      end
      share_on_s4  <= share_on_s3 && enum_run_i;

      share_sum_s5 <= share_integral_wide + share_prop_wide;
      share_on_s5  <= share_on_s4 && enum_run_i;

      if (!(share_on_s5 && enum_run_i)) begin
        share_err_q <= {KVR_SHARE_ERR_W{1'b0}};
      end else if (share_err_high) begin
        share_err_q <= {1'b0, {(KVR_SHARE_ERR_W - 1) {1'b1}}};
      end else if (share_err_low) begin
        share_err_q <= {1'b1, {(KVR_SHARE_ERR_W - 1) {1'b0}}};
      end else begin
        share_err_q <= share_sum_s5[KVR_SHARE_ERR_W-1:0];
      end
    end
  end

  // OUTPUTS
  assign tx_req_o = share_tx_req_q;
  assign tx_type_o = KVR_FT_SHARE;
  assign tx_id_o = share_tx_id_q;
  assign tx_payload_o = share_tx_payload_q;
  assign share_err_o = share_err_q;
  assign share_heartbeat_o = share_heartbeat_q;

endmodule
