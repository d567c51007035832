`timescale 1ns / 1ps

module kvr_pwm_checker #(
    parameter int PHASES = 4
) (
    input wire                clk,
    input wire                rst_n,
    input wire [2*PHASES-1:0] pwm_o,
    input wire                data_pull_o,
    input wire                sync_pull_o,
    input wire                alert_pull_o,
    input wire                rout_o,
    input wire [        11:0] paddr,
    input wire                psel,
    input wire                penable,
    input wire                pwrite,
    input wire [        31:0] pwdata,
    input wire                pready,
    input wire                pslverr
);
  `include "kvr_regmap.vh"
  `include "kvr_widths.vh"

  int errors = 0;
  logic [7:0] min_on;
  logic [7:0] min_off;
  logic reset_seen;

  // MINIMUM TIMES
  // Taken from MIN_TIME, reset value or the last completed write.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_on  <= KVR_MIN_TIME_RESET[7:0];
      min_off <= KVR_MIN_TIME_RESET[15:8];
    end else if (psel && penable && pready && pwrite && !pslverr && paddr == KVR_REG_MIN_TIME) begin
      min_on  <= pwdata[7:0];
      min_off <= pwdata[15:8];
    end
  end

  // Checks start at the first reset, since the die may start from any state.
  initial begin
    reset_seen = 1'b0;
    wait (rst_n === 1'b0);
    reset_seen = 1'b1;
  end

  // RESET STATE
  // Every output is known from the first reset on, and in reset the die
  // releases the lines, tri-states the PWM pins and drives ROUT high.
  a_known :
  assert property (@(posedge clk) reset_seen === 1'b1 |-> !$isunknown(
      {pwm_o, data_pull_o, sync_pull_o, alert_pull_o, rout_o}
  ))
  else begin
    errors++;
    $error("pwm checker: unknown output 0x%0h", {pwm_o, data_pull_o, sync_pull_o, alert_pull_o,
                                                 rout_o});
  end

  a_reset_outputs :
  assert property (@(posedge clk) !rst_n |->
                   pwm_o == '0 && !data_pull_o && !sync_pull_o && !alert_pull_o && rout_o)
  else begin
    errors++;
    $error("pwm checker: outputs not safe in reset");
  end

  a_reset_apb :
  assert property (@(posedge clk) (!rst_n && psel && penable) |-> !pready)
  else begin
    errors++;
    $error("pwm checker: APB transfer completed in reset");
  end

  // OVERCURRENT PATH
  // The bind gives the die's pins only, so the current samples and the
  // settings in force are read from the bound die by an upward name.
  wire [PHASES*KVR_ISENSE_W-1:0] isense = kvr_top.isense_i;
  wire [PHASES-1:0] isense_valid = kvr_top.isense_valid_i;
  wire [KVR_ISENSE_W-1:0] oc_limit = kvr_top.regs_prot[KVR_ISENSE_W-1:0];
  wire [7:0] min_on_now = kvr_top.regs_min_time[7:0];
  wire all_on = kvr_top.vloop_force_on;

  // PER PHASE
  for (genvar p = 0; p < PHASES; p++) begin : g_phase
    wire is_high = (pwm_o[2*p+:2] == 2'b10);
    wire [KVR_ISENSE_W-1:0] sample = isense[p*KVR_ISENSE_W+:KVR_ISENSE_W];
    wire oc_sample = isense_valid[p] && (sample != KVR_ISENSE_ABSENT) && (sample > oc_limit);
    int high_run;
    int low_run;
    logic fell_once;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        high_run  <= 0;
        low_run   <= 0;
        fell_once <= 1'b0;
      end else if (is_high) begin
        high_run <= high_run + 1;
        low_run  <= 0;
      end else begin
        high_run <= 0;
        low_run  <= (low_run < 1000000) ? low_run + 1 : low_run;
        if (high_run != 0) fell_once <= 1'b1;
      end
    end

    a_no_11 :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen !== 1'b1) pwm_o[2*p+:2] != 2'b11)
    else begin
      errors++;
      $error("pwm checker: phase %0d driven 11", p);
    end

    a_min_on :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen !== 1'b1) (!is_high && high_run != 0) |->
                     high_run >= int'(min_on))
    else begin
      errors++;
      $error("pwm checker: phase %0d on for %0d cycles, minimum %0d", p, high_run, min_on);
    end

    a_min_off :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen !== 1'b1) (is_high && high_run == 0 && fell_once) |->
                     low_run >= int'(min_off))
    else begin
      errors++;
      $error("pwm checker: phase %0d off for %0d cycles, minimum %0d", p, low_run, min_off);
    end

    // A sample above the OC limit in a high cycle takes the pin off two cycles
    // later, in all-on as in switching, once the minimum on time has passed in
    // the cycle of the cut.
    a_oc_cut :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen !== 1'b1)
        (oc_sample && is_high) ##1 (is_high && high_run + 1 >= int'(min_on_now)) |=> !is_high)
    else begin
      errors++;
      $error("pwm checker: phase %0d still high 2 cycles after an OC sample", p);
    end

    c_oc_cut_all_on :
    cover property (@(posedge clk) disable iff (!rst_n || reset_seen !== 1'b1)
        (all_on && oc_sample && is_high) ##1 is_high ##1 !is_high);
  end

endmodule
