module kvr_seq_checker #(
    parameter PHASES_PER_DIE = 4,
    parameter FTYPE_W = 4,
    parameter FID_W = 8,
    parameter PAYLOAD_W = 24,
    parameter PHASE_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic tx_req_o,
    input logic [FTYPE_W-1:0] tx_type_o,
    input logic [FID_W-1:0] tx_id_o,
    input logic [PAYLOAD_W-1:0] tx_payload_o,
    input logic tx_done_i,
    input logic [PHASES_PER_DIE-1:0] seq_charge_o,
    input logic [PHASES_PER_DIE-1:0] seq_discharge_o,
    input logic seq_done_o,
    input logic [PHASES_PER_DIE*PHASE_W-1:0] seq_slot_o,
    input logic [PHASES_PER_DIE-1:0] seq_slot_valid_o
);

  // TRANSMIT HANDSHAKE
  property p_tx_held;
    @(posedge clk) disable iff (!rst_n) tx_req_o && !tx_done_i |=> tx_req_o;
  endproperty
  assert property (p_tx_held)
  else $error("kvr_seq_checker: tx_req_o dropped before tx_done_i");

  property p_tx_stable;
    @(posedge clk) disable iff (!rst_n) tx_req_o && !tx_done_i |=> $stable(
        tx_type_o
    ) && $stable(
        tx_id_o
    ) && $stable(
        tx_payload_o
    );
  endproperty
  assert property (p_tx_stable)
  else $error("kvr_seq_checker: frame changed while tx_req_o was held");

  // ONE PHASE AT A TIME
  property p_one_phase;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        seq_charge_o | seq_discharge_o
    );
  endproperty
  assert property (p_one_phase)
  else $error("kvr_seq_checker: more than one local phase charging or discharging");

  property p_not_both;
    @(posedge clk) disable iff (!rst_n) (seq_charge_o & seq_discharge_o) == '0;
  endproperty
  assert property (p_not_both)
  else $error("kvr_seq_checker: charge and discharge requested together");

  // DISTINCT LOCAL SLOTS
  genvar first, second;
  generate
    for (first = 0; first < PHASES_PER_DIE; first = first + 1) begin : g_first
      for (second = first + 1; second < PHASES_PER_DIE; second = second + 1) begin : g_second
        property p_distinct;
          @(posedge clk) disable iff (!rst_n)
          seq_done_o && seq_slot_valid_o[first] && seq_slot_valid_o[second] |->
            seq_slot_o[first*PHASE_W+:PHASE_W] != seq_slot_o[second*PHASE_W+:PHASE_W];
        endproperty
        assert property (p_distinct)
        else $error("kvr_seq_checker: local phases %0d and %0d share a slot", first, second);
      end
    end
  endgenerate

endmodule

bind kvr_seq kvr_seq_checker #(
    .PHASES_PER_DIE(PHASES_PER_DIE),
    .FTYPE_W(KVR_FTYPE_W),
    .FID_W(KVR_FID_W),
    .PAYLOAD_W(KVR_PAYLOAD_W),
    .PHASE_W(KVR_PHASE_W)
) u_seq_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .tx_req_o        (tx_req_o),
    .tx_type_o       (tx_type_o),
    .tx_id_o         (tx_id_o),
    .tx_payload_o    (tx_payload_o),
    .tx_done_i       (tx_done_i),
    .seq_charge_o    (seq_charge_o),
    .seq_discharge_o (seq_discharge_o),
    .seq_done_o      (seq_done_o),
    .seq_slot_o      (seq_slot_o),
    .seq_slot_valid_o(seq_slot_valid_o)
);
