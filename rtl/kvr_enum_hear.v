// Own-frame read-back watch of a running die: deafness and re-add requests.
module kvr_enum_hear (
    clk,
    rst_n,
    running_i,
    others_present_i,
    leader_i,
    share_interval_i,
    tick_i,
    rx_valid_i,
    rx_own_i,
    own_fail_i,
    switch_i,
    held_i,
    hear_deaf_o,
    hear_quiet_o,
    hear_failed_o,
    hear_back_o,
    hear_readd_o
);
  input wire clk;
  input wire rst_n;
  input wire running_i;
  input wire others_present_i;  // the member map holds another die
  input wire leader_i;
  input wire [15:0] share_interval_i;  // units of 256 cycles
  input wire tick_i;
  input wire rx_valid_i;
  input wire rx_own_i;
  input wire own_fail_i;  // own frame not read back
  input wire switch_i;
  input wire held_i;  // pending configuration
  output wire hear_deaf_o;
  output wire hear_quiet_o;  // two intervals without an own read-back
  output wire hear_failed_o;  // an own frame failed on a working line since the last read-back
  output wire hear_back_o;  // first read-back after deafness
  output wire hear_readd_o;

  localparam QUIET_W = 26;

  reg [QUIET_W-1:0] hear_quiet_q;  // cycles since the last own read-back
  reg hear_other_q;  // another die's frame while deaf
  reg hear_failed_q;
  reg hear_off_q;  // tri-stated for deafness, until the next switch

  wire share_on = share_interval_i != 16'd0;
  // The leader's held heartbeat can leave two intervals and a bus wait
  // between its read-backs, so the leader is given three intervals.
  wire [QUIET_W-1:0] two_intervals = {1'b0, share_interval_i, 9'd0};
  wire [QUIET_W-1:0] one_interval = {2'b00, share_interval_i, 8'd0};
  wire [QUIET_W-1:0] deaf_limit = leader_i ? two_intervals + one_interval : two_intervals;
  wire deaf = share_on && others_present_i && (hear_quiet_q >= deaf_limit);
  wire quiet = share_on && others_present_i && (hear_quiet_q >= two_intervals);
  wire read_back = running_i && rx_valid_i && rx_own_i;
  wire other = running_i && rx_valid_i && !rx_own_i;

  // A die without other members has nobody to lose, so its count starts only
  // when a switch gives it company.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hear_quiet_q <= {QUIET_W{1'b0}};
      hear_other_q <= 1'b0;
      hear_failed_q <= 1'b0;
      hear_off_q <= 1'b0;
    end else begin
      if (!running_i || read_back || !others_present_i) begin
        hear_quiet_q <= {QUIET_W{1'b0}};
      end else if (!deaf) begin
        hear_quiet_q <= hear_quiet_q + 1'b1;
      end

      // A failure counts only after another die's frame was received while
      // deaf, so the frames that fail during a DATA outage, before or as it
      // ends, do not turn its end into a join.
      if (!running_i || read_back) begin
        hear_other_q  <= 1'b0;
        hear_failed_q <= 1'b0;
      end else begin
        if (other && deaf) begin
          hear_other_q <= 1'b1;
        end
        if (own_fail_i && hear_other_q) begin
          hear_failed_q <= 1'b1;
        end
      end

      if (!running_i || switch_i) begin
        hear_off_q <= 1'b0;
      end else if (deaf) begin
        hear_off_q <= 1'b1;
      end
    end
  end

  // RE-ADD REQUESTS
  wire back = read_back && deaf;
  wire still_off = running_i && hear_off_q && !deaf && !held_i && !switch_i;

  assign hear_deaf_o   = deaf;
  assign hear_quiet_o  = quiet;
  assign hear_failed_o = hear_failed_q;
  assign hear_back_o   = back;
  assign hear_readd_o  = back || (tick_i && still_off);

endmodule
