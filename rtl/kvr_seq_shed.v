// Active set of a configuration from the shed order of its live phases.
module kvr_seq_shed #(
    parameter MAX_PHASES = 32,
    parameter ADDR_W = 5
) (
    clk,
    rst_n,
    shed_start_i,
    shed_phases_i,
    shed_members_i,
    shed_leader_i,
    shed_active_i,
    shed_rd_addr_o,
    shed_rd_owner_i,
    shed_rd_time_i,
    shed_wr_en_o,
    shed_wr_addr_o,
    shed_wr_shed_o,
    shed_none_o,
    shed_done_o
);
  `include "kvr_widths.vh"

  localparam DIES = 1 << KVR_DIE_W;
  localparam [KVR_PHASE_W-1:0] LEVEL_TOP = MAX_PHASES[KVR_PHASE_W-1:0] - 1'b1;

  // SHED STATES
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] SHED_IDLE = 3'd0;
  localparam [STATE_W-1:0] SHED_COUNT = 3'd1;
  localparam [STATE_W-1:0] SHED_LIMIT = 3'd2;
  localparam [STATE_W-1:0] SHED_LEVEL = 3'd3;
  localparam [STATE_W-1:0] SHED_CUT = 3'd4;
  localparam [STATE_W-1:0] SHED_MARK = 3'd5;

  input wire clk;
  input wire rst_n;

  // CONTROL
  input wire shed_start_i;
  input wire [KVR_NPHASE_W-1:0] shed_phases_i;  // N, table entries
  input wire [DIES-1:0] shed_members_i;
  input wire [KVR_DIE_W-1:0] shed_leader_i;
  input wire [KVR_NPHASE_W-1:0] shed_active_i;  // A, 0 for every live phase
  output wire shed_done_o;  // one-cycle pulse
  output wire shed_none_o;  // the last pass shed no phase

  // CHARGE-TIME TABLE
  output wire [ADDR_W-1:0] shed_rd_addr_o;
  input wire [KVR_DIE_W-1:0] shed_rd_owner_i;
  input wire [KVR_CHARGE_W-1:0] shed_rd_time_i;

  // SHED TABLE
  output wire shed_wr_en_o;
  output wire [ADDR_W-1:0] shed_wr_addr_o;
  output wire shed_wr_shed_o;

  reg [STATE_W-1:0] shed_state_q;
  reg shed_done_q;
  reg [KVR_NPHASE_W-1:0] shed_last_q;
  reg [KVR_NPHASE_W-1:0] shed_phase_q;
  reg [DIES-1:0] shed_members_q;
  reg [KVR_DIE_W-1:0] shed_leader_q;
  reg [KVR_NPHASE_W-1:0] shed_active_q;
  reg [DIES*KVR_NPHASE_W-1:0] shed_count_q;  // live phases of each die, then its local index
  reg [KVR_NPHASE_W-1:0] shed_live_q;  // L
  reg [KVR_NPHASE_W-1:0] shed_remain_q;  // phases still to shed
  reg [KVR_PHASE_W-1:0] shed_level_q;
  reg [KVR_PHASE_W-1:0] shed_boundary_q;  // local index that is shed in part
  reg shed_found_q;
  reg [DIES-1:0] shed_cut_q;  // dies whose boundary phase is shed
  reg shed_none_q;

  // CURRENT ENTRY
  wire [KVR_NPHASE_W-1:0] shed_owner_count = shed_count_q[shed_rd_owner_i*KVR_NPHASE_W+:KVR_NPHASE_W];
  wire shed_live = shed_members_q[shed_rd_owner_i] && (shed_rd_time_i != KVR_CHARGE_ABSENT);
  wire [KVR_NPHASE_W-1:0] shed_boundary_wide = {1'b0, shed_boundary_q};
  wire shed_mark = shed_live && shed_found_q && ((shed_owner_count > shed_boundary_wide) ||
      ((shed_owner_count == shed_boundary_wide) && shed_cut_q[shed_rd_owner_i]));

  // DIES WITH A PHASE AT A LOCAL INDEX
  reg [DIES-1:0] shed_level_has;
  reg [DIES-1:0] shed_boundary_has;
  reg [KVR_NDIE_W-1:0] shed_level_dies;
  integer die;
  always @(*) begin
    shed_level_dies = {KVR_NDIE_W{1'b0}};
    for (die = 0; die < DIES; die = die + 1) begin
      shed_level_has[die] = shed_count_q[die*KVR_NPHASE_W+:KVR_NPHASE_W] > {1'b0, shed_level_q};
      shed_boundary_has[die] = shed_count_q[die*KVR_NPHASE_W+:KVR_NPHASE_W] > shed_boundary_wide;
      shed_level_dies = shed_level_dies + {{(KVR_NDIE_W - 1) {1'b0}}, shed_level_has[die]};
    end
  end

  // BOUNDARY CUT
  // At the boundary index the leader's phase goes first and then the other
  // dies from the highest index down.
  reg [DIES-1:0] shed_cut;
  reg [KVR_NDIE_W-1:0] shed_ahead;
  integer other;
  always @(*) begin
    for (die = 0; die < DIES; die = die + 1) begin
      shed_ahead = {KVR_NDIE_W{1'b0}};
      if (die[KVR_DIE_W-1:0] != shed_leader_q) begin
        shed_ahead = {{(KVR_NDIE_W - 1) {1'b0}}, shed_boundary_has[shed_leader_q]};
        for (other = die + 1; other < DIES; other = other + 1) begin
          if (other[KVR_DIE_W-1:0] != shed_leader_q) begin
            shed_ahead = shed_ahead + {{(KVR_NDIE_W - 1) {1'b0}}, shed_boundary_has[other]};
          end
        end
      end
      shed_cut[die] = shed_found_q && shed_boundary_has[die] &&
          ({{(KVR_NPHASE_W - KVR_NDIE_W) {1'b0}}, shed_ahead} < shed_remain_q);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shed_state_q <= SHED_IDLE;
      shed_done_q <= 1'b0;
      shed_last_q <= {KVR_NPHASE_W{1'b0}};
      shed_phase_q <= {KVR_NPHASE_W{1'b0}};
      shed_members_q <= {DIES{1'b0}};
      shed_leader_q <= {KVR_DIE_W{1'b0}};
      shed_active_q <= {KVR_NPHASE_W{1'b0}};
      shed_count_q <= {(DIES * KVR_NPHASE_W) {1'b0}};
      shed_live_q <= {KVR_NPHASE_W{1'b0}};
      shed_remain_q <= {KVR_NPHASE_W{1'b0}};
      shed_level_q <= {KVR_PHASE_W{1'b0}};
      shed_boundary_q <= {KVR_PHASE_W{1'b0}};
      shed_found_q <= 1'b0;
      shed_cut_q <= {DIES{1'b0}};
      shed_none_q <= 1'b0;
    end else begin
      shed_done_q <= 1'b0;

      if (shed_start_i) begin
        shed_last_q <= shed_phases_i - 1'b1;
        shed_phase_q <= {KVR_NPHASE_W{1'b0}};
        shed_members_q <= shed_members_i;
        shed_leader_q <= shed_leader_i;
        shed_active_q <= shed_active_i;
        shed_count_q <= {(DIES * KVR_NPHASE_W) {1'b0}};
        shed_live_q <= {KVR_NPHASE_W{1'b0}};
        shed_none_q <= 1'b1;
        if (shed_phases_i == {KVR_NPHASE_W{1'b0}}) begin
          shed_done_q  <= 1'b1;
          shed_state_q <= SHED_IDLE;
        end else begin
          shed_state_q <= SHED_COUNT;
        end
      end else begin
        case (shed_state_q)
          // live phases of each die, one entry a cycle
          SHED_COUNT: begin
            shed_phase_q <= shed_phase_q + 1'b1;
            if (shed_live) begin
              shed_count_q[shed_rd_owner_i*KVR_NPHASE_W+:KVR_NPHASE_W] <= shed_owner_count + 1'b1;
              shed_live_q <= shed_live_q + 1'b1;
            end
            if (shed_phase_q == shed_last_q) begin
              shed_state_q <= SHED_LIMIT;
            end
          end

          SHED_LIMIT: begin
            shed_none_q <= (shed_active_q == {KVR_NPHASE_W{1'b0}}) || (shed_active_q >= shed_live_q);
            shed_remain_q <= ((shed_active_q == {KVR_NPHASE_W{1'b0}}) ||
                              (shed_active_q >= shed_live_q)) ? {KVR_NPHASE_W{1'b0}} :
                shed_live_q - shed_active_q;
            shed_level_q <= LEVEL_TOP;
            shed_boundary_q <= LEVEL_TOP;
            shed_found_q <= 1'b0;
            shed_state_q <= SHED_LEVEL;
          end

          // whole local indices shed from the highest down, one a cycle
          SHED_LEVEL: begin
            if (!shed_found_q) begin
              if (shed_remain_q >= {{(KVR_NPHASE_W - KVR_NDIE_W) {1'b0}}, shed_level_dies}) begin
                shed_remain_q <= shed_remain_q -
                    {{(KVR_NPHASE_W - KVR_NDIE_W) {1'b0}}, shed_level_dies};
              end else begin
                shed_boundary_q <= shed_level_q;
                shed_found_q <= 1'b1;
              end
            end
            shed_level_q <= shed_level_q - 1'b1;
            if (shed_level_q == {KVR_PHASE_W{1'b0}}) begin
              shed_state_q <= SHED_CUT;
            end
          end

          SHED_CUT: begin
            shed_cut_q   <= shed_cut;
            shed_count_q <= {(DIES * KVR_NPHASE_W) {1'b0}};
            shed_phase_q <= {KVR_NPHASE_W{1'b0}};
            shed_state_q <= SHED_MARK;
          end

          // one shed bit a cycle, with the local index counted again
          SHED_MARK: begin
            shed_phase_q <= shed_phase_q + 1'b1;
            if (shed_live) begin
              shed_count_q[shed_rd_owner_i*KVR_NPHASE_W+:KVR_NPHASE_W] <= shed_owner_count + 1'b1;
            end
            if (shed_phase_q == shed_last_q) begin
              shed_done_q  <= 1'b1;
              shed_state_q <= SHED_IDLE;
            end
          end

          default: begin
            shed_state_q <= SHED_IDLE;
          end
        endcase
      end
    end
  end

  assign shed_rd_addr_o = shed_phase_q[ADDR_W-1:0];
  assign shed_wr_en_o = shed_state_q == SHED_MARK;
  assign shed_wr_addr_o = shed_phase_q[ADDR_W-1:0];
  assign shed_wr_shed_o = shed_mark;
  assign shed_done_o = shed_done_q;
  assign shed_none_o = shed_none_q;

endmodule
