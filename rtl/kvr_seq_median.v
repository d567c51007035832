// Lower median of the present charge times in the table.
module kvr_seq_median #(
    parameter ADDR_W = 5
) (
    clk,
    rst_n,
    median_start_i,
    median_phases_i,
    median_rd_addr_o,
    median_rd_time_i,
    median_done_o,
    median_value_o
);
  `include "kvr_widths.vh"

  // MEDIAN STATES
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] MEDIAN_IDLE = 3'd0;
  localparam [STATE_W-1:0] MEDIAN_COUNT = 3'd1;
  localparam [STATE_W-1:0] MEDIAN_KEY = 3'd2;
  localparam [STATE_W-1:0] MEDIAN_SCAN = 3'd3;
  localparam [STATE_W-1:0] MEDIAN_DRAIN = 3'd4;
  localparam [STATE_W-1:0] MEDIAN_PICK = 3'd5;

  input wire clk;
  input wire rst_n;

  // CONTROL
  input wire median_start_i;
  input wire [KVR_NPHASE_W-1:0] median_phases_i;  // N, table entries
  output wire median_done_o;  // one-cycle pulse
  output wire [KVR_CHARGE_W-1:0] median_value_o;  // absent code without a present entry

  // CHARGE-TIME TABLE
  output wire [ADDR_W-1:0] median_rd_addr_o;
  input wire [KVR_CHARGE_W-1:0] median_rd_time_i;

  reg [STATE_W-1:0] median_state_q;
  reg median_done_q;
  reg [KVR_NPHASE_W-1:0] median_last_q;
  reg [KVR_NPHASE_W-1:0] median_phase_q;  // entry being ranked
  reg [KVR_NPHASE_W-1:0] median_other_q;  // entry read against it
  reg [KVR_NPHASE_W-1:0] median_present_q;
  reg [KVR_CHARGE_W-1:0] median_key_time_q;
  reg median_cmp_valid_q;
  reg [KVR_CHARGE_W-1:0] median_cmp_time_q;
  reg [KVR_PHASE_W-1:0] median_cmp_index_q;
  reg [KVR_NPHASE_W-1:0] median_before_q;
  reg [KVR_CHARGE_W-1:0] median_value_q;

  // ORDER, charge time and then global index
  wire [KVR_CHARGE_W+KVR_PHASE_W-1:0] median_cmp_key = {median_cmp_time_q, median_cmp_index_q};
  wire [KVR_CHARGE_W+KVR_PHASE_W-1:0] median_own_key = {
    median_key_time_q, median_phase_q[KVR_PHASE_W-1:0]
  };
  wire median_before = median_cmp_valid_q && (median_cmp_key < median_own_key);

  // Rank (P - 1) / 2 of the P present entries, the lower middle for even P
  wire [KVR_NPHASE_W-1:0] median_target = {1'b0, median_present_q[KVR_NPHASE_W-1:1]} -
      {{(KVR_NPHASE_W - 1) {1'b0}}, !median_present_q[0]};
  wire median_hit = (median_key_time_q != KVR_CHARGE_ABSENT) && (median_before_q == median_target);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      median_state_q <= MEDIAN_IDLE;
      median_done_q <= 1'b0;
      median_last_q <= {KVR_NPHASE_W{1'b0}};
      median_phase_q <= {KVR_NPHASE_W{1'b0}};
      median_other_q <= {KVR_NPHASE_W{1'b0}};
      median_present_q <= {KVR_NPHASE_W{1'b0}};
      median_key_time_q <= {KVR_CHARGE_W{1'b0}};
      median_cmp_valid_q <= 1'b0;
      median_cmp_time_q <= {KVR_CHARGE_W{1'b0}};
      median_cmp_index_q <= {KVR_PHASE_W{1'b0}};
      median_before_q <= {KVR_NPHASE_W{1'b0}};
      median_value_q <= KVR_CHARGE_ABSENT;
    end else begin
      median_done_q <= 1'b0;
      median_cmp_valid_q <= 1'b0;

      if (median_before) begin
        median_before_q <= median_before_q + 1'b1;
      end

      if (median_start_i) begin
        median_last_q <= median_phases_i - 1'b1;
        median_phase_q <= {KVR_NPHASE_W{1'b0}};
        median_present_q <= {KVR_NPHASE_W{1'b0}};
        median_value_q <= KVR_CHARGE_ABSENT;
        if (median_phases_i == {KVR_NPHASE_W{1'b0}}) begin
          median_done_q  <= 1'b1;
          median_state_q <= MEDIAN_IDLE;
        end else begin
          median_state_q <= MEDIAN_COUNT;
        end
      end else begin
        case (median_state_q)
          MEDIAN_COUNT: begin
            median_phase_q <= median_phase_q + 1'b1;
            if (median_rd_time_i != KVR_CHARGE_ABSENT) begin
              median_present_q <= median_present_q + 1'b1;
            end
            if (median_phase_q == median_last_q) begin
              median_phase_q <= {KVR_NPHASE_W{1'b0}};
              if ((median_present_q == {KVR_NPHASE_W{1'b0}}) &&
                  (median_rd_time_i == KVR_CHARGE_ABSENT)) begin
                median_done_q  <= 1'b1;
                median_state_q <= MEDIAN_IDLE;
              end else begin
                median_state_q <= MEDIAN_KEY;
              end
            end
          end

          MEDIAN_KEY: begin
            median_key_time_q <= median_rd_time_i;
            median_other_q <= {KVR_NPHASE_W{1'b0}};
            median_before_q <= {KVR_NPHASE_W{1'b0}};
            median_state_q <= MEDIAN_SCAN;
          end

          // one table read and one key compare a cycle
          MEDIAN_SCAN: begin
            median_cmp_valid_q <= 1'b1;
            median_cmp_time_q <= median_rd_time_i;
            median_cmp_index_q <= median_other_q[KVR_PHASE_W-1:0];
            median_other_q <= median_other_q + 1'b1;
            if (median_other_q == median_last_q) begin
              median_state_q <= MEDIAN_DRAIN;
            end
          end

          MEDIAN_DRAIN: begin
            median_state_q <= MEDIAN_PICK;
          end

          MEDIAN_PICK: begin
            if (median_hit) begin
              median_value_q <= median_key_time_q;
            end
            median_phase_q <= median_phase_q + 1'b1;
            if (median_phase_q == median_last_q) begin
              median_done_q  <= 1'b1;
              median_state_q <= MEDIAN_IDLE;
            end else begin
              median_state_q <= MEDIAN_KEY;
            end
          end

          default: begin
            median_state_q <= MEDIAN_IDLE;
          end
        endcase
      end
    end
  end

  assign median_rd_addr_o = (median_state_q == MEDIAN_SCAN) ? median_other_q[ADDR_W-1:0] :
      median_phase_q[ADDR_W-1:0];
  assign median_done_o = median_done_q;
  assign median_value_o = median_value_q;

endmodule
