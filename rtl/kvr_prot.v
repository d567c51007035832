// Overcurrent, overvoltage and undervoltage protection.
module kvr_prot #(
    parameter PHASES_PER_DIE = 4
) (
    clk,
    rst_n,
    oc_limit_i,
    oc_count_i,
    ov_limit_i,
    uv_limit_i,
    uv_count_i,
    fault_clear_i,
    isense_i,
    isense_valid_i,
    verr_i,
    verr_valid_i,
    vloop_regulating_i,
    enum_run_i,
    enum_index_i,
    enum_epoch_i,
    dpwm_frame_start_i,
    dpwm_high_i,
    rx_valid_i,
    rx_type_i,
    rx_id_i,
    rx_payload_i,
    rx_own_i,
    tx_req_o,
    tx_type_o,
    tx_id_o,
    tx_payload_o,
    tx_done_i,
    prot_cut_o,
    prot_phase_fault_o,
    prot_force_low_o,
    prot_uv_o,
    prot_fault_o,
    prot_cut_start_o
);
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"

  input wire clk;
  input wire rst_n;

  // SETTINGS
  input wire [KVR_ISENSE_W-1:0] oc_limit_i;
  input wire [3:0] oc_count_i;
  input signed [KVR_VERR_W-1:0] ov_limit_i;  // negative error
  input signed [KVR_VERR_W-1:0] uv_limit_i;  // positive error
  input wire [7:0] uv_count_i;
  input wire [6:0] fault_clear_i;  // write-one-to-clear pulses

  // SAMPLES
  input wire [PHASES_PER_DIE*KVR_ISENSE_W-1:0] isense_i;
  input wire [PHASES_PER_DIE-1:0] isense_valid_i;
  input signed [KVR_VERR_W-1:0] verr_i;
  input wire verr_valid_i;

  // DIE STATE
  input wire vloop_regulating_i;
  input wire enum_run_i;
  input wire [KVR_DIE_W-1:0] enum_index_i;
  input wire [KVR_EPOCH_W-1:0] enum_epoch_i;
  input wire dpwm_frame_start_i;
  input wire [PHASES_PER_DIE-1:0] dpwm_high_i;

  // BUS
  input wire rx_valid_i;
  input wire [KVR_FTYPE_W-1:0] rx_type_i;
  input wire [KVR_FID_W-1:0] rx_id_i;
  input wire [KVR_PAYLOAD_W-1:0] rx_payload_i;
  input wire rx_own_i;  // frame sent by this die
  output wire tx_req_o;
  output wire [KVR_FTYPE_W-1:0] tx_type_o;
  output wire [KVR_FID_W-1:0] tx_id_o;
  output wire [KVR_PAYLOAD_W-1:0] tx_payload_o;
  input wire tx_done_i;

  // OUTPUTS
  output wire [PHASES_PER_DIE-1:0] prot_cut_o;  // end the on-time now
  output wire [PHASES_PER_DIE-1:0] prot_phase_fault_o;  // latched OC
  output wire prot_force_low_o;  // OV, local or remote
  output wire prot_uv_o;  // latched, tri-state the die
  output wire [6:0] prot_fault_o;  // FAULT register bits
  output wire prot_cut_start_o;  // a cut rises on some phase

  localparam P = PHASES_PER_DIE;
  localparam OC_COUNT_W = 4;
  localparam UV_COUNT_W = 8;
  localparam FAULT_OV = 4;
  localparam FAULT_UV = 5;
  localparam FAULT_REMOTE = 6;

  // OVERCURRENT PER PHASE
  wire [P-1:0] prot_oc_event;
  reg [P-1:0] prot_cut_q;
  reg [P-1:0] prot_cut_on_q;  // the cut has seen its on-time
  reg [P-1:0] prot_oc_seen_q;  // event in the frame in progress
  reg [P-1:0] prot_phase_fault_q;
  reg [P*OC_COUNT_W-1:0] prot_oc_frames_q;
  reg prot_cut_start_q;

  genvar ph;
  generate
    for (ph = 0; ph < P; ph = ph + 1) begin : g_phase
      wire [KVR_ISENSE_W-1:0] sample = isense_i[ph*KVR_ISENSE_W+:KVR_ISENSE_W];
      wire [OC_COUNT_W-1:0] frames = prot_oc_frames_q[ph*OC_COUNT_W+:OC_COUNT_W];
      wire [OC_COUNT_W:0] frames_next = {1'b0, frames} + 1'b1;
      wire frame_end = dpwm_frame_start_i && prot_oc_seen_q[ph];
      wire latch = frame_end && (frames_next >= {1'b0, oc_count_i});

      // Code 1023 is an absent or faulted stage, never a current.
      assign prot_oc_event[ph] = isense_valid_i[ph] && (sample != KVR_ISENSE_ABSENT) &&
                                 (sample > oc_limit_i);

      // An off-time event waits for the next on-time, unless a sample below
      // the limit comes first.
      wire sample_clear = isense_valid_i[ph] && !prot_oc_event[ph];
      wire cut_waiting = prot_cut_q[ph] && !prot_cut_on_q[ph] && !sample_clear;
      wire cut_next = prot_oc_event[ph] || (prot_cut_q[ph] && dpwm_high_i[ph]) || cut_waiting;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          prot_cut_q[ph] <= 1'b0;
          prot_cut_on_q[ph] <= 1'b0;
          prot_oc_seen_q[ph] <= 1'b0;
          prot_oc_frames_q[ph*OC_COUNT_W+:OC_COUNT_W] <= {OC_COUNT_W{1'b0}};
          prot_phase_fault_q[ph] <= 1'b0;
        end else begin
          prot_cut_q[ph] <= cut_next;
          prot_cut_on_q[ph] <= cut_next && dpwm_high_i[ph];

          if (dpwm_frame_start_i) begin
            prot_oc_seen_q[ph] <= prot_oc_event[ph];
          end else if (prot_oc_event[ph]) begin
            prot_oc_seen_q[ph] <= 1'b1;
          end

          if (dpwm_frame_start_i) begin
            if (!prot_oc_seen_q[ph] || latch) begin
              prot_oc_frames_q[ph*OC_COUNT_W+:OC_COUNT_W] <= {OC_COUNT_W{1'b0}};
            end else begin
              prot_oc_frames_q[ph*OC_COUNT_W+:OC_COUNT_W] <= frames_next[OC_COUNT_W-1:0];
            end
          end

          prot_phase_fault_q[ph] <= latch || (prot_phase_fault_q[ph] && !fault_clear_i[ph]);
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prot_cut_start_q <= 1'b0;
    end else begin
      prot_cut_start_q <= |(prot_oc_event & ~prot_cut_q);
    end
  end

  // UNDERVOLTAGE
  reg [UV_COUNT_W-1:0] prot_uv_samples_q;
  reg prot_uv_q;

  wire prot_uv_armed = vloop_regulating_i && enum_run_i;
  wire prot_uv_low = verr_i > uv_limit_i;
  wire [UV_COUNT_W:0] prot_uv_samples_next = {1'b0, prot_uv_samples_q} + 1'b1;
  wire prot_uv_latch = prot_uv_armed && verr_valid_i && prot_uv_low &&
                       (prot_uv_samples_next >= {1'b0, uv_count_i});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prot_uv_samples_q <= {UV_COUNT_W{1'b0}};
      prot_uv_q <= 1'b0;
    end else begin
      if (!prot_uv_armed || prot_uv_latch) begin
        prot_uv_samples_q <= {UV_COUNT_W{1'b0}};
      end else if (verr_valid_i) begin
        prot_uv_samples_q <= prot_uv_low ? prot_uv_samples_next[UV_COUNT_W-1:0] :
                                           {UV_COUNT_W{1'b0}};
      end

      prot_uv_q <= prot_uv_latch || (prot_uv_q && !fault_clear_i[FAULT_UV]);
    end
  end

  // OVERVOLTAGE AND FAULT FRAME
  reg prot_ov_q;
  reg prot_remote_q;
  reg prot_tx_pending_q;
  reg [KVR_FID_W-1:0] prot_tx_id_q;

  wire prot_ov_set = verr_valid_i && (verr_i < ov_limit_i);
  wire prot_tx_start = prot_ov_set && !prot_ov_q && !prot_tx_pending_q;
  wire prot_rx_fault = rx_valid_i && (rx_type_i == KVR_FT_FAULT);
  wire prot_rx_own = prot_rx_fault && rx_own_i;
  wire prot_remote_set = prot_rx_fault && !prot_rx_own;

  // Any FAULT frame forces low whatever its code or id, so neither is read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [KVR_PAYLOAD_W-1:0] prot_rx_payload_unused = rx_payload_i;
  wire [KVR_FID_W-1:0] prot_rx_id_unused = rx_id_i;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prot_ov_q <= 1'b0;
      prot_remote_q <= 1'b0;
      prot_tx_pending_q <= 1'b0;
      prot_tx_id_q <= {KVR_FID_W{1'b0}};
    end else begin
      prot_ov_q <= prot_ov_set || (prot_ov_q && !fault_clear_i[FAULT_OV]);
      prot_remote_q <= prot_remote_set || (prot_remote_q && !fault_clear_i[FAULT_REMOTE]);

      if (prot_tx_start) begin
        prot_tx_pending_q <= 1'b1;
      end else if (tx_done_i) begin
        prot_tx_pending_q <= 1'b0;
      end

      if (prot_tx_start) begin
        prot_tx_id_q <= {enum_index_i, enum_epoch_i};
      end
    end
  end

  assign tx_req_o = prot_tx_pending_q;
  assign tx_type_o = KVR_FT_FAULT;
  assign tx_id_o = prot_tx_id_q;
  assign tx_payload_o = {KVR_FAULT_OV, {(KVR_PAYLOAD_W - 4) {1'b0}}};

  // OUTPUTS
  wire [3:0] prot_oc_nibble = {{(4 - P) {1'b0}}, prot_phase_fault_q};

  assign prot_cut_o = prot_cut_q;
  assign prot_phase_fault_o = prot_phase_fault_q;
  assign prot_force_low_o = prot_ov_q || prot_remote_q;
  assign prot_uv_o = prot_uv_q;
  assign prot_fault_o = {prot_remote_q, prot_uv_q, prot_ov_q, prot_oc_nibble};
  assign prot_cut_start_o = prot_cut_start_q;

endmodule
