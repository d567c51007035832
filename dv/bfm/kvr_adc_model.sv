`timescale 1ns / 1ps

module kvr_adc_model #(
    parameter real VREF     = 0.7,
    parameter real LSB_V    = 4.0e-3,
    parameter int  INTERVAL = 16
) (
    input  wire               clk,
    input  real               vout,
    output logic signed [8:0] verr,
    output logic              verr_valid
);

  int phase;
  int count;
  int samples;
  int inject_requests = 0;
  int inject_served;
  logic signed [8:0] inject_value;
  real offset_v = 0.0;
  int noise_lsb = 0;  // each sample off by a uniform draw within +-noise_lsb
  int unsigned noise_state = 1;  // the testbench seeds it per die
  logic injected;  // high with verr_valid when the sample was injected

  // NOISE
  // A xorshift of the model's own, so each die's draws depend only on its
  // seed and its sample count, in either simulator.
  function automatic int noise_draw();
    noise_state ^= noise_state << 13;
    noise_state ^= noise_state >> 17;
    noise_state ^= noise_state << 5;
    if (noise_lsb <= 0) return 0;
    return int'(noise_state % (2 * noise_lsb + 1)) - noise_lsb;
  endfunction

  function automatic logic signed [8:0] convert(input real volts);
    real code;
    code = (VREF - volts + offset_v) / LSB_V;
    code = (code < 0.0) ? code - 0.5 : code + 0.5;
    code = code + real'(noise_draw());
    if (code >= 255.0) return 9'sd255;
    if (code <= -256.0) return -9'sd256;
    return 9'(int'($rtoi(code)));
  endfunction

  // SAMPLING
  // The sample is taken and presented in the same cycle, so the value that
  // the die registers reflects the output one clock earlier.
  initial begin
    phase = $urandom_range(INTERVAL - 1);
    count = 0;
    samples = 0;
    inject_served = 0;
    verr = 9'sd0;
    verr_valid = 1'b0;
    injected = 1'b0;
    forever begin
      @(posedge clk);
      if (count == phase) begin
        samples++;
        if (inject_served != inject_requests) begin
          verr <= inject_value;
          injected <= 1'b1;
          inject_served++;
        end else begin
          verr <= convert(vout);
          injected <= 1'b0;
        end
        verr_valid <= 1'b1;
      end else begin
        verr_valid <= 1'b0;
        injected   <= 1'b0;
      end
      count = (count + 1) % INTERVAL;
    end
  end

  // INJECTION
  // Replaces the value of the next sample, keeping the sample cadence.
  task automatic inject(input logic signed [8:0] value);
    inject_value = value;
    inject_requests++;
    wait (inject_served == inject_requests);
  endtask

  function automatic logic signed [8:0] convert_now();
    return convert(vout);
  endfunction

endmodule
