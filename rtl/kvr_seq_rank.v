// Ranking of the charge-time table and the paired slot assignment.
module kvr_seq_rank #(
    parameter ADDR_W = 5
) (
    clk,
    rst_n,
    rank_start_i,
    rank_phases_i,
    rank_pairs_i,
    rank_rd_addr_o,
    rank_rd_data_i,
    rank_wr_en_o,
    rank_wr_addr_o,
    rank_wr_slot_o,
    rank_wr_valid_o,
    rank_done_o
);
  `include "kvr_widths.vh"

  // RANK STATES
  localparam RANK_STATE_W = 3;
  localparam [RANK_STATE_W-1:0] RANK_IDLE = 3'd0;
  localparam [RANK_STATE_W-1:0] RANK_KEY = 3'd1;
  localparam [RANK_STATE_W-1:0] RANK_SCAN = 3'd2;
  localparam [RANK_STATE_W-1:0] RANK_DRAIN = 3'd3;
  localparam [RANK_STATE_W-1:0] RANK_SLOT = 3'd4;

  input wire clk;
  input wire rst_n;

  // CONTROL
  input wire rank_start_i;
  input wire [KVR_NPHASE_W-1:0] rank_phases_i;  // N, every table entry
  input wire [KVR_PHASE_W-1:0] rank_pairs_i;  // half the entries below the absent code
  output wire rank_done_o;  // one-cycle pulse

  // CHARGE-TIME TABLE
  output wire [ADDR_W-1:0] rank_rd_addr_o;
  input wire [KVR_CHARGE_W-1:0] rank_rd_data_i;

  // PERMUTATION TABLE
  output wire rank_wr_en_o;
  output wire [ADDR_W-1:0] rank_wr_addr_o;
  output wire [KVR_PHASE_W-1:0] rank_wr_slot_o;
  output wire rank_wr_valid_o;

  reg [RANK_STATE_W-1:0] rank_state_q;
  reg rank_done_q;
  reg [KVR_NPHASE_W-1:0] rank_last_q;
  reg [KVR_PHASE_W-1:0] rank_pairs_q;
  reg [KVR_NPHASE_W-1:0] rank_phase_q;  // entry being ranked
  reg [KVR_NPHASE_W-1:0] rank_other_q;  // entry being read against it
  reg [KVR_CHARGE_W-1:0] rank_key_time_q;
  reg rank_cmp_valid_q;
  reg [KVR_CHARGE_W-1:0] rank_cmp_time_q;
  reg [KVR_PHASE_W-1:0] rank_cmp_index_q;
  reg [KVR_PHASE_W-1:0] rank_count_q;

  // ORDER
  // The key is the charge time with the global index below it, so equal
  // times order by index and the absent code orders after every present
  // phase.
  wire [KVR_CHARGE_W+KVR_PHASE_W-1:0] rank_cmp_key = {rank_cmp_time_q, rank_cmp_index_q};
  wire [KVR_CHARGE_W+KVR_PHASE_W-1:0] rank_own_key = {
    rank_key_time_q, rank_phase_q[KVR_PHASE_W-1:0]
  };
  wire rank_before = rank_cmp_valid_q && (rank_cmp_key < rank_own_key);

  // PAIRING
  wire [KVR_PHASE_W-1:0] rank_half = {1'b0, rank_count_q[KVR_PHASE_W-1:1]};
  wire rank_odd_rank = rank_count_q[0];
  wire rank_single = rank_half == rank_pairs_q;  // last rank of an odd count
  wire [KVR_PHASE_W-1:0] rank_slot = rank_odd_rank ? rank_half + rank_pairs_q :
      (rank_single ? rank_count_q : rank_half);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_state_q <= RANK_IDLE;
      rank_done_q <= 1'b0;
      rank_last_q <= {KVR_NPHASE_W{1'b0}};
      rank_pairs_q <= {KVR_PHASE_W{1'b0}};
      rank_phase_q <= {KVR_NPHASE_W{1'b0}};
      rank_other_q <= {KVR_NPHASE_W{1'b0}};
      rank_key_time_q <= {KVR_CHARGE_W{1'b0}};
      rank_cmp_valid_q <= 1'b0;
      rank_cmp_time_q <= {KVR_CHARGE_W{1'b0}};
      rank_cmp_index_q <= {KVR_PHASE_W{1'b0}};
      rank_count_q <= {KVR_PHASE_W{1'b0}};
    end else begin
      rank_done_q <= 1'b0;
      rank_cmp_valid_q <= 1'b0;

      if (rank_before) begin
        rank_count_q <= rank_count_q + 1'b1;
      end

      // a start in any state begins again
      if (rank_start_i) begin
        rank_last_q  <= rank_phases_i - 1'b1;
        rank_pairs_q <= rank_pairs_i;
        rank_phase_q <= {KVR_NPHASE_W{1'b0}};
        if (rank_phases_i == {KVR_NPHASE_W{1'b0}}) begin
          rank_done_q  <= 1'b1;
          rank_state_q <= RANK_IDLE;
        end else begin
          rank_state_q <= RANK_KEY;
        end
      end else begin
        case (rank_state_q)
          RANK_KEY: begin
            rank_key_time_q <= rank_rd_data_i;
            rank_other_q <= {KVR_NPHASE_W{1'b0}};
            rank_count_q <= {KVR_PHASE_W{1'b0}};
            rank_state_q <= RANK_SCAN;
          end

          // one table read and one key compare a cycle
          RANK_SCAN: begin
            rank_cmp_valid_q <= 1'b1;
            rank_cmp_time_q <= rank_rd_data_i;
            rank_cmp_index_q <= rank_other_q[KVR_PHASE_W-1:0];
            rank_other_q <= rank_other_q + 1'b1;
            if (rank_other_q == rank_last_q) begin
              rank_state_q <= RANK_DRAIN;
            end
          end

          RANK_DRAIN: begin
            rank_state_q <= RANK_SLOT;
          end

          RANK_SLOT: begin
            rank_phase_q <= rank_phase_q + 1'b1;
            if (rank_phase_q == rank_last_q) begin
              rank_done_q  <= 1'b1;
              rank_state_q <= RANK_IDLE;
            end else begin
              rank_state_q <= RANK_KEY;
            end
          end

          default: begin
            rank_state_q <= RANK_IDLE;
          end
        endcase
      end
    end
  end

  assign rank_rd_addr_o = (rank_state_q == RANK_KEY) ? rank_phase_q[ADDR_W-1:0] :
      rank_other_q[ADDR_W-1:0];
  assign rank_wr_en_o = rank_state_q == RANK_SLOT;
  assign rank_wr_addr_o = rank_phase_q[ADDR_W-1:0];
  assign rank_wr_slot_o = rank_slot;
  assign rank_wr_valid_o = rank_key_time_q != KVR_CHARGE_ABSENT;
  assign rank_done_o = rank_done_q;

endmodule
