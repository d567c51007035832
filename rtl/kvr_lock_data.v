// Frame timing from the leader's timed heartbeats while the SYNC line is dead.
module kvr_lock_data (
    clk,
    rst_n,
    line_delay_i,
    max_slew_i,
    loss_count_i,
    data_leader_i,
    data_run_i,
    dpwm_frame_start_i,
    dpwm_frame_count_i,
    follow_fall_i,
    link_rx_sync_i,
    link_rx_quiet_i,
    rx_valid_i,
    rx_type_i,
    rx_timed_i,
    rx_own_i,
    data_timed_o,
    data_dead_o,
    data_step_valid_o,
    data_step_o,
    data_trim_o
);
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"

  localparam ERROR_W = KVR_COUNT_W + 1;
  localparam SPAN_W = 10;  // frames between two timed heartbeats
  localparam [SPAN_W-1:0] SPAN_MAX = {SPAN_W{1'b1}};
  localparam TRIM_W = 12;
  localparam DELTA_W = ERROR_W + 2;  // error x 4 at most
  localparam signed [TRIM_W-1:0] TRIM_MAX = 511;  // 1/256 count, about 3,700 ppm at 531.25
  localparam [KVR_COUNT_W-1:0] TIMED_COUNT = KVR_TIMED_COUNT;
  localparam [KVR_COUNT_W-1:0] TIMED_LATENCY = KVR_TIMED_COUNT + KVR_TIMED_LATENCY;

  input wire clk;
  input wire rst_n;

  // SETTINGS
  input wire [7:0] line_delay_i;
  input wire [7:0] max_slew_i;
  input wire [3:0] loss_count_i;  // K

  // MODES
  input wire data_leader_i;
  input wire data_run_i;  // follower in fallback

  // TIMEBASE AND SYNC
  input wire dpwm_frame_start_i;
  input wire [KVR_COUNT_W-1:0] dpwm_frame_count_i;
  input wire follow_fall_i;  // counted SYNC fall, any count

  // DATA LINE
  input wire link_rx_sync_i;
  input wire link_rx_quiet_i;
  input wire rx_valid_i;
  input wire [KVR_FTYPE_W-1:0] rx_type_i;
  input wire rx_timed_i;
  input wire rx_own_i;

  // RESULTS
  output wire data_timed_o;  // leader at its timed point
  output wire data_dead_o;  // SYNC line counted dead
  output wire data_step_valid_o;
  output signed [KVR_COUNT_W-1:0] data_step_o;
  output signed [TRIM_W-1:0] data_trim_o;

  // TIMED POINT
  reg data_timed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_timed_q <= 1'b0;
    end else begin
      data_timed_q <= data_leader_i && (dpwm_frame_count_i == TIMED_COUNT);
    end
  end

  // DEAD LINE
  // A die in fallback pulls SYNC every frame, so on a working line it sees a
  // fall in every frame. K frames in a row without one mark the line dead.
  reg data_fall_seen_q;
  reg [3:0] data_quiet_frames_q;
  reg data_dead_q;

  wire [3:0] data_quiet_next = data_quiet_frames_q + 4'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_fall_seen_q <= 1'b0;
      data_quiet_frames_q <= 4'd0;
      data_dead_q <= 1'b0;
    end else if (!data_run_i) begin
      data_fall_seen_q <= 1'b0;
      data_quiet_frames_q <= 4'd0;
      data_dead_q <= 1'b0;
    end else if (follow_fall_i) begin
      data_fall_seen_q <= 1'b1;
      data_quiet_frames_q <= 4'd0;
      data_dead_q <= 1'b0;
    end else if (dpwm_frame_start_i) begin
      data_fall_seen_q <= 1'b0;
      if (!data_fall_seen_q) begin
        if (data_quiet_frames_q != 4'hf) begin
          data_quiet_frames_q <= data_quiet_next;
        end
        if (loss_count_i != 4'd0 && data_quiet_next >= loss_count_i) begin
          data_dead_q <= 1'b1;
        end
      end
    end
  end

  // START STAMP
  // The last start fall before a delivery is the start of that frame.
  reg [KVR_COUNT_W-1:0] data_stamp_q;
  reg data_stamp_quiet_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_stamp_q <= {KVR_COUNT_W{1'b0}};
      data_stamp_quiet_q <= 1'b0;
    end else if (link_rx_sync_i) begin
      data_stamp_q <= dpwm_frame_count_i;
      data_stamp_quiet_q <= link_rx_quiet_i;
    end
  end

  // TIMED HEARTBEAT
  wire data_heard = rx_valid_i && (rx_type_i == KVR_FT_SHARE) && rx_timed_i && !rx_own_i &&
      data_stamp_quiet_q;
  wire [KVR_COUNT_W-1:0] data_expected = TIMED_LATENCY + {{(KVR_COUNT_W - 8) {1'b0}}, line_delay_i};

  reg data_take_s1;
  reg signed [ERROR_W-1:0] data_error_s1;
  reg [SPAN_W-1:0] data_span_q;  // frames since the last step
  reg data_span_ok_q;  // the last step was whole and in this run

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_take_s1  <= 1'b0;
      data_error_s1 <= {ERROR_W{1'b0}};
    end else begin
      data_take_s1  <= data_heard && data_run_i && data_dead_q;
      data_error_s1 <= $signed({1'b0, data_stamp_q}) - $signed({1'b0, data_expected});
    end
  end

  // STEP AND TRIM
  // The phase error goes to the frame in progress, clamped to the slew
  // limit. The error left after a whole step is the drift since then, so
  // error x 64 / 2^j LSB, with 2^j <= span < 2^(j+1) frames, moves the trim
  // by a quarter to a half of the rate error it shows.
  wire signed [ERROR_W-1:0] data_slew = $signed({{(ERROR_W - 8) {1'b0}}, max_slew_i});
  wire data_high = data_error_s1 > data_slew;
  wire data_low = data_error_s1 < -data_slew;
  wire signed [DELTA_W-1:0] data_error_wide = {
    {(DELTA_W - ERROR_W) {data_error_s1[ERROR_W-1]}}, data_error_s1
  };

  reg data_delta_valid;
  reg signed [DELTA_W-1:0] data_delta;

  always @(*) begin
    data_delta_valid = data_span_ok_q;
    data_delta = {DELTA_W{1'b0}};
    casez (data_span_q)
      10'b1?????????: data_delta = data_error_wide >>> 3;
      10'b01????????: data_delta = data_error_wide >>> 2;
      10'b001???????: data_delta = data_error_wide >>> 1;
      10'b0001??????: data_delta = data_error_wide;
      10'b00001?????: data_delta = data_error_wide <<< 1;
      10'b000001????: data_delta = data_error_wide <<< 2;
      default: data_delta_valid = 1'b0;
    endcase
    if (data_span_q == SPAN_MAX) begin
      data_delta_valid = 1'b0;
    end
  end

  localparam SUM_W = TRIM_W + 2;

  reg signed [TRIM_W-1:0] data_trim_q;
  reg data_step_valid_q;
  reg signed [KVR_COUNT_W-1:0] data_step_q;

  wire signed [SUM_W-1:0] data_trim_sum = {{(SUM_W - TRIM_W) {data_trim_q[TRIM_W-1]}}, data_trim_q} +
      {{(SUM_W - DELTA_W) {data_delta[DELTA_W-1]}}, data_delta};
  wire signed [SUM_W-1:0] data_trim_max = {{(SUM_W - TRIM_W) {1'b0}}, TRIM_MAX};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_span_q <= SPAN_MAX;
      data_span_ok_q <= 1'b0;
      data_trim_q <= {TRIM_W{1'b0}};
      data_step_valid_q <= 1'b0;
      data_step_q <= {KVR_COUNT_W{1'b0}};
    end else if (!data_run_i || !data_dead_q) begin
      data_span_q <= SPAN_MAX;
      data_span_ok_q <= 1'b0;
      data_step_valid_q <= 1'b0;
      if (!data_run_i) begin
        data_trim_q <= {TRIM_W{1'b0}};
      end
    end else begin
      data_step_valid_q <= data_take_s1;

      if (data_take_s1) begin
        data_span_q <= {SPAN_W{1'b0}};
        data_span_ok_q <= !data_high && !data_low;
        if (data_high) begin
          data_step_q <= data_slew[KVR_COUNT_W-1:0];
        end else if (data_low) begin
          data_step_q <= -data_slew[KVR_COUNT_W-1:0];
        end else begin
          data_step_q <= data_error_s1[KVR_COUNT_W-1:0];
        end

        if (data_delta_valid) begin
          if (data_trim_sum > data_trim_max) begin
            data_trim_q <= TRIM_MAX;
          end else if (data_trim_sum < -data_trim_max) begin
            data_trim_q <= -TRIM_MAX;
          end else begin
            data_trim_q <= data_trim_sum[TRIM_W-1:0];
          end
        end
      end else if (dpwm_frame_start_i && data_span_q != SPAN_MAX) begin
        data_span_q <= data_span_q + 1'b1;
      end
    end
  end

  assign data_timed_o = data_timed_q;
  assign data_dead_o = data_dead_q;
  assign data_step_valid_o = data_step_valid_q;
  assign data_step_o = data_step_q;
  assign data_trim_o = data_trim_q;

endmodule
