// Ripple weights and the swap descent from the paired or zigzag order.
module kvr_seq_search #(
    parameter ADDR_W = 5,
    parameter DEPTH  = 32
) (
    clk,
    rst_n,
    search_start_i,
    search_clear_i,
    search_phases_i,
    search_present_i,
    search_shortest_i,
    search_duty_i,
    search_time_addr_o,
    search_time_i,
    search_perm_rd_addr_o,
    search_perm_rd_i,
    search_perm_wr_en_o,
    search_perm_wr_addr_o,
    search_perm_wr_o,
    search_done_o
);
  `include "kvr_widths.vh"

  localparam WEIGHT_FRAC = 12;
  localparam WEIGHT_W = WEIGHT_FRAC + 1;
  localparam SCALED_W = 18;  // phase count times weight
  localparam SUM_W = 18;
  localparam SPAN_W = 13;  // N times duty
  localparam SQUARE_W = 2 * KVR_CHARGE_W;
  localparam HALF_W = KVR_CHARGE_W / 2;
  localparam REM_W = SQUARE_W + 1;
  localparam OFFSET_W = 30;
  localparam COST_W = 42;
  localparam ENTRY_W = ADDR_W + SCALED_W;  // global phase and scaled weight
  localparam PASS_W = 2;
  localparam [PASS_W-1:0] PASS_LIMIT = 2'd3;
  localparam NATURAL_MARGIN = 6;  // the search must beat the natural order by 1/64
  localparam BIT_W = 4;

  // SEARCH STATES
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] SEARCH_IDLE = 4'd0;
  localparam [STATE_W-1:0] SEARCH_SETUP = 4'd1;
  localparam [STATE_W-1:0] SEARCH_READ = 4'd2;
  localparam [STATE_W-1:0] SEARCH_SQUARE = 4'd3;
  localparam [STATE_W-1:0] SEARCH_DIVIDE = 4'd4;
  localparam [STATE_W-1:0] SEARCH_SCALE = 4'd5;
  localparam [STATE_W-1:0] SEARCH_OFFSET = 4'd6;
  localparam [STATE_W-1:0] SEARCH_BUILD = 4'd7;
  localparam [STATE_W-1:0] SEARCH_WALK = 4'd8;
  localparam [STATE_W-1:0] SEARCH_RESULT = 4'd9;
  localparam [STATE_W-1:0] SEARCH_NUMERATOR = 4'd10;

  // CANDIDATES
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_NATURAL = 2'd0;
  localparam [KIND_W-1:0] KIND_PAIRED = 2'd1;
  localparam [KIND_W-1:0] KIND_SWAP = 2'd2;
  localparam [KIND_W-1:0] KIND_ZIGZAG = 2'd3;

  input wire clk;
  input wire rst_n;

  // CONTROL
  input wire search_start_i;
  input wire search_clear_i;  // wins over start
  input wire [KVR_NPHASE_W-1:0] search_phases_i;  // table entries
  input wire [KVR_NPHASE_W-1:0] search_present_i;  // M, 1 or more
  input wire [KVR_CHARGE_W-1:0] search_shortest_i;
  input wire [7:0] search_duty_i;  // 1/256, 1 to 255
  output wire search_done_o;  // one-cycle pulse

  // CHARGE-TIME TABLE, absent code for phases left out
  output wire [ADDR_W-1:0] search_time_addr_o;
  input wire [KVR_CHARGE_W-1:0] search_time_i;

  // PERMUTATION TABLE, paired order in, chosen order out
  output wire [ADDR_W-1:0] search_perm_rd_addr_o;
  input wire [KVR_PHASE_W:0] search_perm_rd_i;
  output wire search_perm_wr_en_o;
  output wire [ADDR_W-1:0] search_perm_wr_addr_o;
  output wire [KVR_PHASE_W:0] search_perm_wr_o;

  reg [STATE_W-1:0] search_state_q;
  reg search_done_q;
  reg [KVR_NPHASE_W-1:0] search_last_q;  // N - 1
  reg [KVR_NPHASE_W-1:0] search_count_q;  // M
  reg [7:0] search_duty_q;
  reg [KVR_NPHASE_W-1:0] search_phase_q;  // table walk
  reg [KVR_PHASE_W-1:0] search_slot_q;  // next natural slot
  reg [KVR_CHARGE_W-1:0] search_shortest_q;
  reg [SQUARE_W-1:0] search_numerator_q;
  reg [2*HALF_W-1:0] search_high_q;  // partial products of a square
  reg [2*HALF_W-1:0] search_cross_q;
  reg [2*HALF_W-1:0] search_low_q;
  reg [SQUARE_W-1:0] search_square_q;
  reg [REM_W-1:0] search_rem_q;
  reg [WEIGHT_W-1:0] search_weight_q;
  reg [BIT_W-1:0] search_bit_q;
  reg [SUM_W-1:0] search_sum_q;
  reg [SPAN_W-1:0] search_span_q;
  reg [OFFSET_W-1:0] search_offset_q;
  reg [KIND_W-1:0] search_kind_q;
  reg search_cost_start_q;
  reg [COST_W-1:0] search_natural_cost_q;  // less its margin
  reg [COST_W-1:0] search_best_q;
  reg [KVR_PHASE_W-1:0] search_first_q;  // slot pair of the trial swap
  reg [KVR_PHASE_W-1:0] search_second_q;
  reg [PASS_W-1:0] search_pass_q;
  reg search_swapped_q;

  // KEPT SWAP
  // A kept swap is written into the order table in the tail of the next
  // walk, when its entries have been read, so until then every read goes
  // through it.
  reg search_pend_q;
  reg [KVR_PHASE_W-1:0] search_pend_first_q;
  reg [KVR_PHASE_W-1:0] search_pend_second_q;
  reg [ENTRY_W-1:0] search_hold_first_q;
  reg [ENTRY_W-1:0] search_hold_second_q;
  reg search_reading_prev_q;
  reg [1:0] search_commit_q;

  wire cost_reading;
  wire [KVR_PHASE_W-1:0] cost_slot;
  wire cost_done;
  wire [COST_W-1:0] cost_value;
  wire [SCALED_W-1:0] search_weight_rd;
  wire [ENTRY_W-1:0] search_order_rd;

  // DUTY SPLIT
  wire [KVR_PHASE_W-1:0] search_whole = search_span_q[SPAN_W-1:8];
  wire [7:0] search_fraction = search_span_q[7:0];

  // SQUARES OVER TWO CYCLES, half-width products and then their sum
  wire [KVR_CHARGE_W-1:0] search_square_in = (search_state_q == SEARCH_SETUP) ?
      search_shortest_q : search_time_i;
  wire [HALF_W-1:0] search_in_high = search_square_in[KVR_CHARGE_W-1:HALF_W];
  wire [HALF_W-1:0] search_in_low = search_square_in[HALF_W-1:0];
  wire [SQUARE_W-1:0] search_square_sum = {search_high_q, {(2 * HALF_W) {1'b0}}} +
      {{(HALF_W - 1) {1'b0}}, search_cross_q, {(HALF_W + 1) {1'b0}}} +
      {{(2 * HALF_W) {1'b0}}, search_low_q};

  // WEIGHT DIVISION, one quotient bit a cycle
  wire [REM_W:0] search_diff = {1'b0, search_rem_q} - {2'b00, search_square_q};
  wire search_fits = !search_diff[REM_W];

  // ORDER TABLE READ ADDRESS
  wire [KVR_PHASE_W-1:0] search_logical = cost_reading ? cost_slot : search_slot_q;
  wire search_trial = cost_reading && (search_kind_q == KIND_SWAP);
  wire [KVR_PHASE_W-1:0] search_swapped_slot = !search_trial ? search_logical :
      (search_logical == search_first_q) ? search_second_q :
      (search_logical == search_second_q) ? search_first_q : search_logical;
  wire [KVR_PHASE_W-1:0] search_physical = !search_pend_q ? search_swapped_slot :
      (search_swapped_slot == search_pend_first_q) ? search_pend_second_q :
      (search_swapped_slot == search_pend_second_q) ? search_pend_first_q : search_swapped_slot;

  // NEXT TRIAL
  wire search_better = cost_value < search_best_q;
  wire search_pass_end = (search_second_q == search_count_q[KVR_PHASE_W-1:0] - 1'b1) &&
      (search_first_q == search_count_q[KVR_PHASE_W-1:0] - 5'd2);
  wire search_row_end = search_second_q == search_count_q[KVR_PHASE_W-1:0] - 1'b1;
  wire search_next_pass = (search_swapped_q || search_better) &&
      (search_pass_q != PASS_LIMIT - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_high_q  <= {(2 * HALF_W) {1'b0}};
      search_cross_q <= {(2 * HALF_W) {1'b0}};
      search_low_q   <= {(2 * HALF_W) {1'b0}};
    end else if ((search_state_q == SEARCH_SETUP) || (search_state_q == SEARCH_READ)) begin
      search_high_q  <= search_in_high * search_in_high;
      search_cross_q <= search_in_high * search_in_low;
      search_low_q   <= search_in_low * search_in_low;
    end
  end

  // The natural order stays unless the search beats it by the margin.
  wire search_natural = search_natural_cost_q <= search_best_q;

  // NEXT CANDIDATE, started in the compare cycle so that walks follow back to back
  wire search_continue = (search_state_q == SEARCH_WALK) && cost_done &&
      (((search_kind_q == KIND_ZIGZAG) && search_better) ||
       ((search_kind_q == KIND_SWAP) && (!search_pass_end || search_next_pass)));

  // ZIGZAG SLOT
  // The rank comes back from the paired slot, and ranks below half the
  // count take the even slots upwards while the others fill the odd slots
  // downwards.
  wire [KVR_PHASE_W-1:0] search_paired_slot = search_perm_rd_i[KVR_PHASE_W-1:0];
  wire [KVR_PHASE_W-1:0] search_pairs = search_count_q[KVR_NPHASE_W-1:1];
  wire [KVR_PHASE_W-1:0] search_upper = search_count_q[KVR_NPHASE_W-1:1] + search_count_q[0];
  wire [KVR_PHASE_W-1:0] search_second_half = search_paired_slot - search_pairs;
  wire [KVR_PHASE_W-1:0] search_rank = (search_paired_slot < search_pairs) ?
      {search_paired_slot[KVR_PHASE_W-2:0], 1'b0} :
      (search_second_half < search_pairs) ? {search_second_half[KVR_PHASE_W-2:0], 1'b1} :
      search_paired_slot;
  wire [KVR_PHASE_W-2:0] search_rank_down = search_count_q[KVR_PHASE_W-2:0] - 1'b1 -
      search_rank[KVR_PHASE_W-2:0];
  // A build with fewer table entries writes only the low bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [KVR_PHASE_W-1:0] search_zigzag_slot = (search_rank < search_upper) ?
      {search_rank[KVR_PHASE_W-2:0], 1'b0} : {search_rank_down, 1'b1};
  /* verilator lint_on UNUSEDSIGNAL */

  // TABLE WALK
  wire search_walk_end = search_phase_q == search_last_q;
  wire search_present = search_perm_rd_i[KVR_PHASE_W];
  wire search_order_write = (search_state_q == SEARCH_BUILD) && search_present;
  wire [ADDR_W-1:0] search_build_slot = (search_kind_q == KIND_NATURAL) ? search_slot_q[ADDR_W-1:0] :
      (search_kind_q == KIND_ZIGZAG) ? search_zigzag_slot[ADDR_W-1:0] : search_perm_rd_i[ADDR_W-1:0];
  wire search_result_write = (search_state_q == SEARCH_RESULT) &&
      (!search_natural || search_present);
  wire search_commit_first = search_commit_q == 2'd1;
  wire search_commit_second = search_commit_q == 2'd2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_state_q <= SEARCH_IDLE;
      search_done_q <= 1'b0;
      search_last_q <= {KVR_NPHASE_W{1'b0}};
      search_count_q <= {KVR_NPHASE_W{1'b0}};
      search_duty_q <= 8'd0;
      search_phase_q <= {KVR_NPHASE_W{1'b0}};
      search_slot_q <= {KVR_PHASE_W{1'b0}};
      search_shortest_q <= {KVR_CHARGE_W{1'b0}};
      search_numerator_q <= {SQUARE_W{1'b0}};
      search_square_q <= {SQUARE_W{1'b0}};
      search_rem_q <= {REM_W{1'b0}};
      search_weight_q <= {WEIGHT_W{1'b0}};
      search_bit_q <= {BIT_W{1'b0}};
      search_sum_q <= {SUM_W{1'b0}};
      search_span_q <= {SPAN_W{1'b0}};
      search_offset_q <= {OFFSET_W{1'b0}};
      search_kind_q <= KIND_NATURAL;
      search_cost_start_q <= 1'b0;
      search_natural_cost_q <= {COST_W{1'b0}};
      search_best_q <= {COST_W{1'b0}};
      search_first_q <= {KVR_PHASE_W{1'b0}};
      search_second_q <= {KVR_PHASE_W{1'b0}};
      search_pass_q <= {PASS_W{1'b0}};
      search_swapped_q <= 1'b0;
    end else begin
      search_done_q <= 1'b0;
      search_cost_start_q <= 1'b0;

      if (search_clear_i) begin
        search_state_q <= SEARCH_IDLE;
      end else if (search_start_i) begin
        search_last_q <= search_phases_i - 1'b1;
        search_count_q <= search_present_i;
        search_duty_q <= search_duty_i;
        search_shortest_q <= search_shortest_i;
        search_phase_q <= {KVR_NPHASE_W{1'b0}};
        search_sum_q <= {SUM_W{1'b0}};
        search_state_q <= SEARCH_SETUP;
      end else begin
        case (search_state_q)
          SEARCH_SETUP: begin
            search_span_q  <= search_count_q * search_duty_q;
            search_state_q <= SEARCH_NUMERATOR;
          end

          SEARCH_NUMERATOR: begin
            search_numerator_q <= search_square_sum;
            search_state_q <= SEARCH_READ;
          end

          // WEIGHTS, floor(t_min^2 * 4096 / t^2) for each present phase
          SEARCH_READ: begin
            if (search_time_i != KVR_CHARGE_ABSENT) begin
              search_state_q <= SEARCH_SQUARE;
            end else if (search_walk_end) begin
              search_state_q <= SEARCH_OFFSET;
            end else begin
              search_phase_q <= search_phase_q + 1'b1;
            end
          end

          SEARCH_SQUARE: begin
            search_square_q <= search_square_sum;
            search_rem_q <= {1'b0, search_numerator_q};
            search_bit_q <= WEIGHT_W[BIT_W-1:0];
            search_state_q <= SEARCH_DIVIDE;
          end

          SEARCH_DIVIDE: begin
            search_weight_q <= {search_weight_q[WEIGHT_W-2:0], search_fits};
            search_rem_q <= search_fits ? {search_diff[REM_W-2:0], 1'b0} :
                {search_rem_q[REM_W-2:0], 1'b0};
            search_bit_q <= search_bit_q - 1'b1;
            if (search_bit_q == 1) begin
              search_state_q <= SEARCH_SCALE;
            end
          end

          SEARCH_SCALE: begin
            search_sum_q <= search_sum_q + {{(SUM_W - WEIGHT_W) {1'b0}}, search_weight_q};
            if (search_walk_end) begin
              search_state_q <= SEARCH_OFFSET;
            end else begin
              search_phase_q <= search_phase_q + 1'b1;
              search_state_q <= SEARCH_READ;
            end
          end

          SEARCH_OFFSET: begin
            search_offset_q <= search_span_q * search_sum_q;
            search_phase_q  <= {KVR_NPHASE_W{1'b0}};
            search_slot_q   <= {KVR_PHASE_W{1'b0}};
            search_kind_q   <= KIND_NATURAL;
            search_state_q  <= SEARCH_BUILD;
          end

          // ORDER TABLE, natural, paired and zigzag
          SEARCH_BUILD: begin
            search_phase_q <= search_phase_q + 1'b1;
            if (search_present) begin
              search_slot_q <= search_slot_q + 1'b1;
            end
            if (search_walk_end) begin
              search_cost_start_q <= 1'b1;
              search_state_q <= SEARCH_WALK;
            end
          end

          SEARCH_WALK: begin
            if (cost_done) begin
              case (search_kind_q)
                KIND_NATURAL: begin
                  search_natural_cost_q <= cost_value - (cost_value >> NATURAL_MARGIN);
                  search_phase_q <= {KVR_NPHASE_W{1'b0}};
                  search_kind_q <= KIND_PAIRED;
                  search_state_q <= SEARCH_BUILD;
                end

                KIND_PAIRED: begin
                  search_best_q <= cost_value;
                  search_kind_q <= KIND_ZIGZAG;
                  search_state_q <= (search_count_q == {{(KVR_NPHASE_W - 1) {1'b0}}, 1'b1}) ?
                      SEARCH_RESULT : SEARCH_BUILD;
                end

                // The descent starts from the zigzag order only if it is
                // cheaper, and otherwise the paired order is built again.
                KIND_ZIGZAG: begin
                  if (search_better) begin
                    search_best_q <= cost_value;
                  end else begin
                    search_state_q <= SEARCH_BUILD;
                  end
                  search_first_q <= {KVR_PHASE_W{1'b0}};
                  search_second_q <= {{(KVR_PHASE_W - 1) {1'b0}}, 1'b1};
                  search_pass_q <= {PASS_W{1'b0}};
                  search_swapped_q <= 1'b0;
                  search_kind_q <= KIND_SWAP;
                end

                default: begin
                  if (search_better) begin
                    search_best_q <= cost_value;
                    search_swapped_q <= 1'b1;
                  end
                  if (search_pass_end) begin
                    search_first_q <= {KVR_PHASE_W{1'b0}};
                    search_second_q <= {{(KVR_PHASE_W - 1) {1'b0}}, 1'b1};
                    search_pass_q <= search_pass_q + 1'b1;
                    search_swapped_q <= 1'b0;
                    if (!search_next_pass) begin
                      search_state_q <= SEARCH_RESULT;
                    end
                  end else begin
                    if (search_row_end) begin
                      search_first_q  <= search_first_q + 1'b1;
                      search_second_q <= search_first_q + 5'd2;
                    end else begin
                      search_second_q <= search_second_q + 1'b1;
                    end
                  end
                end
              endcase
              search_phase_q <= {KVR_NPHASE_W{1'b0}};
              search_slot_q  <= {KVR_PHASE_W{1'b0}};
            end
          end

          // RESULT, a table walk for the natural order, a slot walk otherwise
          SEARCH_RESULT: begin
            search_phase_q <= search_phase_q + 1'b1;
            if (search_result_write) begin
              search_slot_q <= search_slot_q + 1'b1;
            end
            if (search_natural ? search_walk_end :
                (search_slot_q == search_count_q[KVR_PHASE_W-1:0] - 1'b1)) begin
              search_done_q  <= 1'b1;
              search_state_q <= SEARCH_IDLE;
            end
          end

          default: begin
            search_state_q <= SEARCH_IDLE;
          end
        endcase
      end
    end
  end

  // KEPT SWAP AND ITS COMMIT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_pend_q <= 1'b0;
      search_pend_first_q <= {KVR_PHASE_W{1'b0}};
      search_pend_second_q <= {KVR_PHASE_W{1'b0}};
      search_hold_first_q <= {ENTRY_W{1'b0}};
      search_hold_second_q <= {ENTRY_W{1'b0}};
      search_reading_prev_q <= 1'b0;
      search_commit_q <= 2'd0;
    end else begin
      search_reading_prev_q <= cost_reading;
      if (cost_reading && (search_physical == search_pend_first_q)) begin
        search_hold_first_q <= search_order_rd;
      end
      if (cost_reading && (search_physical == search_pend_second_q)) begin
        search_hold_second_q <= search_order_rd;
      end

      if (search_commit_second) begin
        search_commit_q <= 2'd0;
        search_pend_q   <= 1'b0;
      end else if (search_commit_first) begin
        search_commit_q <= 2'd2;
      end else if (search_reading_prev_q && !cost_reading && search_pend_q) begin
        search_commit_q <= 2'd1;
      end

      if ((search_state_q == SEARCH_WALK) && cost_done && (search_kind_q == KIND_SWAP) &&
          search_better) begin
        search_pend_q <= 1'b1;
        search_pend_first_q <= search_first_q;
        search_pend_second_q <= search_second_q;
      end

      if (search_start_i || search_clear_i) begin
        search_pend_q   <= 1'b0;
        search_commit_q <= 2'd0;
      end
    end
  end

  // WEIGHT TABLE, N times the weight of each present phase
  kvr_regfile #(
      .WIDTH (SCALED_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_weight_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .rf_wr_en_i  (search_state_q == SEARCH_SCALE),
      .rf_wr_addr_i(search_phase_q[ADDR_W-1:0]),
      .rf_wr_data_i(search_count_q * search_weight_q),
      .rf_rd_addr_i(search_phase_q[ADDR_W-1:0]),
      .rf_rd_data_o(search_weight_rd)
  );

  // ORDER TABLE, global phase and scaled weight of each slot
  kvr_regfile #(
      .WIDTH (ENTRY_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_order_table (
      .clk(clk),
      .rst_n(rst_n),
      .rf_wr_en_i(search_order_write || search_commit_first || search_commit_second),
      .rf_wr_addr_i(search_commit_first ? search_pend_first_q[ADDR_W-1:0] :
                    search_commit_second ? search_pend_second_q[ADDR_W-1:0] :
                    search_build_slot),
      .rf_wr_data_i(search_commit_first ? search_hold_second_q : search_commit_second ?
                    search_hold_first_q : {search_phase_q[ADDR_W-1:0], search_weight_rd}),
      .rf_rd_addr_i(search_physical[ADDR_W-1:0]),
      .rf_rd_data_o(search_order_rd)
  );

  kvr_seq_cost u_cost (
      .clk            (clk),
      .rst_n          (rst_n),
      .cost_start_i   (search_cost_start_q || search_continue),
      .cost_abort_i   (search_start_i || search_clear_i),
      .cost_count_i   (search_count_q),
      .cost_whole_i   (search_whole),
      .cost_fraction_i(search_fraction),
      .cost_offset_i  (search_offset_q),
      .cost_reading_o (cost_reading),
      .cost_slot_o    (cost_slot),
      .cost_weight_i  (search_order_rd[SCALED_W-1:0]),
      .cost_done_o    (cost_done),
      .cost_value_o   (cost_value)
  );

  // OUTPUTS
  assign search_time_addr_o = search_phase_q[ADDR_W-1:0];
  assign search_perm_rd_addr_o = search_phase_q[ADDR_W-1:0];
  assign search_perm_wr_en_o = search_result_write;
  assign search_perm_wr_addr_o = search_natural ? search_phase_q[ADDR_W-1:0] :
      search_order_rd[SCALED_W+:ADDR_W];
  assign search_perm_wr_o = {1'b1, search_slot_q};
  assign search_done_o = search_done_q;

endmodule
