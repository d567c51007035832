// Unit testbench of the lock unit: leader, follower, compensator, fallback and set switching.
module tb_lock;
  parameter PHASES_PER_DIE = 4;
  parameter DIES = 1;  // dies on the line, 2 or 3 in the merge scenario

  localparam TIME_W = 18;
  localparam SLOT_W = 5;
  localparam NPHASE_W = 6;
  localparam SETTLE = 32;  // cycles from a change to a ready offset set
  localparam [TIME_W-1:0] PERIOD_DEFAULT = 18'h21340;  // 531.25
  localparam [TIME_W-1:0] PERIOD_MIN = 18'h11b55;  // 283.33
  localparam [TIME_W-1:0] PERIOD_MAX = 18'h2c455;  // 708.33
  localparam longint HALF = 1000000;  // half clock period, so one unit is one ppm
  localparam int LINE_DELAY = 5;  // cycles
  localparam longint MAX_CYCLES = 2400000;
  localparam int CHECK_PERIODS = 2000;
  localparam real TARGET_COUNTS = 3.0;

  // RUN SETTINGS
  typedef enum int {
    LEADER,
    FOLLOWER,
    COMPENSATOR,
    LOSS,
    MERGE,
    PERIOD_WRITES,
    COMMIT,
    ACQUIRE,
    HEARTBEAT,
    RELOCK,
    MARK,
    MARK_FOLLOW,
    COMMIT_LATE,
    MARK_NARROW,
    ALIGN,
    UNKNOWN
  } scenario_e;

  string scenario_name;
  scenario_e scenario;
  int ppm;  // leader clock slower than the follower's by this much
  int log2_m_setting;
  int log2_m_write;  // LOG2_M written through the register file
  int loss_count_setting;

  // Called by every initial block that needs the settings at time 0, because
  // the order of initial blocks is not defined.
  function automatic void read_settings();
    if (!$value$plusargs("scenario=%s", scenario_name)) scenario_name = "";
    case (scenario_name)
      "leader": scenario = LEADER;
      "follower": scenario = FOLLOWER;
      "compensator": scenario = COMPENSATOR;
      "loss": scenario = LOSS;
      "merge": scenario = MERGE;
      "period_writes": scenario = PERIOD_WRITES;
      "commit": scenario = COMMIT;
      "acquire": scenario = ACQUIRE;
      "heartbeat": scenario = HEARTBEAT;
      "relock": scenario = RELOCK;
      "mark": scenario = MARK;
      "mark_follow": scenario = MARK_FOLLOW;
      "commit_late": scenario = COMMIT_LATE;
      "mark_narrow": scenario = MARK_NARROW;
      "align": scenario = ALIGN;
      default: scenario = UNKNOWN;
    endcase
    if (!$value$plusargs("ppm=%d", ppm)) ppm = 200;
    if (!$value$plusargs("log2_m=%d", log2_m_setting)) log2_m_setting = 4;
    if (!$value$plusargs("loss_count=%d", loss_count_setting)) loss_count_setting = 2;
  endfunction

  // CLOCKS
  logic   clk;
  logic   lead_clk;
  longint lead_half;

  initial begin
    clk = 1'b0;
    forever #(HALF) clk = ~clk;
  end

  initial begin
    read_settings();
    lead_half = HALF + ppm;
    lead_clk  = 1'b0;
    forever #(lead_half) lead_clk = ~lead_clk;
  end

  // DIE 0 SETTINGS AND STACK
  logic rst_n;
  logic [TIME_W-1:0] period;
  logic [7:0] sync_width;
  logic [7:0] capture_window;
  logic [7:0] max_slew;
  logic [3:0] log2_m;
  logic [3:0] loss_count;
  logic [7:0] zero_bin;
  logic [7:0] fallback_bin;
  logic [7:0] blackout;
  logic leader;
  logic sync_en;
  logic [NPHASE_W-1:0] phases;
  logic [PHASES_PER_DIE*SLOT_W-1:0] slots;
  logic [PHASES_PER_DIE-1:0] slot_valid;
  logic switch_armed;
  logic [NPHASE_W-1:0] next_phases;
  logic [PHASES_PER_DIE*SLOT_W-1:0] next_slots;
  logic [PHASES_PER_DIE-1:0] next_valid;
  logic next_ready;
  logic seq_late;  // the switch came before the pending configuration was ready
  logic acquire;
  logic [2:0] leader_index;
  bit channels_on;  // the timebase's channels switch on the lock's slots
  logic frame_align;
  logic [NPHASE_W-1:0] full_phases;
  logic [PHASES_PER_DIE*SLOT_W-1:0] full_slots;
  logic [PHASES_PER_DIE-1:0] full_valid;
  logic full_held;
  logic share_full;
  logic shed_held;  // a pending shed commit that no full switch overrode
  logic exchange;
  wire mark_ready;
  wire full_switch;
  wire lock_hold;
  wire due_end;

  wire frame_start;
  wire [9:0] frame_count;
  wire cfg_switch = switch_armed && frame_start;
  wire seq_move = frame_start && next_ready && (switch_armed || seq_late);
  wire sync_line;
  wire sync_sync;
  wire sync_pull;
  wire [TIME_W-1:0] lock_period;
  wire signed [9:0] lock_adjust;
  wire lock_adjust_valid;
  wire [PHASES_PER_DIE*TIME_W-1:0] lock_offset;
  wire [PHASES_PER_DIE-1:0] lock_slot_valid;
  wire lock_load;
  wire [9:0] lock_load_count;
  wire lock_locked;
  wire lock_fallback;
  wire signed [TIME_W-1:0] lock_trim;
  wire lock_timed;
  wire [2*PHASES_PER_DIE-1:0] pwm;
  logic data_stamp;
  logic data_quiet;
  logic rx_valid;
  logic rx_timed;

  int errors;
  int checks;
  longint edge_count;

  kvr_lock #(
      .PHASES_PER_DIE(PHASES_PER_DIE)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .period_i             (period),
      .sync_width_i         (sync_width),
      .line_delay_i         (8'(LINE_DELAY)),
      .capture_window_i     (capture_window),
      .max_slew_i           (max_slew),
      .log2_m_i             (log2_m),
      .loss_count_i         (loss_count),
      .zero_bin_i           (zero_bin),
      .fallback_bin_i       (fallback_bin),
      .blackout_i           (blackout),
      .enum_leader_i        (leader),
      .enum_sync_en_i       (sync_en),
      .enum_phases_i        (phases),
      .enum_cfg_switch_i    (cfg_switch),
      .enum_acquire_i       (acquire),
      .enum_leader_index_i  (leader_index),
      .seq_slot_i           (slots),
      .seq_slot_valid_i     (slot_valid),
      .seq_next_phases_i    (next_phases),
      .seq_next_slot_i      (next_slots),
      .seq_next_slot_valid_i(next_valid),
      .seq_next_ready_i     (next_ready),
      .seq_move_i           (seq_move),
      .seq_full_phases_i    (full_phases),
      .seq_full_slot_i      (full_slots),
      .seq_full_slot_valid_i(full_valid),
      .seq_full_held_i      (full_held),
      .share_full_i         (share_full),
      .enum_shed_held_i     (shed_held),
      .enum_exchange_i      (exchange),
      .dpwm_frame_start_i   (frame_start),
      .dpwm_frame_count_i   (frame_count),
      .sync_sync_i          (sync_sync),
      .sync_pull_o          (sync_pull),
      .link_rx_sync_i       (data_stamp),
      .link_rx_quiet_i      (data_quiet),
      .rx_valid_i           (rx_valid),
      .rx_type_i            (4'd12),
      .rx_timed_i           (rx_timed),
      .rx_own_i             (1'b0),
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
      .lock_mark_ready_o    (mark_ready),
      .lock_full_switch_o   (full_switch),
      .lock_hold_o          (lock_hold),
      .lock_due_end_o       (due_end)
  );

  // The real timebase reads the period and the adjustments as it will on the die.
  kvr_dpwm #(
      .PHASES_PER_DIE(PHASES_PER_DIE),
      .DITHER_BITS   (0)
  ) u_timebase (
      .clk                (clk),
      .rst_n              (rst_n),
      .lock_period_i      (lock_period),
      .lock_adjust_i      (lock_adjust),
      .lock_adjust_valid_i(lock_adjust_valid),
      .enum_frame_align_i (frame_align),
      .lock_load_i        (lock_load),
      .lock_load_count_i  (lock_load_count),
      .dpwm_frame_start_o (frame_start),
      .dpwm_frame_count_o (frame_count),
      .lock_offset_i      (lock_offset),
      .vloop_ontime_s4_i  (18'h00a00),
      .share_trim_i       ('0),
      .charge_ontime_i    ('0),
      .min_on_i           (8'd0),
      .min_off_i          (8'd0),
      .ch_enable_i        (channels_on ? lock_slot_valid : '0),
      .ch_charge_i        ('0),
      .ch_force_on_i      ('0),
      .ch_force_low_i     ('0),
      .ch_force_tri_i     ('0),
      .ch_cut_i           ('0),
      .pwm_o              (pwm),
      .dpwm_high_o        (),
      .dpwm_ontime_s5_o   ()
  );

  kvr_sync u_line_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .sync_d_i(sync_line),
      .sync_q_o(sync_sync)
  );

  tb_lock_model m0 (
      .clk              (clk),
      .rst_n            (rst_n),
      .line_delay       (8'(LINE_DELAY)),
      .capture_window   (capture_window),
      .blackout         (blackout),
      .max_slew         (max_slew),
      .log2_m           (log2_m),
      .loss_count       (loss_count),
      .zero_bin         (zero_bin),
      .fallback_bin     (fallback_bin),
      .sync_width       (sync_width),
      .period_force     (period),
      .leader           (leader),
      .sync_en          (sync_en),
      .cfg_switch       (cfg_switch),
      .leader_index     (leader_index),
      .frame_start      (frame_start),
      .frame_count      (frame_count),
      .sync_sync        (sync_sync),
      .lock_adjust      (lock_adjust),
      .lock_adjust_valid(lock_adjust_valid),
      .lock_trim        (lock_trim),
      .lock_period      (lock_period),
      .lock_fallback    (lock_fallback),
      .lock_locked      (lock_locked),
      .data_sync        (data_stamp),
      .data_quiet       (data_quiet),
      .rx_valid         (rx_valid),
      .rx_type          (4'd12),
      .rx_timed         (rx_timed),
      .rx_own           (1'b0),
      .lock_timed       (lock_timed)
  );

  // STAND-IN LEADER
  // A timebase with the fraction accumulator and a SYNC pull flop in its own
  // clock, as the leader die has.
  bit lead_run;
  bit lead_on;
  int lead_count;
  int lead_length;
  int lead_fraction;
  int lead_left;
  logic lead_pull;
  longint lead_starts[$];
  int lead_mark_width;  // width of the next pulse when not 0
  longint lead_mark_at;  // time of the frame start of the last marked pulse
  int lead_extra_at;  // count of a second plain pulse in the frame when not 0

  always @(posedge lead_clk) begin
    if (!lead_run) begin
      lead_count <= 0;
      lead_pull <= 1'b0;
      lead_left <= 0;
      lead_fraction <= 0;
    end else begin
      if (lead_count == 0) begin
        int sum;
        sum = lead_fraction + int'(period[7:0]);
        lead_length = int'(period[TIME_W-1:8]) + (sum >> 8);
        lead_fraction <= sum & 255;
        lead_starts.push_back($time - 2 * lead_half);
        if (lead_starts.size() > 4) void'(lead_starts.pop_front());
        lead_left <= (lead_mark_width != 0) ? lead_mark_width : int'(sync_width);
        lead_pull <= lead_on && (sync_width != 0);
        if (lead_mark_width != 0) lead_mark_at = $time - 2 * lead_half;
        lead_mark_width = 0;
      end else if (lead_extra_at != 0 && lead_count == lead_extra_at) begin
        lead_left <= int'(sync_width);
        lead_pull <= lead_on && (sync_width != 0);
        lead_extra_at = 0;
      end else if (lead_left != 0) begin
        lead_left <= lead_left - 1;
        lead_pull <= lead_pull && (lead_left != 1);
      end
      lead_count <= (lead_count + 1 >= lead_length) ? 0 : lead_count + 1;
    end
  end

  // SYNC LINE
  // Every pull reaches the line LINE_DELAY cycles later. The line is low
  // while any die pulls.
  logic lead_pull_line;
  logic dut_pull_line;
  logic [DIES-1:0] die_pull_line;
  wire [DIES-1:0] die_pull;

  assign die_pull[0] = 1'b0;

  initial begin
    lead_pull_line = 1'b0;
    dut_pull_line  = 1'b0;
    die_pull_line  = '0;
  end

  // Each change of the leader's pull is carried on its own, so a pulse
  // shorter than the line delay reaches the line whole in both simulators.
  always @(lead_pull) begin
    automatic logic pull_now = lead_pull;
    fork
      begin
        #(2 * HALF * LINE_DELAY);
        lead_pull_line <= pull_now;
      end
    join_none
  end
  always @(sync_pull) dut_pull_line <= #(2 * HALF * LINE_DELAY) sync_pull;

  bit sync_stuck_low;
  bit sync_stuck_high;

  assign sync_line = sync_stuck_high || !(sync_stuck_low || lead_pull_line || dut_pull_line ||
      |die_pull_line);

  // STAND-IN HEARTBEATS
  // The leader's SHARE request rises in the cycle after count TIMED_COUNT
  // and its start bit pull one cycle later, as on the die. Every fourth
  // heartbeat starts right after another frame, as a delayed one does, and
  // every fifth goes out without the timed bit.
  localparam int TIMED_COUNT = 128;
  localparam int BEAT_CYCLES = 32768;
  localparam int BIT_CYCLES = 24;
  localparam int FRAME_BITS = 48;

  bit beat_on;
  int beat_timer;
  bit beat_due;
  int beats_sent;
  longint lead_edges;
  longint beat_pull_edge;
  longint beat_tail_edge;
  bit beat_timed[$];
  logic lead_data_pull;
  logic data_pull_line;
  wire data_line;
  wire data_sync;

  always @(posedge lead_clk) begin
    lead_edges <= lead_edges + 1;
    if (!beat_on) begin
      beat_timer <= 0;
      beat_due <= 1'b0;
      beat_pull_edge <= -100;
      beat_tail_edge <= -100;
      lead_data_pull <= 1'b0;
    end else begin
      beat_timer <= (beat_timer + 1 >= BEAT_CYCLES) ? 0 : beat_timer + 1;
      if (beat_timer + 1 >= BEAT_CYCLES) beat_due <= 1'b1;
      if (beat_due && lead_count == TIMED_COUNT) begin
        beat_due <= 1'b0;
        beats_sent <= beats_sent + 1;
        if (beats_sent % 4 == 3) begin
          beat_tail_edge <= lead_edges + 2;
          beat_pull_edge <= lead_edges + 2 + 4 * BIT_CYCLES;
        end else begin
          beat_pull_edge <= lead_edges + 2;
        end
        beat_timed.push_back(beats_sent % 5 != 4);
      end
      lead_data_pull <= (lead_edges >= beat_pull_edge &&
                         lead_edges < beat_pull_edge + BIT_CYCLES / 2) ||
          (lead_edges >= beat_tail_edge && lead_edges < beat_tail_edge + BIT_CYCLES);
    end
  end

  initial data_pull_line = 1'b0;
  always @(lead_data_pull) data_pull_line <= #(2 * HALF * LINE_DELAY) lead_data_pull;
  assign data_line = !data_pull_line;

  kvr_sync u_data_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .sync_d_i(data_line),
      .sync_q_o(data_sync)
  );

  // STAND-IN RECEIVER
  // A start fall after two bit times of recessive line is stamped one cycle
  // later with the six-bit-time quiet flag, and the frame is delivered a
  // frame length after its start.
  int data_high;
  logic data_before;
  longint deliver_edge;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_high <= 0;
      data_before <= 1'b1;
      data_stamp <= 1'b0;
      data_quiet <= 1'b0;
      rx_valid <= 1'b0;
      rx_timed <= 1'b0;
      deliver_edge <= -1;
    end else begin
      data_before <= data_sync;
      if (!data_sync) data_high <= 0;
      else if (data_high < 7 * BIT_CYCLES) data_high <= data_high + 1;
      data_stamp <= data_before && !data_sync && data_high >= 2 * BIT_CYCLES;
      data_quiet <= data_high >= 6 * BIT_CYCLES;
      if (data_stamp) deliver_edge <= edge_count + FRAME_BITS * BIT_CYCLES;
      rx_valid <= edge_count == deliver_edge;
      if (edge_count == deliver_edge)
        rx_timed <= beat_timed.size() > 0 ? beat_timed.pop_front() : 1'b0;
    end
  end

  // OTHER DIES
  // Further followers with their own clocks for the merged fallback pulse.
  logic [DIES-1:0] die_rst_n;
  longint die_start[DIES];
  int die_errors[DIES];
  localparam longint DIE_PPM[3] = '{0, 150, -250};

  genvar die;
  generate
    for (die = 1; die < DIES; die = die + 1) begin : g_die
      logic die_clk;
      wire die_frame_start;
      wire [9:0] die_frame_count;
      wire die_sync_sync;
      wire [TIME_W-1:0] die_period;
      wire signed [9:0] die_adjust;
      wire die_adjust_valid;
      wire [PHASES_PER_DIE*TIME_W-1:0] die_offset;
      wire die_load;
      wire [9:0] die_load_count;
      wire die_locked;
      wire die_fallback;
      wire signed [TIME_W-1:0] die_trim;

      initial begin
        die_clk = 1'b0;
        forever #(HALF + DIE_PPM[die]) die_clk = ~die_clk;
      end

      always @(die_pull[die]) die_pull_line[die] <= #(2 * HALF * LINE_DELAY) die_pull[die];

      int die_cycles;

      always @(posedge die_clk) begin
        if (die_frame_start) die_start[die] = $time - 2 * (HALF + DIE_PPM[die]);
        die_cycles = die_rst_n[die] ? die_cycles + 1 : 0;
        u_model.check_enable = die_cycles > 4;
        die_errors[die] = u_model.errors;
      end

      kvr_lock #(
          .PHASES_PER_DIE(PHASES_PER_DIE)
      ) u_lock (
          .clk                  (die_clk),
          .rst_n                (die_rst_n[die]),
          .period_i             (period),
          .sync_width_i         (sync_width),
          .line_delay_i         (8'(LINE_DELAY)),
          .capture_window_i     (capture_window),
          .max_slew_i           (max_slew),
          .log2_m_i             (log2_m),
          .loss_count_i         (loss_count),
          .zero_bin_i           (zero_bin),
          .fallback_bin_i       (fallback_bin),
          .blackout_i           (blackout),
          .enum_leader_i        (1'b0),
          .enum_sync_en_i       (sync_en),
          .enum_phases_i        (phases),
          .enum_cfg_switch_i    (1'b0),
          .enum_acquire_i       (1'b0),
          .enum_leader_index_i  (3'd0),
          .seq_slot_i           (slots),
          .seq_slot_valid_i     (slot_valid),
          .seq_next_phases_i    (phases),
          .seq_next_slot_i      (slots),
          .seq_next_slot_valid_i(slot_valid),
          .seq_next_ready_i     (1'b0),
          .seq_move_i           (1'b0),
          .seq_full_phases_i    ('0),
          .seq_full_slot_i      ('0),
          .seq_full_slot_valid_i('0),
          .seq_full_held_i      (1'b0),
          .share_full_i         (1'b0),
          .enum_shed_held_i     (1'b0),
          .enum_exchange_i      (1'b0),
          .dpwm_frame_start_i   (die_frame_start),
          .dpwm_frame_count_i   (die_frame_count),
          .sync_sync_i          (die_sync_sync),
          .sync_pull_o          (die_pull[die]),
          .link_rx_sync_i       (1'b0),
          .link_rx_quiet_i      (1'b0),
          .rx_valid_i           (1'b0),
          .rx_type_i            (4'd0),
          .rx_timed_i           (1'b0),
          .rx_own_i             (1'b0),
          .lock_period_o        (die_period),
          .lock_adjust_o        (die_adjust),
          .lock_adjust_valid_o  (die_adjust_valid),
          .lock_offset_o        (die_offset),
          .lock_slot_valid_o    (),
          .lock_load_o          (die_load),
          .lock_load_count_o    (die_load_count),
          .lock_locked_o        (die_locked),
          .lock_fallback_o      (die_fallback),
          .lock_trim_o          (die_trim),
          .lock_timed_o         (),
          .lock_mark_ready_o    (),
          .lock_full_switch_o   (),
          .lock_hold_o          (),
          .lock_due_end_o       ()
      );

      kvr_dpwm #(
          .PHASES_PER_DIE(PHASES_PER_DIE),
          .DITHER_BITS   (0)
      ) u_timebase (
          .clk                (die_clk),
          .rst_n              (die_rst_n[die]),
          .lock_period_i      (die_period),
          .lock_adjust_i      (die_adjust),
          .lock_adjust_valid_i(die_adjust_valid),
          .enum_frame_align_i (1'b0),
          .lock_load_i        (die_load),
          .lock_load_count_i  (die_load_count),
          .dpwm_frame_start_o (die_frame_start),
          .dpwm_frame_count_o (die_frame_count),
          .lock_offset_i      (die_offset),
          .vloop_ontime_s4_i  ('0),
          .share_trim_i       ('0),
          .charge_ontime_i    ('0),
          .min_on_i           (8'd0),
          .min_off_i          (8'd0),
          .ch_enable_i        ('0),
          .ch_charge_i        ('0),
          .ch_force_on_i      ('0),
          .ch_force_low_i     ('0),
          .ch_force_tri_i     ('0),
          .ch_cut_i           ('0),
          .pwm_o              (),
          .dpwm_high_o        (),
          .dpwm_ontime_s5_o   ()
      );

      kvr_sync u_line_sync (
          .clk     (die_clk),
          .rst_n   (die_rst_n[die]),
          .sync_d_i(sync_line),
          .sync_q_o(die_sync_sync)
      );

      tb_lock_model u_model (
          .clk              (die_clk),
          .rst_n            (die_rst_n[die]),
          .line_delay       (8'(LINE_DELAY)),
          .capture_window   (capture_window),
          .blackout         (blackout),
          .max_slew         (max_slew),
          .log2_m           (log2_m),
          .loss_count       (loss_count),
          .zero_bin         (zero_bin),
          .fallback_bin     (fallback_bin),
          .sync_width       (sync_width),
          .period_force     (period),
          .leader           (1'b0),
          .sync_en          (sync_en),
          .cfg_switch       (1'b0),
          .leader_index     (3'd0),
          .frame_start      (die_frame_start),
          .frame_count      (die_frame_count),
          .sync_sync        (die_sync_sync),
          .lock_adjust      (die_adjust),
          .lock_adjust_valid(die_adjust_valid),
          .lock_trim        (die_trim),
          .lock_period      (die_period),
          .lock_fallback    (die_fallback),
          .lock_locked      (die_locked),
          .data_sync        (1'b0),
          .data_quiet       (1'b0),
          .rx_valid         (1'b0),
          .rx_type          (4'd0),
          .rx_timed         (1'b0),
          .rx_own           (1'b0),
          .lock_timed       (1'b0)
      );
    end
  endgenerate

  // WATCHDOG AND FRAME TIMES
  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    if (edge_count > MAX_CYCLES) begin
      $display("TEST FAILED: cycle watchdog");
      $finish;
    end
    if (frame_start) die_start[0] = $time - 2 * HALF;
  end

  // REFERENCE MODEL OF THE OFFSETS
  function automatic logic [TIME_W-1:0] expected_offset(input logic [TIME_W-1:0] t, input int n,
                                                        input int slot, input bit valid);
    return TIME_W'(kvr_lock_tlm_pkg::slot_offset(longint'(t), n, slot, valid));
  endfunction

  function automatic logic [PHASES_PER_DIE*TIME_W-1:0] expected_set(
      input logic [TIME_W-1:0] t, input int n, input logic [PHASES_PER_DIE*SLOT_W-1:0] s,
      input logic [PHASES_PER_DIE-1:0] v);
    logic [PHASES_PER_DIE*TIME_W-1:0] set;
    for (int phase = 0; phase < PHASES_PER_DIE; phase++)
    set[phase*TIME_W+:TIME_W] = expected_offset(t, n, s[phase*SLOT_W+:SLOT_W], v[phase]);
    return set;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors < 30) $display("ERROR %0t: %s", $time, what);
  endtask

  // LOCK REGISTER
  // With +log2_m_write=L the setting goes through the register file as
  // software writes it, and the unit takes LOG2_M from the register's pins.
  // The interface refuses LOG2_M below 2, and a refused field keeps its value.
  localparam logic [11:0] LOCK_ADDR = 12'h034;
  localparam logic [31:0] LOCK_RESET = 32'h1008_2024;
  localparam int LOG2_M_MIN = 2;

  logic regs_rst_n;
  logic regs_sel;
  logic regs_enable;
  logic regs_write;
  logic [31:0] regs_wdata;
  wire [31:0] regs_rdata;
  wire regs_ready;
  wire regs_error;
  wire [31:0] regs_lock;

  kvr_regs u_regs (
      .clk               (clk),
      .rst_n             (regs_rst_n),
      .paddr             (LOCK_ADDR),
      .psel              (regs_sel),
      .penable           (regs_enable),
      .pwrite            (regs_write),
      .pwdata            (regs_wdata),
      .prdata            (regs_rdata),
      .pready            (regs_ready),
      .pslverr           (regs_error),
      .regs_ctrl_o       (),
      .regs_period_o     (),
      .regs_min_time_o   (),
      .regs_kp_o         (),
      .regs_ki_o         (),
      .regs_kd_o         (),
      .regs_step_window_o(),
      .regs_step_ctrl_o  (),
      .regs_softstart_o  (),
      .regs_share_o      (),
      .regs_shed_o       (),
      .regs_bus_o        (),
      .regs_lock_o       (regs_lock),
      .regs_lock_bin_o   (),
      .regs_charge_o     (),
      .regs_charge_time_o(),
      .regs_prot_o       (),
      .regs_prot_count_o (),
      .regs_shed_dwell_o (),
      .regs_fault_clear_o(),
      .status_i          (32'd0),
      .stack_i           (32'd0),
      .frame_num_i       (32'd0),
      .slots_i           (32'd0),
      .fault_i           (7'd0),
      .ontime_i          (32'd0),
      .local_charge_i    (128'd0),
      .lock_trim_i       (18'd0),
      .lock_locked_i     (1'b0),
      .lock_fallback_i   (1'b0),
      .vloop_step_i      (1'b0),
      .vloop_release_i   (1'b0),
      .link_retry_i      (1'b0),
      .link_flag_i       (1'b0),
      .enum_commit_i     (1'b0),
      .link_grant_i      (1'b0),
      .prot_cut_start_i  (1'b0)
  );

  task automatic lock_transfer(input bit write, input logic [31:0] data, output logic [31:0] read);
    @(negedge clk);
    regs_sel = 1'b1;
    regs_enable = 1'b0;
    regs_write = write;
    regs_wdata = data;
    @(negedge clk);
    regs_enable = 1'b1;
    while (regs_ready !== 1'b1) @(negedge clk);
    read = regs_rdata;
    if (regs_error !== 1'b0) fail("LOCK transfer completed with pslverr");
    @(posedge clk);
    #1;
    regs_sel = 1'b0;
    regs_enable = 1'b0;
  endtask

  task automatic write_lock_register(input int written);
    logic [31:0] data;
    int expected;
    expected = (written < LOG2_M_MIN) ? int'(LOCK_RESET[3:0]) : written;
    lock_transfer(1'b1, {LOCK_RESET[31:4], 4'(written)}, data);
    lock_transfer(1'b0, 32'd0, data);
    $display("LOG2_M write %0d, read %0d, pins %0d, expected %0d", written, data[3:0],
             regs_lock[3:0], expected);
    checks++;
    if (data !== {LOCK_RESET[31:4], 4'(expected)}) fail("LOCK read back other than the rule gives");
    if (regs_lock !== {LOCK_RESET[31:4], 4'(expected)}) fail("LOCK pins other than the rule gives");
    log2_m_setting = expected;
    log2_m = regs_lock[3:0];
  endtask

  // LEADER SYNC PULSE MODEL
  longint pulse_edge;
  bit pulse_valid;
  int pulse_width;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_valid <= 1'b0;
    end else if (!(leader && sync_en)) begin
      pulse_valid <= 1'b0;
    end else if (frame_start && !(pulse_valid && edge_count - pulse_edge <= longint'(pulse_width)))
    begin
      // a frame start while the pulse runs does not restart it
      pulse_valid <= 1'b1;
      pulse_edge  <= edge_count;
      pulse_width <= mark_expected(switch_now()) ? 2 * int'(sync_width) : int'(sync_width);
    end
  end

  // MARK MODEL
  // The full-set inputs and the period change only just after a frame
  // start, so the full-set offsets are always ready at the next one. The
  // wait counts frame starts from D, the first one that closes a flagged
  // frame, to D + 6, and a mark does not end it. The die needs the switch
  // while N in force differs from the held full set's N or a shed commit
  // is held.
  localparam int FLAG_COUNTS_EXTRA = LINE_DELAY + 16;  // flag latch beyond the capture window
  bit mark_last;  // a mark went out at the last frame start
  int marks_seen;
  int full_switches;
  int wait_count;  // count of the last frame start of the wait, 1 at D, 0 while not waiting
  bit wait_hold;
  bit mark_seen;  // a full switch from a mark since D
  bit due_frame;  // the frame in progress is flagged
  bit frame_enabled;  // the frame in progress began with a full switch with phases enabled

  function automatic bit need_now();
    return (full_held && phases != full_phases) || shed_held;
  endfunction

  // the choices at this frame start, from the model state before it
  function automatic bit enabled_now();
    return full_held && (mark_last || (wait_count == 6 && (need_now() || wait_hold || mark_seen)));
  endfunction

  function automatic bit hold_start_now();
    return wait_count == 5 && need_now() && !enabled_now();
  endfunction

  function automatic bit switch_now();
    return full_held && (enabled_now() || hold_start_now() || wait_hold);
  endfunction

  function automatic bit mark_expected(input bit switching);
    return scenario == MARK && leader && sync_en && share_full && need_now() && full_held &&
        !exchange && sync_width >= 8'd4 && sync_width <= 8'd127 && !switching;
  endfunction

  function automatic logic [PHASES_PER_DIE-1:0] used_bits(
      input int n, input logic [PHASES_PER_DIE*SLOT_W-1:0] s, input logic [PHASES_PER_DIE-1:0] v);
    logic [PHASES_PER_DIE-1:0] used;
    for (int phase = 0; phase < PHASES_PER_DIE; phase++)
    used[phase] = v[phase] && (int'(s[phase*SLOT_W+:SLOT_W]) < n);
    return used;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_last <= 1'b0;
      wait_count <= 0;
      wait_hold <= 1'b0;
      mark_seen <= 1'b0;
      due_frame <= 1'b0;
      frame_enabled <= 1'b0;
    end else if (scenario == MARK && !sync_en) begin
      wait_count <= 0;
      wait_hold  <= 1'b0;
      mark_seen  <= 1'b0;
    end else if (scenario == MARK && frame_start) begin
      bit enabled, hold_start, wait_end, switch_expected, hold_end, mark_switch;
      enabled = enabled_now();
      hold_start = hold_start_now();
      wait_end = wait_count == 6;
      switch_expected = switch_now();
      mark_switch = full_held && mark_last;
      hold_end = cfg_switch || enabled;
      checks += 2;
      if (full_switch !== switch_expected)
        fail($sformatf("full switch %b at a frame start, expected %b (wait %0d, need %b)",
                       full_switch, switch_expected, wait_count, need_now()));
      if (due_end !== wait_end)
        fail($sformatf("end of the wait %b at a frame start, expected %b (wait %0d)", due_end,
                       wait_end, wait_count));
      checks++;
      if ((hold_start || wait_hold) && !hold_end && lock_slot_valid !== '0)
        fail($sformatf("phases %b enabled at a frame start of the hold", lock_slot_valid));
      if (mark_expected(switch_expected)) marks_seen++;
      if (full_switch) full_switches++;
      mark_last <= mark_expected(switch_expected);
      if (wait_end) begin
        wait_count <= 0;
        mark_seen  <= 1'b0;
      end else if (wait_count != 0) begin
        wait_count <= wait_count + 1;
        mark_seen  <= mark_seen || mark_switch;
      end else if (due_frame) begin
        wait_count <= 1;
        mark_seen  <= mark_switch;
      end
      if (hold_end) wait_hold <= 1'b0;
      else if (hold_start) wait_hold <= 1'b1;
      // the due input is still high at the frame start that ends the wait
      due_frame <= share_full && !enabled && !wait_end;
      frame_enabled <= enabled;
    end else if (scenario == MARK) begin
      if (share_full && !frame_enabled &&
          int'(frame_count) <= int'(capture_window) + FLAG_COUNTS_EXTRA)
        due_frame <= 1'b1;
    end
  end

  always @(negedge clk) begin
    if (rst_n && scenario == MARK && lock_hold !== wait_hold)
      fail($sformatf("hold %b, expected %b (wait %0d)", lock_hold, wait_hold, wait_count));
  end

  // The share unit's stand-in clears the due input at the end of the wait,
  // and the commit stand-in overrides its shed commit at every full switch.
  always @(posedge clk) begin
    if (rst_n && scenario inside {MARK, MARK_FOLLOW, MARK_NARROW}) begin
      if (due_end) share_full <= 1'b0;
      if (full_switch) shed_held <= 1'b0;
      if (due_end !== 1'b0 && !frame_start) fail("end of the wait away from a frame start");
    end
  end

  longint full_changed;
  logic [TIME_W+NPHASE_W+PHASES_PER_DIE*(SLOT_W+1):0] full_inputs_seen;

  always @(posedge clk) begin
    if (full_inputs_seen !== {period, full_phases, full_slots, full_valid, full_held}) begin
      full_inputs_seen = {period, full_phases, full_slots, full_valid, full_held};
      full_changed = edge_count;
    end
  end

  // The full-set offsets are computed again after every change, so ready is
  // checked only once they have settled.
  always @(posedge clk) begin
    if (rst_n && scenario == MARK && !frame_start && leader && sync_en &&
        edge_count > full_changed + 2 * SETTLE) begin
      checks++;
      if (mark_ready !== (full_held && sync_width >= 8'd4 && sync_width <= 8'd127))
        fail($sformatf("mark ready %b with held %b and width %0d", mark_ready, full_held, sync_width));
    end
    if (rst_n && scenario == MARK && !frame_start && full_switch !== 1'b0)
      fail("full switch away from a frame start");
  end

  // LEADER CYCLE CHECKS
  logic [PHASES_PER_DIE*TIME_W-1:0] offset_seen;
  bit frame_edge;
  bit reset_edge;
  bit reset_seen;

  logic [3:0] leader_run;  // leader in each of the last four cycles

  always @(posedge clk) begin
    frame_edge <= frame_start;
    reset_edge <= !rst_n;
    leader_run <= {leader_run[2:0], leader && sync_en};
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      if (reset_seen && (lock_offset !== '0 || sync_pull !== 1'b0))
        fail("outputs not cleared in reset");
    end else if (scenario inside {LEADER, MARK, ALIGN}) begin
      bit pull_expected;
      pull_expected = pulse_valid && (edge_count - 1 - pulse_edge) < pulse_width;
      checks++;
      if (sync_pull !== pull_expected)
        fail($sformatf("SYNC pull %b, expected %b", sync_pull, pull_expected));
      if (lock_adjust_valid !== 1'b0 && leader_run == 4'hf) fail("adjust valid on the leader path");
      if (lock_fallback !== 1'b0 || lock_trim !== '0) fail("fallback or trim without a follower");
    end
    if (rst_n && !reset_edge && lock_offset !== offset_seen && !frame_start)
      fail("offsets changed away from a frame start");
    offset_seen = lock_offset;
    reset_seen  = !rst_n;
  end

  // Locked follows the mode inputs without a register, so it is sampled at
  // the clock edge, away from the stimulus at the falling edge.
  always @(posedge clk) begin
    if (rst_n && scenario == LEADER && lock_locked !== (leader && sync_en))
      fail($sformatf("locked %b with leader %b and sync enable %b", lock_locked, leader, sync_en));
  end

  // OWN PERIOD OF EVERY FRAME
  // At each frame start the timebase takes lock_period. The offsets in force
  // from the next cycle must come from that period, for one of the recent
  // configurations, and the frame must be as long as that period gives.
  typedef struct {
    int n;
    logic [PHASES_PER_DIE*SLOT_W-1:0] s;
    logic [PHASES_PER_DIE-1:0] v;
  } config_t;
  config_t recent[$];
  bit own_period_check;
  int frames_checked;
  logic [TIME_W-1:0] frame_period;
  longint frame_begin;
  bit frame_pending;

  task automatic note_config(input int n, input logic [PHASES_PER_DIE*SLOT_W-1:0] s,
                             input logic [PHASES_PER_DIE-1:0] v);
    recent.push_back('{n, s, v});
    if (recent.size() > 4) void'(recent.pop_front());
  endtask

  always @(posedge clk) begin
    if (own_period_check && rst_n) begin
      if (frame_edge && frame_pending) begin
        bit found;
        found = 0;
        foreach (recent[i])
        if (lock_offset == expected_set(frame_period, recent[i].n, recent[i].s, recent[i].v))
          found = 1;
        checks++;
        if (!found)
          fail($sformatf(
               "offsets %h do not belong to the period %h in force", lock_offset, frame_period));
      end
      if (frame_start) begin
        if (frame_pending) begin
          int length;
          length = int'(edge_count - frame_begin);
          checks++;
          frames_checked++;
          if (length != int'(frame_period[TIME_W-1:8]) &&
              !(length == int'(frame_period[TIME_W-1:8]) + 1 && frame_period[7:0] != 0))
            fail($sformatf("frame of %0d cycles for period %h", length, frame_period));
        end
        frame_pending = 1;
        frame_begin   = edge_count;
        frame_period  = lock_period;
      end
    end else begin
      frame_pending = 0;
    end
  end

  // PHASE MEASUREMENT
  // Each follower frame start is compared with the nearest leader frame
  // start, in leader counts, and so is the turn-on of the last slot.
  bit measure;
  real worst_frame;
  real worst_turn_on;
  int periods_measured;

  longint own_starts[$];
  int own_offsets[$];

  // A frame start is measured 40 cycles later, when the leader's nearest
  // frame start has certainly been seen.
  always @(posedge clk) begin
    if (measure && frame_start) begin
      own_starts.push_back($time - 2 * HALF);
      own_offsets.push_back(int'(lock_offset[(PHASES_PER_DIE-1)*TIME_W+8+:10]));
    end
    if (own_starts.size() > 0 && own_starts[0] + 80 * HALF < $time) begin
      longint own;
      longint best;
      real error;
      real turn_on_error;
      int last_offset;
      own = own_starts.pop_front();
      last_offset = own_offsets.pop_front();
      best = lead_starts[0];
      foreach (lead_starts[i]) begin
        if ((lead_starts[i] > own ? lead_starts[i] - own : own - lead_starts[i]) <
            (best > own ? best - own : own - best))
          best = lead_starts[i];
      end
      error = real'(own - best) / real'(2 * lead_half);
      turn_on_error = (real'(own - best) + real'(last_offset) * real'(2 * HALF - 2 * lead_half)) /
          real'(2 * lead_half);
      if (error < 0) error = -error;
      if (turn_on_error < 0) turn_on_error = -turn_on_error;
      if (error > worst_frame) worst_frame = error;
      if (turn_on_error > worst_turn_on) worst_turn_on = turn_on_error;
      periods_measured++;
    end
  end

  // TURN-ONS AFTER A POSITIVE ADJUSTMENT
  // The adjustment holds the count, so the last slot's turn-on after it comes
  // where a frame started on the corrected frame start would put it. Less its
  // offset in the die's clock, it lies within the one count of the fall's
  // sampling of the leader's frame start.
  localparam real HELD_LIMIT = 1.02;  // counts
  bit  held_frame;  // positive adjustment in the frame in progress
  bit  held_high_before;
  int  held_checked;
  real worst_held;

  always @(negedge clk) begin
    bit high;
    if (frame_start) held_frame = 1'b0;
    else if (lock_adjust_valid && lock_adjust > 0) held_frame = 1'b1;
    high = (pwm[2*(PHASES_PER_DIE-1)+:2] == 2'b10);
    if (measure && channels_on && high && !held_high_before && held_frame &&
        lead_starts.size() > 0) begin
      longint start;
      longint best;
      real error;
      int offset;
      offset = int'(lock_offset[(PHASES_PER_DIE-1)*TIME_W+8+:10]);
      start = $time - HALF - 2 * HALF * longint'(offset + 1);
      best = lead_starts[0];
      foreach (lead_starts[i])
      if ((lead_starts[i] > start ? lead_starts[i] - start : start - lead_starts[i]) <
          (best > start ? best - start : start - best))
        best = lead_starts[i];
      error = real'(start - best) / real'(2 * lead_half);
      if ((error < 0 ? -error : error) > (worst_held < 0 ? -worst_held : worst_held))
        worst_held = error;
      held_checked++;
    end
    held_high_before = high;
  end

  // TURN-ONS OF EVERY FRAME
  // The count at which each channel is first high in a frame, -1 for none.
  int fire_now[PHASES_PER_DIE];
  int fire_last[PHASES_PER_DIE];
  int fire_frames;
  int fire_twice;  // second turn-ons within one frame
  string fire_twice_first;
  bit [PHASES_PER_DIE-1:0] fire_high_before;

  always @(negedge clk) begin
    if (frame_start) begin
      fire_last = fire_now;
      foreach (fire_now[phase]) fire_now[phase] = -1;
      fire_frames++;
    end
    for (int phase = 0; phase < PHASES_PER_DIE; phase++) begin
      bit high;
      high = (pwm[2*phase+:2] == 2'b10);
      if (high && !fire_high_before[phase]) begin
        if (fire_now[phase] >= 0 && rst_n === 1'b1) begin
          if (fire_twice == 0)
            fire_twice_first = $sformatf(
                "first at %0t, phase %0d, counts %0d and %0d", $time, phase, fire_now[phase],
                frame_count);
          fire_twice++;
        end
        fire_now[phase] = int'(frame_count);
      end
      fire_high_before[phase] = high;
    end
  end

  // Turn-ons of the frame in progress, returned at the next frame start.
  task automatic frame_turn_ons(output int turn_on[PHASES_PER_DIE]);
    int seen;
    seen = fire_frames;
    while (fire_frames == seen) @(negedge clk);
    turn_on = fire_last;
  endtask

  task automatic check_turn_ons(input string frame, input int turn_on[PHASES_PER_DIE], input int n,
                                input logic [PHASES_PER_DIE*SLOT_W-1:0] s,
                                input logic [PHASES_PER_DIE-1:0] v, input bit none);
    for (int phase = 0; phase < PHASES_PER_DIE; phase++) begin
      int want;
      want = none ? -1 : kvr_lock_tlm_pkg::turn_on_count(longint'(period), n,
                                                         int'(s[phase*SLOT_W+:SLOT_W]), v[phase]);
      checks++;
      if (turn_on[phase] != want)
        fail($sformatf(
             "%s: phase %0d first high at count %0d, expected %0d",
             frame,
             phase,
             turn_on[phase],
             want
             ));
    end
  endtask

  // STIMULUS
  task automatic configure(input logic [TIME_W-1:0] t, input int n,
                           input logic [PHASES_PER_DIE*SLOT_W-1:0] s,
                           input logic [PHASES_PER_DIE-1:0] v);
    @(negedge clk);
    period = t;
    phases = NPHASE_W'(n);
    slots = s;
    slot_valid = v;
    note_config(n, s, v);
  endtask

  // A set is in force at the first frame start SETTLE cycles after the change,
  // or one frame later when an armed set was still waiting.
  task automatic check_applied();
    longint start;
    logic [PHASES_PER_DIE*TIME_W-1:0] want;
    start = edge_count;
    want  = expected_set(period, phases, slots, slot_valid);
    do @(posedge clk); while (!(frame_start && edge_count - start >= SETTLE));
    @(negedge clk);
    if (lock_offset !== want) begin
      wait_frames(1);
      @(negedge clk);
    end
    checks++;
    if (lock_offset !== want || lock_period !== period)
      fail($sformatf(
           "N=%0d period=%h: offsets %h period %h, expected %h",
           phases,
           period,
           lock_offset,
           lock_period,
           want
           ));
  endtask

  function automatic logic [PHASES_PER_DIE*SLOT_W-1:0] spread_slots(input int n, input int first);
    logic [PHASES_PER_DIE*SLOT_W-1:0] s;
    for (int phase = 0; phase < PHASES_PER_DIE; phase++)
    s[phase*SLOT_W+:SLOT_W] = SLOT_W'((first + phase * ((n + 3) / 4)) % (n == 0 ? 1 : n));
    return s;
  endfunction

  task automatic wait_frames(input int count);
    repeat (count) begin
      @(posedge clk);
      while (!frame_start) @(posedge clk);
    end
  endtask

  task automatic wait_lead_periods(input int count);
    repeat (count) begin
      @(posedge lead_clk);
      while (lead_count != 0) @(posedge lead_clk);
    end
  endtask

  // Releases the follower so that its first full frame starts about
  // `offset` counts after a leader frame start. The first frame after reset
  // is 2 cycles long.
  task automatic start_follower(input int offset);
    rst_n = 1'b0;
    leader = 1'b0;
    sync_en = 1'b1;
    lead_run = 1'b1;
    @(posedge lead_clk iff lead_count == 0);
    #(2 * HALF * (longint'(int'(period[TIME_W-1:8]) + offset) - 3));
    @(negedge clk);
    rst_n   = 1'b1;
    lead_on = 1'b1;
    repeat (4) @(negedge clk);
    m0.check_enable = 1'b1;
  endtask

  int seed;
  int directed_n[5] = '{1, 3, 4, 31, 32};
  logic [TIME_W-1:0] directed_t[3] = '{PERIOD_DEFAULT, PERIOD_MIN, PERIOD_MAX};

  // SCENARIOS
  task automatic leader_and_offsets();
    @(negedge clk);
    sync_en = 1'b1;
    wait_frames(3);
    foreach (directed_n[i]) begin
      foreach (directed_t[j]) begin
        configure(directed_t[j], directed_n[i], spread_slots(directed_n[i], j), '1);
        check_applied();
      end
    end

    // slots at or beyond N and invalid slots
    configure(PERIOD_DEFAULT, 3, {SLOT_W'(31), SLOT_W'(3), SLOT_W'(2), SLOT_W'(1)}, 4'b0111);
    check_applied();
    configure(PERIOD_DEFAULT, 32, {SLOT_W'(31), SLOT_W'(30), SLOT_W'(16), SLOT_W'(1)}, 4'b1010);
    check_applied();

    // N changes together with the slots
    configure(PERIOD_DEFAULT, 16, spread_slots(16, 0), '1);
    check_applied();
    configure(PERIOD_DEFAULT, 32, spread_slots(32, 1), '1);
    check_applied();
    configure(PERIOD_DEFAULT, 16, spread_slots(16, 2), '1);
    check_applied();

    // SYNC width, follower and sync enable
    for (int round = 0; round < 12; round++) begin
      @(negedge clk);
      sync_width = 8'($urandom_range(0, 255));
      wait_frames(2);
      @(negedge clk);
      case ($urandom_range(
          0, 3
      ))
        0: leader = 1'b0;
        1: sync_en = 1'b0;
        default: ;
      endcase
      wait_frames(1);
      repeat ($urandom_range(0, 300)) @(negedge clk);
      leader  = 1'b1;
      sync_en = 1'b1;
    end
    sync_width = 8'd16;

    // random settings, some changed again before the set is ready
    for (int round = 0; round < 60; round++) begin
      logic [TIME_W-1:0] t;
      int n;
      logic [PHASES_PER_DIE*SLOT_W-1:0] s;
      t = TIME_W'($urandom_range(PERIOD_MIN, PERIOD_MAX));
      n = $urandom_range(1, 32);
      for (int phase = 0; phase < PHASES_PER_DIE; phase++)
      s[phase*SLOT_W+:SLOT_W] =
          SLOT_W'($urandom_range(0, ($urandom_range(0, 7) == 0) ? 31 : n - 1));
      configure(t, n, s, PHASES_PER_DIE'($urandom));
      if ($urandom_range(0, 3) == 0) begin
        repeat ($urandom_range(1, 40)) @(negedge clk);
        configure(t, $urandom_range(1, 32), s, PHASES_PER_DIE'($urandom));
      end
      check_applied();
    end

    // reset in the middle of a divide and of a pulse
    for (int round = 0; round < 4; round++) begin
      configure(PERIOD_MIN + 18'(round * 1000), 31 - round, spread_slots(31 - round, round), '1);
      repeat ($urandom_range(1, 30)) @(negedge clk);
      rst_n = 1'b0;
      repeat ($urandom_range(1, 10)) @(negedge clk);
      rst_n = 1'b1;
      @(negedge clk);
      if (lock_offset !== '0) fail("offsets not zero after reset");
      check_applied();
    end
  endtask

  task automatic follower();
    real expected_trim;
    start_follower(int'($urandom_range(0, 24)) - 12);
    wait_lead_periods(200);
    m0.clear_stats();
    worst_frame = 0;
    worst_turn_on = 0;
    worst_held = 0;
    held_checked = 0;
    channels_on = 1'b1;
    measure = 1'b1;
    wait_lead_periods(CHECK_PERIODS);
    measure = 1'b0;
    expected_trim = real'(period) * real'(ppm) * 1.0e-6;
    $display(
        "PPM %0d: worst frame start %.2f counts, last slot turn-on %.2f counts over %0d periods",
        ppm, worst_frame, worst_turn_on, periods_measured);
    $display("PPM %0d: last slot turn-on after a positive adjustment %.2f counts, %0d turn-ons",
             ppm, worst_held, held_checked);
    checks++;
    if (held_checked == 0) fail("no turn-on after a positive adjustment");
    if (worst_held > HELD_LIMIT || worst_held < -HELD_LIMIT)
      fail("turn-on after a positive adjustment not on the corrected frame start");
    $display("PPM %0d: trim %0d (rate %.1f), first window %0d, largest accepted error %0d", ppm,
             lock_trim, expected_trim, m0.first_trim, m0.max_error);
    checks++;
    if (worst_frame > TARGET_COUNTS || worst_turn_on > TARGET_COUNTS)
      fail("phase error beyond the 3-count target");
    if (periods_measured < CHECK_PERIODS - 5) fail("too few periods measured");
    if (!lock_locked || lock_fallback) fail("follower not locked");
    if (real'(lock_trim) > expected_trim + 20.0 || real'(lock_trim) < expected_trim - 20.0)
      fail("trim far from the clock rate");
  endtask

  task automatic compensator();
    int steps_before;
    int windows_before;
    start_follower(4);
    wait_lead_periods(3 * (1 << log2_m_setting) + 4);
    checks++;
    if (m0.windows < 1) fail("no compensator window closed");
    $display("first window trim %0d, expected about %.1f", m0.first_trim,
             real'(period) * real'(ppm) * 1.0e-6);
    // the leader clock moves by 300 ppm, and the trim follows one LSB a window
    steps_before = m0.trim_steps;
    lead_half = HALF + ppm - 300;
    wait_lead_periods(60 * (1 << log2_m_setting));
    $display("trim %0d after %0d one-LSB steps, expected about %.1f", lock_trim,
             m0.trim_steps - steps_before, real'(period) * real'(ppm - 300) * 1.0e-6);
    checks++;
    if (m0.trim_steps - steps_before < 30) fail("trim did not step toward the count");
    if (real'(lock_trim) > real'(period) * real'(ppm - 300) * 1.0e-6 + 24.0 ||
        real'(lock_trim) < real'(period) * real'(ppm - 300) * 1.0e-6 - 24.0)
      fail("trim did not reach the new rate");

    // a new period in mid-frame: the next full window is a first window again
    windows_before = m0.windows;
    wait_frames(1);
    while (frame_count != 10'd100) @(negedge clk);
    period = PERIOD_MIN;
    wait_lead_periods(3 * (1 << log2_m_setting) + 4);
    $display("first window trim %0d at the new period, expected about %.1f", m0.first_trim,
             real'(period) * real'(ppm - 300) * 1.0e-6);
    checks++;
    if (m0.windows == windows_before) fail("no window after the period change");
    if (real'(m0.first_trim) > real'(period) * real'(ppm - 300) * 1.0e-6 + 256.0 / (1 << log2_m_setting) + 4.0 ||
        real'(m0.first_trim) < real'(period) * real'(ppm - 300) * 1.0e-6 - 256.0 / (1 << log2_m_setting) - 4.0)
      fail("first window after the period change is off the rate");
    if (lock_period !== PERIOD_MIN + lock_trim)
      fail("period out is not the new period plus the trim");
  endtask

  task automatic loss();
    logic signed [TIME_W-1:0] trim_before;
    real expected_trim;
    start_follower(-3);
    wait_lead_periods(40);
    checks++;
    if (!lock_locked) fail("not locked before the loss");
    if (!m0.hold_valid || m0.hold_log2 != 5) fail("no held estimate over 32 periods");
    trim_before = lock_trim;
    lead_on = 1'b0;
    wait_frames(loss_count_setting + 2);
    expected_trim = real'(period) * real'(ppm) * 1.0e-6;
    $display("trim %0d before the loss, %0d in fallback, held estimate over %0d periods, rate %.1f",
             trim_before, lock_trim, 1 << m0.hold_log2, expected_trim);
    checks++;
    if (!lock_fallback || lock_locked) fail("no fallback after the loss");
    if (lock_trim !== 18'(m0.hold_trim)) fail("fallback trim is not the held estimate");
    if (real'(lock_trim) > expected_trim + 16.0 || real'(lock_trim) < expected_trim - 16.0)
      fail("held estimate far from the clock rate");
    wait_frames(20);
    // the leader returns and the die leaves fallback at a switch
    lead_on = 1'b1;
    wait_frames(10);
    checks++;
    if (!lock_fallback) fail("left fallback without a switch");
    @(negedge clk);
    switch_armed = 1'b1;
    wait_frames(1);
    @(negedge clk);
    switch_armed = 1'b0;
    wait_frames(2 * (1 << log2_m_setting) + 4);
    checks++;
    if (lock_fallback || !lock_locked) fail("not locked again after the switch");
  endtask

  task automatic merge();
    real worst;
    capture_window = 8'd64;
    sync_width = 8'd64;
    rst_n = 1'b0;
    leader = 1'b0;
    sync_en = 1'b1;
    repeat (3) @(negedge clk);
    // die 2 starts first, die 0 25 counts later and die 1 30 counts after that
    if (DIES > 2) die_rst_n[DIES-1] = 1'b1;
    #(2 * HALF * 25);
    rst_n = 1'b1;
    #(2 * HALF * 30);
    die_rst_n[DIES>1?1 : 0] = 1'b1;
    repeat (4) @(negedge clk);
    m0.check_enable = 1'b1;
    wait_frames(150);
    worst = 0;
    for (int frame = 0; frame < 300; frame++) begin
      longint low;
      longint high;
      wait_frames(1);
      repeat (265) @(posedge clk);
      low  = die_start[0];
      high = die_start[0];
      for (int d = 1; d < DIES; d++) begin
        if (die_start[d] < low) low = die_start[d];
        if (die_start[d] > high) high = die_start[d];
      end
      if (real'(high - low) / real'(2 * HALF) > worst) worst = real'(high - low) / real'(2 * HALF);
      if (m0.verbose && frame % 50 == 0)
        for (int d = 1; d < DIES; d++)
        $display(
            "frame %0d die %0d starts %.1f counts from die 0",
            frame,
            d,
            real'(die_start[d] - die_start[0]) / real'(2 * HALF)
        );
    end
    $display("%0d dies: largest frame start spread %.2f counts after convergence (5%% is %.1f)",
             DIES, worst, real'(period) / 256.0 * 0.05);
    checks++;
    if (!lock_fallback) fail("die 0 not in fallback");
    if (worst > real'(period) / 256.0 * 0.05) fail("dies not within 5% of the period");
    if (m0.fallback_steps < 5) fail("interval counter made too few steps");
  endtask

  // SYNC dead early in the run, with the leader's heartbeats on DATA.
  task automatic heartbeat();
    string stuck;
    real limit;
    int steps_before;
    int ignored_before;
    if (!$value$plusargs("stuck=%s", stuck)) stuck = "low";
    limit = real'(period) / 256.0 * 0.05;
    beat_on = 1'b1;
    start_follower(-3);
    wait_lead_periods(27);
    checks++;
    if (!lock_locked) fail("not locked before the loss");
    if (stuck == "low") sync_stuck_low = 1'b1;
    else sync_stuck_high = 1'b1;
    wait_frames(2 * loss_count_setting + 4);
    checks++;
    if (!lock_fallback || lock_locked) fail("no fallback with the SYNC line stuck");
    if (!dut.u_data.data_dead_o) fail("line not counted dead");
    $display("SYNC stuck %s: held trim %0d over %0d periods, rate %.1f", stuck, lock_trim,
             1 << m0.hold_log2, real'(period) * real'(ppm) * 1.0e-6);

    worst_frame = 0;
    worst_turn_on = 0;
    periods_measured = 0;
    measure = 1'b1;
    wait_lead_periods(CHECK_PERIODS);
    measure = 1'b0;
    $display(
        "PPM %0d: worst frame start %.2f counts, last slot turn-on %.2f counts over %0d periods",
        ppm, worst_frame, worst_turn_on, periods_measured);
    $display("%0d heartbeats, %0d steps, %0d delayed or untimed, largest step error %0d",
             beats_sent, m0.data_steps, m0.data_rejected, m0.data_worst);
    $display("trim %0d, rate %.1f", lock_trim, real'(period) * real'(ppm) * 1.0e-6);
    checks++;
    if (worst_frame > limit || worst_turn_on > limit) fail("phase error beyond 5% of the period");
    if (periods_measured < CHECK_PERIODS - 5) fail("too few periods measured");
    if (m0.data_steps < 15) fail("too few heartbeat steps");
    if (m0.data_rejected < 10) fail("too few delayed and untimed heartbeats");

    // the line works again: the counter takes over and the heartbeats stop steering
    sync_stuck_low  = 1'b0;
    sync_stuck_high = 1'b0;
    wait_frames(4);
    checks++;
    if (dut.u_data.data_dead_o) fail("line still counted dead with SYNC back");
    steps_before = m0.data_steps;
    ignored_before = m0.data_ignored;
    wait_lead_periods(200);
    checks++;
    if (m0.data_steps != steps_before) fail("heartbeat step with the line working");
    if (m0.data_ignored == ignored_before) fail("no heartbeat heard with the line working");
    if (!lock_fallback) fail("left fallback without a switch");
  endtask

  task automatic period_writes();
    logic [TIME_W-1:0] order[3] = '{PERIOD_DEFAULT, PERIOD_MIN, PERIOD_MAX};
    configure(PERIOD_DEFAULT, 4, spread_slots(4, 0), '1);
    @(negedge clk);
    sync_en = 1'b1;
    wait_frames(3);
    own_period_check = 1'b1;
    for (int round = 0; round < 30; round++) begin
      logic [TIME_W-1:0] t;
      int lead;
      t = order[(round+1)%3];
      // writes land from 40 cycles before a frame end up to the frame start
      lead = round < 10 ? round : $urandom_range(0, 40);
      wait_frames(1);
      while (frame_count + 10'(lead) + 10'd2 < 10'(lock_period[TIME_W-1:8])) @(negedge clk);
      configure(t, 4, spread_slots(4, 0), '1);
      wait_frames(2);
      @(negedge clk);
      checks++;
      if (frame_period !== t)
        fail($sformatf("period %h not in force two frames after the write", t));
    end
    wait_frames(3);
    $display("%0d frames checked against the period in force", frames_checked);
  endtask

  // With late set, the pending configuration is ready only a few cycles
  // before the switch, so its set cannot be. The offsets then keep the old set
  // at the switch and follow once the current inputs show the new values, and
  // no phase turns on in the switch frame.
  task automatic commit_switch(input int n_new, input int first, input bit late,
                               input logic [PHASES_PER_DIE-1:0] v_new);
    logic [PHASES_PER_DIE*TIME_W-1:0] old_set;
    logic [PHASES_PER_DIE*TIME_W-1:0] new_set;
    logic [PHASES_PER_DIE*SLOT_W-1:0] s_new;
    logic [PHASES_PER_DIE*SLOT_W-1:0] s_old;
    logic [PHASES_PER_DIE-1:0] v_old;
    int n_old;
    int turn_on[PHASES_PER_DIE];
    s_new   = spread_slots(n_new, first);
    new_set = expected_set(period, n_new, s_new, v_new);
    old_set = expected_set(period, phases, slots, slot_valid);
    n_old   = int'(phases);
    s_old   = slots;
    v_old   = slot_valid;
    @(negedge clk);
    next_phases = NPHASE_W'(n_new);
    next_slots  = s_new;
    next_valid  = v_new;
    note_config(n_new, s_new, v_new);
    if (late) begin
      while (frame_count + 10'd6 < 10'(lock_period[TIME_W-1:8])) @(negedge clk);
    end else begin
      next_ready = 1'b1;
      wait_frames(2);
      @(negedge clk);
    end
    next_ready   = 1'b1;
    switch_armed = 1'b1;
    @(posedge clk);
    while (!frame_start) begin
      checks++;
      if (lock_offset !== old_set) fail("offsets changed before the switch");
      @(posedge clk);
    end
    // the sequencer and enumeration move to the new values after the switch
    @(negedge clk);
    switch_armed = 1'b0;
    next_ready = 1'b0;
    phases = NPHASE_W'(n_new);
    slots = s_new;
    slot_valid = v_new;
    checks++;
    if (lock_offset !== (late ? old_set : new_set))
      fail($sformatf(
           "offsets %h after the switch, expected %h", lock_offset, late ? old_set : new_set));
    check_turn_ons("frame before the switch", fire_last, n_old, s_old, v_old, 1'b0);
    frame_turn_ons(turn_on);
    check_turn_ons("switch frame", turn_on, n_new, s_new, v_new, late);
    frame_turn_ons(turn_on);
    check_turn_ons("frame after the switch", turn_on, n_new, s_new, v_new, 1'b0);
    for (int frame = 0; frame < 3; frame++) begin
      @(negedge clk);
      checks++;
      if (lock_offset !== new_set) fail("offsets not the new set after the switch");
      wait_frames(1);
    end
  endtask

  task automatic commits();
    configure(PERIOD_DEFAULT, 16, spread_slots(16, 0), '1);
    @(negedge clk);
    sync_en = 1'b1;
    channels_on = 1'b1;
    check_applied();
    own_period_check = 1'b1;
    commit_switch(32, 1, 1'b0, '1);
    commit_switch(16, 2, 1'b0, '1);
    commit_switch(32, 3, 1'b1, '1);
    commit_switch(16, 0, 1'b1, '1);
    commit_switch(32, 2, 1'b0, '1);
    commit_switch(16, 0, 1'b0, '1);
    // phase 0 leaves offset 0 without a slot, then gains slot 0 again
    commit_switch(16, 0, 1'b0, ~PHASES_PER_DIE'(1));
    commit_switch(32, 0, 1'b0, '1);
    commit_switch(32, 1, 1'b0, ~PHASES_PER_DIE'(2));
    commit_switch(16, 0, 1'b0, '1);
    checks++;
    if (fire_twice != 0)
      fail($sformatf("%0d second turn-ons in one frame, %s", fire_twice, fire_twice_first));
  endtask

  // SWITCH BEFORE THE PENDING CONFIGURATION IS READY
  // The stand-in sequencer clears its valid bits at such a switch and moves
  // the pending slots into force at the first frame start after ready, as
  // the die's sequencer does. Ready comes `lead` cycles ahead of that frame
  // start. The commit set is in force there when in_time is set, and one
  // frame start later otherwise. No phase turns on from the switch up to the
  // frame start that applies the set.
  task automatic commit_after_switch(input int n_new, input int first, input int frames_off,
                                     input int lead, input bit in_time,
                                     input logic [PHASES_PER_DIE-1:0] v_new);
    logic [PHASES_PER_DIE*TIME_W-1:0] new_set;
    logic [PHASES_PER_DIE*SLOT_W-1:0] s_new;
    int turn_on[PHASES_PER_DIE];
    s_new   = spread_slots(n_new, first);
    new_set = expected_set(period, n_new, s_new, v_new);
    @(negedge clk);
    next_phases  = NPHASE_W'(n_new);
    next_slots   = s_new;
    next_valid   = v_new;
    switch_armed = 1'b1;
    @(posedge clk);
    while (!frame_start) @(posedge clk);
    @(negedge clk);
    switch_armed = 1'b0;
    seq_late = 1'b1;
    phases = NPHASE_W'(n_new);
    slot_valid = '0;
    note_config(n_new, slots, '0);
    note_config(n_new, s_new, v_new);
    for (int frame = 0; frame < frames_off; frame++) begin
      frame_turn_ons(turn_on);
      check_turn_ons($sformatf("N %0d, frame %0d after the switch", n_new, frame), turn_on, n_new,
                     s_new, v_new, 1'b1);
    end
    while (frame_count + 10'(lead) < 10'(lock_period[TIME_W-1:8])) @(negedge clk);
    next_ready = 1'b1;

    // frame start after ready, at which the slots move
    while (!frame_start) @(negedge clk);
    checks++;
    if (in_time && (lock_offset !== new_set || lock_slot_valid !== used_bits(n_new, s_new, v_new)))
      fail($sformatf(
           "N %0d, ready %0d cycles ahead: offsets %h valid %b where the slots move, expected %h %b",
           n_new,
           lead,
           lock_offset,
           lock_slot_valid,
           new_set,
           used_bits(
               n_new, s_new, v_new
           )
           ));
    @(negedge clk);
    next_ready = 1'b0;
    seq_late = 1'b0;
    slots = s_new;
    slot_valid = v_new;
    check_turn_ons($sformatf("N %0d, frame of ready", n_new), fire_last, n_new, s_new, v_new, 1'b1);
    frame_turn_ons(turn_on);
    check_turn_ons($sformatf("N %0d, first frame after ready", n_new), turn_on, n_new, s_new,
                   v_new, !in_time);
    frame_turn_ons(turn_on);
    check_turn_ons($sformatf("N %0d, second frame after ready", n_new), turn_on, n_new, s_new,
                   v_new, 1'b0);
    for (int frame = 0; frame < 3; frame++) begin
      @(negedge clk);
      checks++;
      if (lock_offset !== new_set) fail("offsets not the new set after the slots moved");
      wait_frames(1);
    end
    $display("commit_late: N %0d, ready %0d cycles ahead of frame start %0d after the switch",
             n_new, lead, frames_off + 1);
  endtask

  task automatic commits_late();
    configure(PERIOD_DEFAULT, 16, spread_slots(16, 0), '1);
    @(negedge clk);
    sync_en = 1'b1;
    channels_on = 1'b1;
    check_applied();
    own_period_check = 1'b1;
    commit_after_switch(32, 1, 2, 200, 1'b1, '1);
    commit_after_switch(16, 2, 1, 10, 1'b0, '1);
    // ready while the set of the switch is still computed, which is dropped
    commit_after_switch(32, 3, 0, 520, 1'b1, '1);
    commit_after_switch(16, 0, 1, 300, 1'b1, ~PHASES_PER_DIE'(1));
    commit_after_switch(32, 0, 3, 40, 1'b1, '1);
    // ready while the set of the switch waits armed, which is applied first
    commit_after_switch(16, 1, 0, 400, 1'b0, '1);
    checks++;
    if (fire_twice != 0)
      fail($sformatf("%0d second turn-ons in one frame, %s", fire_twice, fire_twice_first));
  endtask

  // MARK ON THE LEADER
  // The stand-in enumeration and sequencer move N and the slots to the full
  // set at a full switch, as the die does.
  task automatic full_inputs(input int n, input int first, input logic [PHASES_PER_DIE-1:0] v);
    wait_frames(1);
    @(negedge clk);
    full_phases = NPHASE_W'(n);
    full_slots  = spread_slots(n, first);
    full_valid  = v;
    full_held   = 1'b1;
  endtask

  // Raises the due input just after a frame start and follows the wait to
  // its end. Every full switch must carry the full-set offsets, a held one
  // with every phase off and no turn-on in its frame, and the first frame
  // of an enabled one turns on at the full-set slots.
  task automatic mark_round(input string what, input int enabled_wanted, input int held_wanted,
                            input bit held_commit = 1'b0);
    logic [PHASES_PER_DIE*TIME_W-1:0] full_set;
    logic [PHASES_PER_DIE-1:0] full_used;
    int turn_on[PHASES_PER_DIE];
    bit ended;
    bit held_last;
    bit enabled_last;
    int held;
    int enabled;
    full_set = expected_set(period, full_phases, full_slots, full_valid);
    full_used = used_bits(full_phases, full_slots, full_valid);
    wait_frames(1);
    @(negedge clk);
    share_full = 1'b1;
    shed_held = held_commit;
    ended = 1'b0;
    held_last = 1'b0;
    enabled_last = 1'b0;
    held = 0;
    enabled = 0;
    for (int frame = 0; frame < 12 && !ended; frame++) begin
      bit switched;
      bit hold_frame;
      @(posedge clk);
      while (!frame_start) @(posedge clk);
      ended = due_end === 1'b1;
      switched = full_switch === 1'b1;
      hold_frame = lock_slot_valid === '0;
      if (switched) begin
        checks++;
        if (lock_offset !== full_set || (!hold_frame && lock_slot_valid !== full_used))
          fail($sformatf(
               "%s: offsets %h valid %b at the full switch, expected %h %b",
               what,
               lock_offset,
               lock_slot_valid,
               full_set,
               full_used
               ));
      end
      // the turn-ons of a frame are final once its closing frame start has
      // passed the falling edge
      @(negedge clk);
      #1;
      if (held_last)
        check_turn_ons({what, ", held full switch frame"}, fire_last, int'(full_phases),
                       full_slots, full_valid, 1'b1);
      if (enabled_last)
        check_turn_ons({what, ", full switch frame"}, fire_last, int'(full_phases), full_slots,
                       full_valid, 1'b0);
      held_last = 1'b0;
      enabled_last = 1'b0;
      if (switched) begin
        note_config(int'(full_phases), full_slots, full_valid);
        phases = full_phases;
        slots = full_slots;
        slot_valid = full_valid;
        held_last = hold_frame;
        enabled_last = !hold_frame;
        if (hold_frame) held++;
        else enabled++;
      end
    end
    if (enabled_last) begin
      frame_turn_ons(turn_on);
      check_turn_ons({what, ", full switch frame"}, turn_on, int'(full_phases), full_slots,
                     full_valid, 1'b0);
    end
    @(negedge clk);
    checks++;
    if (!ended || enabled != enabled_wanted || held != held_wanted)
      fail($sformatf("%s: wait ended %b, %0d full switches and %0d held, expected %0d and %0d",
                     what, ended, enabled, held, enabled_wanted, held_wanted));
    $display("mark: %s, %0d full switches so far, %0d enabled and %0d held in the round", what,
             full_switches, enabled, held);
  endtask

  task automatic mark_leader();
    configure(PERIOD_DEFAULT, 6, spread_slots(6, 0), 4'b0011);
    @(negedge clk);
    sync_en = 1'b1;
    channels_on = 1'b1;
    check_applied();
    own_period_check = 1'b1;
    full_inputs(16, 1, '1);
    mark_round("plain", 2, 0);

    // back to a shed set, then a GO outstanding for three frames
    configure(PERIOD_DEFAULT, 8, spread_slots(8, 2), 4'b0101);
    check_applied();
    @(negedge clk);
    exchange = 1'b1;
    fork
      mark_round("GO outstanding", 2, 0);
      begin
        wait_frames(3);
        @(negedge clk);
        exchange = 1'b0;
      end
    join

    // widths outside 4 to 127 send no mark, so the wait holds at D + 5 and
    // brings the full set at D + 6
    configure(PERIOD_DEFAULT, 8, spread_slots(8, 1), 4'b0110);
    check_applied();
    sync_width = 8'd3;
    mark_round("width 3", 1, 1);
    configure(PERIOD_DEFAULT, 8, spread_slots(8, 1), 4'b0110);
    check_applied();
    sync_width = 8'd128;
    mark_round("width 128", 1, 1);
    configure(PERIOD_DEFAULT, 8, spread_slots(8, 1), 4'b0110);
    check_applied();
    sync_width = 8'd4;
    mark_round("width 4", 2, 0);
    configure(PERIOD_DEFAULT, 8, spread_slots(8, 1), 4'b0110);
    check_applied();
    sync_width = 8'd127;
    mark_round("width 127", 2, 0);
    sync_width = 8'd16;

    // With the full set in force and nothing held the die needs no switch,
    // so it sends no mark, holds nothing and makes no switch at D + 6.
    configure(PERIOD_DEFAULT, 16, full_slots, full_valid);
    check_applied();
    mark_round("no need", 0, 0);
    sync_width = 8'd3;
    mark_round("no need, width 3", 0, 0);
    sync_width = 8'd16;

    // a held shed commit alone makes the need, with the full N in force
    mark_round("shed commit held", 2, 0, 1'b1);
    sync_width = 8'd3;
    mark_round("shed commit held, width 3", 1, 1, 1'b1);
    sync_width = 8'd16;

    // the need ends before D + 5, when a commit of the full set switches
    configure(PERIOD_DEFAULT, 8, spread_slots(8, 1), 4'b0110);
    check_applied();
    sync_width = 8'd3;
    next_phases = full_phases;
    next_slots  = full_slots;
    next_valid  = full_valid;
    next_ready  = 1'b1;
    fork
      mark_round("need ended by a commit", 0, 0);
      begin
        wait_frames(3);
        @(negedge clk);
        switch_armed = 1'b1;
        @(posedge clk);
        while (!frame_start) @(posedge clk);
        @(negedge clk);
        switch_armed = 1'b0;
        next_ready = 1'b0;
        note_config(int'(full_phases), full_slots, full_valid);
        phases = full_phases;
        slots = full_slots;
        slot_valid = full_valid;
      end
    join
    sync_width = 8'd16;

    // a GO outstanding through the whole wait
    configure(PERIOD_DEFAULT, 8, spread_slots(8, 2), 4'b0101);
    check_applied();
    @(negedge clk);
    exchange = 1'b1;
    mark_round("GO outstanding through the wait", 1, 1);
    @(negedge clk);
    exchange = 1'b0;
    configure(PERIOD_DEFAULT, 8, spread_slots(8, 3), 4'b1001);
    check_applied();

    // a new period and a new full set, taken after a frame start
    full_inputs(32, 3, 4'b1110);
    wait_frames(1);
    @(negedge clk);
    period = PERIOD_MAX;
    configure(PERIOD_MAX, 8, spread_slots(8, 3), 4'b1001);
    check_applied();
    mark_round("new period", 2, 0);
    configure(PERIOD_MIN, 4, spread_slots(4, 0), 4'b0001);
    check_applied();
    full_inputs(31, 2, '1);
    mark_round("short period", 2, 0);

    // A commit switch at the frame start of a full switch wins. Its N
    // differs from the full set's, so the leader marks again and switches
    // at the next frame start and at D + 6.
    configure(PERIOD_DEFAULT, 8, spread_slots(8, 0), 4'b0011);
    check_applied();
    full_inputs(16, 0, '1);
    begin
      logic [PHASES_PER_DIE*TIME_W-1:0] commit_set;
      next_phases = 6'd12;
      next_slots  = spread_slots(12, 1);
      next_valid  = '1;
      next_ready  = 1'b1;
      commit_set  = expected_set(period, 12, next_slots, next_valid);
      wait_frames(2);
      @(negedge clk);
      share_full = 1'b1;
      wait_frames(1);
      @(negedge clk);
      switch_armed = 1'b1;
      @(posedge clk);
      while (!frame_start) @(posedge clk);
      checks++;
      if (!full_switch || lock_offset !== commit_set ||
          lock_slot_valid !== used_bits(12, next_slots, next_valid))
        fail($sformatf("commit at a full switch: switch %b offsets %h, expected the commit set %h",
                       full_switch, lock_offset, commit_set));
      @(negedge clk);
      switch_armed = 1'b0;
      next_ready = 1'b0;
      note_config(12, next_slots, next_valid);
      phases = 6'd12;
      slots = next_slots;
      slot_valid = next_valid;
    end
    mark_round("after a commit at a full switch", 2, 0);

    // With no full set held the wait ends in a hold that only a commit
    // switch ends. The held shed commit makes the need.
    configure(PERIOD_DEFAULT, 8, spread_slots(8, 3), 4'b1001);
    check_applied();
    @(negedge clk);
    full_held = 1'b0;
    mark_round("no full set", 0, 0, 1'b1);
    checks++;
    if (lock_hold !== 1'b1) fail("no full set: no hold after the wait");
    next_phases = 6'd8;
    next_slots  = spread_slots(8, 1);
    next_valid  = 4'b0011;
    next_ready  = 1'b1;
    wait_frames(2);
    @(negedge clk);
    switch_armed = 1'b1;
    @(posedge clk);
    while (!frame_start) @(posedge clk);
    checks++;
    if (lock_slot_valid !== used_bits(8, next_slots, next_valid))
      fail($sformatf("no full set: phases %b at the commit switch that ends the hold",
                     lock_slot_valid));
    @(negedge clk);
    switch_armed = 1'b0;
    next_ready = 1'b0;
    shed_held = 1'b0;
    note_config(8, next_slots, next_valid);
    phases = 6'd8;
    slots = next_slots;
    slot_valid = next_valid;
    checks++;
    if (lock_hold !== 1'b0) fail("no full set: hold after the commit switch");
    wait_frames(3);
    if (marks_seen < 9) fail($sformatf("only %0d marked pulses", marks_seen));
    if (fire_twice != 0)
      fail($sformatf("%0d second turn-ons in one frame, %s", fire_twice, fire_twice_first));
  endtask

  localparam int FOLLOW_ROUNDS = 18;
  localparam int STOP_ROUND = 16;  // the stand-in leader stops
  localparam int WAIT_SWITCH = 6;  // frame starts from D to the end of the wait
  localparam int FOLLOW_FRAMES = 10;  // frame starts of a round from D

  int follow_round;
  int full_switches_follow;
  int follow_switch_count[FOLLOW_ROUNDS];  // full switches with phases enabled
  int follow_held_count[FOLLOW_ROUNDS];  // full switches with every phase held off
  int follow_end_count[FOLLOW_ROUNDS];  // ends of the wait
  longint follow_switch_time[FOLLOW_ROUNDS];  // first full switch with phases enabled
  longint follow_switch_frame[FOLLOW_ROUNDS];
  longint follow_end_frame[FOLLOW_ROUNDS];  // first end of the wait
  logic [PHASES_PER_DIE*TIME_W-1:0] follow_switch_offset[FOLLOW_ROUNDS];
  longint die_frames;  // frame starts of the die since reset

  always @(posedge clk) begin
    if (!rst_n) begin
      die_frames <= 0;
    end else if (frame_start) begin
      die_frames <= die_frames + 1;
    end
    if (rst_n && scenario inside {MARK_FOLLOW, MARK_NARROW} && follow_round < FOLLOW_ROUNDS) begin
      if (full_switch && lock_slot_valid == '0) begin
        follow_held_count[follow_round]++;
      end else if (full_switch) begin
        if (follow_switch_count[follow_round] == 0) begin
          follow_switch_time[follow_round] = $time - 2 * HALF;
          follow_switch_frame[follow_round] = die_frames;
          follow_switch_offset[follow_round] = lock_offset;
        end
        follow_switch_count[follow_round]++;
        full_switches_follow++;
      end
      if (due_end) begin
        if (follow_end_count[follow_round] == 0) follow_end_frame[follow_round] = die_frames;
        follow_end_count[follow_round]++;
      end
    end
    // the stand-in enumeration takes the full N at a full switch
    if (rst_n && scenario inside {MARK_FOLLOW, MARK_NARROW} && full_switch) phases <= full_phases;
  end

  // MARK ON A FOLLOWER
  // Each round raises the due input just after a frame start R0 of the die,
  // or at a given count of the frame R0 begins, so D, the first frame start
  // that closes a flagged frame, is R0 + 1 while the input rises by count
  // W + line delay + 16. The stand-in leader sends one pulse of the round's
  // width at the frame start near R0 + pulse frame, and plain pulses
  // otherwise. At the reset width of 16 a plain pulse reads 15 to 17 cycles
  // low and a marked one 31 to 33. A mark is taken at the frame start after
  // its pulse, and the wait goes on to D + 6, where a die that took a mark,
  // holds or needs the switch switches again. A die that needs the switch
  // holds its phases off from D + 5, or from D when the pulse at D was
  // unknown. The need comes from N 4 in force against the full set's 16, or
  // from the held shed commit input with N 16 in force. One round reads an
  // unknown pulse at D and a marked one two frames later, which the holding
  // die must take.
  task automatic mark_follower();
    int widths[FOLLOW_ROUNDS] = '{32, 22, 16, 32, 32, 27, 32, 32, 16, 22, 22, 32, 32, 32, 32, 22, 0, 16};
    int pulse_frames[FOLLOW_ROUNDS] = '{0, 0, 0, 3, 5, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    bit due[FOLLOW_ROUNDS] = '{1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1};
    // N in force at the start of the round, and the held shed commit input
    int round_phases[FOLLOW_ROUNDS] = '{4, 4, 4, 4, 4, 4, 4, 4, 16, 16, 16, 16, 4, 4, 16, 4, 4, 16};
    bit held_commit[FOLLOW_ROUNDS] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1};
    // count of frame R0 at which the due input rises, -1 just after its start
    int due_at[FOLLOW_ROUNDS] = '{-1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, 50, 56, -1, -1, -1, -1};
    bit extra[FOLLOW_ROUNDS] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0};
    bit held_set[FOLLOW_ROUNDS] = '{1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b0};
    // first full switch with phases enabled, counted from R0 + 1, -1 for none
    int wanted[FOLLOW_ROUNDS] = '{0, WAIT_SWITCH, WAIT_SWITCH, 3, 5, -1, -1, WAIT_SWITCH, -1, -1, WAIT_SWITCH, 0, 0, WAIT_SWITCH + 1, 0, 2, WAIT_SWITCH, -1};
    int wanted_count[FOLLOW_ROUNDS] = '{2, 1, 1, 2, 2, 0, 0, 1, 0, 0, 1, 2, 2, 1, 2, 2, 1, 0};
    int wanted_held[FOLLOW_ROUNDS] = '{0, WAIT_SWITCH, 1, 0, 0, 0, 0, WAIT_SWITCH, 0, 0, WAIT_SWITCH, 0, 0, 1, 0, 2, WAIT_SWITCH, 0};
    // end of the wait counted from R0 + 1, -1 for none
    int wanted_end[FOLLOW_ROUNDS] = '{WAIT_SWITCH, WAIT_SWITCH, WAIT_SWITCH, WAIT_SWITCH, WAIT_SWITCH, -1, -1, WAIT_SWITCH, WAIT_SWITCH, WAIT_SWITCH, WAIT_SWITCH, WAIT_SWITCH, WAIT_SWITCH, WAIT_SWITCH + 1, WAIT_SWITCH, WAIT_SWITCH, WAIT_SWITCH, WAIT_SWITCH};
    // a marked pulse sent later in the round, at this frame, -1 for none
    int later_marks[FOLLOW_ROUNDS] = '{-1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, 2, -1, -1};
    bit wanted_hold[FOLLOW_ROUNDS] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1};
    start_follower(int'($urandom_range(0, 24)) - 12);
    wait_lead_periods(200);
    @(negedge clk);
    full_phases = 6'd16;
    full_slots  = spread_slots(16, 1);
    full_valid  = '1;
    full_held   = 1'b1;
    wait_lead_periods(2);
    foreach (widths[round]) begin
      real error;
      longint d_frame;
      logic [PHASES_PER_DIE*TIME_W-1:0] full_set;
      full_set = expected_set(period, 16, full_slots, full_valid);
      // The stop round stops the stand-in leader, as a leader reset does.
      // The die reads no pulse, enters fallback and stays there.
      if (round == STOP_ROUND) begin
        checks++;
        if (!lock_locked || lock_fallback) fail("follower not locked after the marks");
      end
      @(negedge clk);
      phases = NPHASE_W'(round_phases[round]);
      for (int frame = -1; frame < FOLLOW_FRAMES; frame++) begin
        if (frame == pulse_frames[round] - 1) begin
          @(posedge lead_clk iff lead_count == 10);
          if (widths[round] == 0) lead_on = 1'b0;
          else lead_mark_width = widths[round];
          if (extra[round]) lead_extra_at = lead_length - 60;
        end
        if (frame == later_marks[round] - 1) begin
          @(posedge lead_clk iff lead_count == 10);
          lead_mark_width = 32;
        end
        wait_frames(1);
        if (frame == -1) begin
          d_frame = die_frames + 1;
          @(negedge clk);
          full_held = held_set[round];
          shed_held = held_commit[round];
          if (due_at[round] >= 0) begin
            @(posedge clk iff int'(frame_count) == due_at[round]);
            @(negedge clk);
          end
          share_full = due[round];
        end
      end
      @(negedge clk);
      share_full = 1'b0;
      error = 0.0;
      checks += 3;
      if (follow_switch_count[round] != wanted_count[round] ||
          (wanted[round] >= 0 && follow_switch_frame[round] - d_frame != wanted[round]))
        fail($sformatf("round %0d, width %0d: %0d full switches, the first at D + %0d, expected %0d from D + %0d",
                       round, widths[round], follow_switch_count[round],
                       follow_switch_frame[round] - d_frame, wanted_count[round], wanted[round]));
      if (lock_hold !== wanted_hold[round] || follow_held_count[round] != wanted_held[round])
        fail($sformatf("round %0d, width %0d: hold %b after %0d held switches, expected %b after %0d",
                       round, widths[round], lock_hold, follow_held_count[round], wanted_hold[round],
                       wanted_held[round]));
      if ((wanted_end[round] < 0) ? follow_end_count[round] != 0 :
          (follow_end_count[round] == 0 || follow_end_frame[round] - d_frame != wanted_end[round]))
        fail($sformatf("round %0d, width %0d: %0d ends of the wait, the first at D + %0d, expected D + %0d",
                       round, widths[round], follow_end_count[round],
                       follow_end_frame[round] - d_frame, wanted_end[round]));
      if (follow_switch_count[round] != 0) begin
        if (wanted[round] < WAIT_SWITCH) begin
          error = real'(follow_switch_time[round] - lead_mark_at - 2 * lead_half * longint'(
                        period[TIME_W-1:8])) / real'(2 * lead_half);
          if (error < 0) error = -error;
          if (error > TARGET_COUNTS + 1.0)
            fail($sformatf("width %0d: full switch %.2f counts from the next leader frame start",
                           widths[round], error));
        end
        if (follow_switch_offset[round] !== full_set)
          fail($sformatf("width %0d: offsets %h at the full switch, expected %h", widths[round],
                         follow_switch_offset[round], full_set));
      end
      $display("mark_follow: round %0d, width %0d, due %b at count %0d, N %0d, shed commit %b, second pulse %b, %0d full switches from D + %0d, %0d held, %0d ends of the wait from D + %0d, %.2f counts from the leader",
               round, widths[round], due[round], due_at[round], round_phases[round],
               held_commit[round], extra[round], follow_switch_count[round],
               follow_switch_count[round] != 0 ? follow_switch_frame[round] - d_frame : -1,
               follow_held_count[round], follow_end_count[round],
               follow_end_count[round] != 0 ? follow_end_frame[round] - d_frame : -1, error);
      follow_round = round + 1;
    end
    checks++;
    if (!lock_fallback) fail("follower not in fallback after the leader stopped");
  endtask

  // PLAIN AND MARKED PULSES BELOW THE BLACKOUT
  // Widths of 4 to 7 with the blackout at 8 and the capture window at 2w + 3,
  // with N 4 in force against the full set's 16. A plain pulse must read
  // plain, so the flagged frame starts no hold and the wait ends with one
  // held full switch at D + 5 and one with phases enabled at D + 6. A
  // marked one must make a full switch with phases enabled at the mark and
  // another at D + 6, and none held.
  task automatic mark_narrow();
    int widths[8] = '{4, 4, 5, 5, 6, 6, 7, 7};
    bit marked[8] = '{1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1};
    start_follower(int'($urandom_range(0, 24)) - 12);
    wait_lead_periods(200);
    @(negedge clk);
    full_phases = 6'd16;
    full_slots  = spread_slots(16, 1);
    full_valid  = '1;
    full_held   = 1'b1;
    checks++;
    if (!lock_locked || lock_fallback) fail("follower not locked before the narrow pulses");
    foreach (widths[round]) begin
      @(negedge clk);
      sync_width = 8'(widths[round]);
      capture_window = 8'(2 * widths[round] + 3);
      wait_lead_periods(3);
      @(negedge clk);
      phases = 6'd4;
      share_full = 1'b1;
      @(posedge lead_clk iff lead_count == 10);
      if (marked[round]) lead_mark_width = 2 * widths[round];
      repeat (3) begin
        @(posedge lead_clk);
        while (lead_count != 0) @(posedge lead_clk);
      end
      // past D + 6, so a plain reading has ended its wait
      wait_frames(6);
      checks++;
      if (follow_switch_count[round] != (marked[round] ? 2 : 1) ||
          follow_held_count[round] != (marked[round] ? 0 : 1) || follow_end_count[round] != 1 ||
          lock_hold !== 1'b0)
        fail($sformatf(
             "width %0d, %s pulse: %0d full switches, %0d held, %0d ends of the wait, hold %b",
             widths[round],
             marked[round] ? "marked" : "plain",
             follow_switch_count[round],
             follow_held_count[round],
             follow_end_count[round],
             lock_hold
             ));
      $display("mark_narrow: width %0d, marked %b, %0d full switches, %0d held, locked %b",
               widths[round], marked[round], follow_switch_count[round], follow_held_count[round],
               lock_locked);
      @(negedge clk);
      share_full  = 1'b0;
      follow_round = round + 1;
    end
    checks++;
    if (!lock_locked || lock_fallback) fail("follower not locked after the narrow pulses");
  endtask

  // ALIGN NEXT TO A FRAME START
  // An align k cycles after a frame start ends that frame after k + 1
  // cycles. The leader's pulse must keep its width, checked every cycle by
  // the pulse model, and a frame start that comes while it runs sends none.
  int pulses_sent;
  logic pull_before;

  always @(posedge clk) begin
    if (rst_n && sync_pull && !pull_before) pulses_sent++;
    pull_before <= sync_pull;
  end

  task automatic align_pulses();
    int after[7] = '{0, 1, 2, 7, 14, 15, 16};
    @(negedge clk);
    sync_en = 1'b1;
    wait_frames(3);
    foreach (after[round]) begin
      int sent_before;
      sent_before = pulses_sent;
      do @(negedge clk); while (!frame_start);
      repeat (after[round]) @(negedge clk);
      frame_align = 1'b1;
      @(negedge clk);
      frame_align = 1'b0;
      wait_frames(3);
      checks++;
      if (pulses_sent - sent_before < ((after[round] >= int'(sync_width)) ? 3 : 2))
        fail($sformatf("align %0d cycles after a frame start: %0d pulses in the next frames",
                       after[round], pulses_sent - sent_before));
      $display("align: %0d cycles after a frame start, %0d pulses", after[round],
               pulses_sent - sent_before);
    end
  endtask

  // ACQUISITION
  // The die runs its own frames at a random phase against the leader until
  // the acquire input rises. The first SYNC fall then moves its count, and
  // follower lock follows within M + 3 leader periods.
  int loads_seen;
  longint load_cycle;

  always @(posedge clk) begin
    if (rst_n && lock_load) begin
      loads_seen++;
      load_cycle = edge_count;
    end
  end

  task automatic acquisition();
    int lead_cycles;
    leader = 1'b0;
    sync_en = 1'b0;
    lead_run = 1'b1;
    lead_on = 1'b1;
    lead_cycles = int'(period[TIME_W-1:8]) + 1;
    for (int round = 0; round < 4; round++) begin
      longint rise_cycle;
      longint locked_cycle;
      longint limit;
      int loads_before;
      bit pulled;
      bit fell_back;
      @(negedge clk);
      rst_n   = 1'b0;
      acquire = 1'b0;
      repeat ($urandom_range(2, 2 * lead_cycles)) @(negedge clk);
      rst_n = 1'b1;
      repeat ($urandom_range(10, 3 * lead_cycles)) @(negedge clk);
      loads_before = loads_seen;
      acquire = 1'b1;
      rise_cycle = edge_count;
      limit = longint'((1 << log2_m_setting) + 3) * longint'(lead_cycles) + 64;
      pulled = 1'b0;
      fell_back = 1'b0;
      while (!lock_locked && edge_count - rise_cycle < 2 * limit) begin
        @(negedge clk);
        pulled |= sync_pull;
        fell_back |= lock_fallback;
        if (loads_seen != loads_before && !measure) begin
          worst_frame = 0;
          worst_turn_on = 0;
          periods_measured = 0;
          measure = 1'b1;
        end
      end
      locked_cycle = edge_count;
      $display(
          "round %0d: count loaded %0d cycles and locked %0d cycles (%.2f periods) after acquire rose",
          round, load_cycle - rise_cycle, locked_cycle - rise_cycle,
          real'(locked_cycle - rise_cycle) / real'(lead_cycles));
      checks++;
      if (loads_seen != loads_before + 1)
        fail($sformatf("%0d count loads for one acquisition", loads_seen - loads_before));
      else if (load_cycle - rise_cycle > lead_cycles + LINE_DELAY + 8)
        fail("count loaded later than the first SYNC fall");
      if (!lock_locked) fail("not locked within twice the bound");
      else if (locked_cycle - rise_cycle > limit) fail("locked later than M + 3 periods");
      wait_lead_periods(100);
      measure = 1'b0;
      repeat (100) @(negedge clk);
      pulled |= sync_pull;
      fell_back |= lock_fallback;
      $display(
          "round %0d: worst frame start %.2f counts, last slot turn-on %.2f counts over %0d periods",
          round, worst_frame, worst_turn_on, periods_measured);
      checks++;
      if (pulled || fell_back) fail("SYNC pulled or fallback during acquisition");
      if (!lock_locked || loads_seen != loads_before + 1) fail("lock lost after acquisition");
      if (worst_frame > TARGET_COUNTS || worst_turn_on > TARGET_COUNTS)
        fail("frame starts beyond 3 counts of the leader after acquisition");
      if (periods_measured < 95) fail("too few periods measured");
    end
  endtask

  // The leader is lost and, while the die is in fallback, a new leader on
  // another clock and 12 counts later starts to pull SYNC. The leader index
  // changes only after the die has aligned on the merged pulse.
  task automatic relock();
    longint moved_cycle;
    longint left_cycle;
    longint locked_cycle;
    longint limit;
    int lead_cycles;
    bit pulled;
    real new_rate;
    start_follower(-3);
    wait_lead_periods(40);
    checks++;
    if (!lock_locked) fail("not locked before the loss");
    lead_on = 1'b0;
    wait_frames(loss_count_setting + 2);
    checks++;
    if (!lock_fallback) fail("no fallback after the loss");

    // new leader
    wait_frames(10);
    lead_run = 1'b0;
    repeat (12) @(posedge lead_clk);
    lead_half = HALF + ppm - 300;
    lead_run  = 1'b1;
    lead_on   = 1'b1;
    wait_frames(60);
    checks++;
    if (!lock_fallback) fail("left fallback before the leader changed");

    // leader index moves
    lead_cycles = int'(period[TIME_W-1:8]) + 1;
    @(negedge clk);
    leader_index = 3'd1;
    moved_cycle  = edge_count;
    while (lock_fallback && edge_count - moved_cycle < 2 * lead_cycles) @(negedge clk);
    left_cycle = edge_count;
    $display("fallback left %0d cycles after the leader index moved", left_cycle - moved_cycle);
    checks++;
    if (lock_fallback) fail("still in fallback a frame after the leader index moved");
    if (lock_locked) fail("lock reported as fallback was left");
    worst_frame = 0;
    worst_turn_on = 0;
    periods_measured = 0;
    measure = 1'b1;
    pulled = 1'b0;
    limit = longint'((1 << log2_m_setting) + 3) * longint'(lead_cycles) + 64;
    while (!lock_locked && edge_count - left_cycle < 2 * limit) begin
      @(negedge clk);
      pulled |= sync_pull;
    end
    locked_cycle = edge_count;
    new_rate = real'(period) * real'(ppm - 300) * 1.0e-6;
    $display("locked %.2f periods after fallback was left, first window trim %0d, rate %.1f",
             real'(locked_cycle - left_cycle) / real'(lead_cycles), m0.first_trim, new_rate);
    checks++;
    if (!lock_locked) fail("not locked within twice the bound");
    else if (locked_cycle - left_cycle > limit) fail("locked later than M + 3 periods");
    if (real'(m0.first_trim) > new_rate + 256.0 / (1 << log2_m_setting) + 4.0 ||
        real'(m0.first_trim) < new_rate - 256.0 / (1 << log2_m_setting) - 4.0)
      fail("first window after the new leader is off the rate");
    wait_lead_periods(100);
    measure = 1'b0;
    repeat (100) @(negedge clk);
    pulled |= sync_pull;
    $display("worst frame start %.2f counts, last slot turn-on %.2f counts over %0d periods",
             worst_frame, worst_turn_on, periods_measured);
    checks++;
    if (pulled || lock_fallback) fail("SYNC pulled or fallback after the new leader");
    if (!lock_locked) fail("lock lost after the new leader");
    if (worst_frame > TARGET_COUNTS || worst_turn_on > TARGET_COUNTS)
      fail("frame starts beyond 3 counts of the new leader");
    if (periods_measured < 95) fail("too few periods measured");

    // a leader change while following leaves the die as it is
    @(negedge clk);
    leader_index = 3'd2;
    wait_frames(3);
    checks++;
    if (lock_fallback || !lock_locked) fail("leader change moved a locked follower");
  endtask

  initial begin
    errors = 0;
    checks = 0;
    frames_checked = 0;
    periods_measured = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    read_settings();
    rst_n = 1'b0;
    die_rst_n = 1'b0;
    period = PERIOD_DEFAULT;
    sync_width = 8'd16;
    capture_window = 8'd32;
    max_slew = 8'd8;
    log2_m = 4'(log2_m_setting);
    loss_count = 4'(loss_count_setting);
    zero_bin = 8'd1;
    fallback_bin = 8'd2;
    blackout = 8'd8;
    leader = 1'b1;
    sync_en = 1'b0;
    phases = 6'd4;
    slots = spread_slots(4, 0);
    slot_valid = '1;
    switch_armed = 1'b0;
    next_phases = phases;
    next_slots = slots;
    next_valid = slot_valid;
    next_ready = 1'b0;
    seq_late = 1'b0;
    acquire = 1'b0;
    leader_index = 3'd0;
    channels_on = 1'b0;
    frame_align = 1'b0;
    full_phases = '0;
    full_slots = '0;
    full_valid = '0;
    full_held = 1'b0;
    share_full = 1'b0;
    shed_held = 1'b0;
    exchange = 1'b0;
    lead_mark_width = 0;
    lead_extra_at = 0;
    follow_round = 0;
    fire_frames = 0;
    fire_twice = 0;
    loads_seen = 0;
    edge_count = 0;
    lead_run = 1'b0;
    lead_on = 1'b0;
    beat_on = 1'b0;
    sync_stuck_low = 1'b0;
    sync_stuck_high = 1'b0;
    if (scenario == LEADER) loss_count = 4'd0;
    measure = 1'b0;
    own_period_check = 1'b0;
    note_config(4, slots, slot_valid);
    if (scenario == LEADER) begin
      phases = '0;
      slots = '0;
      slot_valid = '0;
    end
    regs_rst_n = 1'b0;
    regs_sel = 1'b0;
    regs_enable = 1'b0;
    regs_write = 1'b0;
    regs_wdata = '0;
    @(negedge clk);
    regs_rst_n = 1'b1;
    if ($value$plusargs("log2_m_write=%d", log2_m_write)) write_lock_register(log2_m_write);
    repeat (5) @(negedge clk);
    if (scenario inside {LEADER, PERIOD_WRITES, COMMIT, COMMIT_LATE, MARK, ALIGN}) rst_n = 1'b1;
    repeat (3) @(negedge clk);
    if (scenario == LEADER && lock_offset !== '0) fail("offsets not zero before the first set");

    case (scenario)
      LEADER: leader_and_offsets();
      FOLLOWER: follower();
      COMPENSATOR: compensator();
      LOSS: loss();
      MERGE: merge();
      PERIOD_WRITES: period_writes();
      COMMIT: commits();
      ACQUIRE: acquisition();
      HEARTBEAT: heartbeat();
      RELOCK: relock();
      MARK: mark_leader();
      MARK_FOLLOW: mark_follower();
      COMMIT_LATE: commits_late();
      MARK_NARROW: mark_narrow();
      ALIGN: align_pulses();
      default:
      if (scenario_name == "") fail("no +scenario=NAME plusarg");
      else fail($sformatf("no scenario named %s", scenario_name));
    endcase

    wait_frames(2);
    errors += m0.errors;
    if (scenario == MERGE) for (int d = 1; d < DIES; d++) errors += die_errors[d];
    $display("%0d checks, %0d model windows, %0d accepted falls, %0d errors", checks, m0.windows,
             m0.accepts, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
