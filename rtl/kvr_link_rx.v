// Manchester frame receiver with error window, for the DATA line and the ring.
module kvr_link_rx #(
    parameter FLAGS = 1
) (
    clk,
    rst_n,
    bit_cycles_i,
    half_cycles_i,
    sample_cycle_i,
    arm_cycles_i,
    idle_cycles_i,
    late_cycles_i,
    quiet_cycles_i,
    clear_cycles_i,
    line_i,
    rx_busy_o,
    rx_idle_o,
    rx_idle_late_o,
    rx_start_o,
    rx_sync_o,
    rx_quiet_o,
    rx_clear_o,
    rx_valid_o,
    rx_discard_o,
    rx_frame_o,
    rx_probe_o,
    rx_flag_pull_o
);
  `include "kvr_frames.vh"

  input wire clk;
  input wire rst_n;
  input wire [KVR_BIT_CYCLES_W-1:0] bit_cycles_i;
  input wire [KVR_BIT_CYCLES_W-1:0] half_cycles_i;  // first half, shorter when odd
  input wire [KVR_BIT_CYCLES_W-1:0] sample_cycle_i;
  input wire [KVR_QUIET_W-1:0] arm_cycles_i;
  input wire [KVR_QUIET_W-1:0] idle_cycles_i;
  input wire [KVR_QUIET_W-1:0] late_cycles_i;  // one bit time past idle
  input wire [KVR_CLEAR_W-1:0] quiet_cycles_i;  // recessive line ahead of a timed start
  input wire [KVR_CLEAR_W-1:0] clear_cycles_i;  // recessive line for a timed request
  input wire line_i;  // synchronized, high is recessive
  output wire rx_busy_o;
  output wire rx_idle_o;
  output wire rx_idle_late_o;
  output wire rx_start_o;  // start bit confirmed
  output wire rx_sync_o;  // hard sync on a start fall, one cycle after the fall
  output wire rx_quiet_o;  // that fall followed quiet_cycles_i of recessive line
  output wire rx_clear_o;  // recessive line for clear_cycles_i
  output wire rx_valid_o;
  output wire rx_discard_o;  // frame flagged or dropped at its end
  output wire [KVR_FRAME_DATA_W-1:0] rx_frame_o;  // {type, id, payload}
  output wire rx_probe_o;  // rx_frame_o is the probe frame
  output wire rx_flag_pull_o;

  // STATES
  localparam [1:0] RX_LISTEN = 2'd0;  // wait for idle after reset
  localparam [1:0] RX_HUNT = 2'd1;
  localparam [1:0] RX_FRAME = 2'd2;
  localparam [1:0] RX_WINDOW = 2'd3;

  reg [1:0] rx_state_q;
  reg rx_line_q;
  reg [KVR_QUIET_W-1:0] rx_quiet_q;
  reg [KVR_BIT_CYCLES_W-1:0] rx_count_q;
  reg [KVR_BIT_INDEX_W-1:0] rx_bit_q;
  reg rx_value_q;  // first-half value of the current bit
  reg rx_sampled_q;
  reg rx_seen_q;  // mid-bit transition seen
  reg rx_error_q;
  reg rx_counted_q;  // flag counted in the window
  reg [KVR_CRC_W-1:0] rx_crc_q;
  reg [KVR_FRAME_DATA_W-1:0] rx_shift_q;
  reg [KVR_BIT_CYCLES_W-1:0] rx_low_run_q;
  reg rx_start_q;
  reg rx_valid_q;
  reg rx_discard_q;
  reg [KVR_FRAME_DATA_W-1:0] rx_frame_q;
  reg rx_probe_q;
  reg rx_flag_pull_q;

  wire [KVR_CRC_W-1:0] rx_crc_next;

  // LINE EDGES
  wire rx_fall = rx_line_q & ~line_i;
  wire rx_rise = ~rx_line_q & line_i;

  wire rx_in_frame = (rx_state_q == RX_FRAME);
  wire rx_in_window = (rx_state_q == RX_WINDOW);
  wire rx_bit_end = (rx_count_q == bit_cycles_i - 1'b1);
  wire rx_sample = rx_in_frame && (rx_count_q == sample_cycle_i);
  wire rx_armed = (rx_quiet_q >= arm_cycles_i);
  wire rx_abandon = rx_in_frame && rx_armed;
  wire rx_start_bit = (rx_bit_q == {KVR_BIT_INDEX_W{1'b0}});
  wire rx_quiet_idle = (rx_quiet_q >= idle_cycles_i);
  wire rx_quiet_full = (rx_quiet_q >= late_cycles_i);

  // RX_LISTEN takes a start fall in the cycle that completes the idle count,
  // as RX_HUNT would. The idle outputs come from RX_HUNT only.
  wire rx_hunting = (rx_state_q == RX_HUNT) || ((rx_state_q == RX_LISTEN) && rx_quiet_idle);

  // Only falls move the bit timing. During arbitration a rise comes from the
  // last die to release, so it lags by up to the line delay. A fall is taken
  // anywhere after the sample point, because a die that loses arbitration
  // was timed on its own start and must move to the winner.
  wire rx_mid_fall = rx_sampled_q && rx_value_q && rx_fall;
  wire rx_mid_rise = rx_sampled_q && !rx_value_q && rx_rise;
  wire rx_violation = rx_in_frame && rx_bit_end && !(rx_seen_q || rx_mid_rise);

  wire rx_window_start = rx_in_frame && rx_bit_end && (rx_bit_q == KVR_BIT_CRC_LAST);
  wire rx_window_end = rx_in_window && rx_bit_end && (rx_bit_q == KVR_BIT_WINDOW_LAST);

  // A flag counts after a whole bit time of low samples in the window
  wire rx_flag_seen = (FLAGS != 0) && rx_in_window && !line_i &&
      (rx_low_run_q >= bit_cycles_i - 1'b1);

  kvr_link_crc u_crc (
      .crc_i(rx_crc_q),
      .bit_i(line_i),
      .crc_o(rx_crc_next)
  );

  // LINE HISTORY AND RECESSIVE COUNT
  // The count restarts at the window, so idle is three bit times after the
  // last CRC bit whatever its value. A frame never holds the line high for
  // two bit times, so a frame that does has lost its sender (a die reset
  // mid-frame) and is abandoned without a flag by every die alike.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_line_q  <= 1'b1;
      rx_quiet_q <= {KVR_QUIET_W{1'b0}};
    end else begin
      rx_line_q <= line_i;
      if (!line_i || rx_window_start) begin
        rx_quiet_q <= {KVR_QUIET_W{1'b0}};
      end else if (!rx_quiet_full) begin
        rx_quiet_q <= rx_quiet_q + 1'b1;
      end
    end
  end

  // START STAMP
  // A separate count of recessive cycles, not restarted at the window, tells
  // a start bit after a long quiet line from one that waited for a frame.
  reg [KVR_CLEAR_W-1:0] rx_high_q;
  reg rx_sync_q;
  reg rx_sync_quiet_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_high_q <= {KVR_CLEAR_W{1'b0}};
      rx_sync_q <= 1'b0;
      rx_sync_quiet_q <= 1'b0;
    end else begin
      if (!line_i) begin
        rx_high_q <= {KVR_CLEAR_W{1'b0}};
      end else if (rx_high_q < clear_cycles_i) begin
        rx_high_q <= rx_high_q + 1'b1;
      end
      rx_sync_q <= rx_hunting && rx_fall && rx_armed;
      rx_sync_quiet_q <= rx_high_q >= quiet_cycles_i;
    end
  end

  // FRAME STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_state_q <= RX_LISTEN;
      rx_count_q <= {KVR_BIT_CYCLES_W{1'b0}};
      rx_bit_q <= {KVR_BIT_INDEX_W{1'b0}};
      rx_value_q <= 1'b0;
      rx_sampled_q <= 1'b0;
      rx_seen_q <= 1'b0;
      rx_error_q <= 1'b0;
      rx_counted_q <= 1'b0;
      rx_crc_q <= KVR_CRC_INIT;
      rx_shift_q <= {KVR_FRAME_DATA_W{1'b0}};
      rx_low_run_q <= {KVR_BIT_CYCLES_W{1'b0}};
    end else begin
      case (rx_state_q)
        // hard sync on the start fall
        RX_LISTEN, RX_HUNT: begin
          if (rx_hunting && rx_fall && rx_armed) begin
            rx_state_q <= RX_FRAME;
            rx_count_q <= {{(KVR_BIT_CYCLES_W - 1) {1'b0}}, 1'b1};
            rx_bit_q <= {KVR_BIT_INDEX_W{1'b0}};
            rx_sampled_q <= 1'b0;
            rx_seen_q <= 1'b0;
            rx_error_q <= 1'b0;
            rx_counted_q <= 1'b0;
            rx_crc_q <= KVR_CRC_INIT;
          end else if (rx_hunting) begin
            rx_state_q <= RX_HUNT;
          end
        end

        RX_FRAME: begin
          if (rx_mid_fall) begin
            rx_count_q <= half_cycles_i + 1'b1;
          end else if (rx_bit_end) begin
            rx_count_q <= {KVR_BIT_CYCLES_W{1'b0}};
          end else begin
            rx_count_q <= rx_count_q + 1'b1;
          end

          if (rx_sample) begin
            rx_value_q   <= line_i;
            rx_sampled_q <= 1'b1;
            rx_seen_q    <= 1'b0;
          end else if (rx_mid_fall || rx_mid_rise) begin
            rx_seen_q <= 1'b1;
          end

          if (rx_sample && !rx_start_bit) begin
            rx_crc_q <= rx_crc_next;
            if (rx_bit_q <= KVR_BIT_ARB_LAST) begin
              rx_shift_q <= {rx_shift_q[KVR_FRAME_DATA_W-2:0], line_i};
            end
          end

          if (rx_bit_end) begin
            rx_bit_q <= rx_bit_q + 1'b1;
            rx_sampled_q <= 1'b0;
          end

          // A start bit that reads high was a glitch, and one with no rise
          // is a flag or a stuck line, not a frame.
          if (rx_sample && rx_start_bit && line_i) begin
            rx_state_q <= RX_HUNT;
          end else if (rx_abandon || (rx_violation && rx_start_bit)) begin
            rx_state_q <= RX_HUNT;
          end else if (rx_violation && (FLAGS == 0)) begin
            rx_state_q <= RX_HUNT;
          end else if (rx_window_start) begin
            rx_state_q   <= RX_WINDOW;
            rx_low_run_q <= {KVR_BIT_CYCLES_W{1'b0}};
            rx_error_q   <= rx_error_q || rx_violation || (rx_crc_q != {KVR_CRC_W{1'b0}});
          end else if (rx_violation) begin
            rx_error_q <= 1'b1;
          end
        end

        RX_WINDOW: begin
          rx_count_q <= rx_bit_end ? {KVR_BIT_CYCLES_W{1'b0}} : rx_count_q + 1'b1;
          if (rx_bit_end) begin
            rx_bit_q <= rx_bit_q + 1'b1;
          end
          if (line_i) begin
            rx_low_run_q <= {KVR_BIT_CYCLES_W{1'b0}};
          end else if (!rx_flag_seen) begin
            rx_low_run_q <= rx_low_run_q + 1'b1;
          end
          if (rx_flag_seen) begin
            rx_counted_q <= 1'b1;
          end
          if (rx_window_end) begin
            rx_state_q <= RX_HUNT;
          end
        end

        default: rx_state_q <= RX_LISTEN;
      endcase
    end
  end

  // DELIVERY AND FLAG DRIVE
  wire rx_good_end = rx_window_end && !rx_error_q && !rx_counted_q && !rx_flag_seen;
  wire rx_flag_next = (FLAGS != 0) &&
      ((rx_window_start && (rx_error_q || rx_violation || (rx_crc_q != {KVR_CRC_W{1'b0}}))) ||
      (rx_in_window && !rx_window_end && (rx_error_q || rx_counted_q || rx_flag_seen)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_start_q <= 1'b0;
      rx_valid_q <= 1'b0;
      rx_discard_q <= 1'b0;
      rx_frame_q <= {KVR_FRAME_DATA_W{1'b0}};
      rx_probe_q <= 1'b0;
      rx_flag_pull_q <= 1'b0;
    end else begin
      rx_start_q   <= rx_sample && (rx_bit_q == {KVR_BIT_INDEX_W{1'b0}}) && !line_i;
      rx_valid_q   <= rx_good_end;
      rx_discard_q <= (rx_window_end && !rx_good_end) || rx_abandon;
      if (rx_good_end) begin
        rx_frame_q <= rx_shift_q;
        rx_probe_q <= rx_shift_q == KVR_PROBE_FRAME;
      end
      rx_flag_pull_q <= rx_flag_next;
    end
  end

  assign rx_busy_o = rx_in_frame || rx_in_window;
  assign rx_idle_o = (rx_state_q == RX_HUNT) && rx_quiet_idle;
  assign rx_idle_late_o = (rx_state_q == RX_HUNT) && rx_quiet_full;
  assign rx_start_o = rx_start_q;
  assign rx_sync_o = rx_sync_q;
  assign rx_quiet_o = rx_sync_quiet_q;
  assign rx_clear_o = rx_high_q >= clear_cycles_i;
  assign rx_valid_o = rx_valid_q;
  assign rx_discard_o = rx_discard_q;
  assign rx_frame_o = rx_frame_q;
  assign rx_probe_o = rx_probe_q;
  assign rx_flag_pull_o = rx_flag_pull_q;

endmodule
