// APB3 register file.
module kvr_regs (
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
    regs_ctrl_o,
    regs_period_o,
    regs_min_time_o,
    regs_kp_o,
    regs_ki_o,
    regs_kd_o,
    regs_step_window_o,
    regs_step_ctrl_o,
    regs_softstart_o,
    regs_share_o,
    regs_shed_o,
    regs_bus_o,
    regs_lock_o,
    regs_lock_bin_o,
    regs_charge_o,
    regs_charge_time_o,
    regs_prot_o,
    regs_prot_count_o,
    regs_shed_dwell_o,
    regs_fault_clear_o,
    status_i,
    stack_i,
    frame_num_i,
    slots_i,
    fault_i,
    ontime_i,
    local_charge_i,
    lock_trim_i,
    lock_locked_i,
    lock_fallback_i,
    vloop_step_i,
    vloop_release_i,
    link_retry_i,
    link_flag_i,
    enum_commit_i,
    link_grant_i,
    prot_cut_start_i
);
  `include "kvr_widths.vh"
  `include "kvr_regmap.vh"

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

  // SETTINGS
  output wire [31:0] regs_ctrl_o;
  output wire [31:0] regs_period_o;
  output wire [31:0] regs_min_time_o;
  output wire [31:0] regs_kp_o;
  output wire [31:0] regs_ki_o;
  output wire [31:0] regs_kd_o;
  output wire [31:0] regs_step_window_o;
  output wire [31:0] regs_step_ctrl_o;
  output wire [31:0] regs_softstart_o;
  output wire [31:0] regs_share_o;
  output wire [31:0] regs_shed_o;
  output wire [31:0] regs_bus_o;
  output wire [31:0] regs_lock_o;
  output wire [31:0] regs_lock_bin_o;
  output wire [31:0] regs_charge_o;
  output wire [31:0] regs_charge_time_o;
  output wire [31:0] regs_prot_o;
  output wire [31:0] regs_prot_count_o;
  output wire [31:0] regs_shed_dwell_o;
  output wire [6:0] regs_fault_clear_o;

  // STATUS
  input wire [31:0] status_i;
  input wire [31:0] stack_i;
  input wire [31:0] frame_num_i;
  input wire [31:0] slots_i;
  input wire [6:0] fault_i;
  input wire [31:0] ontime_i;
  input wire [127:0] local_charge_i;
  input signed [KVR_TIME_W-1:0] lock_trim_i;
  input wire lock_locked_i;
  input wire lock_fallback_i;

  // EVENT PULSES
  input wire vloop_step_i;
  input wire vloop_release_i;
  input wire link_retry_i;
  input wire link_flag_i;
  input wire enum_commit_i;  // configuration switch taken
  input wire link_grant_i;  // GRANT frame seen on DATA
  input wire prot_cut_start_i;  // a cut started on some phase

  // SETTING REGISTERS
  reg [31:0] regs_ctrl_q;
  reg [31:0] regs_period_q;
  reg [31:0] regs_min_time_q;
  reg [31:0] regs_kp_q;
  reg [31:0] regs_ki_q;
  reg [31:0] regs_kd_q;
  reg [31:0] regs_step_window_q;
  reg [31:0] regs_step_ctrl_q;
  reg [31:0] regs_softstart_q;
  reg [31:0] regs_share_q;
  reg [31:0] regs_shed_q;
  reg [31:0] regs_bus_q;
  reg [31:0] regs_lock_q;
  reg [31:0] regs_lock_bin_q;
  reg [31:0] regs_charge_q;
  reg [31:0] regs_charge_time_q;
  reg [31:0] regs_prot_q;
  reg [31:0] regs_prot_count_q;
  reg [31:0] regs_shed_dwell_q;
  reg [KVR_FAULT_W-1:0] regs_fault_clear_q;
  reg regs_ready_q;  // low in reset, so no transfer completes

  // EVENT COUNTERS
  reg regs_fallback_q;
  wire regs_sync_loss_event = lock_fallback_i && !regs_fallback_q;
  wire [7:0] regs_steps;
  wire [7:0] regs_releases;
  wire [7:0] regs_retries;
  wire [7:0] regs_flags;
  wire [7:0] regs_commits;
  wire [7:0] regs_joins;
  wire [7:0] regs_oc_cuts;
  wire [7:0] regs_sync_losses;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_fallback_q <= 1'b0;
    end else begin
      regs_fallback_q <= lock_fallback_i;
    end
  end

  kvr_event_count u_count_step (
      .clk          (clk),
      .rst_n        (rst_n),
      .count_event_i(vloop_step_i),
      .count_value_o(regs_steps)
  );

  kvr_event_count u_count_release (
      .clk          (clk),
      .rst_n        (rst_n),
      .count_event_i(vloop_release_i),
      .count_value_o(regs_releases)
  );

  kvr_event_count u_count_retry (
      .clk          (clk),
      .rst_n        (rst_n),
      .count_event_i(link_retry_i),
      .count_value_o(regs_retries)
  );

  kvr_event_count u_count_flag (
      .clk          (clk),
      .rst_n        (rst_n),
      .count_event_i(link_flag_i),
      .count_value_o(regs_flags)
  );

  kvr_event_count u_count_commit (
      .clk          (clk),
      .rst_n        (rst_n),
      .count_event_i(enum_commit_i),
      .count_value_o(regs_commits)
  );

  kvr_event_count u_count_join (
      .clk          (clk),
      .rst_n        (rst_n),
      .count_event_i(link_grant_i),
      .count_value_o(regs_joins)
  );

  kvr_event_count u_count_oc_cut (
      .clk          (clk),
      .rst_n        (rst_n),
      .count_event_i(prot_cut_start_i),
      .count_value_o(regs_oc_cuts)
  );

  kvr_event_count u_count_sync_loss (
      .clk          (clk),
      .rst_n        (rst_n),
      .count_event_i(regs_sync_loss_event),
      .count_value_o(regs_sync_losses)
  );

  // STATUS WORDS
  reg [31:0] regs_events_word;
  reg [31:0] regs_lock_status_word;
  reg [31:0] regs_stack_events_word;

  always @(*) begin
    regs_events_word = 32'd0;
    regs_events_word[KVR_EVENTS_STEPS_LSB+:KVR_EVENTS_STEPS_W] = regs_steps;
    regs_events_word[KVR_EVENTS_RELEASES_LSB+:KVR_EVENTS_RELEASES_W] = regs_releases;
    regs_events_word[KVR_EVENTS_RETRIES_LSB+:KVR_EVENTS_RETRIES_W] = regs_retries;
    regs_events_word[KVR_EVENTS_FLAGS_LSB+:KVR_EVENTS_FLAGS_W] = regs_flags;

    regs_lock_status_word = 32'd0;
    regs_lock_status_word[KVR_LOCK_STATUS_TRIM_LSB+:KVR_LOCK_STATUS_TRIM_W] = lock_trim_i;
    regs_lock_status_word[KVR_LOCK_STATUS_LOCKED] = lock_locked_i;
    regs_lock_status_word[KVR_LOCK_STATUS_FALLBACK] = lock_fallback_i;
    regs_lock_status_word[KVR_LOCK_STATUS_SYNC_LOSSES_LSB+:KVR_LOCK_STATUS_SYNC_LOSSES_W] =
        regs_sync_losses;

    regs_stack_events_word = 32'd0;
    regs_stack_events_word[KVR_STACK_EVENTS_COMMITS_LSB+:KVR_STACK_EVENTS_COMMITS_W] = regs_commits;
    regs_stack_events_word[KVR_STACK_EVENTS_JOINS_LSB+:KVR_STACK_EVENTS_JOINS_W] = regs_joins;
    regs_stack_events_word[KVR_STACK_EVENTS_OC_CUTS_LSB+:KVR_STACK_EVENTS_OC_CUTS_W] = regs_oc_cuts;
  end

  // ADDRESS DECODE
  reg [31:0] regs_read_data;
  reg regs_addr_hit;
  reg regs_addr_read_only;

  always @(*) begin
    regs_read_data = 32'd0;
    regs_addr_hit = 1'b1;
    regs_addr_read_only = 1'b0;
    case (paddr)
      KVR_REG_ID: begin
        regs_read_data = KVR_ID_VALUE;
        regs_addr_read_only = 1'b1;
      end
      KVR_REG_CTRL: regs_read_data = regs_ctrl_q;
      KVR_REG_PERIOD: regs_read_data = regs_period_q;
      KVR_REG_MIN_TIME: regs_read_data = regs_min_time_q;
      KVR_REG_KP: regs_read_data = regs_kp_q;
      KVR_REG_KI: regs_read_data = regs_ki_q;
      KVR_REG_KD: regs_read_data = regs_kd_q;
      KVR_REG_STEP_WINDOW: regs_read_data = regs_step_window_q;
      KVR_REG_STEP_CTRL: regs_read_data = regs_step_ctrl_q;
      KVR_REG_SOFTSTART: regs_read_data = regs_softstart_q;
      KVR_REG_SHARE: regs_read_data = regs_share_q;
      KVR_REG_SHED: regs_read_data = regs_shed_q;
      KVR_REG_BUS: regs_read_data = regs_bus_q;
      KVR_REG_LOCK: regs_read_data = regs_lock_q;
      KVR_REG_LOCK_BIN: regs_read_data = regs_lock_bin_q;
      KVR_REG_CHARGE: regs_read_data = regs_charge_q;
      KVR_REG_CHARGE_TIME: regs_read_data = regs_charge_time_q;
      KVR_REG_PROT: regs_read_data = regs_prot_q;
      KVR_REG_PROT_COUNT: regs_read_data = regs_prot_count_q;
      KVR_REG_SHED_DWELL: regs_read_data = regs_shed_dwell_q;
      KVR_REG_STATUS: begin
        regs_read_data = status_i;
        regs_addr_read_only = 1'b1;
      end
      KVR_REG_STACK: begin
        regs_read_data = stack_i;
        regs_addr_read_only = 1'b1;
      end
      KVR_REG_FRAME_NUM: begin
        regs_read_data = frame_num_i;
        regs_addr_read_only = 1'b1;
      end
      KVR_REG_SLOTS: begin
        regs_read_data = slots_i;
        regs_addr_read_only = 1'b1;
      end
      KVR_REG_FAULT: regs_read_data = {{(32 - KVR_FAULT_W) {1'b0}}, fault_i};
      KVR_REG_ONTIME: begin
        regs_read_data = ontime_i;
        regs_addr_read_only = 1'b1;
      end
      KVR_REG_LOCAL_CHARGE0: begin
        regs_read_data = local_charge_i[31:0];
        regs_addr_read_only = 1'b1;
      end
      KVR_REG_LOCAL_CHARGE1: begin
        regs_read_data = local_charge_i[63:32];
        regs_addr_read_only = 1'b1;
      end
      KVR_REG_LOCAL_CHARGE2: begin
        regs_read_data = local_charge_i[95:64];
        regs_addr_read_only = 1'b1;
      end
      KVR_REG_LOCAL_CHARGE3: begin
        regs_read_data = local_charge_i[127:96];
        regs_addr_read_only = 1'b1;
      end
      KVR_REG_EVENTS: begin
        regs_read_data = regs_events_word;
        regs_addr_read_only = 1'b1;
      end
      KVR_REG_LOCK_STATUS: begin
        regs_read_data = regs_lock_status_word;
        regs_addr_read_only = 1'b1;
      end
      KVR_REG_STACK_EVENTS: begin
        regs_read_data = regs_stack_events_word;
        regs_addr_read_only = 1'b1;
      end
      default: regs_addr_hit = 1'b0;
    endcase
  end

  // TRANSFER
  wire regs_access = psel && penable && regs_ready_q;
  wire regs_error = !regs_addr_hit || (pwrite && regs_addr_read_only);
  wire regs_write = regs_access && pwrite && !regs_error;

  assign pready  = regs_access;
  assign pslverr = regs_access && regs_error;
  assign prdata  = (regs_access && !pwrite && regs_addr_hit) ? regs_read_data : 32'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ready_q <= 1'b0;
    end else begin
      regs_ready_q <= 1'b1;
    end
  end

  // PERIOD CLAMP
  // Reserved bits are dropped before the compare, so they never move the field to a limit.
  wire [31:0] regs_period_field = pwdata & KVR_PERIOD_WMASK;
  wire regs_period_below = regs_period_field < KVR_PERIOD_MIN;
  wire regs_period_above = regs_period_field > KVR_PERIOD_MAX;
  wire [31:0] regs_period_wdata = regs_period_below ? KVR_PERIOD_MIN :
                                  regs_period_above ? KVR_PERIOD_MAX : regs_period_field;

  // BUS AND LOCK RULES
  // A field whose written value breaks its rule keeps its old value, and the
  // other fields of the same write are taken. BIT_CYCLES and LINE_DELAY are
  // refused together, so the pair in the register always meets the rule.
  localparam [31:0] BUS_BIT_MASK = ((32'd1 << KVR_BUS_BIT_CYCLES_W) - 1) << KVR_BUS_BIT_CYCLES_LSB;
  localparam [31:0] BUS_DELAY_MASK = ((32'd1 << KVR_BUS_LINE_DELAY_W) - 1) << KVR_BUS_LINE_DELAY_LSB;
  localparam [31:0] BUS_INTERVAL_MASK =
      ((32'd1 << KVR_BUS_SHARE_INTERVAL_W) - 1) << KVR_BUS_SHARE_INTERVAL_LSB;
  localparam [31:0] LOCK_LOG2_M_MASK = ((32'd1 << KVR_LOCK_LOG2_M_W) - 1) << KVR_LOCK_LOG2_M_LSB;
  localparam BIT_MIN_W = KVR_BUS_LINE_DELAY_W + 3;
  localparam [BIT_MIN_W-1:0] BIT_MARGIN = KVR_BUS_BIT_CYCLES_MARGIN;
  localparam [KVR_LOCK_LOG2_M_W-1:0] LOG2_M_MIN = KVR_LOCK_LOG2_M_MIN;

  wire [31:0] regs_bus_field = pwdata & KVR_BUS_WMASK;
  wire [KVR_BUS_BIT_CYCLES_W-1:0] regs_bit_cycles_field =
      regs_bus_field[KVR_BUS_BIT_CYCLES_LSB+:KVR_BUS_BIT_CYCLES_W];
  wire [KVR_BUS_LINE_DELAY_W-1:0] regs_line_delay_field =
      regs_bus_field[KVR_BUS_LINE_DELAY_LSB+:KVR_BUS_LINE_DELAY_W];
  wire [BIT_MIN_W-1:0] regs_bit_cycles_min = {1'b0, regs_line_delay_field, 2'b00} + BIT_MARGIN;
  wire regs_bit_cycles_short =
      {{(BIT_MIN_W - KVR_BUS_BIT_CYCLES_W) {1'b0}}, regs_bit_cycles_field} < regs_bit_cycles_min;
  wire regs_share_interval_zero =
      regs_bus_field[KVR_BUS_SHARE_INTERVAL_LSB+:KVR_BUS_SHARE_INTERVAL_W] ==
      {KVR_BUS_SHARE_INTERVAL_W{1'b0}};
  wire [31:0] regs_bus_keep = (regs_bit_cycles_short ? (BUS_BIT_MASK | BUS_DELAY_MASK) : 32'd0) |
      (regs_share_interval_zero ? BUS_INTERVAL_MASK : 32'd0);
  wire [31:0] regs_bus_wdata = (regs_bus_field & ~regs_bus_keep) | (regs_bus_q & regs_bus_keep);

  wire [31:0] regs_lock_field = pwdata & KVR_LOCK_WMASK;
  wire regs_log2_m_short = regs_lock_field[KVR_LOCK_LOG2_M_LSB+:KVR_LOCK_LOG2_M_W] < LOG2_M_MIN;
  wire [31:0] regs_lock_keep = regs_log2_m_short ? LOCK_LOG2_M_MASK : 32'd0;
  wire [31:0] regs_lock_wdata = (regs_lock_field & ~regs_lock_keep) | (regs_lock_q & regs_lock_keep);

  // SETTING WRITES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ctrl_q <= KVR_CTRL_RESET;
      regs_period_q <= KVR_PERIOD_RESET;
      regs_min_time_q <= KVR_MIN_TIME_RESET;
      regs_kp_q <= KVR_KP_RESET;
      regs_ki_q <= KVR_KI_RESET;
      regs_kd_q <= KVR_KD_RESET;
      regs_step_window_q <= KVR_STEP_WINDOW_RESET;
      regs_step_ctrl_q <= KVR_STEP_CTRL_RESET;
      regs_softstart_q <= KVR_SOFTSTART_RESET;
      regs_share_q <= KVR_SHARE_RESET;
      regs_shed_q <= KVR_SHED_RESET;
      regs_bus_q <= KVR_BUS_RESET;
      regs_lock_q <= KVR_LOCK_RESET;
      regs_lock_bin_q <= KVR_LOCK_BIN_RESET;
      regs_charge_q <= KVR_CHARGE_RESET;
      regs_charge_time_q <= KVR_CHARGE_TIME_RESET;
      regs_prot_q <= KVR_PROT_RESET;
      regs_prot_count_q <= KVR_PROT_COUNT_RESET;
      regs_shed_dwell_q <= KVR_SHED_DWELL_RESET;
    end else if (regs_write) begin
      case (paddr)
        KVR_REG_CTRL: regs_ctrl_q <= pwdata & KVR_CTRL_WMASK;
        KVR_REG_PERIOD: regs_period_q <= regs_period_wdata;
        KVR_REG_MIN_TIME: regs_min_time_q <= pwdata & KVR_MIN_TIME_WMASK;
        KVR_REG_KP: regs_kp_q <= pwdata & KVR_KP_WMASK;
        KVR_REG_KI: regs_ki_q <= pwdata & KVR_KI_WMASK;
        KVR_REG_KD: regs_kd_q <= pwdata & KVR_KD_WMASK;
        KVR_REG_STEP_WINDOW: regs_step_window_q <= pwdata & KVR_STEP_WINDOW_WMASK;
        KVR_REG_STEP_CTRL: regs_step_ctrl_q <= pwdata & KVR_STEP_CTRL_WMASK;
        KVR_REG_SOFTSTART: regs_softstart_q <= pwdata & KVR_SOFTSTART_WMASK;
        KVR_REG_SHARE: regs_share_q <= pwdata & KVR_SHARE_WMASK;
        KVR_REG_SHED: regs_shed_q <= pwdata & KVR_SHED_WMASK;
        KVR_REG_BUS: regs_bus_q <= regs_bus_wdata;
        KVR_REG_LOCK: regs_lock_q <= regs_lock_wdata;
        KVR_REG_LOCK_BIN: regs_lock_bin_q <= pwdata & KVR_LOCK_BIN_WMASK;
        KVR_REG_CHARGE: regs_charge_q <= pwdata & KVR_CHARGE_WMASK;
        KVR_REG_CHARGE_TIME: regs_charge_time_q <= pwdata & KVR_CHARGE_TIME_WMASK;
        KVR_REG_PROT: regs_prot_q <= pwdata & KVR_PROT_WMASK;
        KVR_REG_PROT_COUNT: regs_prot_count_q <= pwdata & KVR_PROT_COUNT_WMASK;
        KVR_REG_SHED_DWELL: regs_shed_dwell_q <= pwdata & KVR_SHED_DWELL_WMASK;
        default: ;
      endcase
    end
  end

  // FAULT CLEAR PULSE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_fault_clear_q <= {KVR_FAULT_W{1'b0}};
    end else if (regs_write && (paddr == KVR_REG_FAULT)) begin
      regs_fault_clear_q <= pwdata[KVR_FAULT_W-1:0];
    end else begin
      regs_fault_clear_q <= {KVR_FAULT_W{1'b0}};
    end
  end

  // OUTPUTS
  assign regs_ctrl_o = regs_ctrl_q;
  assign regs_period_o = regs_period_q;
  assign regs_min_time_o = regs_min_time_q;
  assign regs_kp_o = regs_kp_q;
  assign regs_ki_o = regs_ki_q;
  assign regs_kd_o = regs_kd_q;
  assign regs_step_window_o = regs_step_window_q;
  assign regs_step_ctrl_o = regs_step_ctrl_q;
  assign regs_softstart_o = regs_softstart_q;
  assign regs_share_o = regs_share_q;
  assign regs_shed_o = regs_shed_q;
  assign regs_bus_o = regs_bus_q;
  assign regs_lock_o = regs_lock_q;
  assign regs_lock_bin_o = regs_lock_bin_q;
  assign regs_charge_o = regs_charge_q;
  assign regs_charge_time_o = regs_charge_time_q;
  assign regs_prot_o = regs_prot_q;
  assign regs_prot_count_o = regs_prot_count_q;
  assign regs_shed_dwell_o = regs_shed_dwell_q;
  assign regs_fault_clear_o = regs_fault_clear_q;

endmodule
