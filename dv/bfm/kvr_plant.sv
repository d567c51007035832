`timescale 1ns / 1ps

module kvr_plant #(
    parameter int  PHASES  = 1,
    parameter real VIN     = 12.0,
    parameter real L_H     = 150.0e-9,
    parameter real DCR_OHM = 0.5e-3,
    parameter real C_F     = 1.0e-3,
    parameter real ESR_OHM = 4.0e-3,
    parameter real DIODE_V = 0.6,
    parameter real STEP_NS = 2.353
) (
    input  wire [2*PHASES-1:0] bridge,
    output real                current[PHASES],
    output real                vout
);

  real vcap;
  real load_ohm;  // 0 when the resistive load is disconnected
  real load_amps;  // current sink, includes load steps
  real load_slew;  // amps per ns, 0 for an ideal step
  real load_target;
  real time_s;
  real inductance[PHASES];  // henry, L_H unless set per phase

  function automatic real load_current(input real volts);
    return ((load_ohm > 0.0) ? volts / load_ohm : 0.0) + load_amps;
  endfunction

  // INTEGRATION
  // Semi-implicit Euler: the inductor currents are updated first and the
  // capacitor uses them, which keeps the undamped LC from gaining energy.
  initial begin
    real dt, sum, v_switch, di, next;
    dt = STEP_NS * 1.0e-9;
    vcap = 0.0;
    vout = 0.0;
    load_ohm = 0.0;
    load_amps = 0.0;
    load_slew = 0.0;
    load_target = 0.0;
    time_s = 0.0;
    for (int p = 0; p < PHASES; p++) begin
      current[p] = 0.0;
      inductance[p] = L_H;
    end
    forever begin
      #(STEP_NS);
      time_s += dt;

      if (load_slew > 0.0 && load_amps != load_target) begin
        if (load_amps < load_target)
          load_amps = (load_amps + load_slew * STEP_NS > load_target) ? load_target
                                                                     : load_amps + load_slew * STEP_NS;
        else
          load_amps = (load_amps - load_slew * STEP_NS < load_target) ? load_target
                                                                     : load_amps - load_slew * STEP_NS;
      end

      sum = 0.0;
      for (int p = 0; p < PHASES; p++) begin
        case (bridge[2*p+:2])
          2'b10: v_switch = VIN;
          2'b01: v_switch = 0.0;
          default:
          v_switch = (current[p] > 0.0) ? -DIODE_V : (current[p] < 0.0) ? VIN + DIODE_V : vout;
        endcase
        di   = (v_switch - vout - current[p] * DCR_OHM) / inductance[p] * dt;
        next = current[p] + di;
        // Both switches off: the diode stops conducting at zero current.
        if (bridge[2*p+:2] != 2'b10 && bridge[2*p+:2] != 2'b01 && (next * current[p] <= 0.0))
          next = 0.0;
        current[p] = next;
        sum += next;
      end

      vcap += (sum - load_current(vout)) / C_F * dt;
      vout = (vcap + ESR_OHM * (sum - load_amps)) / (1.0 + ((load_ohm > 0.0) ? ESR_OHM / load_ohm : 0.0));
    end
  end

  // LOAD CONTROL
  task automatic connect_load(input real ohms);
    load_ohm = ohms;
  endtask

  task automatic disconnect_load();
    load_ohm = 0.0;
  endtask

  task automatic set_load_current(input real amps, input real amps_per_ns = 0.0);
    load_target = amps;
    load_slew   = amps_per_ns;
    if (amps_per_ns <= 0.0) load_amps = amps;
  endtask

  task automatic set_inductance(input int phase, input real henry);
    inductance[phase] = henry;
  endtask

  function automatic real load_now();
    return load_current(vout);
  endfunction

endmodule
