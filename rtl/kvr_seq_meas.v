// Charge, discharge and settle of the local phase under measurement.
module kvr_seq_meas (
    clk,
    rst_n,
    charge_threshold_i,
    settle_cycles_i,
    charge_timeout_i,
    verr_i,
    verr_valid_i,
    meas_start_i,
    meas_abort_i,
    meas_ack_i,
    meas_busy_o,
    meas_charge_o,
    meas_discharge_o,
    meas_ready_o,
    meas_time_o
);
  `include "kvr_widths.vh"

  localparam CYCLES_W = 20;  // charge timeout of up to 2^16 times 16 cycles
  localparam SETTLE_W = 16;
  localparam TIMEOUT_W = 16;

  // MEASUREMENT STATES
  localparam MEAS_STATE_W = 3;
  localparam [MEAS_STATE_W-1:0] MEAS_IDLE = 3'd0;
  localparam [MEAS_STATE_W-1:0] MEAS_SAMPLE = 3'd1;
  localparam [MEAS_STATE_W-1:0] MEAS_CHARGE = 3'd2;
  localparam [MEAS_STATE_W-1:0] MEAS_DISCHARGE = 3'd3;
  localparam [MEAS_STATE_W-1:0] MEAS_SETTLE = 3'd4;
  localparam [MEAS_STATE_W-1:0] MEAS_READY = 3'd5;

  localparam [CYCLES_W-1:0] MEAS_TIME_MAX = {2'b00, KVR_CHARGE_ABSENT - 1'b1};

  input wire clk;
  input wire rst_n;

  // SETTINGS
  input signed [KVR_VERR_W-1:0] charge_threshold_i;
  input wire [SETTLE_W-1:0] settle_cycles_i;
  input wire [TIMEOUT_W-1:0] charge_timeout_i;

  // ERROR SAMPLES
  input signed [KVR_VERR_W-1:0] verr_i;
  input wire verr_valid_i;

  // CONTROL
  input wire meas_start_i;
  input wire meas_abort_i;  // wins over start and ack
  input wire meas_ack_i;
  output wire meas_busy_o;
  output wire meas_charge_o;
  output wire meas_discharge_o;
  output wire meas_ready_o;
  output wire [KVR_CHARGE_W-1:0] meas_time_o;

  reg [MEAS_STATE_W-1:0] meas_state_q;
  reg meas_charge_q;
  reg meas_discharge_q;
  reg signed [KVR_VERR_W-1:0] meas_start_err_q;
  reg [CYCLES_W-1:0] meas_cycles_q;
  reg [SETTLE_W-1:0] meas_settle_q;
  reg [KVR_CHARGE_W-1:0] meas_time_q;

  // SAMPLE TESTS
  wire meas_reached = verr_valid_i && (verr_i <= charge_threshold_i);
  wire meas_returned = verr_valid_i && (verr_i >= meas_start_err_q);
  wire meas_timed_out = meas_cycles_q >= {charge_timeout_i, 4'b0000};
  wire meas_saturated = meas_cycles_q > MEAS_TIME_MAX;
  wire meas_settled = meas_settle_q == settle_cycles_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_state_q <= MEAS_IDLE;
      meas_charge_q <= 1'b0;
      meas_discharge_q <= 1'b0;
      meas_start_err_q <= {KVR_VERR_W{1'b0}};
      meas_cycles_q <= {CYCLES_W{1'b0}};
      meas_settle_q <= {SETTLE_W{1'b0}};
      meas_time_q <= {KVR_CHARGE_W{1'b0}};
    end else if (meas_abort_i) begin
      meas_state_q <= MEAS_IDLE;
      meas_charge_q <= 1'b0;
      meas_discharge_q <= 1'b0;
    end else begin
      case (meas_state_q)
        MEAS_IDLE: begin
          if (meas_start_i) begin
            meas_state_q <= MEAS_SAMPLE;
          end
        end

        // The start error is the last sample before the charge, so the
        // charge begins in the cycle after a sample.
        MEAS_SAMPLE: begin
          if (verr_valid_i) begin
            meas_start_err_q <= verr_i;
            meas_cycles_q <= {{(CYCLES_W - 1) {1'b0}}, 1'b1};
            meas_charge_q <= 1'b1;
            meas_state_q <= MEAS_CHARGE;
          end
        end

        // meas_cycles_q numbers the charge cycle in progress
        MEAS_CHARGE: begin
          if (meas_reached) begin
            meas_time_q <= meas_saturated ? MEAS_TIME_MAX[KVR_CHARGE_W-1:0] : meas_cycles_q[KVR_CHARGE_W-1:0];
            meas_charge_q <= 1'b0;
            meas_discharge_q <= 1'b1;
            meas_state_q <= MEAS_DISCHARGE;
          end else if (meas_timed_out) begin
            meas_time_q   <= KVR_CHARGE_ABSENT;
            meas_charge_q <= 1'b0;
            meas_state_q  <= MEAS_READY;
          end else begin
            meas_cycles_q <= meas_cycles_q + 1'b1;
          end
        end

        MEAS_DISCHARGE: begin
          if (meas_returned) begin
            meas_discharge_q <= 1'b0;
            meas_settle_q <= {SETTLE_W{1'b0}};
            meas_state_q <= MEAS_SETTLE;
          end
        end

        MEAS_SETTLE: begin
          if (meas_settled) begin
            meas_state_q <= MEAS_READY;
          end else begin
            meas_settle_q <= meas_settle_q + 1'b1;
          end
        end

        MEAS_READY: begin
          if (meas_ack_i) begin
            meas_state_q <= MEAS_IDLE;
          end
        end

        default: begin
          meas_state_q <= MEAS_IDLE;
          meas_charge_q <= 1'b0;
          meas_discharge_q <= 1'b0;
        end
      endcase
    end
  end

  assign meas_busy_o = meas_state_q != MEAS_IDLE;
  assign meas_charge_o = meas_charge_q;
  assign meas_discharge_o = meas_discharge_q;
  assign meas_ready_o = meas_state_q == MEAS_READY;
  assign meas_time_o = meas_time_q;

endmodule
