// Ripple cost of one slot order, one edge a cycle.
module kvr_seq_cost (
    clk,
    rst_n,
    cost_start_i,
    cost_abort_i,
    cost_count_i,
    cost_whole_i,
    cost_fraction_i,
    cost_offset_i,
    cost_reading_o,
    cost_slot_o,
    cost_weight_i,
    cost_done_o,
    cost_value_o
);
  `include "kvr_widths.vh"

  localparam WEIGHT_W = 18;  // phase count times weight
  localparam SLOPE_W = 31;
  localparam LENGTH_W = 9;
  localparam SPLIT = 4;  // length bits in the low product
  localparam HIGH_W = SLOPE_W + LENGTH_W - SPLIT;
  localparam LOW_W = SLOPE_W + SPLIT;
  localparam VALUE_W = 43;
  localparam COST_W = 42;
  localparam EDGE_W = KVR_NPHASE_W + 1;
  localparam [LENGTH_W-1:0] PERIOD_SLOT = 9'd256;

  input wire clk;
  input wire rst_n;

  // CANDIDATE
  input wire cost_start_i;
  input wire cost_abort_i;  // wins over start
  input wire [KVR_NPHASE_W-1:0] cost_count_i;  // N, 1 or more
  input wire [KVR_PHASE_W-1:0] cost_whole_i;  // q, whole slots of the on-time
  input wire [7:0] cost_fraction_i;  // f, on-time beyond q slots in 1/256 slot
  input wire [SLOPE_W-2:0] cost_offset_i;  // X times the weight sum
  output wire cost_done_o;  // one-cycle pulse
  output wire [COST_W-1:0] cost_value_o;

  // ORDER TABLE
  output wire cost_reading_o;
  output wire [KVR_PHASE_W-1:0] cost_slot_o;
  input wire [WEIGHT_W-1:0] cost_weight_i;  // weight of the slot, same cycle

  reg cost_reading_q;
  reg cost_init_q;  // forming the active sum from the last slots
  reg cost_first_q;
  reg cost_odd_q;  // turn-off edge
  reg [KVR_PHASE_W-1:0] cost_count_left_q;
  reg [KVR_PHASE_W-1:0] cost_init_slot_q;
  reg [KVR_PHASE_W-1:0] cost_on_slot_q;
  reg [KVR_PHASE_W-1:0] cost_off_slot_q;
  reg [KVR_PHASE_W-1:0] cost_slot_last_q;
  reg [EDGE_W-1:0] cost_edge_q;
  reg [EDGE_W-1:0] cost_edge_last_q;
  reg [LENGTH_W-1:0] cost_on_length_q;
  reg [LENGTH_W-1:0] cost_off_length_q;

  reg signed [SLOPE_W-1:0] cost_slope_q;
  reg [LENGTH_W-1:0] cost_length_s1;
  reg cost_valid_s1;
  reg cost_last_s1;
  reg signed [HIGH_W-1:0] cost_high_s2;
  reg signed [LOW_W-1:0] cost_low_s2;
  reg cost_valid_s2;
  reg cost_last_s2;
  reg signed [VALUE_W-1:0] cost_value_q;
  reg cost_valid_s3;
  reg cost_last_s3;
  reg signed [VALUE_W-1:0] cost_high_q;
  reg signed [VALUE_W-1:0] cost_low_q;
  reg cost_last_s4;
  reg [COST_W-1:0] cost_result_q;
  reg cost_done_q;

  // READ SLOT
  wire [KVR_PHASE_W-1:0] cost_off_start = (cost_whole_i == {KVR_PHASE_W{1'b0}}) ?
      {KVR_PHASE_W{1'b0}} : cost_count_i[KVR_PHASE_W-1:0] - cost_whole_i;
  wire cost_edge = cost_reading_q && !cost_init_q;
  wire [KVR_PHASE_W-1:0] cost_slot = cost_init_q ? cost_init_slot_q :
      (cost_odd_q ? cost_off_slot_q : cost_on_slot_q);

  // SLOPE
  // The slope starts at minus the offset and moves by 256 N w at every edge,
  // so one narrow add a cycle replaces the multiply by the active sum.
  wire signed [SLOPE_W-1:0] cost_slope_base = cost_first_q ? -$signed(
      {1'b0, cost_offset_i}
  ) : cost_slope_q;
  wire signed [SLOPE_W-1:0] cost_delta = $signed({5'b00000, cost_weight_i, 8'h00});
  wire signed [SLOPE_W-1:0] cost_slope_next = (cost_edge && cost_odd_q) ?
      cost_slope_base - cost_delta : cost_slope_base + cost_delta;

  // STEP AND RUNNING VALUE
  // The step is split at bit 4 of the length into two narrow products, and
  // the add into the running value takes both, so neither cycle holds a
  // full-width multiply.
  wire signed [HIGH_W-1:0] cost_high_product = cost_slope_q * $signed(
      {1'b0, cost_length_s1[LENGTH_W-1:SPLIT]}
  );
  wire signed [LOW_W-1:0] cost_low_product = cost_slope_q * $signed(
      {1'b0, cost_length_s1[SPLIT-1:0]}
  );
  wire [VALUE_W-1:0] cost_high_term = {
    {(VALUE_W - HIGH_W - SPLIT) {cost_high_s2[HIGH_W-1]}}, cost_high_s2, {SPLIT{1'b0}}
  };
  wire [VALUE_W-1:0] cost_low_term = {{(VALUE_W - LOW_W) {cost_low_s2[LOW_W-1]}}, cost_low_s2};
  wire [VALUE_W-1:0] cost_value_next = cost_value_q + cost_high_term + cost_low_term;
  // The maximum is never below zero and the minimum never above, so the sign
  // bit of the range is always clear.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [VALUE_W-1:0] cost_range = cost_high_q - cost_low_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // EDGE COUNTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cost_reading_q <= 1'b0;
      cost_init_q <= 1'b0;
      cost_first_q <= 1'b0;
      cost_odd_q <= 1'b0;
      cost_count_left_q <= {KVR_PHASE_W{1'b0}};
      cost_init_slot_q <= {KVR_PHASE_W{1'b0}};
      cost_on_slot_q <= {KVR_PHASE_W{1'b0}};
      cost_off_slot_q <= {KVR_PHASE_W{1'b0}};
      cost_slot_last_q <= {KVR_PHASE_W{1'b0}};
      cost_edge_q <= {EDGE_W{1'b0}};
      cost_edge_last_q <= {EDGE_W{1'b0}};
      cost_on_length_q <= {LENGTH_W{1'b0}};
      cost_off_length_q <= {LENGTH_W{1'b0}};
    end else if (cost_abort_i) begin
      cost_reading_q <= 1'b0;
      cost_init_q <= 1'b0;
    end else if (cost_start_i) begin
      cost_reading_q <= 1'b1;
      cost_init_q <= cost_whole_i != {KVR_PHASE_W{1'b0}};
      cost_first_q <= 1'b1;
      cost_odd_q <= 1'b0;
      cost_count_left_q <= cost_whole_i;
      cost_init_slot_q <= cost_off_start;
      cost_on_slot_q <= {KVR_PHASE_W{1'b0}};
      cost_off_slot_q <= cost_off_start;
      cost_slot_last_q <= cost_count_i[KVR_PHASE_W-1:0] - 1'b1;
      cost_edge_q <= {EDGE_W{1'b0}};
      cost_edge_last_q <= {cost_count_i, 1'b0} - 1'b1;
      cost_on_length_q <= {1'b0, cost_fraction_i};
      cost_off_length_q <= PERIOD_SLOT - {1'b0, cost_fraction_i};
    end else if (cost_reading_q) begin
      cost_first_q <= 1'b0;
      if (cost_init_q) begin
        cost_init_slot_q  <= cost_init_slot_q + 1'b1;
        cost_count_left_q <= cost_count_left_q - 1'b1;
        if (cost_count_left_q == 1) begin
          cost_init_q <= 1'b0;
        end
      end else begin
        cost_odd_q  <= !cost_odd_q;
        cost_edge_q <= cost_edge_q + 1'b1;
        if (cost_odd_q) begin
          cost_on_slot_q <= cost_on_slot_q + 1'b1;
          cost_off_slot_q <= (cost_off_slot_q == cost_slot_last_q) ? {KVR_PHASE_W{1'b0}} :
              cost_off_slot_q + 1'b1;
        end
        if (cost_edge_q == cost_edge_last_q) begin
          cost_reading_q <= 1'b0;
        end
      end
    end
  end

  // WALK PIPELINE
  // The value after the last edge is zero by construction, so the last edge
  // goes no further than the slope and the extremes are final one cycle early.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cost_slope_q <= {SLOPE_W{1'b0}};
      cost_length_s1 <= {LENGTH_W{1'b0}};
      cost_valid_s1 <= 1'b0;
      cost_last_s1 <= 1'b0;
      cost_high_s2 <= {HIGH_W{1'b0}};
      cost_low_s2 <= {LOW_W{1'b0}};
      cost_valid_s2 <= 1'b0;
      cost_last_s2 <= 1'b0;
      cost_value_q <= {VALUE_W{1'b0}};
      cost_valid_s3 <= 1'b0;
      cost_last_s3 <= 1'b0;
      cost_high_q <= {VALUE_W{1'b0}};
      cost_low_q <= {VALUE_W{1'b0}};
      cost_last_s4 <= 1'b0;
      cost_result_q <= {COST_W{1'b0}};
      cost_done_q <= 1'b0;
    end else begin
      if (cost_reading_q && !cost_abort_i) begin
        cost_slope_q <= cost_slope_next;
      end
      cost_length_s1 <= cost_odd_q ? cost_off_length_q : cost_on_length_q;
      cost_valid_s1  <= cost_edge && (cost_edge_q != cost_edge_last_q) && !cost_abort_i;
      cost_last_s1   <= cost_edge && (cost_edge_q == cost_edge_last_q - 1'b1) && !cost_abort_i;

      cost_high_s2   <= cost_high_product;
      cost_low_s2    <= cost_low_product;
      cost_valid_s2  <= cost_valid_s1 && !cost_abort_i;
      cost_last_s2   <= cost_last_s1 && !cost_abort_i;

      cost_valid_s3  <= cost_valid_s2 && !cost_abort_i;
      cost_last_s3   <= cost_last_s2 && !cost_abort_i;
      if (cost_valid_s2) begin
        cost_value_q <= cost_value_next;
      end

      // extremes a cycle after the add
      cost_last_s4 <= cost_last_s3 && !cost_abort_i;
      if (cost_valid_s3) begin
        if (cost_value_q > cost_high_q) begin
          cost_high_q <= cost_value_q;
        end
        if (cost_value_q < cost_low_q) begin
          cost_low_q <= cost_value_q;
        end
      end

      cost_done_q <= cost_last_s4 && !cost_abort_i;
      if (cost_last_s4) begin
        cost_result_q <= cost_range[COST_W-1:0];
      end

      if (cost_start_i || cost_abort_i) begin
        cost_value_q <= {VALUE_W{1'b0}};
        cost_high_q  <= {VALUE_W{1'b0}};
        cost_low_q   <= {VALUE_W{1'b0}};
      end
    end
  end

  assign cost_reading_o = cost_reading_q;
  assign cost_slot_o = cost_slot;
  assign cost_done_o = cost_done_q;
  assign cost_value_o = cost_result_q;

endmodule
