// Protection invariants, bound to kvr_prot.
module kvr_prot_checker #(
    parameter PHASES_PER_DIE = 4,
    parameter FTYPE_W = 4,
    parameter FID_W = 8,
    parameter PAYLOAD_W = 24,
    parameter ISENSE_W = 10
) (
    input logic clk,
    input logic rst_n,
    input logic [6:0] fault_clear_i,
    input logic [ISENSE_W-1:0] oc_limit_i,
    input logic [PHASES_PER_DIE*ISENSE_W-1:0] isense_i,
    input logic dpwm_frame_start_i,
    input logic [PHASES_PER_DIE-1:0] dpwm_high_i,
    input logic [PHASES_PER_DIE-1:0] isense_valid_i,
    input logic tx_req_o,
    input logic [FTYPE_W-1:0] tx_type_o,
    input logic [FID_W-1:0] tx_id_o,
    input logic [PAYLOAD_W-1:0] tx_payload_o,
    input logic tx_done_i,
    input logic [PHASES_PER_DIE-1:0] prot_cut_o,
    input logic [PHASES_PER_DIE-1:0] prot_phase_fault_o,
    input logic prot_force_low_o,
    input logic prot_uv_o,
    input logic [6:0] prot_fault_o,
    input logic prot_cut_start_o
);

  localparam P = PHASES_PER_DIE;
  localparam logic [ISENSE_W-1:0] ABSENT = '1;

  wire  [FTYPE_W+FID_W+PAYLOAD_W-1:0] frame = {tx_type_o, tx_id_o, tx_payload_o};
  logic [FTYPE_W+FID_W+PAYLOAD_W-1:0] frame_q;

  always_ff @(posedge clk) frame_q <= frame;

  // FRAME REQUEST
  property p_request_held;
    @(posedge clk) disable iff (!rst_n) (tx_req_o && !tx_done_i) |=> (tx_req_o && (frame == frame_q));
  endproperty
  assert property (p_request_held)
  else $error("PROT: FAULT request dropped or changed before tx_done");

  property p_request_is_fault;
    @(posedge clk) disable iff (!rst_n) tx_req_o |-> (tx_type_o == '0) && (tx_payload_o[PAYLOAD_W-1-:4] == 4'd1);
  endproperty
  assert property (p_request_is_fault)
  else $error("PROT: request is not an OV FAULT frame");

  property p_request_from_ov;
    @(posedge clk) disable iff (!rst_n) (!tx_req_o ##1 tx_req_o) |-> prot_fault_o[4];
  endproperty
  assert property (p_request_from_ov)
  else $error("PROT: FAULT request without OV");

  // OUTPUTS AGREE WITH FAULT BITS
  property p_force_low;
    @(posedge clk) disable iff (!rst_n) prot_force_low_o == (prot_fault_o[4] || prot_fault_o[6]);
  endproperty
  assert property (p_force_low)
  else $error("PROT: force low differs from OV or remote fault");

  property p_uv;
    @(posedge clk) disable iff (!rst_n) prot_uv_o == prot_fault_o[5];
  endproperty
  assert property (p_uv)
  else $error("PROT: UV output differs from FAULT bit 5");

  property p_phase_fault;
    @(posedge clk) disable iff (!rst_n) prot_phase_fault_o == prot_fault_o[P-1:0];
  endproperty
  assert property (p_phase_fault)
  else $error("PROT: phase faults differ from FAULT bits");

  // CUT COUNT PULSE
  logic [P-1:0] cut_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cut_q <= '0;
    else cut_q <= prot_cut_o;
  end

  property p_cut_start;
    @(posedge clk) disable iff (!rst_n) prot_cut_start_o == |(prot_cut_o & ~cut_q);
  endproperty
  assert property (p_cut_start)
  else $error("PROT: cut start pulse differs from a rising cut");

  // STICKY BITS
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < 7; bit_index = bit_index + 1) begin : g_bit
      property p_sticky;
        @(posedge clk) disable iff (!rst_n)
        (prot_fault_o[bit_index] && !fault_clear_i[bit_index]) |=> prot_fault_o[bit_index];
      endproperty
      assert property (p_sticky)
      else $error("PROT: FAULT bit %0d fell without a clear", bit_index);
    end
  endgenerate

  // PER PHASE
  // The OC samples are a module-level vector. Verilator binds a name local to
  // a generate block to the wrong block when a named property reads it across
  // |=>, and an inline assertion does not have this fault.
  logic [P-1:0] oc_sample;

  always_comb begin
    for (int index = 0; index < P; index++) begin
      oc_sample[index] = isense_valid_i[index] &&
          (isense_i[index*ISENSE_W+:ISENSE_W] != ABSENT) &&
          (isense_i[index*ISENSE_W+:ISENSE_W] > oc_limit_i);
    end
  end

  genvar ph;
  generate
    for (ph = 0; ph < P; ph = ph + 1) begin : g_phase
      // The DPWM takes the high side off in the cycle after the cut, in every
      // mode, so this cycle is half of the OC path from sample to pin.
      property p_cut_next_cycle;
        @(posedge clk) disable iff (!rst_n) oc_sample[ph] |=> prot_cut_o[ph];
      endproperty
      assert property (p_cut_next_cycle)
      else $error("PROT: no cut %0d in the cycle after an OC sample", ph);

      property p_cut_after_sample;
        @(posedge clk) disable iff (!rst_n) (!prot_cut_o[ph] ##1 prot_cut_o[ph]) |-> $past(
            oc_sample[ph]
        );
      endproperty
      assert property (p_cut_after_sample)
      else $error("PROT: cut %0d without an OC sample", ph);

      property p_cut_ends;
        @(posedge clk) disable iff (!rst_n)
        (prot_cut_o[ph] && dpwm_high_i[ph]) ##1 (!dpwm_high_i[ph] && !oc_sample[ph]) |=>
            !prot_cut_o[ph];
      endproperty
      assert property (p_cut_ends)
      else $error("PROT: cut %0d held after its on-time ended", ph);

      property p_cut_waits;
        @(posedge clk) disable iff (!rst_n)
        (oc_sample[ph] && !dpwm_high_i[ph]) ##1 (!dpwm_high_i[ph] && !isense_valid_i[ph]) |=>
            prot_cut_o[ph];
      endproperty
      assert property (p_cut_waits)
      else $error("PROT: off-time cut %0d dropped before the next on-time", ph);

      property p_latch_at_frame_start;
        @(posedge clk) disable iff (!rst_n)
        (!prot_phase_fault_o[ph] ##1 prot_phase_fault_o[ph]) |-> $past(
            dpwm_frame_start_i
        );
      endproperty
      assert property (p_latch_at_frame_start)
      else $error("PROT: phase fault %0d latched away from a frame start", ph);

      cover property (@(posedge clk) disable iff (!rst_n) !prot_phase_fault_o[ph] ##1 prot_phase_fault_o[ph]);
    end
  endgenerate

  // COVERAGE
  cover property (@(posedge clk) disable iff (!rst_n) tx_req_o && tx_done_i);
  cover property (@(posedge clk) disable iff (!rst_n) !prot_fault_o[6] ##1 prot_fault_o[6]);
  cover property (@(posedge clk) disable iff (!rst_n) !prot_uv_o ##1 prot_uv_o);

endmodule
