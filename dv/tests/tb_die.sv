`timescale 1ns / 1ps

module tb_die #(
    parameter int PHASES_PER_DIE = 4,
    parameter int MAX_DIES       = 8,
    parameter int DITHER_BITS    = 4
);
  import kvr_frame_pkg::*;
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"
  `include "kvr_states.vh"
  `include "kvr_regmap.vh"

  localparam int P = PHASES_PER_DIE;
  localparam real CLK_NS = 2.353;

  // PLANT AND ADC
  localparam real VIN = 12.0;
  localparam real VREF = 0.7;
  localparam real ADC_LSB = 4.0e-3;
  localparam real LOAD_OHM = 0.07;  // 10 A at 0.7 V
  localparam real STEP_AMPS = 20.0;

  // REGISTER SETTINGS
  localparam logic [31:0] KP_VALUE = 32'h0000_2000;  // 2 counts per LSB
  localparam logic [31:0] KI_VALUE = 32'h0000_0010;
  localparam logic [31:0] KD_VALUE = 32'h0000_0400;
  localparam int STEP_WINDOW = 10;
  localparam int RELEASE_WINDOW = 10;
  localparam logic [31:0] SOFTSTART_VALUE = 32'h0000_0020;
  localparam int CHARGE_ONTIME = 24;
  localparam int CHARGE_THRESHOLD = 64;
  localparam int LATENCY_SAMPLE = -48;  // inside the reset OV limit of -64

  // PASS BANDS
  localparam real BAND_V = 0.015;  // switching-period average around VREF
  localparam real SOFTSTART_OVERSHOOT_V = 0.03;
  localparam int LISTEN_CYCLES = 36864;
  localparam int BACKOFF_MAX = 255 * 8;
  localparam int IDLE_BITS = 3;  // recessive bit times before the bus is idle
  localparam int STARTUP_SLACK = 32;
  localparam int LATENCY_LIMIT = 6;
  localparam int STEP_LIMIT = 24;
  localparam int STEP_LIMIT_RESET = 2048;  // STEP_CTRL.LIMIT, cycles
  localparam int SLOT_LIMIT = 3;
  localparam int MONITOR_MIN_PULSES = 50;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  logic reset_applied = 1'b0;

  initial begin
    clk = 1'b0;
    forever begin
      #1.176 clk = 1'b1;
      #1.177 clk = 1'b0;
    end
  end

  // DIE PORTS
  wire        [    11:0] paddr;
  wire                   psel;
  wire                   penable;
  wire                   pwrite;
  wire        [    31:0] pwdata;
  wire        [    31:0] prdata;
  wire                   pready;
  wire                   pslverr;
  wire        [ 2*P-1:0] pwm;
  wire        [P*10-1:0] isense;
  wire        [   P-1:0] isense_valid;
  wire signed [     8:0] verr;
  wire                   verr_valid;
  wire                   data_line;
  wire                   data_pull;
  wire                   sync_line;
  wire                   sync_pull;
  wire                   alert_line;
  wire                   alert_pull;
  wire                   ring;
  wire                   ring_in;
  wire                   tb_data_pull;
  wire                   tb_ring_pull;
  logic                  tb_ring_drive = 1'b0;  // RIN from the testbench, not from ROUT
  logic                  tb_ring_level = 1'b1;
  logic                  tb_alert_pull = 1'b0;

  kvr_top #(
      .PHASES_PER_DIE(PHASES_PER_DIE),
      .MAX_DIES(MAX_DIES),
      .DITHER_BITS(DITHER_BITS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .pwm_o(pwm),
      .isense_i(isense),
      .isense_valid_i(isense_valid),
      .verr_i(verr),
      .verr_valid_i(verr_valid),
      .data_i(data_line),
      .data_pull_o(data_pull),
      .sync_i(sync_line),
      .sync_pull_o(sync_pull),
      .alert_i(alert_line),
      .alert_pull_o(alert_pull),
      .rin_i(ring_in),
      .rout_o(ring)
  );

  assign ring_in = tb_ring_drive ? (tb_ring_level && !tb_ring_pull) : ring;

  // LINES
  kvr_line_model #(
      .PULLERS (2),
      .DELAY_NS(10.0)
  ) u_data_line (
      .pull({tb_data_pull, data_pull}),
      .line(data_line)
  );

  kvr_line_model #(
      .PULLERS (1),
      .DELAY_NS(10.0)
  ) u_sync_line (
      .pull(sync_pull),
      .line(sync_line)
  );

  kvr_line_model #(
      .PULLERS (2),
      .DELAY_NS(10.0)
  ) u_alert_line (
      .pull({tb_alert_pull, alert_pull}),
      .line(alert_line)
  );

  kvr_frame_encoder u_encoder (
      .clk (clk),
      .pull(tb_data_pull)
  );

  kvr_frame_encoder u_ring_encoder (
      .clk (clk),
      .pull(tb_ring_pull)
  );

  // STAGES AND PLANT
  // Phase 0 alone has a stage fitted unless a scenario fits more before the
  // first reset. A stage can also be taken away later to report absent.
  int live_count = 1;  // stages fitted at enumeration, from phase 0 up
  int start_phases = 1;  // N expected in START and STACK
  logic [P-1:0] stage_absent = ~P'(1);
  logic [P-1:0] absent_watch = ~P'(1);  // phases that must never go high
  real phase_current[P];
  real vout;
  wire [2*P-1:0] bridge;

  kvr_plant #(
      .PHASES(P),
      .VIN(VIN),
      .STEP_NS(CLK_NS)
  ) u_plant (
      .bridge (bridge),
      .current(phase_current),
      .vout   (vout)
  );

  wire [31:0] stage_illegal[P];
  int forced_code[P] = '{default: -1};  // sensed code imposed on a stage, -1 for none

  for (genvar p = 0; p < P; p++) begin : g_stage
    kvr_stage_model #(
        .INDEX(p)
    ) u_stage (
        .clk(clk),
        .pwm(pwm[2*p+:2]),
        .current(phase_current[p]),
        .absent(stage_absent[p]),
        .armed(reset_applied),
        .bridge(bridge[2*p+:2]),
        .isense(isense[10*p+:10]),
        .isense_valid(isense_valid[p])
    );
    assign stage_illegal[p] = u_stage.illegal_codes;
    always @(forced_code[p]) u_stage.forced_code = forced_code[p];
  end

  kvr_adc_model #(
      .VREF (VREF),
      .LSB_V(ADC_LSB)
  ) u_adc (
      .clk(clk),
      .vout(vout),
      .verr(verr),
      .verr_valid(verr_valid)
  );

  kvr_apb_bfm u_apb (
      .clk(clk),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  // FRAME DECODERS
  logic [7:0] bit_cycles = KVR_BIT_CYCLES_DEFAULT;

  kvr_frame_decoder #(
      .RING(1'b0),
      .NAME("DATA")
  ) u_data_decoder (
      .clk(clk),
      .enable(rst_n),
      .line(data_line),
      .bit_cycles(bit_cycles)
  );

  kvr_frame_decoder #(
      .RING(1'b1),
      .NAME("RING")
  ) u_ring_decoder (
      .clk(clk),
      .enable(rst_n),
      .line(ring),
      .bit_cycles(bit_cycles)
  );

  // COMPENSATOR MONITOR
  // The loop's run, soft-start, share, hold and ALERT inputs come from other
  // units of the die, so they are taken at the loop's ports by hierarchy.
  logic [15:0] min_time_value = KVR_MIN_TIME_RESET[15:0];
  logic monitor_enable = 1'b1;
  logic [31:0] monitor_checked;
  logic [31:0] monitor_errors;

  if (P == 1 && DITHER_BITS == 0) begin : g_monitor
    int checked;
    int skipped;
    int errors;

    kvr_pid_monitor #(
        .PHASES_PER_DIE(P),
        .DITHER_BITS(DITHER_BITS),
        .MIN_PULSES(MONITOR_MIN_PULSES)
    ) u_monitor (
        .clk(clk),
        .rst_n(u_dut.u_vloop.rst_n),
        .verr_i(verr),
        .verr_valid_i(verr_valid),
        .pwm_i(pwm[1:0]),
        .kp_i(u_dut.u_vloop.kp_i),
        .ki_i(u_dut.u_vloop.ki_i),
        .kd_i(u_dut.u_vloop.kd_i),
        .step_window_i(u_dut.u_vloop.step_window_i),
        .release_window_i(u_dut.u_vloop.release_window_i),
        .step_limit_i(u_dut.u_vloop.step_limit_i),
        .step_bump_i(u_dut.u_vloop.step_bump_i),
        .softstart_step_i(u_dut.u_vloop.softstart_step_i),
        .period_i(u_dut.u_vloop.period_i),
        .min_on_i(min_time_value[7:0]),
        .min_off_i(min_time_value[15:8]),
        .run_i(u_dut.u_vloop.enum_run_i),
        .softstart_i(u_dut.u_vloop.enum_softstart_i),
        .share_err_i(u_dut.u_vloop.share_err_i),
        .integ_hold_i(u_dut.u_vloop.integ_hold_i),
        .alert_sync_i(u_dut.u_vloop.alert_sync_i),
        .check_en_i(monitor_enable),
        .pulses_checked_o(checked),
        .pulses_skipped_o(skipped),
        .errors_o(errors)
    );
    assign monitor_checked = checked;
    assign monitor_errors  = errors;
  end else begin : g_no_monitor
    assign monitor_checked = '0;
    assign monitor_errors  = '0;
  end

  frame_t data_frames[$];
  frame_t ring_frames[$];

  initial begin
    forever begin
      @(u_data_decoder.frame_done);
      data_frames.push_back(u_data_decoder.last);
      u_data_decoder.report_frame();
    end
  end

  initial begin
    forever begin
      @(u_ring_decoder.frame_done);
      ring_frames.push_back(u_ring_decoder.last);
      u_ring_decoder.report_frame();
    end
  end

  // CYCLE COUNT AND MONITORS
  // Monitors run at the falling edge, where the values that the rising edge
  // just launched are settled. Cycle c is the rising edge numbered c.
  longint cycle;
  longint release_cycle;
  longint rout_edges[$];
  longint sync_rises[$];
  longint sync_falls[$];
  longint turn_ons[$];
  longint turn_offs[$];
  int absent_high;
  real vout_max;
  real vout_min;
  logic [1:0] pwm0_last;
  logic sync_last;
  logic rout_last;

  // Every turn-on of every phase, with the end of that phase's previous
  // pulse and whether the die pulled ALERT (all-on) in that cycle.
  typedef struct {
    int     phase;
    longint at;
    longint last_off;
    bit     all_on;
  } turn_on_t;
  turn_on_t phase_ons[$];
  longint phase_off[P];  // first cycle not high after the last pulse
  logic [1:0] pin_last[P];

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
    end
  end

  initial begin
    absent_high = 0;
    vout_max = 0.0;
    vout_min = 10.0;
    pwm0_last = 2'b00;
    sync_last = 1'b0;
    rout_last = 1'b1;
    for (int p = 0; p < P; p++) begin
      phase_off[p] = 0;
      pin_last[p]  = 2'b00;
    end
    forever begin
      @(negedge clk);
      if (rst_n === 1'b1) begin
        for (int p = 0; p < P; p++) begin
          if (pwm[2*p+:2] == KVR_PWM_HIGH && pin_last[p] != KVR_PWM_HIGH)
            phase_ons.push_back('{p, cycle, phase_off[p], alert_pull === 1'b1});
          if (pwm[2*p+:2] != KVR_PWM_HIGH && pin_last[p] == KVR_PWM_HIGH) phase_off[p] = cycle;
        end
        if (pwm[1:0] == KVR_PWM_HIGH && pwm0_last != KVR_PWM_HIGH) turn_ons.push_back(cycle);
        if (pwm[1:0] != KVR_PWM_HIGH && pwm0_last == KVR_PWM_HIGH) turn_offs.push_back(cycle);
        if (sync_pull === 1'b1 && !sync_last) sync_rises.push_back(cycle);
        if (sync_pull !== 1'b1 && sync_last) sync_falls.push_back(cycle);
        if (ring !== rout_last) rout_edges.push_back(cycle);
        for (int p = 0; p < P; p++)
        if (absent_watch[p] && pwm[2*p+:2] == KVR_PWM_HIGH) absent_high++;
      end
      pwm0_last = pwm[1:0];
      for (int p = 0; p < P; p++) pin_last[p] = pwm[2*p+:2];
      sync_last = (sync_pull === 1'b1);
      rout_last = ring;
      if (vout > vout_max) vout_max = vout;
      if (vout < vout_min) vout_min = vout;
    end
  end

  // APB AT THE RELEASE
  // The reset synchronizer holds the die in reset up to the first edge after
  // the release, so pready stays low until then (the pin checker covers
  // rst_n low). pready is looked at just after the falling edge, because the
  // testbench releases rst_n at a falling edge.
  int reset_ready = 0;
  int released_edges = 0;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) released_edges <= 0;
    else if (released_edges < 2) released_edges <= released_edges + 1;
  end

  always @(negedge clk) begin
    #0.1;
    if (reset_applied && rst_n === 1'b1 && released_edges == 0 && pready !== 1'b0) begin
      reset_ready++;
      $display("pready %b before the first edge after the release, cycle %0d", pready, cycle);
    end
  end

  // RESULTS
  int errors = 0;
  int checks = 0;

  task automatic check(input bit ok, input string name, input string detail = "");
    checks++;
    if (ok) begin
      $display("CHECK PASS %s %s", name, detail);
    end else begin
      errors++;
      $display("CHECK FAIL %s %s (cycle %0d)", name, detail, cycle);
    end
  endtask

  // A measured target: fails when the value exceeds the limit.
  task automatic measure(input string name, input real value, input real limit);
    $display("MEASURE %s %0.3f %0.3f", name, value, limit);
    check(value <= limit, {"target_", name}, $sformatf("%0.3f <= %0.3f", value, limit));
  endtask

  task automatic report(input string name, input real value);
    $display("MEASURE %s %0.3f -", name, value);
  endtask

  task automatic finish_test();
    check(u_dut.u_pwm_checker.errors == 0, "pwm_checker", $sformatf(
          "%0d errors", u_dut.u_pwm_checker.errors));
    check(u_dut.u_frame_checker.errors == 0, "frame_checker", $sformatf(
          "%0d errors", u_dut.u_frame_checker.errors));
    check(u_apb.errors == 0, "apb_bfm", $sformatf("%0d errors", u_apb.errors));
    check(reset_ready == 0, "release_no_transfer", $sformatf(
          "%0d cycles before the first edge after a release with pready not low", reset_ready));
    for (int p = 0; p < P; p++)
      check(stage_illegal[p] == 0, $sformatf("stage%0d_codes", p), "no PWM code 11");
    check(absent_high == 0, "absent_phases_idle", $sformatf(
          "%0d cycles high on phases without a stage", absent_high));
    if (P == 1 && DITHER_BITS == 0)
      check(monitor_errors == 0 && monitor_checked >= MONITOR_MIN_PULSES, "compensator_monitor",
            $sformatf("%0d pulses compared, %0d width errors", monitor_checked, monitor_errors));
    $display("RESULT checks %0d failed %0d at cycle %0d (%0.1f us)", checks, errors, cycle,
             $realtime / 1000.0);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  // WATCHDOG
  initial begin
    #(8ms);
    $display("CHECK FAIL watchdog simulated time limit reached at cycle %0d", cycle);
    $display("TEST FAILED");
    $finish;
  end

  // HELPERS
  task automatic wait_cycles(input longint count);
    repeat (count) @(posedge clk);
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    u_apb.read(addr, data, slverr);
    if (slverr !== 1'b0) check(1'b0, "apb_read", $sformatf("PSLVERR at 0x%03h", addr));
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input bit readback = 1);
    u_apb.write_ok(addr, data);
    if (readback) u_apb.read_check(addr, data);
  endtask

  // Looks for the first frame of a type delivered at or after a cycle.
  task automatic find_frame(input logic [3:0] ftype, input longint since, input longint timeout,
                            output frame_t frame, output bit found, input bit on_ring = 0);
    longint limit;
    limit = cycle + timeout;
    found = 1'b0;
    while (!found && cycle < limit) begin
      if (on_ring) begin
        foreach (ring_frames[i])
        if (!found && ring_frames[i].ftype == ftype && ring_frames[i].start_cycle >= since) begin
          frame = ring_frames[i];
          found = 1'b1;
        end
      end else begin
        foreach (data_frames[i])
        if (!found && data_frames[i].ftype == ftype && data_frames[i].start_cycle >= since) begin
          frame = data_frames[i];
          found = 1'b1;
        end
      end
      if (!found) @(posedge clk);
    end
  endtask

  task automatic wait_status(input logic [31:0] mask, input logic [31:0] value,
                             input longint timeout, output bit reached, output longint at);
    logic [31:0] status;
    longint limit;
    limit   = cycle + timeout;
    reached = 1'b0;
    while (!reached && cycle < limit) begin
      read_reg(KVR_REG_STATUS, status);
      if ((status & mask) == value) begin
        reached = 1'b1;
        at = cycle;
      end else begin
        wait_cycles(64);
      end
    end
  endtask

  // Averages the output over every switching period between two SYNC rises.
  task automatic period_band(input int periods, output real low, output real high);
    real sum;
    int samples;
    longint first_rise;
    low  = 10.0;
    high = -10.0;
    for (int k = 0; k < periods; k++) begin
      first_rise = sync_rises.size();
      sum = 0.0;
      samples = 0;
      while (sync_rises.size() == first_rise && samples < 2000) begin
        @(posedge clk);
        sum += vout;
        samples++;
      end
      if (k > 0) begin
        if (sum / samples < low) low = sum / samples;
        if (sum / samples > high) high = sum / samples;
      end
    end
  endtask

  // STAGE STATE
  logic [31:0] nonce;
  longint claim_end;
  longint enum_end;
  longint start_end;
  longint softstart_done;

  // RESET
  // The die runs from its random or unknown start state for a few cycles
  // before the first reset, so that the checkers see the reset take hold.
  // The first access after release is either held from the release cycle
  // across the reset synchronizer, or set up in the first cycle in which
  // the die is out of reset, three edges after a release between edges.
  localparam int ACCESS_READ_HELD = 0;
  localparam int ACCESS_WRITE_HELD = 1;
  localparam int ACCESS_READ_FIRST = 2;
  localparam int ACCESS_WRITE_FIRST = 3;

  task automatic apply_reset(input int hold_cycles, input int first_access);
    bit completed;
    logic [31:0] data;
    logic slverr;
    rst_n = 1'b0;
    reset_applied = 1'b1;
    fork
      u_apb.hold_request(KVR_REG_ID, hold_cycles - 4, completed);
      begin
        #1;
        check(
            pwm === '0 && data_pull === 1'b0 && sync_pull === 1'b0 && alert_pull === 1'b0 &&
                  ring === 1'b1,
            "reset_outputs_async", $sformatf(
            "pwm %b pulls %b%b%b rout %b 1 ns into reset",
            pwm,
            data_pull,
            sync_pull,
            alert_pull,
            ring
            ));
      end
    join
    check(!completed, "reset_apb_held", "no transfer completes in reset");
    wait_cycles(2);
    @(negedge clk);
    rst_n = 1'b1;
    release_cycle = cycle;

    // access in the first cycle after release or out of reset
    if (first_access >= ACCESS_READ_FIRST) repeat (3) @(posedge clk);
    if (first_access == ACCESS_WRITE_FIRST) begin
      u_apb.transfer(1'b1, KVR_REG_KP, KP_VALUE, data, slverr, 1'b1);
      check(slverr === 1'b0 && u_apb.last_wait_cycles == 1, "first_out_of_reset_write", $sformatf(
            "pslverr %b, access phase of %0d cycles", slverr, u_apb.last_wait_cycles));
      read_reg(KVR_REG_KP, data);
      check(data === KP_VALUE, "first_out_of_reset_write_readback", $sformatf("KP 0x%08h", data));
    end else if (first_access == ACCESS_READ_FIRST) begin
      u_apb.transfer(1'b0, KVR_REG_ID, 32'h0, data, slverr, 1'b1);
      check(data === KVR_ID_VALUE && slverr === 1'b0 && u_apb.last_wait_cycles == 1,
            "first_out_of_reset_read", $sformatf(
            "ID 0x%08h pslverr %b, access phase of %0d cycles", data, slverr, u_apb.last_wait_cycles
            ));
    end else if (first_access == ACCESS_WRITE_HELD) begin
      u_apb.transfer(1'b1, KVR_REG_KP, KP_VALUE, data, slverr, 1'b1);
      check(slverr === 1'b0, "first_cycle_write", $sformatf(
            "pslverr %b, %0d wait cycles", slverr, u_apb.last_wait_cycles));
      read_reg(KVR_REG_KP, data);
      check(data === KP_VALUE, "first_cycle_write_readback", $sformatf("KP 0x%08h", data));
    end else begin
      u_apb.transfer(1'b0, KVR_REG_ID, 32'h0, data, slverr, 1'b1);
      check(data === KVR_ID_VALUE && slverr === 1'b0, "first_cycle_read", $sformatf(
            "ID 0x%08h pslverr %b, %0d wait cycles", data, slverr, u_apb.last_wait_cycles));
    end

    // every output known once the die is out of reset, from any start state
    @(negedge clk);
    check(!$isunknown({pwm, data_pull, sync_pull, alert_pull, ring, pready, pslverr, prdata}),
          "reset_outputs_known", $sformatf(
          "pwm %b pulls %b%b%b rout %b pready %b pslverr %b",
          pwm,
          data_pull,
          sync_pull,
          alert_pull,
          ring,
          pready,
          pslverr
          ));
  endtask

  task automatic check_reset_values();
    logic [31:0] data;
    read_reg(KVR_REG_CTRL, data);
    check(data === KVR_CTRL_RESET, "reset_ctrl", $sformatf("0x%08h", data));
    read_reg(KVR_REG_PERIOD, data);
    check(data === KVR_PERIOD_RESET, "reset_period", $sformatf("0x%08h", data));
    read_reg(KVR_REG_MIN_TIME, data);
    check(data === KVR_MIN_TIME_RESET, "reset_min_time", $sformatf("0x%08h", data));
    read_reg(KVR_REG_BUS, data);
    check(data === KVR_BUS_RESET, "reset_bus", $sformatf("0x%08h", data));
    read_reg(KVR_REG_LOCK, data);
    check(data === KVR_LOCK_RESET, "reset_lock", $sformatf("0x%08h", data));
    read_reg(KVR_REG_STATUS, data);
    check(data[2:0] === KVR_ST_LISTEN && data[7] === 1'b0, "reset_status_listen", $sformatf(
          "STATUS 0x%08h", data));
  endtask

  task automatic configure();
    write_reg(KVR_REG_KP, KP_VALUE);
    write_reg(KVR_REG_KI, KI_VALUE);
    write_reg(KVR_REG_KD, KD_VALUE);
    write_reg(KVR_REG_STEP_WINDOW, (RELEASE_WINDOW << 16) | STEP_WINDOW);
    write_reg(KVR_REG_SOFTSTART, SOFTSTART_VALUE);
    write_reg(KVR_REG_CHARGE, (CHARGE_THRESHOLD << 16) | CHARGE_ONTIME);
  endtask

  // LISTEN AND CONTEND
  task automatic run_listen();
    longint quiet, first_fall, idle_wait;
    int bad_toggles;
    first_fall = -1;
    while (first_fall < 0 && cycle < release_cycle + LISTEN_CYCLES + BACKOFF_MAX + 4000) begin
      @(negedge clk);
      if (data_line === 1'b0) first_fall = cycle;
    end
    check(first_fall >= 0, "listen_ends", "the die starts a frame after listening");
    quiet = first_fall - release_cycle;
    report("listen_quiet_cycles", quiet);
    // The listen window counts only once the bus is idle, 3 bit times after reset.
    idle_wait = IDLE_BITS * bit_cycles;
    check(
        quiet >= idle_wait + LISTEN_CYCLES &&
              quiet <= idle_wait + LISTEN_CYCLES + BACKOFF_MAX + STARTUP_SLACK,
        "listen_window", $sformatf(
        "first DATA fall %0d cycles after reset, expected %0d to %0d",
        quiet,
        idle_wait + LISTEN_CYCLES,
        idle_wait + LISTEN_CYCLES + BACKOFF_MAX + STARTUP_SLACK
        ));

    // ring toggles while listening
    bad_toggles = 0;
    for (int i = 1; i < rout_edges.size(); i++)
      if (rout_edges[i] > release_cycle && rout_edges[i] < release_cycle + LISTEN_CYCLES &&
          rout_edges[i-1] > release_cycle && rout_edges[i] - rout_edges[i-1] != KVR_RING_TOGGLE_CYCLES)
        bad_toggles++;
    check(rout_edges.size() > LISTEN_CYCLES / KVR_RING_TOGGLE_CYCLES / 2 && bad_toggles == 0,
          "listen_rout_toggle", $sformatf(
          "%0d ROUT edges, %0d not %0d cycles apart",
          rout_edges.size(),
          bad_toggles,
          KVR_RING_TOGGLE_CYCLES
          ));
  endtask

  task automatic run_contend();
    frame_t frame;
    bit found;
    logic [31:0] status;
    find_frame(KVR_FT_CLAIM, release_cycle, 4000, frame, found);
    check(found && frame.crc_ok && !frame.flagged, "claim_frame", found ? $sformatf(
          "id 0x%02h payload 0x%06h", frame.id, frame.payload) : "none");
    nonce = {frame.payload, frame.id};
    claim_end = frame.end_cycle;
    wait_cycles(200);
    read_reg(KVR_REG_STATUS, status);
    check(status[7] === 1'b1 && status[6:4] === 3'd0 && status[8] === 1'b1, "claim_index0_leader",
          $sformatf("STATUS 0x%08h", status));
  endtask

  // RING
  task automatic run_ring();
    frame_t frame;
    bit found;
    logic [31:0] stack;
    // CLAIM is delivered at the end of its error window, a bit time before
    // the decoder's frame end, and the token may start from there.
    find_frame(KVR_RT_TOKEN, claim_end - bit_cycles, 8000, frame, found, 1'b1);
    check(
        found && frame.crc_ok && frame.id == nonce[7:0] && frame.payload[23:20] == 4'd1 &&
              frame.payload[19:14] == 6'(live_count) && frame.payload[13:0] == nonce[21:8],
        "ring_token", found ? $sformatf(
        "id 0x%02h payload 0x%06h, nonce 0x%08h", frame.id, frame.payload, nonce) : "none");

    find_frame(KVR_FT_ANNOUNCE, claim_end, 8000, frame, found);
    check(
        found && frame.crc_ok && frame.id[7:5] == 3'd0 && frame.payload[23:19] == 5'd0 &&
              frame.payload[18:16] == 3'(live_count) && frame.payload[15:12] == 4'((1 << live_count) - 1) &&
              frame.payload[11:0] == nonce[11:0],
        "announce_frame", found ? $sformatf("id 0x%02h payload 0x%06h", frame.id, frame.payload
        ) : "none");

    find_frame(KVR_FT_ENUM, claim_end, 8000, frame, found);
    check(
        found && frame.crc_ok && frame.payload[23:20] == 4'd1 &&
              frame.payload[19:14] == 6'(live_count) && frame.payload[13:12] == 2'b00 &&
              frame.payload[11:0] == nonce[11:0],
        "enum_frame", found ? $sformatf("id 0x%02h payload 0x%06h", frame.id, frame.payload
        ) : "none");
    enum_end = found ? frame.end_cycle : cycle;
    wait_cycles(100);
    read_reg(KVR_REG_STACK, stack);
    check(stack[3:0] == 4'd1 && stack[9:4] == 6'(live_count), "stack_d1_n1", $sformatf(
          "STACK 0x%08h: D %0d N %0d", stack, stack[3:0], stack[9:4]));
  endtask

  // CHARGE
  task automatic run_charge();
    frame_t frame;
    bit found;
    longint charge_start, charge_end, first_width, rise;
    int high_cycles;
    logic [31:0] local_charge;
    int design_time;
    logic [1:0] pin_before;
    charge_start = -1;
    charge_end = -1;
    first_width = -1;
    rise = -1;
    high_cycles = 0;
    found = 1'b0;
    while (charge_end < 0 && cycle < enum_end + 200000) begin
      pin_before = pwm[1:0];
      @(negedge clk);
      if (charge_start < 0 && pwm[1:0] == KVR_PWM_HIGH && pin_before != KVR_PWM_HIGH) begin
        charge_start = cycle;
        rise = cycle;
      end
      if (rise >= 0 && first_width < 0 && pwm[1:0] != KVR_PWM_HIGH) first_width = cycle - rise;
      if (charge_start >= 0 && verr_valid && verr <= CHARGE_THRESHOLD) charge_end = cycle + 1;
      if (charge_start >= 0 && pwm[1:0] == KVR_PWM_HIGH) high_cycles++;
    end
    report("charge_high_cycles", high_cycles);
    find_frame(KVR_FT_CHARGE, enum_end, 200000, frame, found);
    design_time = frame.payload[18:1];
    check(
        found && frame.crc_ok && frame.payload[23:19] == 5'd0 && frame.payload[0] == 1'b0 &&
              design_time != KVR_CHARGE_ABSENT,
        "charge_frame", found ? $sformatf("payload 0x%06h time %0d", frame.payload, design_time
        ) : "none");
    check(first_width >= CHARGE_ONTIME - 1 && first_width <= CHARGE_ONTIME + 1, "charge_ontime",
          $sformatf("first charge pulse %0d cycles, programmed %0d", first_width, CHARGE_ONTIME));
    report("charge_time_frame", design_time);
    report("charge_time_testbench", charge_end - charge_start);
    report("charge_vout_peak_mv", vout_max * 1000.0);
    // The count may start at the request rather than at the first turn-on,
    // which can be up to two periods earlier with the minimum off time.
    check(
        charge_end > 0 && design_time >= charge_end - charge_start - 64 &&
              design_time <= charge_end - charge_start + 2 * 532,
        "charge_time_plausible", $sformatf(
        "frame %0d, testbench %0d cycles", design_time, charge_end - charge_start));
    read_reg(KVR_REG_LOCAL_CHARGE0, local_charge);
    check(local_charge[17:0] == 18'(design_time), "local_charge_register", $sformatf(
          "LOCAL_CHARGE0 %0d", local_charge[17:0]));
  endtask

  // START AND SYNC
  task automatic run_start();
    frame_t frame;
    bit found;
    find_frame(KVR_FT_START, enum_end, 60000, frame, found);
    check(
        found && frame.crc_ok && frame.payload[23:20] == 4'd1 &&
              frame.payload[19:14] == 6'(start_phases) && frame.payload[13:12] == 2'b00 &&
              frame.payload[11:0] == nonce[11:0],
        "start_frame", found ? $sformatf("payload 0x%06h", frame.payload) : "none");
    start_end = found ? frame.end_cycle : cycle;
  endtask

  task automatic run_sync();
    int first, bad_width, bad_gap, groups_bad;
    longint gap;
    logic [31:0] before_num, after_num;
    // The frame timer is aligned somewhere in the last three bit times of
    // START, which the decoder reports at the end of the end bit.
    // A pull from the free-running timebase can come just before it; the
    // last pull in that window is the aligned frame start.
    first = sync_rises.size();
    foreach (sync_rises[i])
      if (sync_rises[i] >= start_end - 3 * 24 - 16 && sync_rises[i] <= start_end + 16) first = i;
    check(first < sync_rises.size(), "sync_at_alignment",
          "SYNC pulled in the last three bit times of START");
    while (sync_rises.size() < first + 13 && cycle < start_end + 13 * 720) @(posedge clk);
    check(sync_rises.size() >= first + 13, "sync_pulses", $sformatf(
          "%0d SYNC pulses after START", sync_rises.size() - first));
    if (sync_rises.size() < first + 13) return;
    report("start_to_first_sync", sync_rises[first] - start_end);
    foreach (turn_ons[i])
      if (turn_ons[i] >= start_end - 3 * 24 - 16) begin
        report("start_to_first_turn_on", turn_ons[i] - start_end);
        break;
      end

    bad_width = 0;
    bad_gap   = 0;
    for (int i = first; i < first + 12; i++) begin
      foreach (sync_falls[j])
      if (sync_falls[j] > sync_rises[i] && sync_falls[j] < sync_rises[i+1] &&
            sync_falls[j] - sync_rises[i] != KVR_LOCK_RESET[31:24])
        bad_width++;
      gap = sync_rises[i+1] - sync_rises[i];
      if (gap != 531 && gap != 532) begin
        bad_gap++;
        $display("SYNC pull at %0d then %0d, %0d cycles", sync_rises[i], sync_rises[i+1], gap);
      end
    end
    check(bad_width == 0, "sync_width", $sformatf(
          "%0d pulses not %0d cycles wide", bad_width, KVR_LOCK_RESET[31:24]));
    // 531.25 counts: every four frames span exactly 2125 cycles
    groups_bad = 0;
    for (int i = first; i + 4 <= first + 12; i++)
      if (sync_rises[i+4] - sync_rises[i] != 2125) groups_bad++;
    check(bad_gap == 0 && groups_bad == 0, "sync_period", $sformatf(
          "%0d gaps not 531 or 532, %0d groups of four not 2125", bad_gap, groups_bad));

    read_reg(KVR_REG_FRAME_NUM, before_num);
    first = sync_rises.size();
    while (sync_rises.size() < first + 3) @(posedge clk);
    read_reg(KVR_REG_FRAME_NUM, after_num);
    check(after_num[15:0] - before_num[15:0] == 16'd3, "frame_number", $sformatf(
          "FRAME_NUM %0d then %0d over three frames", before_num[15:0], after_num[15:0]));
  endtask

  // Largest distance in counts of a phase 0 turn-on from the nearest SYNC
  // pull, over turn-ons in a window. Phase 0 holds slot 0 at offset 0.
  function automatic longint slot_error(input longint from, input longint to);
    longint worst;
    worst = 0;
    foreach (turn_ons[i])
    if (turn_ons[i] >= from && turn_ons[i] <= to) begin
      longint best;
      best = 1000;
      foreach (sync_rises[j]) begin
        longint distance;
        distance = turn_ons[i] - sync_rises[j];
        if (distance < 0) distance = -distance;
        if (distance < best) best = distance;
      end
      if (best > worst) worst = best;
      if (best > SLOT_LIMIT)
        $display("turn-on at %0d is %0d counts from the nearest SYNC pull", turn_ons[i], best);
    end
    return worst;
  endfunction

  // SOFT-START AND REGULATION
  task automatic run_softstart();
    bit reached;
    longint at;
    vout_max = 0.0;
    wait_status(32'h0000_0800, 32'h0000_0800, 300000, reached, at);
    check(reached, "softstart_done", "STATUS soft-start done");
    softstart_done = at;
    report("softstart_cycles", at - start_end);
    if (live_count == 1)
      measure("slot_error_softstart_counts", slot_error(start_end - 3 * 24 - 16, cycle),
              SLOT_LIMIT);
    else check_slot_timing(start_end, cycle, "softstart", 1'b0, 20);
    check(vout_max <= VREF + SOFTSTART_OVERSHOOT_V, "softstart_overshoot", $sformatf(
          "peak %0.4f V", vout_max));
  endtask

  task automatic run_regulation();
    real low, high;
    u_plant.connect_load(LOAD_OHM);
    wait_cycles(40000);
    period_band(40, low, high);
    report("vout_avg_low_mv", low * 1000.0);
    report("vout_avg_high_mv", high * 1000.0);
    check(low >= VREF - BAND_V && high <= VREF + BAND_V, "regulation_band", $sformatf(
          "period averages %0.4f to %0.4f V at 10 A, band %0.3f V", low, high, BAND_V));

    measure("slot_error_counts", slot_error(cycle - 40 * 531, cycle), SLOT_LIMIT);
  endtask

  // SAMPLE TO EDGE
  // A large negative sample lands while the high side is on and must end
  // the pulse. The pulse has been on for at least 3 cycles when the
  // sample is taken, so edge 6 is past the minimum on time.
  task automatic run_latency();
    int worst, done;
    worst = 0;
    done  = 0;
    for (int k = 0; k < 8; k++) begin
      longint edge0, changed, rise, wait_from;
      int count_before;
      count_before = turn_ons.size();
      wait_from = cycle;
      while (turn_ons.size() == count_before && cycle < wait_from + 2000) @(posedge clk);
      if (turn_ons.size() == count_before) break;
      rise = turn_ons[$];
      wait_cycles(3);
      fork
        u_adc.inject(9'(LATENCY_SAMPLE));
      join_none
      edge0   = -1;
      changed = -1;
      while (changed < 0 && cycle < rise + 200) begin
        @(negedge clk);
        if (edge0 < 0 && verr_valid && u_adc.injected) edge0 = cycle + 1;
        if (edge0 >= 0 && cycle >= edge0 && pwm[1:0] != KVR_PWM_HIGH) changed = cycle;
      end
      if (edge0 >= 0 && changed >= 0) begin
        done++;
        if (changed - edge0 > worst) worst = changed - edge0;
        $display("latency: sample edge %0d, pin change edge %0d, %0d cycles after turn-on", edge0,
                 changed, edge0 - rise);
      end
      wait_cycles(4 * 531);
    end
    check(done == 8, "latency_samples", $sformatf("%0d of 8 injections measured", done));
    measure("sample_to_pwm_edge_cycles", worst, LATENCY_LIMIT);
  endtask

  // ALERT PULL RULE
  // While enabled, every rise of the die's own pull must come two cycles
  // after its second sample beyond the step window, with a sample inside
  // the window since its last pull, and every pull must end two cycles after
  // the first sample back inside or at STEP_CTRL.LIMIT.
  bit pull_watch = 1'b0;
  int pull_rises;
  int pull_unfresh;
  int pull_bad_ends;
  int pull_beyond;
  bit pull_armed;
  bit pull_was;
  bit pull_late;
  longint pull_sample_at;
  longint pull_rise_at;
  longint pull_inside_at;

  task automatic start_pull_watch();
    pull_rises = 0;
    pull_unfresh = 0;
    pull_bad_ends = 0;
    pull_beyond = 0;
    pull_armed = 1'b1;
    pull_was = (alert_pull === 1'b1);
    pull_late = 1'b0;
    pull_sample_at = -1;
    pull_rise_at = -1;
    pull_inside_at = -1;
    pull_watch = 1'b1;
  endtask

  always @(negedge clk)
    if (pull_watch) begin
      if (verr_valid) begin
        pull_sample_at = cycle;
        if (verr > STEP_WINDOW) begin
          pull_beyond++;
        end else begin
          pull_beyond = 0;
          pull_armed  = 1'b1;
          if (pull_was && pull_inside_at < 0) pull_inside_at = cycle;
        end
      end

      if (alert_pull === 1'b1 && !pull_was) begin
        pull_rises++;
        if (!(pull_armed && pull_beyond >= 2 && cycle - pull_sample_at == 2)) begin
          pull_unfresh++;
          $display("tb_die: ALERT pull at cycle %0d without a fresh detection", cycle);
        end
        pull_armed = 1'b0;
        pull_rise_at = cycle;
        pull_inside_at = -1;
        pull_late = 1'b0;
      end else if (alert_pull !== 1'b1 && pull_was) begin
        if (!(pull_inside_at >= 0 && cycle - pull_inside_at == 2) &&
            !(pull_inside_at < 0 && cycle - pull_rise_at >= STEP_LIMIT_RESET - 1)) begin
          pull_bad_ends++;
          $display("tb_die: ALERT pull from cycle %0d ended at %0d, first sample inside at %0d",
                   pull_rise_at, cycle, pull_inside_at);
        end
      end else if (alert_pull === 1'b1 && !pull_late &&
                   ((pull_inside_at >= 0 && cycle - pull_inside_at > 2) ||
                    cycle - pull_rise_at > STEP_LIMIT_RESET + 1)) begin
        pull_late = 1'b1;
        pull_bad_ends++;
        $display("tb_die: ALERT pull from cycle %0d still on at %0d, first sample inside at %0d",
                 pull_rise_at, cycle, pull_inside_at);
      end
      pull_was = (alert_pull === 1'b1);
    end

  // LOAD STEP
  task automatic run_loadstep();
    longint detect, high_at, alert_at, high_until, released_at;
    int beyond, events_before;
    logic [31:0] events;
    real low, high;
    read_reg(KVR_REG_EVENTS, events);
    events_before = events[7:0];
    begin
      int count_before;
      count_before = turn_offs.size();
      while (turn_offs.size() == count_before) @(posedge clk);
    end
    wait_cycles(16);
    vout_min = 10.0;
    start_pull_watch();
    u_plant.set_load_current(STEP_AMPS);
    detect   = -1;
    high_at  = -1;
    alert_at = -1;
    beyond   = 0;
    while ((detect < 0 || high_at < 0 || alert_at < 0) && cycle < turn_offs[$] + 3000) begin
      @(negedge clk);
      if (detect < 0 && verr_valid) begin
        beyond = (verr > STEP_WINDOW) ? beyond + 1 : 0;
        if (beyond == 2) detect = cycle + 1;
      end
      if (detect >= 0 && cycle >= detect) begin
        if (high_at < 0 && pwm[1:0] == KVR_PWM_HIGH) high_at = cycle;
        if (alert_at < 0 && alert_pull === 1'b1) alert_at = cycle;
      end
    end
    check(detect >= 0, "loadstep_detected_by_testbench", "two samples beyond the step window");
    check(high_at >= 0, "loadstep_high_side", "live phase forced on");
    check(alert_at >= 0, "loadstep_alert", "ALERT pulled");
    if (detect >= 0 && high_at >= 0)
      measure("loadstep_to_high_side_cycles", high_at - detect, STEP_LIMIT);
    if (detect >= 0 && alert_at >= 0) report("loadstep_to_alert_cycles", alert_at - detect);

    // all-on lasts at least until the next sample back inside the window
    high_until  = high_at;
    released_at = -1;
    while (high_at >= 0 && pwm[1:0] == KVR_PWM_HIGH && cycle < high_at + 4000) begin
      @(negedge clk);
      high_until = cycle;
      if (released_at < 0 && alert_pull !== 1'b1 && alert_line === 1'b1) released_at = cycle;
    end
    report("loadstep_all_on_cycles", high_until - high_at);
    check(high_at >= 0 && high_until - high_at >= 16, "loadstep_all_on_held", $sformatf(
          "high side held %0d cycles", high_until - high_at));

    // the step's pull ends within STEP_CTRL.LIMIT cycles, 8 more for the line
    while (alert_at >= 0 && released_at < 0 && cycle < alert_at + STEP_LIMIT_RESET + 8) begin
      @(negedge clk);
      if (alert_pull !== 1'b1 && alert_line === 1'b1) released_at = cycle;
    end
    if (released_at >= 0) report("loadstep_alert_released_cycles", released_at - alert_at);
    check(released_at >= 0, "loadstep_alert_ended", $sformatf(
          "ALERT high within %0d cycles of the pull", STEP_LIMIT_RESET + 8));
    // Later pulls are fresh detections that the rule above allows.
    wait_cycles(3000);
    pull_watch = 1'b0;
    report("loadstep_later_alert_pulls", pull_rises - 1);
    check(released_at >= 0 && pull_unfresh == 0 && pull_bad_ends == 0, "loadstep_alert_released",
          $sformatf("%0d pulls from the step to 3,000 cycles after its own ended, %0d %s, %0d %s",
                    pull_rises, pull_unfresh, "without a fresh detection", pull_bad_ends,
                    "not ended by the rule"));
    read_reg(KVR_REG_EVENTS, events);
    check(events[7:0] >= 8'(events_before + 1), "loadstep_event_count", $sformatf(
          "EVENTS load steps %0d, before %0d", events[7:0], events_before));
    report("loadstep_vout_min_mv", vout_min * 1000.0);
    wait_cycles(60000);
    period_band(40, low, high);
    check(low >= VREF - BAND_V && high <= VREF + BAND_V, "regulation_band_30a", $sformatf(
          "period averages %0.4f to %0.4f V at 30 A", low, high));
  endtask

  // LOAD RELEASE
  task automatic run_release();
    longint detect, recover, skip_from, skip_to;
    int beyond, rises_in_skip, frames_in_skip, low_cycles, other_cycles;
    bit status_seen, watching;
    logic [31:0] status, events;
    int events_before;
    real low, high;
    read_reg(KVR_REG_EVENTS, events);
    events_before = events[15:8];
    vout_max = 0.0;
    u_plant.set_load_current(0.0);
    detect = -1;
    recover = -1;
    beyond = 0;
    status_seen = 1'b0;
    watching = 1'b1;
    fork
      while (watching) begin
        read_reg(KVR_REG_STATUS, status);
        if (status[13]) status_seen = 1'b1;
      end
      begin
        while ((detect < 0 || recover < 0) && cycle < sync_rises[$] + 100000) begin
          @(negedge clk);
          if (verr_valid) begin
            if (detect < 0) begin
              beyond = (verr < -RELEASE_WINDOW) ? beyond + 1 : 0;
              if (beyond == 2) detect = cycle + 1;
            end else if (recover < 0 && verr >= -RELEASE_WINDOW) begin
              recover = cycle + 1;
            end
          end
        end
        watching = 1'b0;
      end
    join
    check(detect >= 0 && recover >= 0, "release_seen_by_testbench", $sformatf(
          "detect %0d, back in window %0d", detect, recover));
    skip_from = detect + LATENCY_LIMIT;
    skip_to = recover;
    rises_in_skip = 0;
    frames_in_skip = 0;
    foreach (turn_ons[i]) if (turn_ons[i] > skip_from && turn_ons[i] <= skip_to) rises_in_skip++;
    foreach (sync_rises[i])
      if (sync_rises[i] > skip_from && sync_rises[i] <= skip_to) frames_in_skip++;
    report("release_skip_cycles", skip_to - skip_from);
    report("release_frames_skipped", frames_in_skip);
    check(
        rises_in_skip == 0, "release_pulses_skipped", $sformatf(
        "%0d turn-ons in %0d frames while beyond the release window", rises_in_skip, frames_in_skip
        ));
    check(frames_in_skip >= 1, "release_long_enough", "at least one frame start inside the skip");
    check(status_seen, "release_status", "STATUS release skip seen");
    read_reg(KVR_REG_EVENTS, events);
    check(events[15:8] >= 8'(events_before + 1), "release_event_count", $sformatf(
          "EVENTS releases %0d, before %0d", events[15:8], events_before));
    report("release_vout_max_mv", vout_max * 1000.0);
    wait_cycles(60000);
    period_band(40, low, high);
    check(low >= VREF - BAND_V && high <= VREF + BAND_V, "regulation_band_after_release", $sformatf(
          "period averages %0.4f to %0.4f V at 10 A", low, high));
  endtask

  // RESET IN MID-TRAFFIC
  task automatic run_reset_mid();
    longint fall;
    logic [31:0] status;
    bit found;
    frame_t frame;

    // in the CLAIM frame
    fall = -1;
    while (fall < 0 && cycle < release_cycle + LISTEN_CYCLES + BACKOFF_MAX + 4000) begin
      @(negedge clk);
      if (data_line === 1'b0) fall = cycle;
    end
    check(fall >= 0, "reset_mid_frame_started", "CLAIM frame on DATA");
    wait_cycles(300 + $urandom_range(100));
    #($urandom_range(2000) / 1000.0);
    $display("reset in the CLAIM frame at cycle %0d", cycle);
    apply_reset(20, ACCESS_READ_HELD);
    read_reg(KVR_REG_STATUS, status);
    check(status[2:0] === KVR_ST_LISTEN, "reset_mid_listen", $sformatf("STATUS 0x%08h", status));
    configure();
    run_listen();
    run_contend();

    // in the ring token
    fall = -1;
    while (fall < 0 && cycle < claim_end + 8000) begin
      @(negedge clk);
      if (ring === 1'b0 && cycle > claim_end) fall = cycle;
    end
    wait_cycles(200);
    #($urandom_range(2000) / 1000.0);
    $display("reset in the ring token at cycle %0d", cycle);
    apply_reset(20, ACCESS_WRITE_HELD);
    read_reg(KVR_REG_STATUS, status);
    check(status[2:0] === KVR_ST_LISTEN, "reset_mid_ring_listen", $sformatf("STATUS 0x%08h", status
          ));
    configure();
    run_listen();
    run_contend();
    run_ring();

    // in the START frame, read in the first cycle out of reset
    run_charge();
    find_frame(KVR_FT_CHARGE, enum_end, 8000, frame, found);
    fall = -1;
    while (found && fall < 0 && cycle < frame.end_cycle + 60000) begin
      @(negedge clk);
      if (data_line === 1'b0 && cycle > frame.end_cycle) fall = cycle;
    end
    check(fall >= 0, "reset_mid_start_started", "START frame on DATA after CHARGE");
    wait_cycles(300 + $urandom_range(400));
    #($urandom_range(2000) / 1000.0);
    $display("reset in the START frame at cycle %0d", cycle);
    apply_reset(20, ACCESS_READ_FIRST);
    read_reg(KVR_REG_STATUS, status);
    check(status[2:0] === KVR_ST_LISTEN, "reset_mid_start_listen", $sformatf("STATUS 0x%08h", status
          ));
    discharge_output();
    configure();
    reach_regulation();

    // in a SYNC pulse, write in the first cycle out of reset
    fall = sync_rises.size();
    while (sync_rises.size() == fall) @(negedge clk);
    wait_cycles(2 + $urandom_range(10));
    #($urandom_range(2000) / 1000.0);
    $display("reset in a SYNC pulse at cycle %0d, %0d cycles after its start", cycle,
             cycle - sync_rises[$]);
    apply_reset(20, ACCESS_WRITE_FIRST);
    read_reg(KVR_REG_STATUS, status);
    check(status[2:0] === KVR_ST_LISTEN, "reset_mid_sync_listen", $sformatf("STATUS 0x%08h", status
          ));
    discharge_output();
    configure();
    reach_regulation();
    run_regulation();
  endtask

  // DIRECTED SCENARIOS
  localparam int OC_LIMIT = KVR_PROT_RESET[9:0];
  localparam int OC_COUNT = KVR_PROT_COUNT_RESET[3:0];
  localparam int UV_COUNT = KVR_PROT_COUNT_RESET[15:8];
  localparam int UV_LIMIT_TEST = 20;
  localparam int FRAME_CYCLES = 532;

  task automatic reach_regulation();
    run_listen();
    run_contend();
    run_ring();
    run_charge();
    run_start();
    run_sync();
    run_softstart();
    u_plant.connect_load(LOAD_OHM);
    wait_cycles(20000);
  endtask

  task automatic write_min_time(input int min_on, input int min_off);
    write_reg(KVR_REG_MIN_TIME, (min_off << 8) | min_on);
    min_time_value = 16'((min_off << 8) | min_on);
  endtask

  task automatic wait_turn_off(output longint at, output bit found);
    int count_before;
    longint wait_from;
    count_before = turn_offs.size();
    wait_from = cycle;
    while (turn_offs.size() == count_before && cycle < wait_from + 4 * FRAME_CYCLES) @(negedge clk);
    found = turn_offs.size() != count_before;
    at = found ? turn_offs[$] : -1;
  endtask

  task automatic wait_turn_on(output longint at, output bit found);
    int count_before;
    longint wait_from;
    count_before = turn_ons.size();
    wait_from = cycle;
    while (turn_ons.size() == count_before && cycle < wait_from + 4 * FRAME_CYCLES) @(negedge clk);
    found = turn_ons.size() != count_before;
    at = found ? turn_ons[$] : -1;
  endtask

  // Counts the cycles in a window in which phase 0 is not at the given code.
  task automatic count_other(input logic [1:0] code, input int cycles, output int other);
    other = 0;
    repeat (cycles) begin
      @(negedge clk);
      if (pwm[1:0] !== code) other++;
    end
  endtask

  task automatic read_fault(output logic [31:0] fault);
    read_reg(KVR_REG_FAULT, fault);
  endtask

  // REMOTE ALERT
  // The testbench stands for the detecting die. It pulls ALERT at a falling
  // edge, half a cycle after that die's ALERT flop would, and the detection
  // is counted one edge before the pull, so the figure errs high. The pull
  // comes 0 to 14 cycles after a turn-off, so the first trials also ask for
  // all-on inside the minimum off time.
  task automatic run_remote_alert(input int min_off);
    int worst, shortest_off, trials, own_pulls;
    longint off_at, detect, high_at;
    bit found;
    worst = 0;
    shortest_off = 1000;
    trials = 0;
    own_pulls = 0;
    for (int k = 0; k <= 14; k++) begin
      wait_turn_off(off_at, found);
      if (!found) break;
      while (cycle < off_at + k) @(negedge clk);
      tb_alert_pull = 1'b1;
      detect = cycle - 1;
      high_at = -1;
      while (high_at < 0 && cycle < detect + 200) begin
        @(negedge clk);
        if (pwm[1:0] == KVR_PWM_HIGH) high_at = cycle;
        if (alert_pull === 1'b1) own_pulls++;
      end
      repeat (30) begin
        @(negedge clk);
        if (alert_pull === 1'b1) own_pulls++;
      end
      tb_alert_pull = 1'b0;
      if (high_at >= 0) begin
        trials++;
        if (high_at - detect > worst) worst = int'(high_at - detect);
        if (high_at - off_at < shortest_off) shortest_off = int'(high_at - off_at);
        $display("remote ALERT %0d cycles after turn-off: high side on %0d cycles after detection",
                 k, high_at - detect);
      end
      wait_cycles(3 * FRAME_CYCLES);
    end
    check(trials == 15, $sformatf("remote_alert_trials_off%0d", min_off), $sformatf(
          "%0d of 15 pulls turned the high side on", trials));
    check(own_pulls == 0, $sformatf("remote_alert_no_own_pull_off%0d", min_off), $sformatf(
          "%0d cycles of own ALERT pull", own_pulls));
    check(shortest_off >= min_off, $sformatf("remote_alert_min_off%0d", min_off), $sformatf(
          "shortest off time before all-on %0d cycles", shortest_off));
    report($sformatf("remote_alert_shortest_off_cycles_off%0d", min_off), shortest_off);
    measure($sformatf("remote_alert_to_high_side_cycles_off%0d", min_off), worst, STEP_LIMIT);
  endtask

  // CUT INSIDE THE MINIMUM ON TIME
  // A deep negative sample is placed so that its edge 6 falls in the first
  // cycles of a pulse. Frames come in groups of four that span 2125 cycles.
  task automatic run_min_on_cut(input int min_on);
    int done, bad;
    longint last_sample, next_rise, edge0, rise, fall;
    bit found;
    done = 0;
    bad  = 0;
    for (int tries = 0; tries < 60 && done < 3; tries++) begin
      last_sample = -1;
      while (last_sample < 0) begin
        @(negedge clk);
        if (verr_valid) last_sample = cycle + 1;
      end
      next_rise = sync_rises[$-3] + 2125;
      while (next_rise < cycle + 20) next_rise += 531;
      edge0 = last_sample;
      while (edge0 < next_rise - 5) edge0 += 16;
      if (edge0 > next_rise + 1 || sync_rises.size() < 4) begin
        wait_cycles(FRAME_CYCLES);
        continue;
      end
      while (cycle + 1 < edge0 - 16) @(negedge clk);
      fork
        u_adc.inject(-9'sd100);
      join_none
      wait_turn_on(rise, found);
      fall = -1;
      while (found && fall < 0 && cycle < rise + 200) begin
        @(negedge clk);
        if (pwm[1:0] != KVR_PWM_HIGH) fall = cycle;
      end
      wait (u_adc.inject_served == u_adc.inject_requests);
      if (found && fall >= 0) begin
        done++;
        $display("cut sample edge %0d, pulse %0d to %0d", edge0, rise, fall);
        if (fall - rise != min_on) bad++;
        report($sformatf("cut_inside_min_on_pulse_cycles_on%0d", min_on), fall - rise);
      end
      wait_cycles(4 * FRAME_CYCLES);
    end
    check(done == 3 && bad == 0, $sformatf("cut_inside_min_on_%0d", min_on), $sformatf(
          "%0d pulses cut, %0d not exactly %0d cycles", done, bad, min_on));
  endtask

  // OC CUT MODEL
  // One phase's cut, stepped once a cycle at the falling edge. A cut that
  // rises in the off-time waits for the next on-time and falls after it.
  typedef struct {
    bit active;
    bit on_time;  // the high side has been on since the cut rose
  } oc_cut_t;

  function automatic bit oc_event(input logic valid, input logic [9:0] code, input int limit);
    return valid === 1'b1 && code > limit && code != 10'd1023;
  endfunction

  // Returns 1 in the cycle whose event raises the cut
  function automatic bit oc_cut_step(inout oc_cut_t cut, input bit high, input bit valid,
                                     input bit oc);
    // An event in the cycle after the on-time keeps the cut high for the
    // next on-time, so the cut does not fall and rise again.
    if (cut.active && cut.on_time && !high) begin
      if (oc) begin
        cut.on_time = 1'b0;
        return 1'b0;
      end
      cut.active = 1'b0;
    end
    if (cut.active && high) cut.on_time = 1'b1;
    if (valid && !oc && cut.active && !cut.on_time) cut.active = 1'b0;
    if (oc && !cut.active) begin
      cut.active  = 1'b1;
      cut.on_time = high;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // OVERCURRENT
  // Every sample above the limit is an event. An event in an on-time ends
  // it two cycles later, or at the minimum on time if that is later, and an
  // event in the off-time ends the next on-time at the minimum on time,
  // under all-on as under switching. The latch comes in the cycle after the
  // frame start that closes the count of frames in a row with an event.
  task automatic run_overcurrent(input int count = OC_COUNT);
    int run_frames, events, frame_count, late_cuts, worst_late, waiting_pulses, waiting_bad;
    int hold_bad, all_on_cuts, all_on_run;
    bit high, oc, held, forced, waited, all_on;
    longint expected_latch, tristate_at, tristate_by, pending_low, frame_seen, rise, first_event;
    longint event_cycles[$];
    logic [1:0] pin_before;
    logic [31:0] fault;
    oc_cut_t cut;
    rise = -1;
    pin_before = pwm[1:0];
    monitor_enable = 1'b0;
    wait_cycles(8);
    forced_code[0] = OC_LIMIT + 20;
    run_frames = 0;
    events = 0;
    frame_count = 0;
    expected_latch = -1;
    tristate_at = -1;
    tristate_by = -1;
    all_on_run = 0;
    pending_low = -1;
    first_event = -1;
    late_cuts = 0;
    worst_late = 0;
    waiting_pulses = 0;
    waiting_bad = 0;
    hold_bad = 0;
    all_on_cuts = 0;
    held = 1'b0;
    forced = 1'b0;
    waited = 1'b0;
    cut = '{default: 1'b0};
    frame_seen = sync_rises.size();
    while (tristate_at < 0 && cycle < release_cycle + 2000000) begin
      @(negedge clk);
      high = (pwm[1:0] == KVR_PWM_HIGH);
      oc = oc_event(isense_valid[0], isense[9:0], OC_LIMIT);
      all_on = (alert_pull === 1'b1 || alert_line === 1'b0);
      all_on_run = all_on ? all_on_run + 1 : 0;
      if (all_on_run == 0) held = 1'b0;

      // frame count, an event in the frame start cycle is the new frame's
      if (sync_rises.size() != frame_seen) begin
        longint start, closing;
        bit had_event;
        frame_seen = sync_rises.size();
        frame_count++;
        start = sync_rises[$] - 1;
        closing = (sync_rises.size() > 1) ? sync_rises[$-1] - 1 : start;
        had_event = 1'b0;
        foreach (event_cycles[i])
          if (event_cycles[i] >= closing && event_cycles[i] < start) had_event = 1'b1;
        run_frames = had_event ? run_frames + 1 : 0;
        if (run_frames >= ((count == 0) ? 1 : count) && expected_latch < 0) begin
          expected_latch = start;
          $display("OC count reaches %0d at the frame start in cycle %0d", count, start);
        end
        held = 1'b0;
      end

      // pulse start, cut at the minimum on time if a cut waits
      if (high && pin_before != KVR_PWM_HIGH) begin
        rise = cycle;
        forced = all_on;
        if (held && forced) begin
          hold_bad++;
          $display("OC phase high again at %0d under all-on, before the frame start after a cut",
                   cycle);
        end
        held = 1'b0;
        waited = cut.active && !cut.on_time;
        if (waited) begin
          waiting_pulses++;
          pending_low = rise + min_time_value[7:0];
          if (forced) all_on_cuts++;
          $display("OC cut waiting at the pulse from %0d%s", rise, forced ? ", all-on" : "");
        end
      end

      // pulse end, a pulse that the latched fault tri-states is not a cut
      if (!high && pin_before == KVR_PWM_HIGH) begin
        if (pending_low >= 0 && pwm[1:0] == KVR_PWM_LOW) begin
          if (cycle - pending_low > worst_late) worst_late = int'(cycle - pending_low);
          if (cycle != pending_low) begin
            late_cuts++;
            $display("OC pulse from %0d ended at %0d, expected %0d", rise, cycle, pending_low);
          end
          // Force on follows ALERT through the synchronizer, so a hold is due
          // only after a few cycles of all-on at the fall.
          held = (all_on_run > 3);
        end
        if (waited && pwm[1:0] == KVR_PWM_LOW && cycle - rise != min_time_value[7:0]) waiting_bad++;
        pending_low = -1;
      end
      if (high && pending_low >= 0 && cycle > pending_low + 200) begin
        late_cuts++;
        worst_late = 200;
        $display("OC pulse from %0d not ended 200 cycles after %0d", rise, pending_low);
        pending_low = -1;
      end

      // events, in the on-time and in the off-time
      if (oc) begin
        events++;
        event_cycles.push_back(cycle);
        if (first_event < 0) first_event = cycle;
        $display("OC event in cycle %0d, %s%s", cycle, high ? $sformatf("pulse from %0d", rise) :
                                                                   "off-time",
                 all_on ? ", all-on" : "");
        if (high && pending_low < 0) begin
          pending_low = (cycle + 2 > rise + min_time_value[7:0]) ? cycle + 2 :
              rise + min_time_value[7:0];
          if (forced) all_on_cuts++;
        end
      end
      void'(oc_cut_step(cut, high, isense_valid[0] === 1'b1, oc));
      if (pwm[1:0] == KVR_PWM_TRI) begin
        tristate_at = cycle;
        if (pin_before == KVR_PWM_HIGH) tristate_by = rise + min_time_value[7:0];
      end
      pin_before = pwm[1:0];
      if (frame_count > 60) break;
    end
    check(tristate_at >= 0, "oc_phase_tristate", $sformatf(
          "%0d events over %0d frames", events, frame_count));
    if (tristate_by < expected_latch + 8) tristate_by = expected_latch + 8;
    check(
        expected_latch >= 0 && tristate_at > expected_latch && tristate_at <= tristate_by,
        "oc_latch_after_count", $sformatf(
        "tri-state at %0d, due by %0d, %0d frames in a row with an event closed by the frame start at %0d",
        tristate_at,
        tristate_by,
        count,
        expected_latch
        ));
    if (expected_latch >= 0 && tristate_at >= 0)
      report("oc_latch_to_tristate_cycles", tristate_at - expected_latch);
    if (first_event >= 0) report("oc_first_event_cycle", first_event);
    check(late_cuts == 0, "oc_pulse_cut", $sformatf(
          "%0d pulses not ended at the expected edge, worst by %0d", late_cuts, worst_late));
    measure("oc_cut_late_cycles", worst_late, 0);
    check(waiting_pulses > 0 && waiting_bad == 0, "oc_off_time_cut", $sformatf(
          "%0d pulses with a cut from the off-time, %0d not exactly the minimum on time",
          waiting_pulses,
          waiting_bad
          ));
    report("oc_all_on_cuts", all_on_cuts);
    check(hold_bad == 0, "oc_held_to_frame_start", $sformatf(
          "%0d turn-ons under all-on before the frame start that follows a cut", hold_bad));
    read_fault(fault);
    check(fault[3:0] == 4'b0001, "oc_fault_bit", $sformatf("FAULT 0x%08h", fault));
    forced_code[0] = -1;
    write_reg(KVR_REG_FAULT, 32'h1, 1'b0);
    wait_cycles(4);
    read_fault(fault);
    check(fault[3:0] == 4'b0000, "oc_fault_cleared", $sformatf("FAULT 0x%08h", fault));
  endtask

  // OVERVOLTAGE AND THE FAULT FRAME
  task automatic run_overvoltage();
    longint rise, edge0, expected_low, low_at, since;
    bit found;
    int other, resumed;
    logic [31:0] fault, stack;
    frame_t frame;
    monitor_enable = 1'b0;
    read_reg(KVR_REG_STACK, stack);

    // local OV in the middle of a pulse
    wait_turn_on(rise, found);
    fork
      u_adc.inject(-9'sd200);
    join_none
    edge0 = -1;
    while (edge0 < 0 && cycle < rise + 100) begin
      @(negedge clk);
      if (verr_valid && u_adc.injected) edge0 = cycle + 1;
    end
    expected_low = (edge0 + 2 > rise + min_time_value[7:0]) ? edge0 + 2 :
        rise + min_time_value[7:0];
    low_at = -1;
    while (low_at < 0 && cycle < edge0 + 100) begin
      @(negedge clk);
      if (cycle >= edge0 && pwm[1:0] == KVR_PWM_LOW) low_at = cycle;
    end
    check(low_at >= 0, "ov_force_low", "phase 0 low side on");
    measure("ov_sample_to_low_cycles", low_at - edge0, expected_low - edge0);
    count_other(KVR_PWM_LOW, 3 * FRAME_CYCLES, other);
    check(other == 0, "ov_held_low", $sformatf("%0d cycles not low side on", other));
    find_frame(KVR_FT_FAULT, edge0, 4000, frame, found);
    check(
        found && frame.crc_ok && frame.payload[23:20] == 4'd1 && frame.id[7:5] == 3'd0 &&
              frame.id[4:0] == stack[14:10],
        "ov_fault_frame", found ? $sformatf(
        "id 0x%02h payload 0x%06h, epoch %0d", frame.id, frame.payload, stack[14:10]) : "none");
    read_fault(fault);
    check(fault[6:0] == 7'h10, "ov_fault_bits", $sformatf(
          "FAULT 0x%08h, own frame not remote", fault));
    write_reg(KVR_REG_FAULT, 32'h10, 1'b0);
    wait_cycles(4);
    read_fault(fault);
    check(fault[6:0] == 7'h00, "ov_fault_cleared", $sformatf("FAULT 0x%08h", fault));
    resumed = turn_ons.size();
    wait_cycles(4 * FRAME_CYCLES);
    check(turn_ons.size() > resumed, "ov_pulses_resume", $sformatf(
          "%0d turn-ons after the clear", turn_ons.size() - resumed));
    wait_cycles(20000);

    // FAULT frame of another die
    since = -1;
    while (since < 0) begin
      int quiet;
      quiet = 0;
      while (quiet < 4 * 24) begin
        @(posedge clk);
        quiet = (data_line === 1'b1) ? quiet + 1 : 0;
      end
      since = cycle;
    end
    u_encoder.send(KVR_FT_FAULT, {3'd1, stack[14:10]}, 24'h100000, int'(bit_cycles));
    find_frame(KVR_FT_FAULT, since, 4000, frame, found);
    check(found && frame.crc_ok && frame.id[7:5] == 3'd1, "remote_fault_frame_sent",
          found ? $sformatf("id 0x%02h payload 0x%06h", frame.id, frame.payload) : "none");
    resumed = turn_ons.size();
    count_other(KVR_PWM_LOW, 3 * FRAME_CYCLES, other);
    check(other == 0 && turn_ons.size() == resumed, "remote_fault_low", $sformatf(
          "%0d cycles not low side on in three frames after the frame", other));
    read_fault(fault);
    check(fault[6:0] == 7'h40, "remote_fault_bit", $sformatf("FAULT 0x%08h", fault));
    write_reg(KVR_REG_FAULT, 32'h40, 1'b0);
    wait_cycles(4);
    read_fault(fault);
    check(fault[6:0] == 7'h00, "remote_fault_cleared", $sformatf("FAULT 0x%08h", fault));
    monitor_enable = 1'b1;
    resumed = turn_ons.size();
    wait_cycles(4 * FRAME_CYCLES);
    check(turn_ons.size() > resumed, "remote_fault_pulses_resume", $sformatf(
          "%0d turn-ons after the clear", turn_ons.size() - resumed));
  endtask

  // UNDERVOLTAGE
  // The UV limit is lowered so that the samples that count do not fire the
  // load-step detector and do not wind the loop far.
  task automatic run_undervoltage(input int count = UV_COUNT);
    longint edge_last, tri_at;
    int other;
    logic [31:0] fault;
    monitor_enable = 1'b0;
    write_reg(KVR_REG_STEP_WINDOW, (RELEASE_WINDOW << 16) | 40);
    write_reg(KVR_REG_PROT, (UV_LIMIT_TEST << 23) | (KVR_PROT_RESET & 32'h007f_ffff));
    wait_cycles(64);

    // one short of the count, then a sample at the limit
    for (int n = 0; n < count - 1; n++) u_adc.inject(9'(UV_LIMIT_TEST + 5));
    u_adc.inject(9'(UV_LIMIT_TEST));
    count_other(KVR_PWM_TRI, 64, other);
    check(other == 64, "uv_not_latched_short", "no tri-state after a run one short of the count");
    read_fault(fault);
    check(fault[5] == 1'b0, "uv_bit_clear_short", $sformatf("FAULT 0x%08h", fault));

    for (int n = 0; n < count; n++) u_adc.inject(9'(UV_LIMIT_TEST + 5));
    edge_last = -1;
    while (edge_last < 0) begin
      @(negedge clk);
      if (verr_valid && u_adc.injected) edge_last = cycle + 1;
    end
    tri_at = -1;
    while (tri_at < 0 && cycle < edge_last + 100) begin
      @(negedge clk);
      if (pwm[1:0] == KVR_PWM_TRI) tri_at = cycle;
    end
    check(tri_at >= 0, "uv_tristate", "die tri-stated after the count");
    report("uv_sample_to_tristate_cycles", tri_at - edge_last);
    count_other(KVR_PWM_TRI, 2 * FRAME_CYCLES, other);
    check(other == 0, "uv_held_tristate", $sformatf("%0d cycles not tri-state", other));
    read_fault(fault);
    check(fault[6:0] == 7'h20, "uv_fault_bit", $sformatf("FAULT 0x%08h", fault));
    write_reg(KVR_REG_PROT, KVR_PROT_RESET);
    write_reg(KVR_REG_FAULT, 32'h20, 1'b0);
    wait_cycles(4);
    read_fault(fault);
    check(fault[6:0] == 7'h00, "uv_fault_cleared", $sformatf("FAULT 0x%08h", fault));
  endtask

  // RESET IN CHARGE AND IN REGULATION
  // The plant is not reset with the die, so its output is drained while the
  // die listens, to give the charge-time measurement an empty capacitor.
  task automatic discharge_output();
    u_plant.connect_load(0.01);
    wait_cycles(20000);
    u_plant.disconnect_load();
  endtask

  task automatic run_reset_charge_regulation();
    longint rise;
    bit found;
    logic [31:0] status;
    run_listen();
    run_contend();
    run_ring();
    wait_turn_on(rise, found);
    check(found, "reset_charge_pulse", "charge pulse before the reset");
    wait_cycles(100 + $urandom_range(200));
    #($urandom_range(2000) / 1000.0);
    $display("reset in charge at cycle %0d", cycle);
    apply_reset(20, ACCESS_WRITE_HELD);
    read_reg(KVR_REG_STATUS, status);
    check(status[2:0] === KVR_ST_LISTEN, "reset_charge_listen", $sformatf("STATUS 0x%08h", status));
    discharge_output();
    configure();
    reach_regulation();

    wait_turn_on(rise, found);
    wait_cycles(3);
    #($urandom_range(2000) / 1000.0);
    $display("reset in regulation at cycle %0d, %0d cycles into a pulse", cycle, cycle - rise);
    apply_reset(20, ACCESS_READ_HELD);
    read_reg(KVR_REG_STATUS, status);
    check(status[2:0] === KVR_ST_LISTEN, "reset_regulation_listen", $sformatf(
          "STATUS 0x%08h", status));
    discharge_output();
    configure();
    reach_regulation();
    run_regulation();
  endtask


  // ALL STAGES FITTED
  // Charge times come from the CHARGE frames on DATA, and the expected slots
  // come from the ordering search of the stack model on that table.
  localparam logic [17:0] CHARGE_ABSENT = 18'h3ffff;
  localparam int ABSENT_PHASE = 2;
  localparam int RIPPLE_DUTY = kvr_stack_tlm::DUTY_NOMINAL;  // kvr_top ties ripple_duty_i to 15
  localparam int OC_PHASE = (P > 1) ? 1 : 0;

  int absent_at_charge = -1;  // stage taken away after the ring, -1 for none
  logic [17:0] charge_table[$];  // by global phase
  int model_slot[P];
  bit model_valid[P];
  logic [17:0] periods_in_use[$];

  task automatic run_charge_table();
    frame_t frame;
    bit found;
    longint limit;
    logic [17:0] charge_time;
    int present;
    int phase_times[kvr_stack_tlm::TLM_PHASES];
    int searched[kvr_stack_tlm::TLM_PHASES];
    int paired[kvr_stack_tlm::TLM_PHASES];
    charge_table.delete();
    for (int g = 0; g < live_count; g++) begin
      found = 1'b0;
      limit = cycle + 400000;
      while (!found && cycle < limit) begin
        foreach (data_frames[i])
        if (!found && data_frames[i].start_cycle >= enum_end &&
              (data_frames[i].ftype == KVR_FT_CHARGE || data_frames[i].ftype == KVR_FT_SKIP) &&
              data_frames[i].payload[23:19] == 5'(g)) begin
          frame = data_frames[i];
          found = 1'b1;
        end
        if (!found) @(posedge clk);
      end
      charge_time = !found ? CHARGE_ABSENT : (frame.ftype == KVR_FT_SKIP) ? CHARGE_ABSENT :
          frame.payload[18:1];
      check(found && frame.crc_ok && frame.ftype == KVR_FT_CHARGE, $sformatf("charge_frame_g%0d", g
            ), found ? $sformatf("type %0d payload 0x%06h", frame.ftype, frame.payload) : "none");
      if (g == absent_at_charge)
        check(charge_time == CHARGE_ABSENT, $sformatf("charge_absent_g%0d", g), $sformatf(
              "time 0x%05h for the stage taken away", charge_time));
      else
        check(charge_time != CHARGE_ABSENT && charge_time > 0, $sformatf("charge_present_g%0d", g),
              $sformatf("time %0d", charge_time));
      charge_table.push_back(charge_time);
    end

    // ordering search
    present = 0;
    foreach (charge_table[g]) if (charge_table[g] != CHARGE_ABSENT) present++;
    for (int g = 0; g < kvr_stack_tlm::TLM_PHASES; g++)
      phase_times[g] = (g < live_count) ? int'(charge_table[g]) : kvr_stack_tlm::TLM_CHARGE_ABSENT;
    kvr_stack_tlm::search_slots(live_count, phase_times, RIPPLE_DUTY, 1'b0, searched);
    kvr_stack_tlm::search_slots(live_count, phase_times, RIPPLE_DUTY, 1'b1, paired);
    for (int n = 0; n < P; n++) begin
      model_valid[n] = (n < live_count) && (charge_table[n] != CHARGE_ABSENT);
      model_slot[n]  = model_valid[n] ? searched[n] : 0;
      $display("phase %0d: charge time 0x%05h, slot %0d%s", n,
               (n < live_count) ? charge_table[n] : CHARGE_ABSENT, model_slot[n],
               !model_valid[n] ? " (none)" : $sformatf(" (paired slot %0d)", paired[n]));
    end
    check(present == start_phases, "charge_present_count", $sformatf(
          "%0d present phases, %0d expected", present, start_phases));
  endtask

  // N, the permutation and the local charge times as the registers show them
  task automatic check_stack_registers();
    logic [31:0] stack, slots, local_charge;
    bit [31:0] used;
    int doubled, outside;
    read_reg(KVR_REG_STACK, stack);
    check(stack[3:0] == 4'd1 && stack[9:4] == 6'(start_phases) && stack[15] == 1'b1,
          "stack_after_start", $sformatf(
          "STACK 0x%08h: D %0d N %0d permutation valid %b, expected N %0d",
          stack,
          stack[3:0],
          stack[9:4],
          stack[15],
          start_phases
          ));
    read_reg(KVR_REG_SLOTS, slots);
    used = '0;
    doubled = 0;
    outside = 0;
    for (int n = 0; n < P; n++)
      if (model_valid[n]) begin
        int slot;
        slot = slots[8*n+:5];
        if (slot >= start_phases) outside++;
        else if (used[slot]) doubled++;
        else used[slot] = 1'b1;
        check(slot == model_slot[n], $sformatf("slot_phase%0d", n), $sformatf(
              "SLOTS gives %0d, the ordering search gives %0d", slot, model_slot[n]));
      end
    check(doubled == 0 && outside == 0 && used == (32'd1 << start_phases) - 1, "slots_bijection",
          $sformatf(
          "SLOTS 0x%08h: %0d doubled, %0d not below N = %0d", slots, doubled, outside, start_phases
          ));
    for (int n = 0; n < P && n < live_count; n++) begin
      read_reg(KVR_REG_LOCAL_CHARGE0 + 12'(4 * n), local_charge);
      check(local_charge[17:0] == charge_table[n], $sformatf("local_charge%0d", n), $sformatf(
            "LOCAL_CHARGE%0d 0x%05h, frame 0x%05h", n, local_charge[17:0], charge_table[n]));
    end
  endtask

  task automatic reach_regulation_all();
    periods_in_use.delete();
    periods_in_use.push_back(KVR_PERIOD_RESET[17:0]);
    run_listen();
    run_contend();
    run_ring();
    if (absent_at_charge >= 0) stage_absent[absent_at_charge] = 1'b1;
    run_charge();
    run_charge_table();
    run_start();
    if (absent_at_charge >= 0) absent_watch[absent_at_charge] = 1'b1;
    wait_cycles(200);
    check_stack_registers();
    run_sync();
    run_softstart();
    u_plant.connect_load(LOAD_OHM);
    wait_cycles(20000);
  endtask

  // SLOT TIMING
  // Each frame runs from one SYNC pull to the next, and its length tells
  // which of the written periods it used. A turn-on of phase n must come
  // slot * floor(T / N) counts after the pull (an extra count with dither),
  // or the minimum off time after that phase's last pulse if later.
  // Turn-ons under all-on are not slot turn-ons and are left out.
  function automatic logic [17:0] frame_period(input longint length);
    foreach (periods_in_use[i])
    if (length == periods_in_use[i][17:8] || length == periods_in_use[i][17:8] + 1)
      return periods_in_use[i];
    return '0;
  endfunction

  function automatic longint slot_offset(input int slot, input logic [17:0] period, input int n);
    longint length;
    length = longint'(period) / n;
    return (length * slot) >>> 8;
  endfunction

  task automatic check_slot_timing(input longint from, input longint to, input string name,
                                   input bit every_slot, input int min_checked);
    int checked, wrong, unslotted, all_on, doubled, empty, odd_frames, worst, frames;
    int first, last, tolerance;
    longint expected, error;
    logic [17:0] period;
    tolerance = (DITHER_BITS > 0) ? 1 : 0;
    checked = 0;
    wrong = 0;
    unslotted = 0;
    all_on = 0;
    doubled = 0;
    empty = 0;
    odd_frames = 0;
    worst = 0;
    frames = 0;
    first = -1;
    last = -1;
    foreach (sync_rises[k])
      if (sync_rises[k] >= from && k + 1 < sync_rises.size() && sync_rises[k+1] <= to) begin
        if (first < 0) first = k;
        last = k;
      end
    for (int k = first; k >= 0 && k <= last; k++) begin
      int per_slot [32];
      int per_phase[ P];
      int count;
      bit forced;
      frames++;
      period = frame_period(sync_rises[k+1] - sync_rises[k]);
      if (period == '0) begin
        odd_frames++;
        $display("%s: frame at %0d is %0d cycles, which fits no written period", name,
                 sync_rises[k], sync_rises[k+1] - sync_rises[k]);
        continue;
      end
      foreach (per_slot[s]) per_slot[s] = 0;
      foreach (per_phase[n]) per_phase[n] = 0;
      count  = 0;
      forced = 1'b0;
      foreach (phase_ons[i])
      if (phase_ons[i].at >= sync_rises[k] && phase_ons[i].at < sync_rises[k+1]) begin
        int n;
        n = phase_ons[i].phase;
        if (phase_ons[i].all_on) begin
          all_on++;
          forced = 1'b1;
          continue;
        end
        if (!model_valid[n]) begin
          unslotted++;
          $display("%s: phase %0d has no slot and turned on at %0d", name, n, phase_ons[i].at);
          continue;
        end
        count++;
        per_phase[n]++;
        per_slot[model_slot[n]]++;
        expected = sync_rises[k] + slot_offset(model_slot[n], period, start_phases);
        if (phase_ons[i].last_off + min_time_value[15:8] > expected)
          expected = phase_ons[i].last_off + min_time_value[15:8];
        error = phase_ons[i].at - expected;
        checked++;
        if (error < 0 || error > tolerance) begin
          wrong++;
          if (wrong <= 20)
            $display(
                "%s: phase %0d slot %0d turned on at %0d, %0d counts after the pull at %0d, expected %0d (period 0x%05h)",
                name,
                n,
                model_slot[n],
                phase_ons[i].at,
                phase_ons[i].at - sync_rises[k],
                sync_rises[k],
                expected - sync_rises[k],
                period
            );
        end
        if (error < 0) error = -error;
        if (error > worst) worst = int'(error);
      end
      foreach (per_phase[n]) if (per_phase[n] > 1) doubled++;
      for (int s = 0; s < start_phases; s++) begin
        if (per_slot[s] > 1) doubled++;
        if (every_slot && !forced && count > 0 && per_slot[s] == 0) begin
          empty++;
          $display("%s: slot %0d empty in the frame at %0d", name, s, sync_rises[k]);
        end
      end
    end
    report($sformatf("%s_slot_turn_ons", name), checked);
    report($sformatf("%s_all_on_turn_ons", name), all_on);
    measure($sformatf("%s_slot_error_counts", name), worst, tolerance);
    check(checked >= min_checked && wrong == 0 && unslotted == 0 && odd_frames == 0, $sformatf(
          "%s_slot_timing", name), $sformatf(
          "%0d turn-ons in %0d frames, %0d off their slot, %0d without a slot, %0d frames of no written period",
          checked,
          frames,
          wrong,
          unslotted,
          odd_frames
          ));
    check(doubled == 0 && empty == 0, $sformatf("%s_slots_filled", name), $sformatf(
          "%0d doubled, %0d empty slots over %0d frames", doubled, empty, frames));
  endtask

  // ABSENT PHASE
  task automatic run_absent_phase();
    longint from;
    int high_before;
    logic [P-1:0] all_on_high;
    bit stepping;
    from = cycle;
    wait_cycles(60 * FRAME_CYCLES);
    check_slot_timing(from, cycle, "absent_phase", 1'b1, 3 * 50);

    // load step with the absent phase left out of all-on
    high_before = absent_high;
    all_on_high = '0;
    stepping = 1'b1;
    fork
      while (stepping) begin
        @(negedge clk);
        if (alert_pull === 1'b1)
          for (int p = 0; p < P; p++) if (pwm[2*p+:2] == KVR_PWM_HIGH) all_on_high[p] = 1'b1;
      end
    join_none
    run_loadstep();
    stepping = 1'b0;
    check(absent_high == high_before && all_on_high == ~(P'(1) << ABSENT_PHASE),
          "absent_phase_all_on", $sformatf(
          "phases high under all-on %b, phase %0d high for %0d cycles in the load step",
          all_on_high,
          ABSENT_PHASE,
          absent_high - high_before
          ));
  endtask

  // PERIOD CHANGE
  // The period and the offsets computed from it take effect at one frame
  // start. The switch must come by the first frame start 29 or more cycles
  // after the write completes: the write reaches the unit a cycle later, an
  // idle unit arms the set within 26 cycles, and the set is applied at the
  // first frame start 2 or more cycles after that. Each write is placed to
  // complete 2 to 28 cycles before a frame start, where a new period could
  // meet the old offsets.
  task automatic run_period_change();
    logic [17:0] written[3] = '{KVR_PERIOD_MIN[17:0], KVR_PERIOD_MAX[17:0], KVR_PERIOD_RESET[17:0]};
    logic [17:0] old_period;
    longint from, write_at, deadline, switch_at;
    int late, early;
    from = cycle;
    wait_cycles(20 * FRAME_CYCLES);
    old_period = KVR_PERIOD_RESET[17:0];
    foreach (written[w]) begin
      int rises, lead;
      longint target;
      periods_in_use.push_back(written[w]);
      lead  = 2 + $urandom_range(26);
      rises = sync_rises.size();
      while (sync_rises.size() == rises) @(posedge clk);
      target = sync_rises[$] + old_period[17:8] - lead - 3;
      while (cycle < target) @(posedge clk);
      write_reg(KVR_REG_PERIOD, 32'(written[w]), 1'b0);
      write_at = cycle;
      $display("period 0x%05h written at %0d, aimed %0d cycles before a frame start", written[w],
               write_at, lead);
      wait_cycles(50 * (written[w][17:8] + 1));
      deadline = -1;
      switch_at = -1;
      late = 0;
      early = 0;
      foreach (sync_rises[k])
      if (k + 1 < sync_rises.size() && sync_rises[k] > write_at - 2 * 720 && sync_rises[k+1] < cycle) begin
        logic [17:0] period;
        period = frame_period(sync_rises[k+1] - sync_rises[k]);
        if (deadline < 0 && sync_rises[k] - 1 >= write_at + 29) deadline = sync_rises[k];
        if (switch_at < 0 && period == written[w]) switch_at = sync_rises[k];
        if (sync_rises[k] < write_at && period != old_period) early++;
        if (switch_at >= 0 && period != written[w]) late++;
      end
      $display("period 0x%05h written at %0d, first frame of it at %0d, deadline %0d", written[w],
               write_at, switch_at, deadline);
      check(switch_at >= 0 && deadline >= 0 && switch_at <= deadline && early == 0 && late == 0,
            $sformatf("period_switch_0x%05h", written[w]), $sformatf(
            "first frame at %0d, deadline %0d, %0d frames changed early, %0d frames back to the old period",
            switch_at,
            deadline,
            early,
            late
            ));
      old_period = written[w];
    end
    check_slot_timing(from, cycle, "period_change", 1'b0, 4 * 100);
  endtask

  // OVERCURRENT UNDER ALL-ON
  // In each load step the stage of one phase reports a code above the OC
  // limit until all-on ends, while the others report their real current.
  // Steps are repeated, at most ten, until three all-on high runs of that
  // phase have carried a cut, because all-on can be shorter than the sense
  // interval. An OC sample taken with the high side on must end that high
  // run at the edge two cycles after the sample, or at the minimum on time
  // if later, and one taken in the off-time must end the next high run at
  // the minimum on time, under all-on as under switching. The phase must
  // then stay off for the minimum off time. Under all-on it must also stay
  // off until the next frame start, while a phase whose all-on has ended can
  // take its switching pulse of that frame. After the last step the code
  // stays above the limit. The testbench counts frames with an event and
  // expects the latch at the frame start at which the count reaches OC_COUNT.
  localparam int OC_ROUNDS = 3;
  localparam int OC_ROUNDS_MAX = 10;

  task automatic run_overcurrent_all_on();
    longint detect, rise, fall, expected_off, latch_frame, tristate_at, first_set, last_clear;
    longint limit_all;
    longint high_at[P];
    int worst_high[P];
    longint events[$];
    int beyond, count, frames_seen, all_on_cuts, waiting_pulses, waiting_bad, late, worst_late;
    int min_off_bad, other_after, rounds, rounds_detected, all_on_cycles;
    int high_cuts;  // all-on high runs cut two cycles after their first event
    bit polling, stepping, step_armed, held, sync_before, waited, run_cut, high, oc;
    oc_cut_t cut;
    int hold_bad;
    logic [31:0] fault;
    logic [1:0] pin, pin_before;
    monitor_enable = 1'b0;
    foreach (worst_high[n]) worst_high[n] = -1;
    rise = -1;
    fall = -1;
    expected_off = -1;
    latch_frame = -1;
    tristate_at = -1;
    first_set = -1;
    last_clear = -1;
    count = 0;
    frames_seen = sync_rises.size();
    all_on_cuts = 0;
    high_cuts = 0;
    waiting_pulses = 0;
    waiting_bad = 0;
    waited = 1'b0;
    run_cut = 1'b0;
    cut = '{default: 1'b0};
    late = 0;
    worst_late = 0;
    min_off_bad = 0;
    rounds = 0;
    rounds_detected = 0;
    held = 1'b0;
    sync_before = 1'b1;
    hold_bad = 0;
    all_on_cycles = 0;
    polling = 1'b1;
    stepping = 1'b1;
    step_armed = 1'b0;
    pin_before = pwm[2*OC_PHASE+:2];
    limit_all = cycle + (OC_ROUNDS_MAX * 40 + 20) * FRAME_CYCLES;
    fork
      // FAULT poll
      while (polling) begin
        logic [31:0] value;
        read_reg(KVR_REG_FAULT, value);
        if (value[OC_PHASE] && first_set < 0) first_set = cycle;
        if (!value[OC_PHASE]) last_clear = cycle;
      end

      // load steps, each applied 16 to 44 cycles after a phase 0 turn-off
      begin
        forever begin
          int offs;
          longint limit;
          offs = turn_offs.size();
          while (turn_offs.size() == offs) @(posedge clk);
          wait_cycles(16 + (7 * rounds) % 29);
          u_plant.set_load_current(STEP_AMPS);
          step_armed = 1'b1;
          $display("OC round %0d: step at cycle %0d", rounds, cycle);
          limit = cycle + 4000;

          // Even rounds raise the code only once all-on has kept the phase on
          // for 4 cycles short of the minimum on time, so the first event
          // falls late enough in the forced high run to be cut two cycles
          // after its sample, instead of at the minimum on time.
          if (rounds % 2 == 0) begin
            while (!(alert_pull === 1'b1 && pwm[2*OC_PHASE+:2] == KVR_PWM_HIGH) && cycle < limit)
              @(negedge clk);
            wait_cycles(int'(min_time_value[7:0]) - 4);
          end
          forced_code[OC_PHASE] = OC_LIMIT + 1;
          while (alert_pull !== 1'b1 && cycle < limit) @(negedge clk);
          while (alert_pull === 1'b1 && cycle < limit) begin
            @(negedge clk);
            all_on_cycles++;
          end
          wait_cycles(64);
          rounds++;
          if (rounds >= OC_ROUNDS_MAX ||
              (rounds >= OC_ROUNDS && all_on_cuts >= OC_ROUNDS && high_cuts > 0))
            break;
          forced_code[OC_PHASE] = -1;
          u_plant.set_load_current(0.0);
          wait_cycles(30 * FRAME_CYCLES);
        end
        stepping = 1'b0;
      end

      begin
        while (cycle < limit_all && (stepping || latch_frame < 0 || cycle < latch_frame + 2 * FRAME_CYCLES)) begin
          @(negedge clk);
          pin = pwm[2*OC_PHASE+:2];
          high = (pin == KVR_PWM_HIGH);
          oc = oc_event(isense_valid[OC_PHASE], isense[10*OC_PHASE+:10], OC_LIMIT);

          // testbench detection of each step, and all-on of the other phases
          if (step_armed) begin
            step_armed = 1'b0;
            detect = -1;
            beyond = 0;
            foreach (high_at[n]) high_at[n] = -1;
          end
          if (detect < 0 && verr_valid) begin
            beyond = (verr > STEP_WINDOW) ? beyond + 1 : 0;
            if (beyond == 2) begin
              detect = cycle + 1;
              rounds_detected++;
            end
          end
          if (detect >= 0 && cycle >= detect)
            for (int n = 0; n < P; n++)
            if (high_at[n] < 0 && pwm[2*n+:2] == KVR_PWM_HIGH) begin
              high_at[n] = cycle;
              if (cycle - detect > worst_high[n]) worst_high[n] = int'(cycle - detect);
            end

          // frame count model, an event in the frame start cycle is the new frame's
          if (sync_rises.size() != frames_seen) begin
            longint start, closing;
            bit had_event;
            frames_seen = sync_rises.size();
            start = sync_rises[$] - 1;
            closing = (sync_rises.size() > 1) ? sync_rises[$-1] - 1 : start;
            had_event = 1'b0;
            foreach (events[i]) if (events[i] >= closing && events[i] < start) had_event = 1'b1;
            count = had_event ? count + 1 : 0;
            if (latch_frame < 0 && count >= ((OC_COUNT == 0) ? 1 : OC_COUNT)) begin
              latch_frame = start;
              count = 0;
              $display("OC count reaches %0d at the frame start in cycle %0d", OC_COUNT, start);
            end
          end

          // high runs of the phase in overcurrent
          if (sync_pull === 1'b1 && !sync_before) held = 1'b0;
          sync_before = (sync_pull === 1'b1);
          if (pin != KVR_PWM_HIGH && pin_before == KVR_PWM_HIGH) begin
            if (expected_off >= 0) held = 1'b1;
            if (expected_off >= 0 && cycle > expected_off) begin
              late++;
              if (cycle - expected_off > worst_late) worst_late = int'(cycle - expected_off);
              $display("OC high run from %0d ended at %0d, expected by %0d", rise, cycle,
                       expected_off);
            end
            if (waited && pin == KVR_PWM_LOW && cycle - rise != min_time_value[7:0]) begin
              waiting_bad++;
              $display("OC high run from %0d with a waiting cut ended at %0d", rise, cycle);
            end
            expected_off = -1;
            fall = cycle;
          end
          if (pin == KVR_PWM_HIGH && pin_before != KVR_PWM_HIGH) begin
            if (fall > rise && rise >= 0 && cycle - fall < min_time_value[15:8]) begin
              min_off_bad++;
              $display("OC phase high again at %0d, %0d cycles after %0d", cycle, cycle - fall,
                       fall);
            end
            if (held && alert_pull === 1'b1) begin
              hold_bad++;
              $display("OC phase high again at %0d, before the frame start after the cut at %0d",
                       cycle, fall);
            end
            held = 1'b0;
            rise = cycle;
            waited = cut.active && !cut.on_time;
            run_cut = waited;
            if (waited) begin
              waiting_pulses++;
              expected_off = rise + min_time_value[7:0];
              if (alert_pull === 1'b1) all_on_cuts++;
              $display("OC cut waiting at the high run from %0d%s", rise,
                       (alert_pull === 1'b1) ? ", all-on" : "");
            end
          end
          if (expected_off >= 0 && cycle > expected_off + 200) begin
            late++;
            worst_late = 200;
            $display("OC high run from %0d not ended 200 cycles after %0d", rise, expected_off);
            expected_off = -1;
          end
          pin_before = pin;

          // OC events, in the on-time and in the off-time
          if (oc) begin
            events.push_back(cycle);
            $display("OC event in cycle %0d, %s%s", cycle, high ? $sformatf("high from %0d", rise) :
                                                                 "off-time",
                     (alert_pull === 1'b1) ? ", all-on" : "");
            if (high && expected_off < 0)
              expected_off = (cycle + 2 > rise + min_time_value[7:0]) ? cycle + 2 :
                  rise + min_time_value[7:0];
            if (high && !run_cut && alert_pull === 1'b1) begin
              all_on_cuts++;
              if (cycle + 2 >= rise + min_time_value[7:0]) high_cuts++;
            end
            if (high) run_cut = 1'b1;
          end
          void'(oc_cut_step(cut, high, isense_valid[OC_PHASE] === 1'b1, oc));
          if (latch_frame >= 0 && tristate_at < 0 && cycle > latch_frame && pin == KVR_PWM_TRI)
            tristate_at = cycle;
        end
        polling = 1'b0;
      end
    join

    check(rounds_detected == rounds, "oc_steps_detected_by_testbench", $sformatf(
          "%0d of %0d steps seen as two samples beyond the step window", rounds_detected, rounds));
    for (int n = 0; n < P; n++)
      if (n != OC_PHASE) begin
        check(worst_high[n] >= 0, $sformatf("oc_step_high_side_phase%0d", n),
              "high side on after every step");
        measure($sformatf("loadstep_to_high_side_cycles_phase%0d", n), worst_high[n], STEP_LIMIT);
      end
    report("oc_all_on_cycles", all_on_cycles);
    report("oc_all_on_cuts", all_on_cuts);
    report("oc_events", events.size());
    check(all_on_cuts >= OC_ROUNDS, "oc_cuts_under_all_on", $sformatf(
          "%0d all-on high runs with a cut in %0d steps, at least %0d needed",
          all_on_cuts,
          rounds,
          OC_ROUNDS
          ));
    report("oc_all_on_high_cuts", high_cuts);
    check(high_cuts > 0, "oc_all_on_high_event", $sformatf(
          "%0d all-on high runs cut two cycles after their first event, in %0d steps",
          high_cuts,
          rounds
          ));
    check(late == 0, "oc_cut_all_on", $sformatf(
          "%0d high runs not ended by the expected edge, worst by %0d", late, worst_late));
    measure("oc_all_on_cut_late_cycles", worst_late, 0);
    check(waiting_pulses > 0 && waiting_bad == 0, "oc_off_time_cut", $sformatf(
          "%0d high runs with a cut from the off-time, %0d not exactly the minimum on time",
          waiting_pulses,
          waiting_bad
          ));
    check(min_off_bad == 0, "oc_min_off_after_cut", $sformatf(
          "%0d turn-ons inside the minimum off time after a cut", min_off_bad));
    check(hold_bad == 0, "oc_held_to_frame_start", $sformatf(
          "%0d turn-ons under all-on before the frame start that follows a cut", hold_bad));

    // latch at the predicted frame start, seen by the FAULT poll
    check(latch_frame >= 0, "oc_count_reached", $sformatf("%0d events", events.size()));
    if (latch_frame >= 0) begin
      check(
          first_set > latch_frame && first_set <= latch_frame + 8 && last_clear <= latch_frame + 3,
          "oc_latch_frame", $sformatf(
          "FAULT bit %0d first read set at %0d, last read clear at %0d, latch due in cycle %0d",
          OC_PHASE,
          first_set,
          last_clear,
          latch_frame + 1
          ));
      check(tristate_at > latch_frame, "oc_phase_dropped", $sformatf(
            "phase %0d tri-stated at %0d", OC_PHASE, tristate_at));
      if (tristate_at > latch_frame)
        report("oc_latch_to_tristate_cycles", tristate_at - latch_frame);
    end
    read_fault(fault);
    check(fault[6:0] == 7'(1 << OC_PHASE), "oc_fault_bits", $sformatf("FAULT 0x%08h", fault));
    other_after = turn_ons.size();
    wait_cycles(2 * FRAME_CYCLES);
    check(turn_ons.size() > other_after, "oc_others_switch", "phase 0 switches after the latch");
    forced_code[OC_PHASE] = -1;
    write_reg(KVR_REG_FAULT, 32'(1 << OC_PHASE), 1'b0);
    wait_cycles(4);
    read_fault(fault);
    check(fault[6:0] == 7'h00, "oc_fault_cleared", $sformatf("FAULT 0x%08h", fault));
  endtask

  // FAULTS IN START-UP
  // OC and OV act in every die state, and UV counts only in regulation.
  // Each OC sample with the high side on must end that high run two
  // cycles later, or at the minimum on time if that is later. A watch that
  // starts inside a pulse takes that pulse's rise from the pin monitor.
  // With off_time set, samples in the off-time count as events too, and the
  // next pulse must end at the minimum on time.
  task automatic watch_cuts(input int limit_code, input longint cycles, output int events,
                            output int late, output int worst, input bit off_time = 1'b0);
    longint rise, expected_off, limit;
    logic [1:0] pin_before;
    oc_cut_t cut;
    bit high, oc;
    events = 0;
    late = 0;
    worst = 0;
    rise = (pwm[1:0] == KVR_PWM_HIGH && turn_ons.size() > 0) ? turn_ons[$] : -1;
    expected_off = -1;
    cut = '{default: 1'b0};
    pin_before = pwm[1:0];
    limit = cycle + cycles;
    while (cycle < limit) begin
      @(negedge clk);
      high = (pwm[1:0] == KVR_PWM_HIGH);
      oc = oc_event(isense_valid[0], isense[9:0], limit_code);
      if (high && pin_before != KVR_PWM_HIGH) begin
        rise = cycle;
        if (off_time && cut.active && !cut.on_time) expected_off = rise + min_time_value[7:0];
      end
      if (!high && expected_off >= 0) begin
        if (cycle > expected_off) begin
          late++;
          if (cycle - expected_off > worst) worst = int'(cycle - expected_off);
          $display("OC high run from %0d ended at %0d, expected by %0d", rise, cycle, expected_off);
        end
        expected_off = -1;
      end
      if (expected_off >= 0 && cycle > expected_off + 200) begin
        late++;
        worst = 200;
        expected_off = -1;
      end
      if (oc && (high || off_time)) begin
        events++;
        if (high && expected_off < 0)
          expected_off = (cycle + 2 > rise + min_time_value[7:0]) ? cycle + 2 :
              rise + min_time_value[7:0];
      end
      void'(oc_cut_step(cut, high, isense_valid[0] === 1'b1, oc));
      pin_before = pwm[1:0];
    end
  endtask

  // The code is forced over the first two charge pulses only, which span
  // fewer than OC_COUNT frames, so no fault may latch and start-up goes on.
  task automatic run_oc_charge();
    longint rise, from;
    bit found;
    int events, late, worst, pulses;
    logic [31:0] fault;
    monitor_enable = 1'b0;
    run_listen();
    run_contend();
    run_ring();
    wait_turn_on(rise, found);
    check(found, "oc_charge_pulse", "charge pulse on phase 0");
    forced_code[0] = OC_LIMIT + 20;
    from = turn_ons.size();
    fork
      watch_cuts(OC_LIMIT, 3 * FRAME_CYCLES, events, late, worst);
    join_none
    while (turn_ons.size() < from + 1 && cycle < rise + 3 * FRAME_CYCLES) @(negedge clk);
    pulses = turn_ons.size() - from + 1;
    wait_cycles(40);
    forced_code[0] = -1;
    wait fork;
    report("oc_charge_events", events);
    check(events > 0 && late == 0, "oc_charge_cut", $sformatf(
          "%0d OC samples in %0d charge pulses, %0d high runs not ended by the expected edge, worst by %0d",
          events,
          pulses,
          late,
          worst
          ));
    read_fault(fault);
    check(fault[6:0] == 7'h00, "oc_charge_no_latch", $sformatf(
          "FAULT 0x%08h after OC samples in at most three frames", fault));
    run_start();
    run_sync();
    run_softstart();
    read_fault(fault);
    check(fault[6:0] == 7'h00, "oc_charge_startup_clean", $sformatf("FAULT 0x%08h", fault));
    monitor_enable = 1'b1;
    run_regulation();
  endtask

  task automatic run_ov_charge();
    longint rise, edge0, expected_low, low_at;
    bit found, reached;
    int other, resumed;
    logic [31:0] fault;
    frame_t frame;
    longint at;
    monitor_enable = 1'b0;
    run_listen();
    run_contend();
    run_ring();
    wait_turn_on(rise, found);
    check(found, "ov_charge_pulse", "charge pulse on phase 0");
    fork
      u_adc.inject(-9'sd200);
    join_none
    edge0 = -1;
    while (edge0 < 0 && cycle < rise + 100) begin
      @(negedge clk);
      if (verr_valid && u_adc.injected) edge0 = cycle + 1;
    end
    expected_low = (edge0 + 2 > rise + min_time_value[7:0]) ? edge0 + 2 :
        rise + min_time_value[7:0];
    low_at = -1;
    while (low_at < 0 && cycle < edge0 + 100) begin
      @(negedge clk);
      if (cycle >= edge0 && pwm[1:0] == KVR_PWM_LOW) low_at = cycle;
    end
    check(low_at >= 0, "ov_charge_force_low", "phase 0 low side on");
    measure("ov_charge_sample_to_low_cycles", low_at - edge0, expected_low - edge0);
    count_other(KVR_PWM_LOW, 3 * FRAME_CYCLES, other);
    check(other == 0, "ov_charge_held_low", $sformatf("%0d cycles not low side on", other));
    find_frame(KVR_FT_FAULT, edge0, 4000, frame, found);
    check(found && frame.crc_ok && frame.payload[23:20] == 4'd1 && frame.id == 8'h00,
          "ov_charge_fault_frame", found ? $sformatf(
          "id 0x%02h payload 0x%06h", frame.id, frame.payload) : "none");
    read_fault(fault);
    check(fault[6:0] == 7'h10, "ov_charge_fault_bits", $sformatf("FAULT 0x%08h", fault));
    write_reg(KVR_REG_FAULT, 32'h10, 1'b0);
    wait_cycles(4);
    read_fault(fault);
    check(fault[6:0] == 7'h00, "ov_charge_fault_cleared", $sformatf("FAULT 0x%08h", fault));

    // The injected sample is also below the charge threshold, so it may end
    // the phase's measurement. Start-up must go on once the fault is clear.
    wait_status(32'h0000_0007, 32'(KVR_ST_RUN), 200000, reached, at);
    check(reached, "ov_charge_run_reached", "the die reaches RUN after the cleared fault");
    if (!reached) return;
    wait_status(32'h0000_0800, 32'h0000_0800, 300000, reached, at);
    check(reached, "ov_charge_softstart_done", "soft-start ends after the cleared fault");
    monitor_enable = 1'b1;
    u_plant.connect_load(LOAD_OHM);
    run_regulation();
  endtask

  // The output is far below the reference through charging and soft-start,
  // which the UV rule must ignore. The testbench counts the longest run of
  // samples beyond the UV limit to show that the condition was there.
  task automatic run_uv_startup();
    int run, longest, uv_limit;
    bit watching;
    logic [31:0] fault, status;
    uv_limit = $signed(KVR_PROT_RESET[31:23]);
    run = 0;
    longest = 0;
    watching = 1'b1;
    fork
      while (watching) begin
        @(negedge clk);
        if (verr_valid) begin
          run = (verr > uv_limit) ? run + 1 : 0;
          if (run > longest) longest = run;
        end
      end
    join_none
    run_listen();
    run_contend();
    run_ring();
    run_charge();
    read_fault(fault);
    check(fault[6:0] == 7'h00, "uv_charge_no_latch", $sformatf(
          "FAULT 0x%08h after charging, longest run of %0d samples beyond the UV limit",
          fault,
          longest
          ));
    run_start();
    uv_limit = UV_LIMIT_TEST;
    write_reg(KVR_REG_PROT, (UV_LIMIT_TEST << 23) | (KVR_PROT_RESET & 32'h007f_ffff));
    longest = 0;
    run_sync();
    run_softstart();
    watching = 1'b0;
    read_fault(fault);
    read_reg(KVR_REG_STATUS, status);
    report("uv_softstart_longest_run", longest);
    check(fault[6:0] == 7'h00, "uv_softstart_no_latch", $sformatf(
          "FAULT 0x%08h after soft-start, longest run of %0d samples beyond the UV limit",
          fault,
          longest
          ));
    check(longest >= UV_COUNT, "uv_startup_condition", $sformatf(
          "%0d samples in a row beyond the UV limit %0d in soft-start, the count is %0d",
          longest,
          uv_limit,
          UV_COUNT
          ));
    write_reg(KVR_REG_PROT, KVR_PROT_RESET);
    u_plant.connect_load(LOAD_OHM);
    wait_cycles(20000);
    run_undervoltage();
  endtask

  // SETTINGS AT THE PINS
  int old_sync_width = KVR_LOCK_RESET[31:24];


  // SYNC_WIDTH is taken at the next frame start, so a write inside a pulse
  // leaves that pulse at the old width.
  task automatic run_sync_width(input int width);
    int rises, first, wrong, pulses;
    longint write_at;
    rises = sync_rises.size();
    while (sync_rises.size() == rises) @(posedge clk);
    wait_cycles(3);
    write_reg(KVR_REG_LOCK, (width << 24) | (KVR_LOCK_RESET & 32'h00ff_ffff), 1'b0);
    write_at = cycle;
    first = sync_rises.size() - 1;
    wait_cycles(5 * FRAME_CYCLES);
    wrong  = 0;
    pulses = 0;
    for (int i = first; i + 1 < sync_rises.size(); i++)
      foreach (sync_falls[j])
        if (sync_falls[j] > sync_rises[i] && sync_falls[j] < sync_rises[i+1]) begin
          int expected;
          expected = (sync_rises[i] <= write_at) ? old_sync_width : width;
          pulses++;
          if (sync_falls[j] - sync_rises[i] != expected) begin
            wrong++;
            $display("SYNC pulse at %0d is %0d cycles, expected %0d (write at %0d)", sync_rises[i],
                     sync_falls[j] - sync_rises[i], expected, write_at);
          end
        end
    check(pulses >= 4 && wrong == 0, $sformatf("sync_width_%0d", width), $sformatf(
          "%0d pulses after a write inside a pulse, %0d of the wrong width", pulses, wrong));
    old_sync_width = width;
  endtask

  // PROT.OC is taken at the next sample. The stage reports a code between
  // the new and the reset limit, so only samples after the write are OC.
  // Off-time samples count too, because a cut that waits through the
  // off-time holds the pulses at the minimum on time, and two frames of
  // such pulses need not hold a sample in an on-time.
  task automatic run_oc_limit();
    int events, late, worst, new_limit;
    logic [31:0] fault;
    monitor_enable = 1'b0;
    new_limit = OC_LIMIT - 200;
    forced_code[0] = OC_LIMIT - 100;
    watch_cuts(OC_LIMIT, 2 * FRAME_CYCLES, events, late, worst, 1'b1);
    check(events == 0, "oc_limit_none_before", $sformatf(
          "%0d OC samples at code %0d before the write", events, OC_LIMIT - 100));
    write_reg(KVR_REG_PROT, (KVR_PROT_RESET & 32'hffff_fc00) | 32'(new_limit), 1'b0);
    wait_cycles(1);
    watch_cuts(new_limit, 2 * FRAME_CYCLES, events, late, worst, 1'b1);
    forced_code[0] = -1;
    write_reg(KVR_REG_PROT, KVR_PROT_RESET);
    check(events > 0 && late == 0, "oc_limit_next_sample", $sformatf(
          "%0d OC samples against the new limit %0d, %0d high runs not ended by the expected edge, worst by %0d",
          events,
          new_limit,
          late,
          worst
          ));
    read_fault(fault);
    check(fault[6:1] == 6'h00, "oc_limit_fault_bits", $sformatf("FAULT 0x%08h", fault));
    write_reg(KVR_REG_FAULT, 32'h1, 1'b0);
    monitor_enable = 1'b1;
  endtask

  // CTRL
  // A die with ENABLE low stays in LISTEN and sends nothing. The phase
  // enables sampled at the token set the live phases, and the disabled
  // phases stay tri-stated.
  task automatic run_ctrl_enable();
    longint fall, enable_at;
    bit found;
    frame_t frame;
    logic [31:0] status;
    write_reg(KVR_REG_CTRL, 32'h0000_00f0);
    fall = -1;
    while (fall < 0 && cycle < release_cycle + LISTEN_CYCLES + BACKOFF_MAX + 8000) begin
      @(negedge clk);
      if (data_line === 1'b0) fall = cycle;
    end
    check(fall < 0, "ctrl_disabled_silent", $sformatf(
          "no DATA pull %0d cycles after reset with ENABLE low", cycle - release_cycle));
    read_reg(KVR_REG_STATUS, status);
    check(status[2:0] === KVR_ST_LISTEN, "ctrl_disabled_listen", $sformatf("STATUS 0x%08h", status
          ));

    write_reg(KVR_REG_CTRL, 32'h0000_00f1);
    enable_at = cycle;
    find_frame(KVR_FT_CLAIM, enable_at, LISTEN_CYCLES + BACKOFF_MAX + 4000, frame, found);
    check(found, "ctrl_enabled_claim", found ? $sformatf(
          "CLAIM %0d cycles after ENABLE was set", frame.start_cycle - enable_at) : $sformatf(
          "none in %0d cycles after ENABLE was set", cycle - enable_at));
    if (!found) return;

    // the bus has been quiet for longer than the listen window, so only the
    // backoff stands between ENABLE and the CLAIM
    check(frame.start_cycle - enable_at <= BACKOFF_MAX + STARTUP_SLACK, "ctrl_enable_at_once",
          $sformatf(
          "CLAIM %0d cycles after ENABLE, the longest backoff is %0d",
          frame.start_cycle - enable_at,
          BACKOFF_MAX
          ));
    release_cycle = enable_at;
    run_contend();
    run_ring();
    run_charge();
    run_start();
    run_sync();
    run_softstart();
    run_regulation();
  endtask

  task automatic run_phase_enables();
    logic [31:0] status;
    longint from;
    periods_in_use.delete();
    periods_in_use.push_back(KVR_PERIOD_RESET[17:0]);
    write_reg(KVR_REG_CTRL, 32'h0000_0031);
    run_listen();
    run_contend();
    run_ring();
    run_charge();
    run_charge_table();
    run_start();
    wait_cycles(200);
    check_stack_registers();
    read_reg(KVR_REG_STATUS, status);
    check(status[19:16] == 4'b0011 && status[23:20] == 4'b0011, "ctrl_live_phases", $sformatf(
          "STATUS 0x%08h, live and active 0011 expected", status));
    run_sync();
    run_softstart();
    u_plant.connect_load(LOAD_OHM);
    wait_cycles(20000);
    from = cycle;
    wait_cycles(40 * FRAME_CYCLES);
    check_slot_timing(from, cycle, "phase_enables", 1'b1, 2 * 30);
  endtask

  // FAULTS BEFORE AN INDEX
  // ENABLE is held low, so the die stays in LISTEN and its only frames are
  // its own FAULT frames, with index 0 and epoch 0 as they stand.
  localparam logic signed [8:0] OV_SAMPLE = -9'sd200;
  localparam logic [31:0] FAULT_OV = 32'h0000_0010;
  localparam logic [31:0] FAULT_REMOTE = 32'h0000_0040;
  localparam logic [23:0] FAULT_PAYLOAD = 24'h10_0000;
  localparam logic [7:0] REMOTE_ID = 8'h20;  // index 1, epoch 0

  // Flags shared with forked loops are kept at module level, because a
  // forked process may get its own copy of a task's locals in Verilator.
  bit ov_hold = 1'b0;
  bit ov_holding = 1'b0;
  bit pin_watch = 1'b0;
  int pin_count;

  task automatic send_remote_fault();
    int quiet;
    quiet = 0;
    while (quiet < 4 * 24) begin
      @(posedge clk);
      quiet = (data_line === 1'b1) ? quiet + 1 : 0;
    end
    u_encoder.send(KVR_FT_FAULT, REMOTE_ID, FAULT_PAYLOAD, int'(bit_cycles));
    wait_cycles(100);
  endtask

  function automatic int own_fault_frames(input longint from);
    int count;
    count = 0;
    foreach (data_frames[i])
    if (data_frames[i].ftype == KVR_FT_FAULT && data_frames[i].start_cycle >= from &&
          data_frames[i].id == 8'h00 && data_frames[i].payload == FAULT_PAYLOAD &&
          data_frames[i].crc_ok)
      count++;
    return count;
  endfunction

  // One OV sample against a W1C write of bit 4. The write completes lead
  // edges before the edge that takes the OV strobe, so for a lead of 1 its
  // clear acts in the cycle of the sample.
  task automatic ov_against_clear(input int lead, output bit aligned, output logic [31:0] fault);
    logic [31:0] data;
    logic slverr;
    do @(posedge clk); while (verr_valid !== 1'b1);
    fork
      u_adc.inject(OV_SAMPLE);
    join_none
    repeat (14 - lead) @(posedge clk);
    u_apb.transfer(1'b1, KVR_REG_FAULT, FAULT_OV, data, slverr, 1'b1);
    repeat (lead) @(posedge clk);
    aligned = verr_valid === 1'b1 && u_adc.injected === 1'b1 && u_apb.last_wait_cycles == 1 &&
        slverr === 1'b0;
    wait_cycles(8);
    read_fault(fault);
  endtask

  task automatic run_fault_listen();
    logic [31:0] fault, again;
    longint since, fall;
    bit aligned, found;
    int cleared_bad;
    frame_t frame;
    logic [31:0] expected[3];
    expected = '{32'h0, FAULT_OV, FAULT_OV};
    monitor_enable = 1'b0;
    write_reg(KVR_REG_CTRL, 32'h0000_00f0);
    pin_count = 0;
    pin_watch = 1'b1;
    fork
      while (pin_watch) begin
        @(negedge clk);
        if (pwm[1:0] == KVR_PWM_HIGH) pin_count++;
      end
    join_none

    // one OV sample
    since = cycle;
    u_adc.inject(OV_SAMPLE);
    find_frame(KVR_FT_FAULT, since, 4000, frame, found);
    check(found && frame.crc_ok && frame.id == 8'h00 && frame.payload == FAULT_PAYLOAD,
          "listen_ov_fault_frame", found ? $sformatf(
          "id 0x%02h payload 0x%06h", frame.id, frame.payload) : "none");
    read_fault(fault);
    check(fault === FAULT_OV, "listen_ov_bit", $sformatf("FAULT 0x%08h", fault));

    // writes of 0 and reads leave the bits
    write_reg(KVR_REG_FAULT, 32'h0, 1'b0);
    wait_cycles(4);
    read_fault(fault);
    read_fault(again);
    check(fault === FAULT_OV && again === FAULT_OV, "fault_write_zero", $sformatf(
          "FAULT 0x%08h then 0x%08h after a write of 0", fault, again));

    // a remote frame beside a local OV, then bit by bit
    send_remote_fault();
    read_fault(fault);
    check(fault === (FAULT_OV | FAULT_REMOTE), "listen_remote_bit", $sformatf("FAULT 0x%08h", fault
          ));
    write_reg(KVR_REG_FAULT, 32'hffff_ff80, 1'b0);
    wait_cycles(4);
    read_fault(fault);
    check(fault === (FAULT_OV | FAULT_REMOTE), "fault_reserved_bits", $sformatf(
          "FAULT 0x%08h after writing ones to reserved bits", fault));
    write_reg(KVR_REG_FAULT, FAULT_OV, 1'b0);
    wait_cycles(4);
    read_fault(fault);
    check(fault === FAULT_REMOTE, "fault_clear_one_bit", $sformatf(
          "FAULT 0x%08h after clearing OV", fault));
    write_reg(KVR_REG_FAULT, FAULT_REMOTE, 1'b0);
    wait_cycles(4);
    read_fault(fault);
    check(fault === 32'h0, "fault_clear_remote", $sformatf("FAULT 0x%08h", fault));

    // set against clear, with the write 2, 1 and 0 edges ahead of the sample
    since = cycle;
    cleared_bad = 0;
    for (int lead = 2; lead >= 0; lead--) begin
      ov_against_clear(lead, aligned, fault);
      check(aligned && fault === expected[lead], $sformatf("fault_set_against_clear_lead%0d", lead),
            $sformatf(
            "FAULT 0x%08h, expected 0x%08h, timing %s",
            fault,
            expected[lead],
            aligned ? "as planned" : "missed"
            ));
      wait_cycles(3000);
      write_reg(KVR_REG_FAULT, FAULT_OV, 1'b0);
      wait_cycles(4);
      read_fault(fault);
      if (fault !== 32'h0) cleared_bad++;
    end
    check(cleared_bad == 0, "fault_sweep_cleared", $sformatf(
          "%0d trials left a bit after the clear", cleared_bad));
    check(own_fault_frames(since) == 3, "fault_frame_per_set", $sformatf(
          "%0d FAULT frames for three rises of OV", own_fault_frames(since)));

    // a condition that persists sets its bit again and sends a new frame
    ov_hold = 1'b1;
    ov_holding = 1'b1;
    fork
      begin
        while (ov_hold) u_adc.inject(OV_SAMPLE);
        ov_holding = 1'b0;
      end
    join_none
    since = cycle;
    find_frame(KVR_FT_FAULT, since, 4000, frame, found);
    wait_cycles(200);
    write_reg(KVR_REG_FAULT, FAULT_OV, 1'b0);
    since = cycle;
    wait_cycles(40);
    read_fault(fault);
    check(found && fault === FAULT_OV, "fault_condition_persists", $sformatf(
          "FAULT 0x%08h 40 cycles after the clear", fault));
    fall = -1;
    while (fall < 0 && cycle < since + 4000) begin
      @(negedge clk);
      if (data_line === 1'b0) fall = cycle;
    end
    check(fall >= 0, "fault_new_frame", "a FAULT frame starts after the bit sets again");

    // reset in that frame drops its request and every bit
    wait_cycles(300 + $urandom_range(300));
    ov_hold = 1'b0;
    wait (!ov_holding);
    #($urandom_range(2000) / 1000.0);
    $display("reset in a FAULT frame at cycle %0d", cycle);
    apply_reset(20, ACCESS_WRITE_FIRST);
    read_fault(fault);
    check(fault === 32'h0, "reset_clears_fault", $sformatf("FAULT 0x%08h", fault));
    fall = -1;
    while (cycle < release_cycle + 4000) begin
      @(negedge clk);
      if (fall < 0 && data_line === 1'b0) fall = cycle;
    end
    check(fall < 0, "reset_drops_fault_frame", fall < 0 ? "DATA idle for 4,000 cycles" : $sformatf(
          "DATA pulled %0d cycles after the release", fall - release_cycle));
    pin_watch = 1'b0;
    check(pin_count == 0, "listen_faults_no_pulse", $sformatf(
          "%0d cycles with the high side on", pin_count));

    configure();
    reach_regulation();
    monitor_enable = 1'b1;
    run_regulation();
  endtask

  // OC IN SOFT-START
  // The cut counter takes one count each time the cut model rises, and a
  // cut that waits through the off-time counts once.
  task automatic run_oc_softstart();
    logic [31:0] status, cuts_before, cuts_after, again;
    monitor_enable = 1'b0;
    run_listen();
    run_contend();
    run_ring();
    run_charge();
    run_start();
    run_sync();
    read_reg(KVR_REG_STATUS, status);
    check(status[2:0] === KVR_ST_RUN && status[11] === 1'b0, "oc_softstart_state", $sformatf(
          "STATUS 0x%08h before the OC code", status));
    read_reg(KVR_REG_STACK_EVENTS, cuts_before);
    pin_count = 0;
    pin_watch = 1'b1;
    fork
      begin
        oc_cut_t cut;
        cut = '{default: 1'b0};
        while (pin_watch) begin
          @(negedge clk);
          if (oc_cut_step(cut, pwm[1:0] == KVR_PWM_HIGH, isense_valid[0] === 1'b1, oc_event(
                  isense_valid[0], isense[9:0], OC_LIMIT)))
            pin_count++;
        end
      end
    join_none
    run_overcurrent();
    pin_watch = 1'b0;
    read_reg(KVR_REG_STATUS, status);
    check(status[11] === 1'b0, "oc_softstart_latched", $sformatf(
          "STATUS 0x%08h after the latch", status));
    read_reg(KVR_REG_STACK_EVENTS, cuts_after);
    read_reg(KVR_REG_STACK_EVENTS, again);
    check(cuts_after[23:16] - cuts_before[23:16] == 8'(pin_count), "oc_cuts_counter", $sformatf(
          "OC_CUTS %0d then %0d, %0d cut rises", cuts_before[23:16], cuts_after[23:16], pin_count
          ));
    check(again === cuts_after, "counter_read_no_clear", $sformatf(
          "STACK_EVENTS 0x%08h then 0x%08h", cuts_after, again));

    // reset in soft-start or regulation, then start-up again
    #($urandom_range(2000) / 1000.0);
    apply_reset(20, ACCESS_READ_FIRST);
    read_reg(KVR_REG_STACK_EVENTS, cuts_after);
    check(cuts_after === 32'h0, "counters_reset", $sformatf("STACK_EVENTS 0x%08h", cuts_after));
    discharge_output();
    configure();
    reach_regulation();
    monitor_enable = 1'b1;
    run_regulation();
  endtask

  // PROTECTION SETTINGS
  // PROT.OV is taken at the next sample. A sample at the new limit is not
  // OV, and one below it is.
  task automatic run_ov_limit(input int limit);
    logic [31:0] fault;
    bit found;
    longint since;
    frame_t frame;
    monitor_enable = 1'b0;
    write_reg(KVR_REG_PROT, (KVR_PROT_RESET & 32'hffe0_0fff) | ((32'(limit) & 32'h1ff) << 12));
    wait_cycles(1);
    u_adc.inject(9'(limit));
    wait_cycles(8);
    read_fault(fault);
    check(fault[6:0] == 7'h00, "ov_limit_at_limit", $sformatf(
          "FAULT 0x%08h after a sample of %0d with the limit at %0d", fault, limit, limit));
    since = cycle;
    u_adc.inject(9'(limit - 5));
    wait_cycles(8);
    read_fault(fault);
    check(fault[6:0] == 7'h10, "ov_limit_below", $sformatf(
          "FAULT 0x%08h after a sample of %0d with the limit at %0d", fault, limit - 5, limit));
    find_frame(KVR_FT_FAULT, since, 4000, frame, found);
    check(found && frame.payload == FAULT_PAYLOAD, "ov_limit_fault_frame", found ? $sformatf(
          "id 0x%02h payload 0x%06h", frame.id, frame.payload) : "none");
    write_reg(KVR_REG_PROT, KVR_PROT_RESET);
    write_reg(KVR_REG_FAULT, FAULT_OV, 1'b0);
    wait_cycles(4);
    read_fault(fault);
    check(fault[6:0] == 7'h00, "ov_limit_cleared", $sformatf("FAULT 0x%08h", fault));
    wait_cycles(20000);
    monitor_enable = 1'b1;
  endtask

  // SHARE frames of a running die, one every SHARE_INTERVAL x 256 cycles
  // on an idle bus. The die leads, so each frame waits for the timed point
  // of the next frame and starts a fixed time after a SYNC pull: a gap may
  // differ from the interval by up to a frame. The first gap after a write
  // may be either length.
  task automatic share_starts(input longint from, input int count, input longint timeout,
                              output longint starts[$]);
    longint limit;
    limit = cycle + timeout;
    do begin
      starts.delete();
      foreach (data_frames[i])
      if (data_frames[i].ftype == KVR_FT_SHARE && data_frames[i].start_cycle >= from)
        starts.push_back(data_frames[i].start_cycle);
      if (starts.size() < count) wait_cycles(256);
    end while (starts.size() < count && cycle < limit);
  endtask

  // cycles from the last SYNC pull rise to a frame start, -1 for none
  function automatic longint after_sync(input longint at);
    longint last;
    last = -1;
    foreach (sync_rises[i]) if (sync_rises[i] <= at) last = sync_rises[i];
    return last < 0 ? -1 : at - last;
  endfunction

  function automatic bit gap_fits(input longint gap, input int interval);
    return gap >= longint'(interval) * 256 - 720 && gap <= longint'(interval) * 256 + 720;
  endfunction

  task automatic run_share_interval(input int interval);
    longint starts[$];
    longint from;
    longint timed_offset;
    int wrong, untimed, reset_interval;
    reset_interval = KVR_BUS_RESET[31:16];
    from = cycle;
    share_starts(from, 3, 4 * reset_interval * 256, starts);
    wrong = 0;
    untimed = 0;
    timed_offset = starts.size() > 0 ? after_sync(starts[0]) : -1;
    for (int i = 1; i < starts.size(); i++) begin
      if (!gap_fits(starts[i] - starts[i-1], reset_interval)) wrong++;
      if (after_sync(starts[i]) != timed_offset) untimed++;
    end
    report("share_after_sync_cycles", timed_offset);
    check(starts.size() >= 3 && wrong == 0 && untimed == 0, "share_interval_reset", $sformatf(
          "%0d SHARE frames, %0d gaps not within a frame of %0d cycles, %0d off the timed point",
          starts.size(),
          wrong,
          reset_interval * 256,
          untimed
          ));

    write_reg(KVR_REG_BUS, (KVR_BUS_RESET & 32'h0000_ffff) | (32'(interval) << 16));
    from = cycle;
    share_starts(from, 6, (reset_interval + 6 * interval) * 256, starts);
    wrong   = 0;
    untimed = 0;
    for (int i = 2; i < starts.size(); i++) begin
      if (!gap_fits(starts[i] - starts[i-1], interval)) wrong++;
      if (after_sync(starts[i]) != timed_offset) untimed++;
    end
    if (starts.size() > 0) report("share_write_to_first_frame", starts[0] - from);
    check(starts.size() >= 6 && wrong == 0 && untimed == 0, "share_interval_written", $sformatf(
          "%0d SHARE frames, %0d gaps from the second on not within a frame of %0d cycles, %0d off the timed point",
          starts.size(),
          wrong,
          interval * 256,
          untimed
          ));
    write_reg(KVR_REG_BUS, KVR_BUS_RESET);
  endtask

  // REGISTER MAP FROM THE HEADER
  // The software header is read as text at run time, so that a register or
  // field added to it is checked without a change here. A name that the
  // header defines with a value this reader cannot parse fails the test.
  localparam int ACCESS_RW = 0;
  localparam int ACCESS_RO = 1;
  localparam int ACCESS_W1C = 2;
  localparam int APB_SPACE = 4096;

  typedef struct {
    string       name;
    logic [11:0] offset;
    int access;
    bit          has_reset;
    logic [31:0] reset;
    logic [31:0] wmask;
    bit          clamped;
    logic [31:0] low;
    logic [31:0] high;
  } register_t;
  register_t registers[$];

  `include "tb_regs_header.svh"

  // Access types follow the interface's rules: a register with a write mask
  // and a reset value is RW, FAULT is W1C, and a register with neither is
  // RO. A write mask alone is taken as W1C only for FAULT.
  task automatic collect_registers(output bit ok);
    register_t item;
    string name;
    ok = 1'b1;
    registers.delete();
    foreach (header[key]) begin
      if (key.len() <= 8 || key.substr(0, 7) != "KVR_REG_") continue;
      name = key.substr(8, key.len() - 1);
      item.name = name;
      item.offset = header[key][11:0];
      item.has_reset = header.exists({"KVR_", name, "_RESET"});
      item.reset = header_value({"KVR_", name, "_RESET"}, '0);
      item.wmask = header_value({"KVR_", name, "_WMASK"}, '0);
      item.clamped = header.exists({"KVR_", name, "_MIN"}) && header.exists({"KVR_", name, "_MAX"});
      item.low = header_value({"KVR_", name, "_MIN"}, '0);
      item.high = header_value({"KVR_", name, "_MAX"}, '1);
      if (name == "FAULT") begin
        item.access = ACCESS_W1C;
        item.has_reset = 1'b1;  // every fault bit clears in reset
      end else if (header.exists({"KVR_", name, "_WMASK"}) && item.has_reset) begin
        item.access = ACCESS_RW;
      end else if (!header.exists({"KVR_", name, "_WMASK"})) begin
        item.access = ACCESS_RO;
        if (header.exists({"KVR_", name, "_VALUE"})) begin
          item.has_reset = 1'b1;
          item.reset = header[{"KVR_", name, "_VALUE"}];
        end
      end else begin
        ok = 1'b0;
        check(1'b0, $sformatf("header_access_%s", name), "write mask without a reset value");
        continue;
      end
      registers.push_back(item);
    end
    foreach (registers[i])
      foreach (registers[j])
        if (i < j && registers[i].offset == registers[j].offset) begin
          ok = 1'b0;
          check(1'b0, "header_offsets_distinct", $sformatf(
                "%s and %s at 0x%03h", registers[i].name, registers[j].name, registers[i].offset));
        end
    check(registers.size() > 0, "header_registers", $sformatf(
          "%0d registers in the header", registers.size()));
  endtask

  // A BUS or LOCK field that breaks its rule keeps its previous value. A
  // missing rule constant refuses every write, so the check fails.
  function automatic logic [31:0] stored_value(input register_t item, input logic [31:0] written,
                                               input logic [31:0] previous);
    logic [31:0] kept;
    logic [31:0] refused;
    logic [31:0] bit_cycles;
    logic [31:0] line_delay;
    logic [31:0] margin;
    logic [31:0] log2_m;
    logic [31:0] log2_m_min;
    kept = written & item.wmask;
    if (item.clamped && kept < item.low) kept = item.low;
    if (item.clamped && kept > item.high) kept = item.high;
    refused = '0;
    if (item.name == "BUS") begin
      bit_cycles = header_field("KVR_BUS_BIT_CYCLES", kept);
      line_delay = header_field("KVR_BUS_LINE_DELAY", kept);
      margin = header_value("KVR_BUS_BIT_CYCLES_MARGIN", 32'd255);
      if (bit_cycles < 4 * line_delay + margin) begin
        refused = header_value("KVR_BUS_BIT_CYCLES_MASK", '1);
        refused |= header_value("KVR_BUS_LINE_DELAY_MASK", '1);
      end
      if (header_field("KVR_BUS_SHARE_INTERVAL", kept) == 0)
        refused |= header_value("KVR_BUS_SHARE_INTERVAL_MASK", '1);
    end
    if (item.name == "LOCK") begin
      log2_m = header_field("KVR_LOCK_LOG2_M", kept);
      log2_m_min = header_value("KVR_LOCK_LOG2_M_MIN", 32'd16);
      if (log2_m < log2_m_min) refused = header_value("KVR_LOCK_LOG2_M_MASK", '1);
    end
    return (kept & ~refused) | (previous & refused);
  endfunction

  function automatic string access_name(input int access);
    return (access == ACCESS_RW) ? "RW" : (access == ACCESS_W1C) ? "W1C" : "RO";
  endfunction

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic slverr);
    u_apb.transfer(write, addr, wdata, rdata, slverr);
  endtask

  task automatic check_register_resets(input string when);
    logic [31:0] data;
    logic slverr;
    int wrong;
    wrong = 0;
    foreach (registers[i]) begin
      apb_access(1'b0, registers[i].offset, '0, data, slverr);
      if (slverr !== 1'b0 || (registers[i].has_reset && data !== registers[i].reset)) begin
        wrong++;
        $display("%s: %s (0x%03h, %s) read 0x%08h pslverr %b, reset 0x%08h", when,
                 registers[i].name, registers[i].offset, access_name(registers[i].access), data,
                 slverr, registers[i].reset);
      end
    end
    check(wrong == 0, {"register_resets_", when}, $sformatf(
          "%0d of %0d registers read without error and at the header's reset value",
          registers.size() - wrong,
          registers.size()
          ));
  endtask

  task automatic run_registers();
    logic [31:0] data, previous, written, expected[int];
    logic slverr;
    bit ok, mapped[int];
    int bad_rw, bad_ro, bad_w1c, bad_unmapped, bad_unaligned, bad_kept, unmapped, unaligned;
    logic [31:0] status;

    read_header(ok);
    if (ok) collect_registers(ok);
    if (!ok) return;
    foreach (registers[i])
      $display(
          "header: %-16s 0x%03h %-3s reset %s mask 0x%08h%s",
          registers[i].name,
          registers[i].offset,
          access_name(
              registers[i].access
          ),
          registers[i].has_reset ? $sformatf(
              "0x%08h", registers[i].reset
          ) : "live",
          registers[i].wmask,
          registers[i].clamped ? $sformatf(
              " clamp 0x%05h to 0x%05h", registers[i].low, registers[i].high
          ) : ""
      );

    // reset values, read in the first cycle after reset
    apply_reset(24, ACCESS_READ_FIRST);
    check_register_resets("after_reset");
    read_reg(header["KVR_REG_STATUS"][11:0], status);
    check(header_field("KVR_STATUS_STATE", status) == KVR_ST_LISTEN && header_field(
          "KVR_STATUS_INDEX_VALID", status) == 0 && header_field("KVR_STATUS_LEADER", status) == 0,
          "register_status_listen", $sformatf("STATUS 0x%08h", status));

    // RW: every field holds what is written, reserved bits read 0
    bad_rw = 0;
    foreach (registers[i]) begin
      logic [31:0] patterns[4];
      if (registers[i].access != ACCESS_RW) continue;
      patterns = '{32'hffff_ffff, 32'h0000_0000, $urandom(), ~registers[i].reset};
      previous = registers[i].reset;
      foreach (patterns[k]) begin
        apb_access(1'b1, registers[i].offset, patterns[k], data, slverr);
        if (slverr !== 1'b0) bad_rw++;
        apb_access(1'b0, registers[i].offset, '0, data, slverr);
        if (slverr !== 1'b0 || data !== stored_value(registers[i], patterns[k], previous)) begin
          bad_rw++;
          $display("%s: wrote 0x%08h, read 0x%08h pslverr %b, expected 0x%08h", registers[i].name,
                   patterns[k], data, slverr, stored_value(registers[i], patterns[k], previous));
        end
        previous = stored_value(registers[i], patterns[k], previous);
      end
      written = registers[i].reset;
      apb_access(1'b1, registers[i].offset, written, data, slverr);
      expected[registers[i].offset] = stored_value(registers[i], written, previous);
    end
    check(bad_rw == 0, "register_rw_fields", $sformatf(
          "%0d wrong transfers over four patterns a register", bad_rw));

    // RO: PSLVERR and no effect
    bad_ro = 0;
    foreach (registers[i]) begin
      if (registers[i].access != ACCESS_RO) continue;
      apb_access(1'b0, registers[i].offset, '0, previous, slverr);
      apb_access(1'b1, registers[i].offset, ~previous, data, slverr);
      if (slverr !== 1'b1) begin
        bad_ro++;
        $display("%s: write completed with pslverr %b", registers[i].name, slverr);
      end
      apb_access(1'b0, registers[i].offset, '0, data, slverr);
      if (slverr !== 1'b0 || data === ~previous ||
          (registers[i].has_reset && data !== registers[i].reset)) begin
        bad_ro++;
        $display("%s: read 0x%08h after writing 0x%08h, previous 0x%08h", registers[i].name, data,
                 ~previous, previous);
      end
    end
    check(bad_ro == 0, "register_ro_writes", $sformatf(
          "%0d RO writes without PSLVERR or with an effect", bad_ro));

    // W1C: writing ones to clear bits leaves them clear
    bad_w1c = 0;
    foreach (registers[i]) begin
      if (registers[i].access != ACCESS_W1C) continue;
      apb_access(1'b1, registers[i].offset, 32'hffff_ffff, data, slverr);
      if (slverr !== 1'b0) bad_w1c++;
      apb_access(1'b0, registers[i].offset, '0, data, slverr);
      if (slverr !== 1'b0 || data !== '0) bad_w1c++;
    end
    check(bad_w1c == 0, "register_w1c_clear", $sformatf(
          "%0d wrong transfers writing ones to clear W1C bits", bad_w1c));

    // unmapped words and unaligned addresses
    foreach (registers[i]) mapped[registers[i].offset] = 1'b1;
    bad_unmapped = 0;
    unmapped = 0;
    for (int a = 0; a < APB_SPACE; a += 4) begin
      if (mapped.exists(a)) continue;
      unmapped++;
      apb_access(1'b0, 12'(a), '0, data, slverr);
      if (slverr !== 1'b1 || data !== '0) begin
        bad_unmapped++;
        if (bad_unmapped <= 10)
          $display("unmapped 0x%03h: read 0x%08h pslverr %b", a, data, slverr);
      end
      apb_access(1'b1, 12'(a), $urandom(), data, slverr);
      if (slverr !== 1'b1) begin
        bad_unmapped++;
        if (bad_unmapped <= 10) $display("unmapped 0x%03h: write pslverr %b", a, slverr);
      end
    end
    check(bad_unmapped == 0, "register_unmapped", $sformatf(
          "%0d wrong transfers at %0d unmapped words", bad_unmapped, unmapped));
    bad_unaligned = 0;
    unaligned = 0;
    foreach (registers[i])
      for (int b = 1; b < 4; b++) begin
        unaligned++;
        apb_access(1'b0, registers[i].offset + 12'(b), '0, data, slverr);
        if (slverr !== 1'b1 || data !== '0) bad_unaligned++;
        apb_access(1'b1, registers[i].offset + 12'(b), 32'hffff_ffff, data, slverr);
        if (slverr !== 1'b1) bad_unaligned++;
      end
    check(bad_unaligned == 0, "register_unaligned", $sformatf(
          "%0d wrong transfers at %0d unaligned addresses", bad_unaligned, unaligned));

    // the RW registers kept their values through the refused writes
    bad_kept = 0;
    foreach (expected[a]) begin
      apb_access(1'b0, 12'(a), '0, data, slverr);
      if (slverr !== 1'b0 || data !== expected[a]) begin
        bad_kept++;
        $display("0x%03h read 0x%08h after refused writes, expected 0x%08h", a, data, expected[a]);
      end
    end
    check(bad_kept == 0, "register_refused_no_effect", $sformatf(
          "%0d RW registers changed by writes to RO, unmapped or unaligned addresses", bad_kept));

    // every register back at reset after writes of ones
    foreach (registers[i])
      if (registers[i].access == ACCESS_RW)
        apb_access(1'b1, registers[i].offset, 32'hffff_ffff, data, slverr);
    apply_reset(24, ACCESS_READ_HELD);
    check_register_resets("after_second_reset");
  endtask

  `include "tb_die_peers.svh"
  `include "tb_die_share.svh"

  // SEQUENCE
  function automatic int stage_number(input string name);
    string names[12] = '{
        "reset",
        "listen",
        "contend",
        "ring",
        "charge",
        "start",
        "sync",
        "softstart",
        "regulation",
        "latency",
        "loadstep",
        "release"
    };
    foreach (names[i]) if (names[i] == name) return i;
    return 99;
  endfunction

  task automatic run_flow(input int last_stage);
    if (last_stage >= 1) run_listen();
    if (last_stage >= 2) run_contend();
    if (last_stage >= 3) run_ring();
    if (last_stage >= 4) run_charge();
    if (last_stage >= 5) run_start();
    if (last_stage >= 6) run_sync();
    if (last_stage >= 7) run_softstart();
    if (last_stage >= 8) run_regulation();
    if (last_stage >= 9) run_latency();
    if (last_stage >= 10) run_loadstep();
    if (last_stage >= 11) run_release();
  endtask

  // Scenarios with a stage on every phase need the four-phase build.
  function automatic bit all_stages(input string scenario);
    return scenario == "overcurrent_all_on" || scenario == "period_change" ||
        scenario == "absent_phase" || scenario == "phase_enables" || scenario == "share_own_drop";
  endfunction

  task automatic run_scenario(input string scenario);
    case (scenario)
      "flow": run_flow(99);
      "reset_mid": run_reset_mid();
      "alert_min_times": begin
        reach_regulation();
        run_remote_alert(KVR_MIN_TIME_RESET[15:8]);
        run_min_on_cut(KVR_MIN_TIME_RESET[7:0]);
        write_min_time(16, 12);
        wait_cycles(8 * FRAME_CYCLES);
        run_remote_alert(12);
        run_min_on_cut(16);
      end
      "overcurrent": begin
        reach_regulation();
        run_overcurrent();
      end
      "overvoltage": begin
        reach_regulation();
        run_overvoltage();
      end
      "undervoltage": begin
        reach_regulation();
        run_undervoltage();
      end
      "reset_charge": run_reset_charge_regulation();
      "overcurrent_all_on": begin
        reach_regulation_all();
        run_overcurrent_all_on();
      end
      "period_change": begin
        reach_regulation_all();
        run_period_change();
      end
      "absent_phase": begin
        reach_regulation_all();
        run_absent_phase();
      end
      "registers": run_registers();
      "oc_charge": run_oc_charge();
      "ov_charge": run_ov_charge();
      "uv_startup": run_uv_startup();
      "settings": begin
        reach_regulation();
        run_sync_width(40);
        run_sync_width(24);
        run_oc_limit();
        run_regulation();
      end
      "ctrl_enable": run_ctrl_enable();
      "phase_enables": run_phase_enables();
      "fault_listen": run_fault_listen();
      "oc_softstart": run_oc_softstart();
      "prot_settings": begin
        reach_regulation();
        run_ov_limit(-40);
        write_reg(KVR_REG_PROT_COUNT, (KVR_PROT_COUNT_RESET & 32'h0000_000f) | (32'd4 << 8));
        run_undervoltage(4);
        run_share_interval(16);
        write_reg(KVR_REG_PROT_COUNT, (KVR_PROT_COUNT_RESET & 32'h0000_ff00) | 32'd2);
        run_overcurrent(2);
      end
      "ring_edge": run_ring_edge();
      "start_align": run_start_align();
      "join_live": begin
        run_join_live(1'b0);
        apply_reset(20, ACCESS_READ_HELD);
        discharge_output();
        configure();
        run_join_live(1'b1);
      end
      "commit_no_go": run_commit_no_go();
      "share_own_drop": run_share_own_drop();
      default: check(1'b0, "scenario", $sformatf("no scenario named %s", scenario));
    endcase
  endtask

  // The scenario is named by +scenario=NAME and is required, so that a test
  // cannot fall back to another one. The seed only draws random values.
  initial begin
    string scenario, stop;
    int seed, last_stage;
    bit named;
    seed  = 1;
    stop  = "";
    named = $value$plusargs("scenario=%s", scenario);
    void'($value$plusargs("test=%s", stop));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    if (!named) scenario = "";
    $display("tb_die: scenario %s, seed %0d, PHASES_PER_DIE %0d, DITHER_BITS %0d", scenario, seed,
             P, DITHER_BITS);
    last_stage = (stop == "") ? 99 : stage_number(stop);

    if (all_stages(scenario)) begin
      live_count   = P;
      start_phases = P;
      stage_absent = '0;
      absent_watch = '0;
    end
    if (scenario == "absent_phase") begin
      absent_at_charge = ABSENT_PHASE;
      start_phases = P - 1;
    end
    if (scenario == "phase_enables") begin
      live_count   = 2;
      start_phases = 2;
      absent_watch = 4'b1100;
    end

    // random start, then reset
    rst_n = 1'b1;
    wait_cycles(8);
    apply_reset(24, ACCESS_READ_HELD);
    check_reset_values();
    configure();

    if (!named) check(1'b0, "scenario", "no +scenario=NAME plusarg");
    else if (all_stages(scenario) && P != 4)
      check(1'b0, "scenario", $sformatf("%s needs PHASES_PER_DIE=4", scenario));
    else if (scenario == "flow") run_flow(last_stage);
    else run_scenario(scenario);
    finish_test();
  end

endmodule

bind kvr_top kvr_pwm_checker #(
    .PHASES(PHASES_PER_DIE)
) u_pwm_checker (
    .clk(clk),
    .rst_n(rst_n),
    .pwm_o(pwm_o),
    .data_pull_o(data_pull_o),
    .sync_pull_o(sync_pull_o),
    .alert_pull_o(alert_pull_o),
    .rout_o(rout_o),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pready(pready),
    .pslverr(pslverr)
);

bind kvr_top kvr_frame_checker u_frame_checker (
    .clk(clk),
    .rst_n(rst_n),
    .data_i(data_i),
    .data_pull_o(data_pull_o),
    .rout_o(rout_o),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pready(pready),
    .pslverr(pslverr)
);
