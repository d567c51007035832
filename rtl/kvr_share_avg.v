// Per-phase frame averages, the die report and the per-phase trims.
module kvr_share_avg #(
    parameter PHASES_PER_DIE = 4
) (
    clk,
    rst_n,
    trim_gain_i,
    trim_limit_i,
    isense_i,
    isense_valid_i,
    dpwm_frame_start_i,
    enum_run_i,
    active_mask_i,
    share_absent_o,
    share_phase_avg_o,
    share_trim_o,
    share_report_sum_o,
    share_report_count_o,
    share_report_mean_fx_o
);
  `include "kvr_widths.vh"

  localparam COUNT_W = 3;  // active phases of one die
  localparam FRACTION_W = 4;  // die mean in 2^-4 current code
  localparam MEAN_FX_W = KVR_ISENSE_W + FRACTION_W;

  input wire clk;
  input wire rst_n;

  // SETTINGS
  input wire [7:0] trim_gain_i;
  input wire [KVR_TRIM_W-1:0] trim_limit_i;

  // CURRENT SAMPLES
  input wire [PHASES_PER_DIE*KVR_ISENSE_W-1:0] isense_i;
  input wire [PHASES_PER_DIE-1:0] isense_valid_i;

  // STACK
  input wire dpwm_frame_start_i;
  input wire enum_run_i;
  input wire [PHASES_PER_DIE-1:0] active_mask_i;  // phases of the configuration in force

  // OUTPUTS
  output wire [PHASES_PER_DIE-1:0] share_absent_o;  // stage reports code 1023
  output wire [PHASES_PER_DIE*KVR_ISENSE_W-1:0] share_phase_avg_o;
  output wire [PHASES_PER_DIE*KVR_TRIM_W-1:0] share_trim_o;
  output wire [KVR_CURRENT_SUM_W-1:0] share_report_sum_o;
  output wire [COUNT_W-1:0] share_report_count_o;
  output wire [MEAN_FX_W-1:0] share_report_mean_fx_o;

  localparam SAMPLES_LOG2 = 5;  // room for 31 samples, 23 fit in the longest period
  localparam ACC_W = KVR_ISENSE_W + SAMPLES_LOG2;
  localparam ACC_COUNT_W = SAMPLES_LOG2;
  localparam [ACC_COUNT_W-1:0] SAMPLES_MIN = 8;
  localparam [ACC_COUNT_W-1:0] SAMPLES_MAX = {ACC_COUNT_W{1'b1}};
  localparam AVG_WAIT_W = 5;
  localparam [AVG_WAIT_W-1:0] AVG_WAIT = ACC_W + 1;  // divide, then publish
  localparam DIFF_W = MEAN_FX_W + 1;  // 2^-4 code
  localparam DELTA_W = DIFF_W + 1;
  localparam LEAD_LOG2 = 6;  // proportional term, 64 frames of the integral term
  localparam BLEND_W = DELTA_W + LEAD_LOG2 + 1;
  localparam PRODUCT_W = BLEND_W + 9;
  localparam STEP_SHIFT = 8;  // TRIM_GAIN / 16 LSB per code and frame
  localparam STEP_W = PRODUCT_W - STEP_SHIFT;
  localparam TRIM_SUM_W = STEP_W + 1;
  localparam [KVR_TRIM_W-1:0] TRIM_MAX = {1'b0, {(KVR_TRIM_W - 1) {1'b1}}};

  // PER-PHASE AVERAGES
  wire [PHASES_PER_DIE*KVR_ISENSE_W-1:0] share_avg;
  wire [PHASES_PER_DIE*KVR_TRIM_W-1:0] share_trim;
  wire [PHASES_PER_DIE-1:0] share_absent;

  reg share_report_fresh_q;
  reg [PHASES_PER_DIE-1:0] share_frame_mask_q;  // active at the last frame start
  reg [PHASES_PER_DIE-1:0] share_report_mask_q;  // active in the frame of the report
  reg [MEAN_FX_W-1:0] share_report_mean_fx_q;
  reg share_diff_fresh_q;
  reg share_delta_fresh_q;
  reg [PHASES_PER_DIE-1:0] share_prior_mask_q;  // active phases of the previous report
  reg share_mask_steady_q;
  reg share_blend_fresh_q;
  reg share_trim_apply_q;
  reg [KVR_TRIM_W-1:0] share_limit_q;
  reg [7:0] share_trim_gain_q;  // the gain enters the multipliers from a local flop

  genvar phase;
  generate
    for (phase = 0; phase < PHASES_PER_DIE; phase = phase + 1) begin : g_phase
      wire [KVR_ISENSE_W-1:0] sample = isense_i[phase*KVR_ISENSE_W+:KVR_ISENSE_W];
      wire sample_absent = (sample == KVR_ISENSE_ABSENT);
      wire sample_take = isense_valid_i[phase] && !sample_absent;
      wire active = enum_run_i && active_mask_i[phase];

      reg absent_q;
      reg [ACC_W-1:0] acc_sum_q;
      reg [ACC_COUNT_W-1:0] acc_count_q;
      reg [KVR_ISENSE_W-1:0] avg_q;
      reg signed [DIFF_W-1:0] diff_q;
      reg signed [DIFF_W-1:0] diff_last_q;  // previous frame, 0 when inactive there
      reg signed [DELTA_W-1:0] delta_q;
      reg signed [BLEND_W-1:0] blend_q;
      reg signed [PRODUCT_W-1:0] product_q;
      reg signed [TRIM_SUM_W-1:0] trim_sum_q;
      reg signed [KVR_TRIM_W-1:0] trim_q;

      wire signed [BLEND_W-1:0] blend = {{(BLEND_W - DIFF_W) {diff_q[DIFF_W-1]}}, diff_q} +
          ({{(BLEND_W - DELTA_W) {delta_q[DELTA_W-1]}}, delta_q} <<< LEAD_LOG2);
      wire signed [PRODUCT_W-1:0] product = blend_q * $signed({1'b0, share_trim_gain_q});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          absent_q <= 1'b0;
        end else if (isense_valid_i[phase]) begin
          absent_q <= sample_absent;
        end
      end

      // Every present sample of the frame is averaged, because the first
      // samples alone would see only part of the inductor ripple and bias
      // each phase by its slot.
      wire avg_start = dpwm_frame_start_i && (acc_count_q >= SAMPLES_MIN);
      /* verilator lint_off UNUSEDSIGNAL */
      wire avg_busy;
      wire [ACC_W-1:0] avg_quotient;
      /* verilator lint_on UNUSEDSIGNAL */
      wire avg_done;

      kvr_div #(
          .DIVIDEND_W(ACC_W),
          .DIVISOR_W (ACC_COUNT_W)
      ) u_avg_div (
          .clk           (clk),
          .rst_n         (rst_n),
          .div_start_i   (avg_start),
          .div_dividend_i(acc_sum_q),
          .div_divisor_i (acc_count_q),
          .div_busy_o    (avg_busy),
          .div_done_o    (avg_done),
          .div_quotient_o(avg_quotient)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          acc_sum_q   <= {ACC_W{1'b0}};
          acc_count_q <= {ACC_COUNT_W{1'b0}};
        end else if (dpwm_frame_start_i) begin
          acc_sum_q   <= sample_take ? {{SAMPLES_LOG2{1'b0}}, sample} : {ACC_W{1'b0}};
          acc_count_q <= sample_take ? {{(ACC_COUNT_W - 1) {1'b0}}, 1'b1} : {ACC_COUNT_W{1'b0}};
        end else if (sample_take && (acc_count_q != SAMPLES_MAX)) begin
          acc_sum_q   <= acc_sum_q + {{SAMPLES_LOG2{1'b0}}, sample};
          acc_count_q <= acc_count_q + 1'b1;
        end
      end

      // a frame with fewer than eight present samples keeps the old average
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          avg_q <= {KVR_ISENSE_W{1'b0}};
        end else if (avg_done) begin
          avg_q <= avg_quotient[KVR_ISENSE_W-1:0];
        end
      end

      // TRIM STEP
      // The difference keeps the four fraction bits of the die mean, and the
      // step is rounded to nearest. A floored mean and a floored shift both
      // lean negative, which walked every trim of a die to its lower limit.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          diff_q <= {DIFF_W{1'b0}};
          diff_last_q <= {DIFF_W{1'b0}};
          delta_q <= {DELTA_W{1'b0}};
          blend_q <= {BLEND_W{1'b0}};
          product_q <= {PRODUCT_W{1'b0}};
        end else begin
          if (share_report_fresh_q) begin
            diff_q <= share_report_mask_q[phase] ? $signed(
                {1'b0, share_report_mean_fx_q}
            ) - $signed(
                {1'b0, avg_q, {FRACTION_W{1'b0}}}
            ) : {DIFF_W{1'b0}};
            diff_last_q <= diff_q;
          end

          // A change of the active set moves the die mean, so that report
          // gets no proportional term.
          if (share_diff_fresh_q) begin
            delta_q <= share_mask_steady_q ?
                {diff_q[DIFF_W-1], diff_q} - {diff_last_q[DIFF_W-1], diff_last_q} :
                {DELTA_W{1'b0}};
          end

          if (share_delta_fresh_q) begin
            blend_q <= blend;
          end

          if (share_blend_fresh_q) begin
            product_q <= product;
          end
        end
      end

      // round half up by the carry of the first dropped bit
      wire signed [STEP_W-1:0] step = product_q[PRODUCT_W-1:STEP_SHIFT];
      wire [TRIM_SUM_W-1:0] step_round = {{(TRIM_SUM_W - 1) {1'b0}}, product_q[STEP_SHIFT-1]};

      // trim add, then clamp by sign
      wire signed [TRIM_SUM_W-1:0] trim_wide = {
        {(TRIM_SUM_W - KVR_TRIM_W) {trim_q[KVR_TRIM_W-1]}}, trim_q
      };
      wire signed [TRIM_SUM_W:0] limit = $signed(
          {{(TRIM_SUM_W - KVR_TRIM_W + 1) {1'b0}}, share_limit_q}
      );
      wire signed [TRIM_SUM_W:0] over = limit - {trim_sum_q[TRIM_SUM_W-1], trim_sum_q};
      wire signed [TRIM_SUM_W:0] under = {trim_sum_q[TRIM_SUM_W-1], trim_sum_q} + limit;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          trim_sum_q <= {TRIM_SUM_W{1'b0}};
          trim_q <= {KVR_TRIM_W{1'b0}};
        end else begin
          if (dpwm_frame_start_i) begin
            trim_sum_q <= active ? trim_wide + {step[STEP_W-1], step} + step_round :
                {TRIM_SUM_W{1'b0}};
          end

          if (!enum_run_i) begin
            trim_q <= {KVR_TRIM_W{1'b0}};
          end else if (share_trim_apply_q) begin
            if (over[TRIM_SUM_W]) begin
              trim_q <= share_limit_q;
            end else if (under[TRIM_SUM_W]) begin
              trim_q <= -share_limit_q;
            end else begin
              trim_q <= trim_sum_q[KVR_TRIM_W-1:0];
            end
          end
        end
      end

      assign share_absent[phase] = absent_q;
      assign share_avg[phase*KVR_ISENSE_W+:KVR_ISENSE_W] = avg_q;
      assign share_trim[phase*KVR_TRIM_W+:KVR_TRIM_W] = trim_q;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_trim_apply_q <= 1'b0;
      share_limit_q <= {KVR_TRIM_W{1'b0}};
      share_trim_gain_q <= 8'd0;
    end else begin
      share_trim_apply_q <= dpwm_frame_start_i;
      share_trim_gain_q <= trim_gain_i;
      share_limit_q <= trim_limit_i[KVR_TRIM_W-1] ? TRIM_MAX : trim_limit_i;
    end
  end

  // DIE SUM AND MEAN
  reg [KVR_CURRENT_SUM_W-1:0] share_die_sum;
  reg [COUNT_W-1:0] share_die_count;
  integer index;

  always @(*) begin
    share_die_sum   = {KVR_CURRENT_SUM_W{1'b0}};
    share_die_count = {COUNT_W{1'b0}};
    for (index = 0; index < PHASES_PER_DIE; index = index + 1) begin
      if (share_frame_mask_q[index]) begin
        share_die_sum   = share_die_sum + {2'b00, share_avg[index*KVR_ISENSE_W+:KVR_ISENSE_W]};
        share_die_count = share_die_count + 1'b1;
      end
    end
  end

  reg [AVG_WAIT_W-1:0] share_avg_wait_q;
  reg share_sum_due_q;
  reg share_die_fresh_q;
  reg [KVR_CURRENT_SUM_W-1:0] share_die_sum_q;
  reg [COUNT_W-1:0] share_die_count_q;
  reg [PHASES_PER_DIE-1:0] share_die_mask_q;
  reg [KVR_CURRENT_SUM_W-1:0] share_report_sum_q;
  reg [COUNT_W-1:0] share_report_count_q;

  wire share_mean_start = share_die_fresh_q && (share_die_count_q != {COUNT_W{1'b0}});
  wire share_mean_busy;
  wire share_mean_done;
  // a mean never exceeds the largest sample, so the top bits stay zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [KVR_CURRENT_SUM_W+FRACTION_W-1:0] share_mean_quotient;
  /* verilator lint_on UNUSEDSIGNAL */

  // the quotient carries four fraction bits, and its integer part is the floor
  kvr_div #(
      .DIVIDEND_W(KVR_CURRENT_SUM_W + FRACTION_W),
      .DIVISOR_W (COUNT_W)
  ) u_mean_div (
      .clk           (clk),
      .rst_n         (rst_n),
      .div_start_i   (share_mean_start),
      .div_dividend_i({share_die_sum_q, {FRACTION_W{1'b0}}}),
      .div_divisor_i (share_die_count_q),
      .div_busy_o    (share_mean_busy),
      .div_done_o    (share_mean_done),
      .div_quotient_o(share_mean_quotient)
  );

  // The report (sum, count, mean) changes in one cycle, so a SHARE frame
  // and the mean it implies always come from the same frame. The mask of the
  // frame travels with its sum, because an align can bring the next frame
  // start while the report is still formed. A quotient whose sum was
  // replaced in the cycle before it is done is dropped, and the new divide
  // gives the report.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_frame_mask_q <= {PHASES_PER_DIE{1'b0}};
      share_avg_wait_q <= {AVG_WAIT_W{1'b0}};
      share_sum_due_q <= 1'b0;
      share_die_fresh_q <= 1'b0;
      share_die_sum_q <= {KVR_CURRENT_SUM_W{1'b0}};
      share_die_count_q <= {COUNT_W{1'b0}};
      share_die_mask_q <= {PHASES_PER_DIE{1'b0}};
      share_report_mask_q <= {PHASES_PER_DIE{1'b0}};
      share_report_sum_q <= {KVR_CURRENT_SUM_W{1'b0}};
      share_report_count_q <= {COUNT_W{1'b0}};
      share_report_mean_fx_q <= {MEAN_FX_W{1'b0}};
      share_report_fresh_q <= 1'b0;
      share_diff_fresh_q <= 1'b0;
      share_delta_fresh_q <= 1'b0;
      share_blend_fresh_q <= 1'b0;
      share_prior_mask_q <= {PHASES_PER_DIE{1'b0}};
      share_mask_steady_q <= 1'b0;
    end else begin
      share_sum_due_q <= (share_avg_wait_q == {{(AVG_WAIT_W - 1) {1'b0}}, 1'b1});
      if (dpwm_frame_start_i) begin
        share_frame_mask_q <= active_mask_i;
        share_avg_wait_q   <= AVG_WAIT;
      end else if (share_avg_wait_q != {AVG_WAIT_W{1'b0}}) begin
        share_avg_wait_q <= share_avg_wait_q - 1'b1;
      end
      share_die_fresh_q <= share_sum_due_q;
      share_report_fresh_q <= 1'b0;
      share_diff_fresh_q <= share_report_fresh_q;
      share_delta_fresh_q <= share_diff_fresh_q;
      share_blend_fresh_q <= share_delta_fresh_q;
      if (share_report_fresh_q) begin
        share_prior_mask_q  <= share_report_mask_q;
        share_mask_steady_q <= (share_report_mask_q == share_prior_mask_q);
      end

      // the averages are summed a cycle after they are published
      if (share_sum_due_q) begin
        share_die_sum_q   <= share_die_sum;
        share_die_count_q <= share_die_count;
        share_die_mask_q  <= share_frame_mask_q;
      end

      if (share_die_fresh_q && (share_die_count_q == {COUNT_W{1'b0}})) begin
        share_report_sum_q <= {KVR_CURRENT_SUM_W{1'b0}};
        share_report_count_q <= {COUNT_W{1'b0}};
        share_report_mean_fx_q <= {MEAN_FX_W{1'b0}};
        share_report_mask_q <= share_die_mask_q;
        share_report_fresh_q <= 1'b1;
      end else if (share_mean_done && !share_mean_busy && !share_die_fresh_q) begin
        share_report_mask_q <= share_die_mask_q;
        share_report_sum_q <= share_die_sum_q;
        share_report_count_q <= share_die_count_q;
        share_report_mean_fx_q <= share_mean_quotient[MEAN_FX_W-1:0];
        share_report_fresh_q <= 1'b1;
      end
    end
  end

  // OUTPUTS
  assign share_absent_o = share_absent;
  assign share_phase_avg_o = share_avg;
  assign share_trim_o = share_trim;
  assign share_report_sum_o = share_report_sum_q;
  assign share_report_count_o = share_report_count_q;
  assign share_report_mean_fx_o = share_report_mean_fx_q;

endmodule
