// Entropy pool of the enumeration unit, fed by RIN timing and current samples.
module kvr_enum_entropy #(
    parameter PHASES_PER_DIE = 4
) (
    clk,
    rst_n,
    rin_sync_i,
    isense_i,
    isense_valid_i,
    fold_i,
    fold_word_i,
    entropy_o
);
  `include "kvr_widths.vh"

  localparam P = PHASES_PER_DIE;
  localparam ENTROPY_W = 32;
  localparam [ENTROPY_W-1:0] ENTROPY_TAPS = 32'h8020_0003;  // x^32 + x^22 + x^2 + x + 1
  localparam [ENTROPY_W-1:0] ENTROPY_SEED = 32'h0000_0001;
  localparam EDGE_W = 4;  // 16 RIN toggles a measurement
  localparam SPAN_W = 12;
  localparam SAMPLE_BITS = 2;  // low bits of each current sample

  input wire clk;
  input wire rst_n;
  input wire rin_sync_i;
  input wire [P*KVR_ISENSE_W-1:0] isense_i;
  input wire [P-1:0] isense_valid_i;
  input wire fold_i;  // a second starter with our tag was heard
  input wire [ENTROPY_W-1:0] fold_word_i;
  output wire [ENTROPY_W-1:0] entropy_o;

  reg [ENTROPY_W-1:0] entropy_lfsr_q;
  reg entropy_rin_q;
  reg [EDGE_W-1:0] entropy_edges_q;
  reg [SPAN_W-1:0] entropy_span_q;  // own cycles since the last measurement

  // RIN TIMING
  wire entropy_rin_edge = rin_sync_i ^ entropy_rin_q;
  wire entropy_measure = entropy_rin_edge && (entropy_edges_q == {EDGE_W{1'b1}});

  // CURRENT SAMPLE BITS
  reg [P*SAMPLE_BITS-1:0] entropy_sample_bits;
  integer phase;
  always @* begin
    for (phase = 0; phase < P; phase = phase + 1) begin
      entropy_sample_bits[phase*SAMPLE_BITS+:SAMPLE_BITS] =
          isense_valid_i[phase] ? isense_i[phase*KVR_ISENSE_W+:SAMPLE_BITS] : {SAMPLE_BITS{1'b0}};
    end
  end

  // LFSR
  wire [ENTROPY_W-1:0] entropy_shift = entropy_lfsr_q[0] ?
      ({1'b0, entropy_lfsr_q[ENTROPY_W-1:1]} ^ ENTROPY_TAPS) :
      {1'b0, entropy_lfsr_q[ENTROPY_W-1:1]};
  wire [ENTROPY_W-1:0] entropy_span_in = entropy_measure ?
      {{(ENTROPY_W - SPAN_W) {1'b0}}, entropy_span_q} : {ENTROPY_W{1'b0}};
  wire [ENTROPY_W-1:0] entropy_sample_in = {
    entropy_sample_bits, {(ENTROPY_W - P * SAMPLE_BITS) {1'b0}}
  };

  // The arrival of every current sample is folded in, not only its value.
  // Each stage samples on its own count, so the arrival cycles differ between
  // dies whose clocks are too close for the RIN counts to differ in time.
  wire [ENTROPY_W-1:0] entropy_arrival_in = {{(ENTROPY_W - P) {1'b0}}, isense_valid_i};

  // Only the die that hears the other starter's frame folds it in, in the
  // cycle of its delivery. Pools that were equal differ from then on, because
  // the LFSR never maps a non-zero difference to zero.
  wire [ENTROPY_W-1:0] entropy_fold_in = fold_i ? fold_word_i : {ENTROPY_W{1'b0}};
  wire [ENTROPY_W-1:0] entropy_mixed = entropy_shift ^ entropy_span_in ^ entropy_sample_in ^
      entropy_arrival_in ^ entropy_fold_in;

  // The mixed inputs can cancel the state, and an all-zero LFSR would stay
  // there, so the seed is loaded again in that case.
  wire [ENTROPY_W-1:0] entropy_next = (entropy_mixed == {ENTROPY_W{1'b0}}) ? ENTROPY_SEED :
      entropy_mixed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entropy_lfsr_q  <= ENTROPY_SEED;
      entropy_rin_q   <= 1'b1;
      entropy_edges_q <= {EDGE_W{1'b0}};
      entropy_span_q  <= {SPAN_W{1'b0}};
    end else begin
      entropy_lfsr_q <= entropy_next;
      entropy_rin_q  <= rin_sync_i;
      if (entropy_rin_edge) begin
        entropy_edges_q <= entropy_edges_q + 1'b1;
      end
      if (entropy_measure) begin
        entropy_span_q <= {SPAN_W{1'b0}};
      end else if (entropy_span_q != {SPAN_W{1'b1}}) begin
        entropy_span_q <= entropy_span_q + 1'b1;
      end
    end
  end

  assign entropy_o = entropy_lfsr_q;

endmodule
