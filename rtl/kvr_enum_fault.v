// Table entry writes that take an OC-faulted phase out of the stack and put it back.
module kvr_enum_fault #(
    parameter PHASES_PER_DIE = 4
) (
    clk,
    rst_n,
    run_active_i,
    commit_busy_i,
    seq_done_i,
    live_mask_i,
    first_phase_i,
    index_i,
    epoch_i,
    prot_phase_fault_i,
    seq_local_charge_i,
    rx_valid_i,
    tx_free_i,
    tx_req_o,
    tx_type_o,
    tx_id_o,
    tx_payload_o,
    tx_done_i,
    fault_pending_o,
    fault_written_o
);
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"

  input wire clk;
  input wire rst_n;

  // DIE STATE
  input wire run_active_i;  // RUN, not joining
  input wire commit_busy_i;
  input wire seq_done_i;
  input wire [PHASES_PER_DIE-1:0] live_mask_i;
  input wire [KVR_PHASE_W-1:0] first_phase_i;
  input wire [KVR_DIE_W-1:0] index_i;
  input wire [KVR_EPOCH_W-1:0] epoch_i;
  input wire [PHASES_PER_DIE-1:0] prot_phase_fault_i;
  input wire [PHASES_PER_DIE*KVR_CHARGE_W-1:0] seq_local_charge_i;

  // BUS
  input wire rx_valid_i;
  input wire tx_free_i;  // other enumeration registers idle, nothing of theirs pending
  output wire tx_req_o;
  output wire [KVR_FTYPE_W-1:0] tx_type_o;
  output wire [KVR_FID_W-1:0] tx_id_o;
  output wire [KVR_PAYLOAD_W-1:0] tx_payload_o;
  input wire tx_done_i;
  output wire fault_pending_o;  // a write waits for the transmit register
  output wire fault_written_o;  // one-cycle pulse, our write is done

  localparam P = PHASES_PER_DIE;
  localparam HOLD_W = 12;  // 4,095 cycles between writes

  // STATE
  reg [P*KVR_CHARGE_W-1:0] ft_saved_q;  // last present table entry of each phase
  reg [P-1:0] ft_saved_valid_q;
  reg [P-1:0] ft_out_s1;  // faulted phase with a present entry
  reg [P-1:0] ft_in_s1;  // cleared phase with an absent entry and a saved time
  reg ft_armed_s1;
  reg [HOLD_W-1:0] ft_hold_q;
  reg ft_tx_req_q;
  reg [KVR_FID_W-1:0] ft_tx_id_q;
  reg [KVR_PAYLOAD_W-1:0] ft_tx_payload_q;

  // ENTRY OF EACH LOCAL PHASE
  reg [P-1:0] present;
  integer ph;
  always @* begin
    for (ph = 0; ph < P; ph = ph + 1) begin
      present[ph] = seq_local_charge_i[ph*KVR_CHARGE_W+:KVR_CHARGE_W] != KVR_CHARGE_ABSENT;
    end
  end
  wire tables_valid = run_active_i && seq_done_i;

  // PHASE TO WRITE, lowest local index first
  wire [P-1:0] want = ft_out_s1 | ft_in_s1;
  reg [KVR_PHASE_W-1:0] pick_phase;
  reg [KVR_CHARGE_W-1:0] pick_time;
  reg found;
  always @* begin
    pick_phase = first_phase_i;
    pick_time = KVR_CHARGE_ABSENT;
    found = 1'b0;
    for (ph = 0; ph < P; ph = ph + 1) begin
      if (want[ph] && !found) begin
        found = 1'b1;
        pick_time = ft_out_s1[ph] ? KVR_CHARGE_ABSENT : ft_saved_q[ph*KVR_CHARGE_W+:KVR_CHARGE_W];
      end else if (live_mask_i[ph] && !found) begin
        pick_phase = pick_phase + 1'b1;
      end
    end
  end

  wire pending = ft_armed_s1 && |want && !ft_tx_req_q && (ft_hold_q == {HOLD_W{1'b0}});
  // The registered arming is a cycle old, so the load checks the die again.
  wire tx_load = pending && run_active_i && !commit_busy_i && tx_free_i && !rx_valid_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ft_saved_q <= {(P * KVR_CHARGE_W) {1'b0}};
      ft_saved_valid_q <= {P{1'b0}};
      ft_out_s1 <= {P{1'b0}};
      ft_in_s1 <= {P{1'b0}};
      ft_armed_s1 <= 1'b0;
      ft_hold_q <= {HOLD_W{1'b0}};
      ft_tx_req_q <= 1'b0;
      ft_tx_id_q <= {KVR_FID_W{1'b0}};
      ft_tx_payload_q <= {KVR_PAYLOAD_W{1'b0}};
    end else begin
      for (ph = 0; ph < P; ph = ph + 1) begin
        if (tables_valid && live_mask_i[ph] && present[ph]) begin
          ft_saved_q[ph*KVR_CHARGE_W+:KVR_CHARGE_W] <=
              seq_local_charge_i[ph*KVR_CHARGE_W+:KVR_CHARGE_W];
          ft_saved_valid_q[ph] <= 1'b1;
        end
      end

      ft_out_s1 <= live_mask_i & prot_phase_fault_i & present;
      ft_in_s1 <= live_mask_i & ~prot_phase_fault_i & ~present & ft_saved_valid_q;
      ft_armed_s1 <= tables_valid && !commit_busy_i;

      // Our own delivery writes our table too, so the hold covers the few
      // cycles until the local entry shows the write.
      if (ft_tx_req_q && tx_done_i) begin
        ft_hold_q <= {HOLD_W{1'b1}};
      end else if (ft_hold_q != {HOLD_W{1'b0}}) begin
        ft_hold_q <= ft_hold_q - 1'b1;
      end

      if (ft_tx_req_q) begin
        if (tx_done_i) begin
          ft_tx_req_q <= 1'b0;
        end
      end else if (tx_load) begin
        ft_tx_req_q <= 1'b1;
        ft_tx_id_q <= {index_i, epoch_i};
        ft_tx_payload_q <= {pick_phase, pick_time, 1'b0};
      end
    end
  end

  // OUTPUTS
  assign tx_req_o = ft_tx_req_q;
  assign tx_type_o = KVR_FT_TABLE;
  assign tx_id_o = ft_tx_id_q;
  assign tx_payload_o = ft_tx_payload_q;
  assign fault_pending_o = pending;
  assign fault_written_o = ft_tx_req_q && tx_done_i;

endmodule
