// Run-time die state: frame numbers, membership and configuration commits.
module kvr_enum_run #(
    parameter PHASES_PER_DIE = 4
) (
    clk,
    rst_n,
    start_state_i,
    start_live_mask_i,
    start_align_i,
    dpwm_frame_start_i,
    enum_active_mask_o,
    enum_epoch_o,
    enum_frame_num_o,
    enum_run_o
);
  `include "kvr_widths.vh"
  `include "kvr_states.vh"

  input wire clk;
  input wire rst_n;

  // START-UP
  input wire [KVR_STATE_W-1:0] start_state_i;
  input wire [PHASES_PER_DIE-1:0] start_live_mask_i;
  input wire start_align_i;

  // TIMEBASE
  input wire dpwm_frame_start_i;

  // DIE STATE
  output wire [PHASES_PER_DIE-1:0] enum_active_mask_o;
  output wire [KVR_EPOCH_W-1:0] enum_epoch_o;
  output wire [KVR_FRAME_NUM_W-1:0] enum_frame_num_o;
  output wire enum_run_o;

  localparam P = PHASES_PER_DIE;

  wire st_run = start_state_i == KVR_ST_RUN;

  // FRAME NUMBER
  // The frame start that an align produces is the start of frame 0, so it
  // does not advance the count.
  reg enum_align_prev_q;
  reg [KVR_FRAME_NUM_W-1:0] enum_frame_num_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enum_align_prev_q <= 1'b0;
      enum_frame_num_q  <= {KVR_FRAME_NUM_W{1'b0}};
    end else begin
      enum_align_prev_q <= start_align_i;
      if (start_align_i) begin
        enum_frame_num_q <= {KVR_FRAME_NUM_W{1'b0}};
      end else if (st_run && dpwm_frame_start_i && !enum_align_prev_q) begin
        enum_frame_num_q <= enum_frame_num_q + 1'b1;
      end
    end
  end

  // OUTPUTS
  assign enum_active_mask_o = st_run ? start_live_mask_i : {P{1'b0}};
  assign enum_epoch_o = {KVR_EPOCH_W{1'b0}};
  assign enum_frame_num_o = enum_frame_num_q;
  assign enum_run_o = st_run;

endmodule
