`timescale 1ns / 1ps

module kvr_stage_model #(
    parameter int  INDEX          = 0,
    parameter int  SENSE_INTERVAL = 32,
    parameter real AMPS_PER_CODE  = 0.1
) (
    input  wire        clk,
    input  wire  [1:0] pwm,
    input  real        current,
    input  wire        absent,
    input  wire        armed,        // code checks start at the first reset
    output logic [1:0] bridge,
    output logic [9:0] isense,
    output logic       isense_valid
);

  localparam logic [1:0] BRIDGE_OFF = 2'b00;
  localparam logic [1:0] BRIDGE_LOW = 2'b01;
  localparam logic [1:0] BRIDGE_HIGH = 2'b10;
  localparam logic [9:0] CODE_ABSENT = 10'd1023;

  int illegal_codes;
  int forced_code = -1;  // sensed code the testbench imposes, -1 for none
  int noise_lsb = 0;  // each sample off by a uniform draw within +-noise_lsb
  int unsigned noise_state = 1;  // the testbench seeds it per stage
  int sense_count;
  int sense_phase;

  // BRIDGE
  // An illegal or unknown code turns both switches off, as the stage would.
  always_comb begin
    if (absent) bridge = BRIDGE_OFF;
    else if (pwm === 2'b10) bridge = BRIDGE_HIGH;
    else if (pwm === 2'b01) bridge = BRIDGE_LOW;
    else bridge = BRIDGE_OFF;
  end

  // CURRENT SENSE AND CODE CHECK
  function automatic int noise_draw();
    noise_state ^= noise_state << 13;
    noise_state ^= noise_state >> 17;
    noise_state ^= noise_state << 5;
    if (noise_lsb <= 0) return 0;
    return int'(noise_state % (2 * noise_lsb + 1)) - noise_lsb;
  endfunction

  function automatic logic [9:0] sense_code(input real amps);
    real code;
    code = amps / AMPS_PER_CODE + real'(noise_draw());
    if (code < 0.0) return 10'd0;
    if (code > 1022.0) return 10'd1022;
    return 10'(int'(code));
  endfunction

  initial begin
    sense_phase = $urandom_range(SENSE_INTERVAL - 1);
    sense_count = 0;
    isense = 10'd0;
    isense_valid = 1'b0;
    illegal_codes = 0;
    forever begin
      @(posedge clk);
      if (armed && pwm === 2'b11) begin
        illegal_codes++;
        $error("stage %0d: PWM code 11 at %0t", INDEX, $realtime);
      end
      isense_valid <= (sense_count == sense_phase);
      if (sense_count == sense_phase)
        isense <= absent ? CODE_ABSENT : (forced_code >= 0) ? 10'(forced_code) : sense_code(
            current
        );
      sense_count = (sense_count + 1) % SENSE_INTERVAL;
    end
  end

endmodule
