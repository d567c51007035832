`timescale 1ns / 1ps

module tb_stack #(
    parameter int DIES           = 2,
    parameter int PHASES_PER_DIE = 4,
    parameter int DITHER_BITS    = 4,
    parameter int MAX_DIES       = 8,
    parameter int DATA_LINE_PS   = 10000,
    parameter int LINE_PS        = 10000   // SYNC and ALERT
);
  import kvr_frame_pkg::*;
  import kvr_stack_tlm::*;
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"
  `include "kvr_states.vh"
  `include "kvr_regmap.vh"

  localparam int P = PHASES_PER_DIE;
  localparam int PHASES = DIES * P;
  localparam real CLK_NS = 2.353;

  // PLANT AND ADC
  localparam real VREF = 0.7;
  localparam real ADC_LSB = 4.0e-3;
  localparam real AMPS_PER_PHASE = 10.0;
  localparam real AMPS_PER_CODE = 0.1;  // stage model current sense
  localparam real STEP_AMPS_PER_PHASE = 20.0;
  localparam real L_SPREAD = 0.2;  // inductances within 20% of 150 nH

  // REGISTER SETTINGS
  // The loop gains of the single-die test are divided by the phase count,
  // which keeps the crossover where it was as the output filter's resonance
  // rises with the phases in parallel.
  localparam int KP_ONE_PHASE = 'h2000;
  localparam int KI_ONE_PHASE = 'h10;
  localparam int KD_ONE_PHASE = 'h400;
  localparam int SOFTSTART_STEP = 'h20;
  localparam int CHARGE_ONTIME = 64;
  localparam int CHARGE_THRESHOLD = 150;  // 0.1 V
  localparam int CHARGE_THRESHOLD_EQUAL = 255;  // every sample passes
  localparam int CHARGE_SETTLE = 256;
  localparam int CHARGE_TIMEOUT = 1024;  // 16,384 cycles

  // LIMITS
  localparam int SLOT_LIMIT = 3;  // counts
  localparam int STEP_LIMIT = 24;  // cycles
  localparam int PPM_LIMIT = 200;
  localparam real PERIOD_COUNTS = 531.25;
  localparam longint PERIOD_FIXED = 'h21340;
  localparam int FRAME_CYCLES = 532;
  localparam real FALLBACK_LIMIT = 0.05 * PERIOD_COUNTS;  // counts
  localparam int SHARE_INTERVAL_RESET = 128;
  localparam int SHARE_GAIN_RESET = 4;
  localparam int STEP_WINDOW_RESET = 40;
  localparam int STEP_LIMIT_RESET = 2048;
  localparam int LINE_DELAY_RESET = 4;
  localparam real LINE_NS = LINE_PS / 1000.0;
  localparam real DATA_LINE_NS = DATA_LINE_PS / 1000.0;
  localparam int GLITCH_CYCLES = 3;
  int REPORT_LIMIT = 10;

  // SCENARIO SETTINGS, fixed before the clocks start
  string scenario = "";  // a missing +scenario fails as an unknown name
  int seed = 1;
  int periods = 200;
  real ppm[DIES];
  real clock_ns[DIES];
  real clock_phase_ns[DIES];
  real release_delay_ns[DIES];
  real adc_offset_v[DIES];
  bit rin_stuck_high[DIES];
  bit rin_stuck_low[DIES];
  bit [3:0] phase_open[DIES];
  int sense_phase[DIES][4];  // cycle of the current sample within 32

  // Converter noise of 1 LSB on every sense and error sample, off with
  // +noiseless. The streams come from the seed, not from the random draws of
  // setup, so a seed keeps its other draws. Twins share one stream.
  int noise_lsb = 1;
  function automatic int unsigned noise_seed(input int d, input int converter);
    return 32'(seed) * 32'd2654435761 + 32'(d) * 32'd40503 + 32'(converter) * 32'd977 + 32'd1;
  endfunction
  bit twins = 1'b0;
  bit setup_done = 1'b0;
  bit stages_armed = 1'b0;  // the pins are known a few cycles into reset
  int charge_threshold = CHARGE_THRESHOLD;
  int forced_starter = -1;
  real walk_load_ohm = 0.025;
  int line_delay = -1;  // BUS.LINE_DELAY left at reset unless set
  int step_window = STEP_WINDOW_RESET;  // error LSB
  int release_window = STEP_WINDOW_RESET;
  int bit_cycles = KVR_BIT_CYCLES_DEFAULT;
  int share_interval = SHARE_INTERVAL_RESET;
  int kp_setting;
  int ki_setting;
  int kd_setting;
  int softstart_setting = SOFTSTART_STEP;
  bit reset_values = 1'b0;  // only CTRL.ENABLE is written
  int share_gain = -1;  // SHARE.GAIN left at reset unless set
  int step_bump = -1;  // STEP_CTRL left at reset unless set
  int fault_periods = 300;

  // LINE AND PIN FAULTS
  bit data_open[DIES];  // DATA pin open: reads recessive, pull cut
  bit data_deaf[DIES];  // DATA input stuck high, the pull still reaches the line
  bit data_pull_cut[DIES];  // DATA pull cut, the receiver still hears the line
  bit sync_open = 1'b0;  // SYNC open: every pull cut, the line high
  bit sync_pin_open[DIES];  // one die's SYNC pin open: reads high, pull cut
  bit sync_mark_lost[DIES];  // marked pulses reach the die cut to a plain width
  bit die_isolated[DIES];  // cut off or held in reset, out of the agreement
  real slot_limit = SLOT_LIMIT;
  real last_turn_on[DIES];
  int sync_pulls[DIES];

  // SHARED WIRES AND LINES
  logic [DIES-1:0] die_rst_n;
  wire [DIES-1:0] die_data_pull;
  wire [DIES-1:0] die_sync_pull;
  wire [DIES-1:0] die_alert_pull;
  wire [DIES-1:0] die_rout;
  wire [2*PHASES-1:0] die_pwm;
  wire [2*PHASES-1:0] plant_bridge;
  wire data_line;
  wire sync_line;
  wire alert_line;
  real phase_current[PHASES];
  real vout;
  wire signed [8:0] trace_verr[DIES];
  wire signed [31:0] trace_integ[DIES];
  wire [19:0] trace_ontime[DIES];
  wire signed [15:0] trace_share[DIES];
  wire signed [16:0] trace_softstart[DIES];
  wire [2:0] trace_flags[DIES];

  kvr_line_model #(
      .PULLERS (DIES),
      .DELAY_NS(DATA_LINE_NS)
  ) u_data_line (
      .pull(die_data_pull),
      .line(data_line)
  );

  kvr_line_model #(
      .PULLERS (DIES),
      .DELAY_NS(LINE_NS)
  ) u_sync_line (
      .pull(die_sync_pull),
      .line(sync_line)
  );

  kvr_line_model #(
      .PULLERS (DIES),
      .DELAY_NS(LINE_NS)
  ) u_alert_line (
      .pull(die_alert_pull),
      .line(alert_line)
  );

  kvr_plant #(
      .PHASES (PHASES),
      .VIN    (12.0),
      .STEP_NS(CLK_NS)
  ) u_plant (
      .bridge (plant_bridge),
      .current(phase_current),
      .vout   (vout)
  );

  // APB REQUESTS
  // Each die's BFM is served by a process in its own block, because a
  // generate block cannot be indexed by a variable.
  int apb_req[DIES];
  int apb_ack[DIES];
  bit apb_busy[DIES];
  bit apb_write[DIES];
  logic [11:0] apb_addr[DIES];
  logic [31:0] apb_wdata[DIES];
  logic [31:0] apb_rdata[DIES];
  logic apb_err[DIES];

  // MONITOR STATE
  int die_state[DIES];
  int die_index[DIES];  // -1 without a valid index
  bit die_leader[DIES];
  bit die_regulating[DIES];
  bit [3:0] die_live[DIES];
  bit [3:0] die_active[DIES];
  int die_dies[DIES];
  int die_phases[DIES];
  int die_epoch[DIES];
  bit die_fallback[DIES];
  bit die_perm_valid[DIES];
  int die_slot[DIES][4];
  real detect_ns[DIES];
  real first_high_ns[PHASES];
  int pwm_checker_errors[DIES];
  int frame_checker_errors[DIES];
  int apb_bfm_errors[DIES];
  int data_faults[DIES];
  bit step_armed = 1'b0;
  real step_first_ns = -1.0;
  int step_first_die = -1;
  logic [2*PHASES-1:0] step_pins;  // pins at the first detection

  // FRAME MONITOR STATE
  localparam int MODE_POLLS = 8;  // lock status reads kept a die
  bit frame_watch = 1'b0;
  int mode_count[DIES];
  real mode_at[DIES][MODE_POLLS];
  bit mode_locked[DIES][MODE_POLLS];
  bit mode_fallback[DIES][MODE_POLLS];
  bit mode_relock[DIES][MODE_POLLS];  // left fallback, first window still open
  bit relocking[DIES];
  int mon_state[DIES];
  int mon_index[DIES];
  bit [3:0] mon_live[DIES];
  bit [3:0] mon_active[DIES];
  int mon_phases[DIES];
  int mon_epoch[DIES];
  int mon_leader_index[DIES];
  int mon_slot[DIES][4];
  bit mon_read[DIES];
  real worst_locked_error = 0.0;
  real worst_fallback_error = 0.0;
  real worst_relock_error = 0.0;
  real worst_unlocked_error = 0.0;
  int fallback_checked = 0;
  int relock_checked = 0;
  int unlocked_checked = 0;

  // RAIL WATCH STATE
  localparam int UV_LIMIT = 128;  // PROT.UV at reset, error LSB
  localparam real RAIL_GAP_LIMIT = 3.0;  // periods between turn-ons of a phase
  bit rail_watch = 1'b0;
  bit [7:0] rail_dies = '0;
  real rail_last[DIES][4];
  real rail_worst_gap = 0.0;  // periods
  int rail_worst_die = -1;
  int rail_worst_phase = -1;
  int rail_worst_error = -256;  // error LSB, every die out of reset
  int rail_off_polls = 0;  // frame polls with a watched die not switching every live phase
  int rail_alert_pulls = 0;

  // DIES
  for (genvar d = 0; d < DIES; d++) begin : g_die
    logic                  clk = 1'b0;
    longint                cycle = 0;
    wire        [    11:0] paddr;
    wire                   psel;
    wire                   penable;
    wire                   pwrite;
    wire        [    31:0] pwdata;
    wire        [    31:0] prdata;
    wire                   pready;
    wire                   pslverr;
    wire        [ 2*P-1:0] pwm;
    wire        [10*P-1:0] isense;
    wire        [   P-1:0] isense_valid;
    wire signed [     8:0] verr;
    wire                   verr_valid;
    wire                   data_pull;
    wire                   sync_pull;
    wire                   alert_pull;
    wire                   rout;
    wire                   rin;
    wire                   data_in;
    wire                   sync_in;
    wire                   alert_in;  // a net of its own, so that a die's view can be forced
    logic                  sync_cut = 1'b0;  // driven by the mark-loss model

    assign rin = rin_stuck_high[d] ? 1'b1 : rin_stuck_low[d] ? 1'b0 : die_rout[(d+DIES-1)%DIES];
    assign data_in = (data_open[d] || data_deaf[d]) ? 1'b1 : data_line;
    assign die_data_pull[d] = data_pull && !data_open[d] && !data_pull_cut[d];
    assign sync_in = (sync_pin_open[d] || sync_cut) ? 1'b1 : sync_line;
    assign alert_in = alert_line;
    assign die_sync_pull[d] = sync_pull && !sync_open && !sync_pin_open[d];
    assign die_alert_pull[d] = alert_pull;
    assign die_rout[d] = rout;
    assign die_pwm[2*P*d+:2*P] = pwm;

    // CLOCK
    // Edges are placed on an absolute grid, so the rounding of each delay
    // to the time precision does not build up into a frequency error.
    initial begin
      real half, start;
      longint edges;
      wait (setup_done);
      half = clock_ns[d] / 2.0;
      #(clock_phase_ns[d]);
      start = $realtime;
      edges = 0;
      forever begin
        // a clock retuned at run time starts a new grid at this edge
        if (clock_ns[d] / 2.0 != half) begin
          half = clock_ns[d] / 2.0;
          start = $realtime;
          edges = 0;
        end
        edges++;
        #(start + edges * half - $realtime);
        clk = ~clk;
        if (clk) cycle++;
      end
    end

    kvr_top #(
        .PHASES_PER_DIE(P),
        .MAX_DIES(MAX_DIES),
        .DITHER_BITS(DITHER_BITS)
    ) u_dut (
        .clk(clk),
        .rst_n(die_rst_n[d]),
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
        .data_i(data_in),
        .data_pull_o(data_pull),
        .sync_i(sync_in),
        .sync_pull_o(sync_pull),
        .alert_i(alert_in),
        .alert_pull_o(alert_pull),
        .rin_i(rin),
        .rout_o(rout)
    );

    assign trace_verr[d] = verr;
    assign trace_integ[d] = u_dut.u_vloop.vloop_integ_q;
    assign trace_ontime[d] = 20'(u_dut.u_vloop.vloop_ontime_s4_o);
    assign trace_share[d] = 16'(u_dut.u_vloop.share_err_i);
    assign trace_softstart[d] = 17'(u_dut.u_vloop.vloop_ss_q);
    assign trace_flags[d] = {
      u_dut.u_vloop.enum_run_i, u_dut.u_vloop.vloop_pending_q, u_dut.u_vloop.vloop_regulating_o
    };

    // STAGES
    // An open phase has its stage cut from the inductor but still reports
    // currents, so it is live at the token and absent at charging.
    for (genvar p = 0; p < P; p++) begin : g_stage
      wire [1:0] bridge;

      kvr_stage_model #(
          .INDEX(d * P + p)
      ) u_stage (
          .clk(clk),
          .pwm(pwm[2*p+:2]),
          .current(phase_current[d*P+p]),
          .absent(1'b0),
          .armed(stages_armed),
          .bridge(bridge),
          .isense(isense[10*p+:10]),
          .isense_valid(isense_valid[p])
      );

      assign plant_bridge[2*(d*P+p)+:2] = phase_open[d][p] ? 2'b00 : bridge;

      initial begin
        wait (setup_done);
        u_stage.sense_phase = twins ? 8 * p + 3 : sense_phase[d][p];
        u_stage.noise_lsb = noise_lsb;
        u_stage.noise_state = noise_seed(twins ? 0 : d, 1 + p);
      end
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

    initial begin
      wait (setup_done);
      u_adc.offset_v = adc_offset_v[d];
      u_adc.noise_lsb = noise_lsb;
      u_adc.noise_state = noise_seed(twins ? 0 : d, 0);
      if (twins) u_adc.phase = 5;
    end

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

    initial begin
      logic [31:0] data;
      logic slverr;
      forever begin
        wait (apb_req[d] != apb_ack[d]);
        data = '0;
        if (apb_write[d]) u_apb.write(apb_addr[d], apb_wdata[d], slverr);
        else u_apb.read(apb_addr[d], data, slverr);
        apb_rdata[d] = data;
        apb_err[d]   = slverr;
        apb_ack[d]   = apb_req[d];
      end
    end

    // PIN MONITORS
    logic [2*P-1:0] pwm_last = '0;

    always @(pwm) begin
      for (int p = 0; p < P; p++)
      if (pwm[2*p+:2] === KVR_PWM_HIGH && pwm_last[2*p+:2] !== KVR_PWM_HIGH) begin
        note_turn_on(d, p, $realtime);
        if (step_armed && step_first_ns >= 0.0 && first_high_ns[d*P+p] < 0.0)
          first_high_ns[d*P+p] = $realtime;
      end
      pwm_last = pwm;
    end

    always @(posedge data_pull) note_pull_start(d);

    always @(posedge sync_pull) begin
      sync_pulls[d]++;
      note_sync(d, $realtime);
    end

    // Several senders make DATA faults that the link is specified to flag
    // and retry, so DATA faults seen by the frame checker are counted and
    // reported here. Ring faults and long pulls stay errors.
    initial u_dut.u_frame_checker.line_errors_expected = 1'b1;

    always @(posedge clk) begin
      pwm_checker_errors[d] = u_dut.u_pwm_checker.errors;
      frame_checker_errors[d] = u_dut.u_frame_checker.errors;
      data_faults[d] = {
        u_dut.u_frame_checker.u_data.code_violations[7:0],
        u_dut.u_frame_checker.u_data.crc_errors[7:0],
        u_dut.u_frame_checker.u_data.timing_errors[7:0],
        u_dut.u_frame_checker.u_data.window_errors[7:0]
      };
      apb_bfm_errors[d] = u_apb.errors;
    end

    always @(posedge clk)
      if (rail_watch && verr_valid === 1'b1 && die_rst_n[d] === 1'b1 && verr > rail_worst_error)
        rail_worst_error = verr;

    // LOAD-STEP AND RELEASE DETECTION, two samples beyond a window as the die sees them
    int beyond = 0;
    int below = 0;
    bit skipping = 1'b0;

    always @(posedge clk) begin
      if (verr_valid === 1'b1 && die_rst_n[d]) begin
        below = (verr < -release_window) ? below + 1 : 0;
        if (below >= 2 && !skipping) begin
          skipping = 1'b1;
          skip_starts.push_back($realtime);
        end else if (below == 0 && skipping) begin
          skipping = 1'b0;
          skip_ends.push_back($realtime);
        end
      end
    end

    always @(posedge clk) begin
      if (verr_valid === 1'b1 && die_rst_n[d]) begin
        beyond = (verr > step_window) ? beyond + 1 : 0;
        if (beyond >= 2 && step_armed && detect_ns[d] < 0.0) begin
          detect_ns[d] = $realtime;
          if (step_first_ns < 0.0) begin
            step_first_ns = $realtime;
            step_first_die = d;
            step_pins = die_pwm;
          end
        end
      end
    end
  end

  // FRAMES ON DATA, timed by the first die's clock
  // No die delivers a probe (a FAULT frame with id 0 and fault code 15), so
  // probes are kept out of the frame log that the monitors read as the dies'
  // view, and only their ends are kept.
  localparam logic [23:0] PROBE_PAYLOAD = 24'hf00000;
  frame_t data_frames[$];
  real probe_ns[$];  // end of each probe's error window

  function automatic bit is_probe(input frame_t frame);
    return frame.ftype == KVR_FT_FAULT && frame.id == 8'h00 && frame.payload == PROBE_PAYLOAD;
  endfunction

  kvr_frame_decoder #(
      .RING(1'b0),
      .NAME("DATA")
  ) u_data_decoder (
      .clk(g_die[0].clk),
      .enable(1'b1),
      .line(data_line),
      .bit_cycles(8'(bit_cycles))
  );

  real data_frame_ns[$];  // end of each frame's error window

  initial begin
    forever begin
      @(u_data_decoder.frame_done);
      if (is_probe(u_data_decoder.last)) begin
        probe_ns.push_back($realtime);
      end else begin
        data_frames.push_back(u_data_decoder.last);
        data_frame_ns.push_back($realtime);
      end
    end
  end

  // GLITCHES IN THE ERROR WINDOW OF COMMIT FRAMES
  // A glitch of GLITCH_CYCLES is placed at the next offset of the list in the
  // window of every CONFIG and ACTIVE frame while glitch_commit is set. The
  // line model adds its delay twice to a glitch, once before and once on the
  // line, so the call is made that much earlier.
  bit glitch_commit = 1'b0;
  int glitch_offsets[5] = '{-2, 10, 22, 35, 46};  // cycles from the window start
  int glitch_next = 0;
  int glitches_done = 0;

  initial begin
    int last_bit;
    wait (setup_done);
    last_bit = -1;
    forever begin
      @(posedge g_die[0].clk);
      if (glitch_commit && u_data_decoder.bit_index == KVR_FRAME_BITS - 1 &&
          last_bit != KVR_FRAME_BITS - 1 && (u_data_decoder.type_seen == KVR_FT_CONFIG ||
                                             u_data_decoder.type_seen == KVR_FT_ACTIVE)) begin
        fork
          automatic int offset = glitch_offsets[glitch_next%5];
          automatic real tick = clock_ns[0];
          automatic logic [3:0] ftype = u_data_decoder.type_seen;
          begin
            #((bit_cycles + offset) * tick - 2.0 * DATA_LINE_NS);
            $display(
                "tb_stack: glitch of %0d cycles at %0d cycles into the window of a type %0d frame",
                GLITCH_CYCLES, offset, ftype);
            u_data_line.glitch(GLITCH_CYCLES * tick);
          end
        join_none
        glitch_next++;
        glitches_done++;
      end
      last_bit = u_data_decoder.bit_index;
    end
  end

  // FRAME STARTS THAT MEET
  // A round begins with the first pull after the line has been idle, and
  // every die that pulls within a line delay and 3 cycles of it started
  // together with it.
  real line_rise_ns = 0.0;
  real round_ns = -1.0e12;
  int  round_size = 0;
  int  rounds = 0;
  int  rounds_shared = 0;
  int  most_starters = 0;

  always @(posedge data_line) line_rise_ns = $realtime;

  function automatic void note_pull_start(input int d);
    if ($realtime - round_ns <= DATA_LINE_NS + 3 * CLK_NS) begin
      round_size++;
      if (round_size == 2) rounds_shared++;
      if (round_size > most_starters) most_starters = round_size;
    end else if (data_line === 1'b1 && $realtime - line_rise_ns >= 2 * bit_cycles * CLK_NS) begin
      round_ns   = $realtime;
      round_size = 1;
      rounds++;
    end
  endfunction

  // RESULTS
  int errors = 0;
  int checks = 0;

  task automatic check(input bit ok, input string name, input string detail = "");
    checks++;
    if (ok) begin
      $display("CHECK PASS %s %s", name, detail);
    end else begin
      errors++;
      $display("CHECK FAIL %s %s (at %0.1f us)", name, detail, $realtime / 1000.0);
    end
  endtask

  task automatic measure(input string name, input real value, input real limit);
    $display("MEASURE %s %0.3f %0.3f", name, value, limit);
    check(value <= limit, {"target_", name}, $sformatf("%0.3f <= %0.3f", value, limit));
  endtask

  task automatic report(input string name, input real value);
    $display("MEASURE %s %0.3f -", name, value);
  endtask

  // HELPERS
  task automatic wait_cycles(input longint count);
    repeat (count) @(posedge g_die[0].clk);
  endtask

  task automatic apb(input int d, input bit write, input logic [11:0] addr,
                     input logic [31:0] wdata, output logic [31:0] rdata);
    while (apb_busy[d]) #(1);
    apb_busy[d]  = 1'b1;
    apb_write[d] = write;
    apb_addr[d]  = addr;
    apb_wdata[d] = wdata;
    apb_req[d]++;
    // Polled, because a wait on an element picked by a variable index was
    // seen to miss its wake-up in one simulator.
    while (apb_ack[d] != apb_req[d]) #(1);
    rdata = apb_rdata[d];
    if (apb_err[d] !== 1'b0)
      check(1'b0, "apb_transfer", $sformatf("die %0d PSLVERR at 0x%03h", d, addr));
    apb_busy[d] = 1'b0;
  endtask

  task automatic write_reg(input int d, input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] back;
    apb(d, 1'b1, addr, data, back);
    apb(d, 1'b0, addr, 32'h0, back);
    if (back !== data)
      check(1'b0, "register_readback", $sformatf(
            "die %0d 0x%03h wrote 0x%08h read 0x%08h", d, addr, data, back));
  endtask

  task automatic read_reg(input int d, input logic [11:0] addr, output logic [31:0] data);
    apb(d, 1'b0, addr, 32'h0, data);
  endtask

  // SETUP
  function automatic real draw_ppm();
    return real'($urandom_range(2 * PPM_LIMIT)) - PPM_LIMIT;
  endfunction

  task automatic setup();
    int ppm_step, ppm_spread, stuck_at, open_die, open_phase;
    real ppm_base;
    string stuck;
    bit distinct;
    for (int d = 0; d < DIES; d++) begin
      ppm[d] = 0.0;
      clock_phase_ns[d] = $urandom_range(2352) / 1000.0;
      release_delay_ns[d] = 0.0;
      adc_offset_v[d] = 0.0;
      rin_stuck_high[d] = 1'b0;
      rin_stuck_low[d] = 1'b0;
      phase_open[d] = '0;
      data_open[d] = 1'b0;
      data_deaf[d] = 1'b0;
      data_pull_cut[d] = 1'b0;
      sync_pin_open[d] = 1'b0;
      sync_mark_lost[d] = 1'b0;
      die_isolated[d] = 1'b0;
      last_turn_on[d] = -1.0;
      sync_pulls[d] = 0;
      die_index[d] = -1;
      die_state[d] = -1;
      detect_ns[d] = -1.0;
      for (int p = 0; p < 4; p++) die_slot[d][p] = -1;
    end

    // clock offsets, distinct unless the dies are twins
    if ($value$plusargs("ppm_step=%d", ppm_step)) begin
      for (int d = 0; d < DIES; d++)
      ppm[d] = (DIES == 1) ? 0.0 : -ppm_step / 2.0 + ppm_step * d / real'(DIES - 1);
    end else if ($value$plusargs("ppm_spread=%d", ppm_spread)) begin
      // every die within ppm_spread of the others, in steps of 0.1 ppm
      ppm_base = real'($urandom_range(2 * PPM_LIMIT - ppm_spread)) - PPM_LIMIT;
      do begin
        distinct = 1'b1;
        for (int d = 0; d < DIES; d++)
          ppm[d] = ppm_base + real'($urandom_range(10 * ppm_spread)) / 10.0;
        for (int a = 0; a < DIES; a++)
        for (int b = a + 1; b < DIES; b++) if (ppm[a] == ppm[b]) distinct = 1'b0;
      end while (!distinct);
    end else begin
      do begin
        distinct = 1'b1;
        for (int d = 0; d < DIES; d++) ppm[d] = draw_ppm();
        for (int a = 0; a < DIES; a++)
        for (int b = a + 1; b < DIES; b++) if (ppm[a] == ppm[b]) distinct = 1'b0;
      end while (!distinct);
    end
    // A die's offset given as +ppmD=VALUE replaces its draw, which is kept
    // so that the later draws do not move.
    for (int d = 0; d < DIES; d++) begin
      int given;
      if ($value$plusargs($sformatf("ppm%0d=%%d", d), given)) ppm[d] = given;
    end
    // Every die on one clock, released in turn so that the ring timing, and
    // with it the nonce, differs. The dies then enter RUN in the same cycle
    // and their SHARE requests meet at every interval.
    if (scenario == "simultaneous") begin
      for (int d = 0; d < DIES; d++) begin
        ppm[d] = 0.0;
        clock_phase_ns[d] = 0.0;
        release_delay_ns[d] = 97.0 * d;
      end
    end
    // Twins differ at most in the clock offsets given as +ppmD=VALUE.
    if (scenario == "twins" || scenario == "twins_drift") begin
      twins = 1'b1;
      for (int d = 0; d < DIES; d++) begin
        int given;
        ppm[d] = $value$plusargs($sformatf("ppm%0d=%%d", d), given) ? real'(given) : 0.0;
        clock_phase_ns[d] = 0.0;
      end
    end
    // The last twin lags by half a nanosecond, because edges that fall in one
    // time step leave the order of the two dies' samples to the simulator.
    // With +drift_at_run the twins start on one clock and the drift is set
    // once both run, so that they meet at one index.
    if (scenario == "twins_drift" && !$test$plusargs("drift_at_run")) begin
      ppm[DIES-1] = 1.0;
      clock_phase_ns[DIES-1] = 0.5;
      void'($value$plusargs("drift_ppm=%f", ppm[DIES-1]));
      void'($value$plusargs("twin_phase_ns=%f", clock_phase_ns[DIES-1]));
    end

    // ADC offsets of up to 1 LSB, or of exactly +1 and -1 LSB on alternate dies
    if ($test$plusargs("adc_offsets"))
      for (int d = 0; d < DIES; d++)
        adc_offset_v[d] = (real'($urandom_range(2000)) / 1000.0 - 1.0) * ADC_LSB;
    if (scenario == "share_offsets")
      for (int d = 0; d < DIES; d++) adc_offset_v[d] = (d % 2 == 0) ? ADC_LSB : -ADC_LSB;

    // loop gains
    kp_setting = KP_ONE_PHASE / PHASES;
    ki_setting = (KI_ONE_PHASE / PHASES > 0) ? KI_ONE_PHASE / PHASES : 1;
    kd_setting = KD_ONE_PHASE / PHASES;
    void'($value$plusargs("kp=%d", kp_setting));
    void'($value$plusargs("ki=%d", ki_setting));
    void'($value$plusargs("kd=%d", kd_setting));
    void'($value$plusargs("softstart=%d", softstart_setting));
    void'($value$plusargs("share_gain=%d", share_gain));
    void'($value$plusargs("bump=%d", step_bump));

    // stuck ring input, counted in ring order from a starter that is
    // released early so that it wins contention
    if (scenario == "stuck_rin") begin
      stuck = "high";
      stuck_at = 0;
      void'($value$plusargs("stuck=%s", stuck));
      void'($value$plusargs("stuck_at=%d", stuck_at));
      forced_starter = $urandom_range(DIES - 1);
      for (int d = 0; d < DIES; d++) if (d != forced_starter) release_delay_ns[d] = 8000.0;
      if (stuck == "low") rin_stuck_low[(forced_starter+stuck_at)%DIES] = 1'b1;
      else rin_stuck_high[(forced_starter+stuck_at)%DIES] = 1'b1;
      $display("tb_stack: starter die %0d, RIN of die %0d stuck %s", forced_starter,
               (forced_starter + stuck_at) % DIES, stuck);
    end

    if (scenario == "absent_phase") begin
      open_die = $urandom_range(DIES - 1);
      open_phase = $urandom_range(P - 1);
      phase_open[open_die][open_phase] = 1'b1;
      $display("tb_stack: phase %0d of die %0d absent at charging", open_phase, open_die);
    end
    if (scenario == "equal_charge") charge_threshold = CHARGE_THRESHOLD_EQUAL;

    for (int d = 0; d < DIES; d++) begin
      clock_ns[d] = CLK_NS / (1.0 + ppm[d] * 1.0e-6);
      $display(
          "tb_stack: die %0d clock %0.1f ppm, phase %0.3f ns, release +%0.0f ns, ADC %0.2f LSB", d,
          ppm[d], clock_phase_ns[d], release_delay_ns[d], adc_offset_v[d] / ADC_LSB);
    end

    // inductances within 20% of nominal, except for equal charge times
    for (int g = 0; g < PHASES; g++)
      if (scenario != "equal_charge" && !twins)
        u_plant.set_inductance(g, 150.0e-9 * (1.0 + L_SPREAD * (real'($urandom_range(2000
                               )) / 1000.0 - 1.0)));

    // Every stage samples on its own count. The draws come last so that the
    // earlier draws of a seed are kept.
    for (int d = 0; d < DIES; d++) begin
      for (int p = 0; p < 4; p++) sense_phase[d][p] = $urandom_range(31);
      if (!twins)
        $display("tb_stack: die %0d current samples at cycles %0d %0d %0d %0d of 32", d,
                 sense_phase[d][0], sense_phase[d][1], sense_phase[d][2], sense_phase[d][3]);
    end
  endtask

  // CONFIGURATION OF ONE DIE
  task automatic configure(input int d);
    logic [31:0] share;
    if (reset_values || scenario == "reset_values") begin
      write_reg(d, KVR_REG_CTRL, 32'h0000_00f1);
      return;
    end
    write_reg(d, KVR_REG_KP, kp_setting);
    write_reg(d, KVR_REG_KI, ki_setting);
    write_reg(d, KVR_REG_KD, kd_setting);
    write_reg(d, KVR_REG_STEP_WINDOW, (release_window << 16) | step_window);
    write_reg(d, KVR_REG_SOFTSTART, softstart_setting);
    if (step_bump >= 0) write_reg(d, KVR_REG_STEP_CTRL, (step_bump << 16) | STEP_LIMIT_RESET);
    if (share_gain >= 0) begin
      read_reg(d, KVR_REG_SHARE, share);
      write_reg(d, KVR_REG_SHARE, {share[31:8], 8'(share_gain)});
    end
    write_reg(d, KVR_REG_CHARGE, (charge_threshold << 16) | CHARGE_ONTIME);
    write_reg(d, KVR_REG_CHARGE_TIME, (CHARGE_TIMEOUT << 16) | CHARGE_SETTLE);
    corner_configure(d);

    // Only while the die is disabled, as the bus settings require
    if (line_delay >= 0 || bit_cycles != KVR_BIT_CYCLES_DEFAULT ||
        share_interval != SHARE_INTERVAL_RESET) begin
      write_reg(d, KVR_REG_CTRL, 32'h0000_00f0);
      write_reg(d, KVR_REG_BUS,
                (share_interval << 16) | (((line_delay >= 0) ? line_delay :
                                                            LINE_DELAY_RESET) << 8) | bit_cycles);
      write_reg(d, KVR_REG_CTRL, 32'h0000_00f1);
    end
  endtask

  task automatic configure_all();
    for (int d = 0; d < DIES; d++) begin
      fork
        automatic int dd = d;
        configure(dd);
      join_none
    end
    wait fork;
  endtask

  // REGISTER MONITOR
  // Reads every die's status and updates the state the pin checks use.
  // The dies in RUN must agree on D and N, and the active phases of the
  // dies in RUN must hold distinct slots below N, all N of them once
  // every die with an index runs.
  bit poll_enable = 1'b0;
  bit stack_complete;
  bit stack_transient = 1'b0;  // a die has left, and the commit that drops it may not have come
  int agree_errors = 0;
  int perm_errors = 0;
  int polls = 0;

  task automatic poll_die(input int d);
    logic [31:0] status, stack, slots;
    if (die_rst_n[d] !== 1'b1) begin
      die_state[d]  = -1;
      die_index[d]  = -1;
      die_leader[d] = 1'b0;
      die_active[d] = '0;
      return;
    end
    read_reg(d, KVR_REG_STATUS, status);
    read_reg(d, KVR_REG_STACK, stack);
    read_reg(d, KVR_REG_SLOTS, slots);
    die_state[d] = status[2:0];
    die_index[d] = status[7] ? int'(status[6:4]) : -1;
    die_leader[d] = status[8];
    die_regulating[d] = status[11];
    die_live[d] = status[19:16];
    die_active[d] = status[23:20];
    die_dies[d] = stack[3:0];
    die_phases[d] = stack[9:4];
    die_perm_valid[d] = stack[15];
    die_epoch[d] = stack[14:10];
    die_fallback[d] = status[10];
    for (int p = 0; p < 4; p++) die_slot[d][p] = (p < P) ? int'(slots[8*p+:5]) : -1;
  endtask

  function automatic string die_line(input int d);
    return $sformatf(
        "die %0d state %0d index %0d leader %0d D %0d N %0d valid %0d live %b active %b slots %0d %0d %0d %0d",
        d,
        die_state[d],
        die_index[d],
        die_leader[d],
        die_dies[d],
        die_phases[d],
        die_perm_valid[d],
        die_live[d],
        die_active[d],
        die_slot[d][0],
        die_slot[d][1],
        die_slot[d][2],
        die_slot[d][3]
    );
  endfunction

  task automatic check_agreement(input bit require_complete);
    int n, dcount, first, used[32], active_count, leaders;
    bit bad_agree, bad_perm, stack_transient_held;
    string detail;
    first = -1;
    bad_agree = 1'b0;
    bad_perm = 1'b0;
    leaders = 0;
    active_count = 0;
    stack_complete = 1'b1;
    stack_transient_held = 1'b0;
    foreach (used[s]) used[s] = 0;
    for (int d = 0; d < DIES; d++) begin
      if (die_isolated[d]) continue;
      if (die_state[d] == KVR_ST_RUN && hold_allowed(d) && die_active[d] == 0) begin
        if (die_leader[d]) leaders++;
        continue;
      end
      if (die_state[d] == KVR_ST_RUN) begin
        if (die_leader[d]) leaders++;
        if (first < 0) begin
          first = d;
          n = die_phases[d];
          dcount = die_dies[d];
        end else if (die_phases[d] != n || die_dies[d] != dcount) bad_agree = 1'b1;
        if (!die_perm_valid[d]) bad_perm = 1'b1;
        for (int p = 0; p < P; p++)
        if (die_active[d][p]) begin
          active_count++;
          if (die_slot[d][p] >= die_phases[d]) bad_perm = 1'b1;
          else used[die_slot[d][p]]++;
        end
      end else if (die_index[d] >= 0 || die_state[d] < 0) begin
        stack_complete = 1'b0;
      end
    end
    if (first < 0) return;

    // A die that holds its phases off after a full switch it could not see
    // keeps their slots once it holds the same N.
    for (int d = 0; d < DIES; d++)
      if (!die_isolated[d] && die_state[d] == KVR_ST_RUN && hold_allowed(d) && die_active[d] == 0)
        if (die_phases[d] == n) begin
          for (int p = 0; p < P; p++)
          if (die_live[d][p] && die_slot[d][p] < n) begin
            active_count++;
            used[die_slot[d][p]]++;
          end
        end else begin
          stack_transient_held = 1'b1;
        end
    for (int s = 0; s < 32; s++) if (used[s] > 1) bad_perm = 1'b1;
    if ((stack_complete && !stack_transient && !stack_transient_held) || require_complete) begin
      if (active_count != n) bad_perm = 1'b1;
      for (int s = 0; s < n; s++) if (used[s] != 1) bad_perm = 1'b1;
      if (leaders != 1) bad_agree = 1'b1;
    end
    if (bad_agree) begin
      agree_errors++;
      if (agree_errors <= REPORT_LIMIT) begin
        $display("monitor: dies in RUN disagree on D or N, or %0d leaders", leaders);
        for (int d = 0; d < DIES; d++) $display("  %s", die_line(d));
      end
    end
    if (bad_perm) begin
      perm_errors++;
      if (perm_errors <= REPORT_LIMIT) begin
        $display("monitor: active slots are not a bijection on 0..%0d", n - 1);
        for (int d = 0; d < DIES; d++) $display("  %s", die_line(d));
      end
    end
  endtask

  task automatic poll_all();
    for (int d = 0; d < DIES; d++) poll_die(d);
    update_leader();
  endtask

  initial begin
    wait (setup_done);
    forever begin
      wait (poll_enable);
      poll_all();
      check_agreement(1'b0);
      polls++;
      wait_cycles(8 * FRAME_CYCLES);
    end
  end

  // PIN MONITOR
  // Every turn-on of a die in RUN must fall within slot_limit counts of
  // its slot (SLOT_LIMIT, or FALLBACK_LIMIT with SYNC stuck), which is the
  // leader's SYNC pull plus s x T/N in the leader's clock. Turn-ons are
  // binned to the nearest slot of the leader's frame, and no slot may hold
  // two. With the fill check on, every slot of every frame holds one.
  typedef struct {
    int  die;
    int  phase;
    real at;
  } turn_on_t;

  turn_on_t turn_ons[$];
  real leader_rises[$];
  longint leader_frames = 0;
  int leader_die = -1;
  bit pin_check = 1'b0;
  bit alert_low = 1'b0;
  int alert_pulls = 0;
  int forced_turn_ons = 0;
  bit trace_pins = 1'b0;
  bit fill_check = 1'b0;
  longint fill_from_frame = -1;
  int frame_fill[longint];
  int pin_checked = 0;
  int leader_checked = 0;
  int leader_offset_errors = 0;
  int slot_errors = 0;
  int double_errors = 0;
  int noslot_errors = 0;
  int reset_turn_ons = 0;  // made just before a reset of the die, not placed
  real die_reset_at[DIES];  // last fall of each die's reset

  for (genvar g = 0; g < DIES; g++) begin : g_reset_time
    always @(negedge die_rst_n[g]) die_reset_at[g] = $realtime;
  end
  int empty_errors = 0;
  real worst_slot_error = 0.0;
  longint first_slot_error_frame = -1;

  function automatic void update_leader();
    int found;
    found = -1;
    for (int d = 0; d < DIES; d++)
    if (die_state[d] == KVR_ST_RUN && die_leader[d] && !die_isolated[d] && found < 0) found = d;
    if (found != leader_die) begin
      leader_die = found;
      leader_rises.delete();
      turn_ons.delete();
      frame_fill.delete();
      fill_from_frame = -1;
    end
  endfunction

  function automatic void note_turn_on(input int d, input int p, input real at);
    turn_on_t item;
    if (trace_pins) $display("trace turn-on die %0d phase %0d at %0.3f", d, p, at);
    last_turn_on[d] = at;
    if (rail_watch && rail_dies[d] && rail_last[d][p] >= 0.0) begin
      rail_gap(d, p, at);
      rail_last[d][p] = at;
    end
    if (near_check) begin
      item.die = d;
      item.phase = p;
      item.at = at;
      near_ons.push_back(item);
    end
    if (!pin_check || leader_die < 0) return;
    item.die = d;
    item.phase = p;
    item.at = at;
    turn_ons.push_back(item);
  endfunction

  function automatic void note_sync(input int d, input real at);
    if (trace_pins) $display("trace sync die %0d at %0.3f", d, at);
    if (d != leader_die) return;
    leader_rises.push_back(at);
    leader_frames++;
    if (leader_rises.size() > 4) void'(leader_rises.pop_front());
    if (pin_check) check_turn_ons();
    else turn_ons.delete();
  endfunction

  function automatic void check_turn_ons();
    real tick, now, slot_len, error, best, expected, rel, limit;
    int n, slot, best_frame, bin, count;
    bit fallback, relock, locked, known;
    longint frame_number, key;
    turn_on_t item;
    count = leader_rises.size();
    if (count < 3 || leader_die < 0) return;
    tick = clock_ns[leader_die];
    n = die_phases[leader_die];
    if (n <= 0) return;
    now = leader_rises[count-1];
    slot_len = PERIOD_COUNTS / n * tick;
    while (turn_ons.size() > 0 && turn_ons[0].at < now - 2.0 * slot_limit * tick) begin
      item = turn_ons.pop_front();
      if (item.at < leader_rises[0]) continue;
      if (under_all_on(item.at, item.at, tick)) begin
        forced_turn_ons++;
        continue;
      end
      // A reset clears the polled slots of its die, so a turn-on made just
      // before the reset can no longer be placed and is counted apart.
      if (die_reset_at[item.die] >= item.at) begin
        reset_turn_ons++;
        continue;
      end
      pin_checked++;
      slot = die_slot[item.die][item.phase];
      if (die_state[item.die] != KVR_ST_RUN || !die_active[item.die][item.phase] || slot < 0 ||
          slot >= n) begin
        noslot_errors++;
        if (noslot_errors <= REPORT_LIMIT)
          $display(
              "pin monitor: die %0d phase %0d turned on at %0.1f ns with no slot (%s)",
              item.die,
              item.phase,
              item.at,
              die_line(
                  item.die
              )
          );
        continue;
      end

      // nearest frame for the phase's own slot
      best = 1.0e9;
      best_frame = count - 1;
      for (int k = 0; k < count; k++) begin
        expected = leader_rises[k] + slot_time(slot, PERIOD_FIXED, n) * tick;
        error = (item.at - expected) / tick;
        if ((error < 0 ? -error : error) < (best < 0 ? -best : best)) begin
          best = error;
          best_frame = k;
        end
      end
      if ((best < 0 ? -best : best) > worst_slot_error)
        worst_slot_error = (best < 0 ? -best : best);
      limit = slot_limit;
      die_mode(item.die, item.at, fallback, relock, locked, known);
      if (fallback || relock) limit = (limit < FALLBACK_LIMIT) ? FALLBACK_LIMIT : limit;
      if (fallback) begin
        fallback_checked++;
        if ((best < 0 ? -best : best) > worst_fallback_error)
          worst_fallback_error = (best < 0 ? -best : best);
      end else if (relock) begin
        relock_checked++;
        if ((best < 0 ? -best : best) > worst_relock_error)
          worst_relock_error = (best < 0 ? -best : best);
      end else if (known && !locked) begin
        unlocked_checked++;
        if ((best < 0 ? -best : best) > worst_unlocked_error)
          worst_unlocked_error = (best < 0 ? -best : best);
      end else if (known && (best < 0 ? -best : best) > worst_locked_error) begin
        worst_locked_error = (best < 0 ? -best : best);
      end
      if (best > limit || best < -limit) begin
        slot_errors++;
        if (first_slot_error_frame < 0) first_slot_error_frame = leader_frames;
        if (slot_errors <= REPORT_LIMIT)
          $display(
              "pin monitor: die %0d phase %0d slot %0d of %0d turned on %0.2f counts off, leader frame %0d, %s",
              item.die,
              item.phase,
              slot,
              n,
              best,
              leader_frames,
              fallback ? "fallback" : relock ? "leaving fallback" : !known ? "no lock status" :
                  locked ? "locked" : "not locked"
          );
      end

      // The leader's own turn-ons come exactly at the integer part of
      // slot * floor(T / N) counts, or one count later on a dither carry.
      if (item.die == leader_die) begin
        int late;
        late = $rtoi((item.at - leader_rises[best_frame]) / tick + 1000.5) - 1000 -
            int'(slot_offset(slot, PERIOD_FIXED, n) >> 8);
        leader_checked++;
        if (late != 0 && !(DITHER_BITS > 0 && late == 1)) begin
          leader_offset_errors++;
          if (leader_offset_errors <= REPORT_LIMIT)
            $display(
                "pin monitor: leader phase %0d slot %0d turned on %0d counts from its offset",
                item.phase,
                slot,
                late
            );
        end
      end

      // occupancy of the nearest slot
      // Under the fallback limit a turn-on is binned to its own slot in its
      // nearest frame, because at 10 phases or more 5% of the period is
      // wider than half a slot and a turn-on within its limit can lie nearer
      // the next slot.
      rel = (item.at - leader_rises[best_frame]) / slot_len;
      bin = (limit > SLOT_LIMIT) ? slot : $rtoi(rel + 0.5 + 1000.0) - 1000;
      frame_number = leader_frames - count + best_frame;
      while (bin >= n) begin
        bin -= n;
        frame_number++;
      end
      while (bin < 0) begin
        bin += n;
        frame_number--;
      end
      key = frame_number * 64 + bin;
      if (frame_fill.exists(key)) begin
        frame_fill[key]++;
        double_errors++;
        if (double_errors <= REPORT_LIMIT)
          $display(
              "pin monitor: slot %0d of leader frame %0d turned on twice, die %0d phase %0d at %0.2f slots",
              bin,
              frame_number,
              item.die,
              item.phase,
              rel
          );
      end else begin
        frame_fill[key] = 1;
      end
    end

    // frames that no turn-on can reach any more
    if (under_all_on(
            now - 4 * PERIOD_COUNTS * tick, now, tick
        ) || near_release(
            now - 4 * PERIOD_COUNTS * tick, now, tick
        ))
      fill_from_frame = -1;
    else if (fill_check && fill_from_frame < 0) fill_from_frame = leader_frames + 1;
    if (fill_check && fill_from_frame >= 0 && leader_frames - 3 > fill_from_frame) begin
      frame_number = leader_frames - 3;
      for (int s = 0; s < n; s++)
      if (!frame_fill.exists(frame_number * 64 + s)) begin
        empty_errors++;
        if (empty_errors <= REPORT_LIMIT)
          $display("pin monitor: slot %0d of leader frame %0d had no turn-on", s, frame_number);
      end
    end
    begin
      longint stale[$];
      foreach (frame_fill[k]) if (k < (leader_frames - 8) * 64) stale.push_back(k);
      foreach (stale[i]) frame_fill.delete(stale[i]);
    end
  endfunction

  // SLOT SHARING ACROSS A COMMIT
  // Register polls lag a switch, so across a commit a second monitor needs
  // no slot at all. Two turn-ons of different phases closer than half the
  // shortest slot (T / PHASES) share a slot, whichever configuration each
  // die is in. All-on is left out as above.
  bit near_check = 1'b0;
  turn_on_t near_ons[$];
  int near_errors = 0;
  int near_checked = 0;

  initial begin
    real gap;
    turn_on_t first;
    wait (setup_done);
    gap = PERIOD_COUNTS / PHASES / 2.0 * CLK_NS;
    forever begin
      wait_cycles(FRAME_CYCLES);
      while (near_ons.size() > 0 && near_ons[0].at < $realtime - 2 * PERIOD_COUNTS * CLK_NS) begin
        first = near_ons.pop_front();
        if (under_all_on(first.at, first.at, CLK_NS)) continue;
        near_checked++;
        foreach (near_ons[j]) begin
          if (near_ons[j].at - first.at >= gap) break;
          if ((near_ons[j].die != first.die || near_ons[j].phase != first.phase) && !under_all_on(
                  near_ons[j].at, near_ons[j].at, CLK_NS
              )) begin
            near_errors++;
            if (near_errors <= REPORT_LIMIT)
              $display(
                  "pin monitor: die %0d phase %0d and die %0d phase %0d turned on %0.2f counts apart",
                  first.die,
                  first.phase,
                  near_ons[j].die,
                  near_ons[j].phase,
                  (near_ons[j].at - first.at) / CLK_NS
              );
          end
        end
      end
    end
  end

  // All-on turns every phase on outside its slot, so turn-ons from a few
  // cycles before the first ALERT pull to two frames after the line is
  // released again are counted but not checked. The detecting die turns
  // its phases on before its pull reaches the line.
  wire alert_any = (|die_alert_pull) || (alert_line === 1'b0);
  real alert_starts[$];
  real alert_ends[$];
  real skip_starts[$];  // load release at any die, from its second sample
  real skip_ends[$];

  always @(alert_any) begin
    if (alert_any) begin
      alert_low = 1'b1;
      alert_pulls++;
      alert_starts.push_back($realtime);
      if (trace_pins) $display("trace ALERT at %0.3f", $realtime);
    end else if (alert_low) begin
      alert_low = 1'b0;
      alert_ends.push_back($realtime);
    end
  end

  // A load release skips pulses, so frames near one are not checked for
  // empty slots. Starts and ends come from several dies and are not paired.
  function automatic bit near_release(input real from, input real to, input real tick);
    real last_start, last_end;
    last_start = (skip_starts.size() > 0) ? skip_starts[$] : -1.0e12;
    last_end   = (skip_ends.size() > 0) ? skip_ends[$] : -1.0e12;
    return (skip_starts.size() > skip_ends.size()) || last_start >= from - 2 * PERIOD_COUNTS * tick ||
        last_end >= from - 2 * PERIOD_COUNTS * tick;
  endfunction

  function automatic bit under_all_on(input real from, input real to, input real tick);
    for (int k = alert_starts.size() - 1; k >= 0; k--) begin
      if (to >= alert_starts[k] - 4 * tick &&
          (k >= alert_ends.size() || from <= alert_ends[k] + 2 * PERIOD_COUNTS * tick))
        return 1'b1;
      if (k < alert_ends.size() && alert_ends[k] + 2 * PERIOD_COUNTS * tick < from) break;
    end
    return 1'b0;
  endfunction

  task automatic pins_on(input bit fill);
    poll_all();
    turn_ons.delete();
    frame_fill.delete();
    fill_from_frame = -1;
    fill_check = fill;
    pin_check = 1'b1;
  endtask

  task automatic pins_off();
    pin_check  = 1'b0;
    fill_check = 1'b0;
  endtask

  // LOCK STATUS OF A TURN-ON
  // The mode can change anywhere between two STATUS reads, so a turn-on
  // takes the fallback limit when the read before it or the read after it
  // allows it. The read after exists only for a turn-on in the first half of
  // its frame, because turn-ons are checked at the leader's next SYNC pull.
  function automatic void die_mode(input int d, input real at, output bit fallback,
                                   output bit relock, output bit locked, output bit known);
    int earlier, later;
    earlier = -1;
    later = -1;
    fallback = 1'b0;
    relock = 1'b0;
    locked = 1'b0;
    known = 1'b0;
    for (int k = 0; k < mode_count[d] && k < MODE_POLLS; k++) begin
      int slot;
      slot = (mode_count[d] - 1 - k) % MODE_POLLS;
      if (mode_at[d][slot] <= at) begin
        earlier = slot;
        break;
      end
      later = slot;
    end
    if (earlier < 0) return;
    known = 1'b1;
    fallback = mode_fallback[d][earlier] || (later >= 0 && mode_fallback[d][later]);
    relock = !fallback && (mode_relock[d][earlier] || (later >= 0 && mode_relock[d][later]));
    locked = mode_locked[d][earlier] && (later < 0 || mode_locked[d][later]) && !fallback && !relock;
  endfunction

  // RAIL WATCH
  // A gap that overlaps all-on is not judged at the pins, since the phase is
  // held on there, so a die whose phases only all-on turns on is seen by the
  // frame poll instead.
  function automatic void rail_gap(input int d, input int p, input real at);
    real gap;
    gap = (at - rail_last[d][p]) / (PERIOD_COUNTS * CLK_NS);
    if (under_all_on(rail_last[d][p], at, CLK_NS)) return;
    if (gap > rail_worst_gap) begin
      rail_worst_gap = gap;
      rail_worst_die = d;
      rail_worst_phase = p;
    end
  endfunction

  task automatic rail_start(input bit [7:0] dies);
    rail_dies = dies;
    rail_worst_gap = 0.0;
    rail_worst_error = -256;
    rail_off_polls = 0;
    rail_alert_pulls = alert_pulls;
    for (int d = 0; d < DIES; d++)
      for (int p = 0; p < 4; p++)
        rail_last[d][p] = (dies[d] && p < P && die_live[d][p]) ? $realtime : -1.0;
    rail_watch = 1'b1;
  endtask

  task automatic rail_stop(input string name);
    logic [31:0] fault;
    int latched;
    for (int d = 0; d < DIES; d++)
      for (int p = 0; p < P; p++) if (rail_dies[d] && rail_last[d][p] >= 0.0) rail_gap(d, p, $realtime);
    rail_watch = 1'b0;
    report({name, "_alert_pulls"}, alert_pulls - rail_alert_pulls);
    check(frame_watch && rail_off_polls == 0, {name, "_phases_active"}, $sformatf(
          "%0d frame polls with a watched die out of RUN or with a live phase off", rail_off_polls));
    report({name, "_worst_gap_die"}, rail_worst_die);
    report({name, "_worst_gap_phase"}, rail_worst_phase);
    measure({name, "_worst_turn_on_gap_periods"}, rail_worst_gap, RAIL_GAP_LIMIT);
    measure({name, "_worst_error_lsb"}, rail_worst_error, UV_LIMIT);
    latched = 0;
    for (int d = 0; d < DIES; d++)
      if (die_rst_n[d] === 1'b1) begin
        read_reg(d, KVR_REG_FAULT, fault);
        if (fault[KVR_FAULT_UV_BIT]) latched++;
      end
    check(latched == 0, {name, "_no_uv"}, $sformatf("%0d dies with FAULT.UV", latched));
  endtask

  // CONFIGURATION IN FORCE, FROM THE FRAMES ON DATA
  // A frame is taken once its leader frame has started, so a configuration
  // is modelled on the table it was switched on.
  int model_time[TLM_PHASES];
  int model_owner[TLM_PHASES];
  int model_size = 0;
  int model_first[TLM_DIES];
  bit model_known[32];
  bit [7:0] model_members[32];
  int model_leader[32];
  int model_active[32];
  bit model_ready[32];
  int model_slot[32][TLM_PHASES];
  int model_count[32];
  int model_frames_read = 0;
  bit model_full[32];  // full set since a full switch
  int model_latest = -1;  // epoch of the last START or CONFIG
  int model_force = -1;  // epoch of the last read that matched the model
  int model_full_switches = 0;
  int model_overrides = 0;

  initial begin
    for (int g = 0; g < TLM_PHASES; g++) begin
      model_time[g]  = TLM_CHARGE_ABSENT;
      model_owner[g] = -1;
    end
    for (int i = 0; i < TLM_DIES; i++) model_first[i] = (i == 0) ? 0 : -1;
    for (int e = 0; e < 32; e++) begin
      model_known[e] = 1'b0;
      model_ready[e] = 1'b0;
      model_active[e] = 0;
      model_full[e] = 1'b0;
    end
  end

  function automatic void model_take(input frame_t frame);
    int g, e;
    e = frame.id[4:0];
    case (frame.ftype)
      KVR_FT_CHARGE, KVR_FT_SKIP, KVR_FT_TABLE: begin
        g = frame.payload[23:19];
        model_time[g] = (frame.ftype == KVR_FT_SKIP) ? TLM_CHARGE_ABSENT : int'(frame.payload[18:1]);
        model_owner[g] = (frame.ftype == KVR_FT_SKIP) ? 0 : int'(frame.id[7:5]);
        if (g + 1 > model_size) model_size = g + 1;
      end
      KVR_FT_ANNOUNCE: model_first[frame.id[7:5]] = frame.payload[23:19];
      KVR_FT_GRANT: model_first[frame.payload[15:13]] = frame.payload[12:8];
      KVR_FT_START: begin
        model_known[0] = 1'b1;
        model_members[0] = 8'((1 << frame.payload[23:20]) - 1);
        model_leader[0] = 0;
        model_active[0] = 0;
        model_ready[0] = 1'b0;
        model_full[0] = 1'b0;
        model_latest = 0;
      end
      // A repeat of the last CONFIG, or its GO, keeps what the model knows of it.
      KVR_FT_CONFIG: if (!(model_known[e] && model_latest == e)) begin
        model_known[e] = 1'b1;
        model_members[e] = frame.payload[22:15];
        model_leader[e] = frame.id[7:5];
        model_ready[e] = 1'b0;
        model_full[e] = 1'b0;
        model_latest = e;
      end
      KVR_FT_ACTIVE: begin
        model_active[e] = frame.payload[23:18];
        model_ready[e]  = 1'b0;
      end
      default: ;
    endcase
  endfunction

  function automatic void model_update(input real taken_before);
    while (model_frames_read < data_frames.size() && data_frame_ns[model_frames_read] < taken_before) begin
      if (data_frames[model_frames_read].crc_ok && !data_frames[model_frames_read].flagged)
        model_take(data_frames[model_frames_read]);
      model_frames_read++;
    end
  endfunction

  // Slots of an epoch, computed once after the switch into it.
  function automatic bit model_config(input int e);
    int slot[TLM_PHASES];
    if (!model_known[e]) return 1'b0;
    if (!model_ready[e]) begin
      model_count[e] = predict_config(model_size, model_time, model_owner, model_members[e],
                                      model_full[e] ? 0 : model_active[e], model_leader[e], slot);
      for (int g = 0; g < TLM_PHASES; g++) model_slot[e][g] = slot[g];
      model_ready[e] = 1'b1;
    end
    return 1'b1;
  endfunction

  // FULL SWITCH
  // The epoch in force is taken from the last read that matched the model,
  // because F of a commit is not followed here. A pending shed commit, one
  // with the members in force and A not 0, can only be the last CONFIG. The
  // switch overrides it, so every die that takes its epoch at F takes it
  // with the full set, and a die that switched it before its own full
  // switch is brought to the full set there.
  function automatic bit model_pending_shed();
    return model_latest >= 0 && model_force >= 0 && model_latest != model_force && model_known[model_latest] &&
        model_known[model_force] && model_members[model_latest] == model_members[model_force] &&
        model_active[model_latest] != 0 && !model_full[model_latest];
  endfunction

  function automatic void model_full_switch();
    model_full_switches++;
    if (model_force < 0) return;
    if (model_pending_shed()) begin
      model_full[model_latest] = 1'b1;
      model_ready[model_latest] = 1'b0;
      model_overrides++;
    end
    model_full[model_force] = 1'b1;
    model_ready[model_force] = 1'b0;
  endfunction

  function automatic bit model_shed_in_force();
    if (model_force < 0 || !model_known[model_force]) return 1'b1;
    return !model_full[model_force] && model_active[model_force] != 0;
  endfunction

  // The die needs the full switch while phases are shed in force or a shed
  // commit is pending.
  function automatic bit model_need();
    return model_shed_in_force() || model_pending_shed();
  endfunction

  // MARKED SYNC PULSES
  // Only a pulse that the leader pulls alone is measured, because merged
  // fallback pulses can hold the line low past the mark threshold.
  localparam int SYNC_WIDTH = KVR_LOCK_RESET[31:24];
  localparam real MARK_LOW_NS = (SYNC_WIDTH + SYNC_WIDTH / 2) * CLK_NS;
  real mark_low_ns = MARK_LOW_NS;  // from the SYNC_WIDTH written at start-up
  int sync_width_in_use = SYNC_WIDTH;
  real sync_fall_ns = -1.0;
  longint sync_fall_frame = 0;
  bit [DIES-1:0] sync_pullers;
  longint full_switch_frame = -1;
  int sync_marks = 0;

  always @(sync_line or die_sync_pull) begin
    bit [DIES-1:0] leader_only;
    if (sync_line === 1'b0) begin
      if (sync_fall_ns < 0.0) begin
        sync_fall_ns = $realtime;
        sync_fall_frame = leader_frames;
        sync_pullers = '0;
      end
      for (int d = 0; d < DIES; d++) if (die_sync_pull[d] === 1'b1) sync_pullers[d] = 1'b1;
    end else if (sync_fall_ns >= 0.0) begin
      leader_only = '0;
      if (leader_die >= 0) leader_only[leader_die] = 1'b1;
      if (leader_die >= 0 && sync_pullers == leader_only && $realtime - sync_fall_ns >= mark_low_ns) begin
        sync_marks++;
        full_switch_frame = sync_fall_frame + 1;
      end
      sync_fall_ns = -1.0;
    end
  end

  // FULL SWITCH OF THE WAIT FOR THE MARK
  // Every die is due at the end of every all-on and counts a wait from D to
  // D + 6, where D is the first frame start after its end of the all-on, or
  // the second when it ends late in its frame (lock specification, Wait for
  // the mark). A die that needs the switch holds at D + 5 and takes the full
  // set at D + 6, as does one that switched at a mark in the wait. A
  // switching die therefore shows its old set up to its D + 4 at the latest
  // and the full set from its D + 6 on, and the D of two dies are at most a
  // frame apart. The model takes the switch at the poll after the latest
  // D + 5, taken as the seventh frame start after the one before the end of
  // the all-on on the testbench's line. Need is read there from the model.
  // The frame starts are taken from the leader's pulls before the all-on,
  // because the leader may be lost in it. A later all-on before that switch
  // does not move it.
  real wait_ref_ns = -1.0;
  real wait_tick_ns = CLK_NS;
  real wait_from_ns = -1.0;
  real wait_switch_ns = -1.0;
  real mark_switch_ns = -1.0;
  int wait_switches = 0;  // ends of the wait that switched the model

  always @(alert_any)
    if (alert_any && leader_rises.size() > 0) begin
      wait_ref_ns  = leader_rises[$] - clock_ns[leader_die >= 0 ? leader_die : 0];
      wait_tick_ns = clock_ns[leader_die >= 0 ? leader_die : 0];
    end else if (!alert_any && wait_ref_ns >= 0.0 && wait_switch_ns < 0.0) begin
      real frame_ns, start;
      frame_ns = PERIOD_COUNTS * wait_tick_ns;
      start = wait_ref_ns + $floor(($realtime - wait_ref_ns) / frame_ns) * frame_ns;
      wait_from_ns = $realtime;
      wait_switch_ns = start + 7.0 * frame_ns;
    end

  // HOLD AT THE END OF THE WAIT
  // Any die may hold its phases off from its D + 5 to its D + 6, that is
  // between the sixth and the eighth frame start after the end of an
  // all-on. The register monitors leave such a die out as they do a die
  // that a scenario lets hold.
  real hold_window_from = -1.0;
  real hold_window_to = -1.0;

  // A later all-on that ends before the window closes widens it.
  always @(alert_any)
    if (!alert_any) begin
      real frame_ns;
      frame_ns = PERIOD_COUNTS * clock_ns[leader_die >= 0 ? leader_die : 0];
      if ($realtime > hold_window_to) hold_window_from = $realtime + 5.0 * frame_ns;
      hold_window_to = $realtime + 8.0 * frame_ns + LINE_NS + 64.0 * CLK_NS;
    end

  function automatic bit hold_allowed(input int d);
    return shed_hold_allowed[d] || ($realtime >= hold_window_from && $realtime <= hold_window_to);
  endfunction

  // FRAME MONITOR
  // Every die is read half a frame after the leader's SYNC pull, where no
  // die is near its frame start even in fallback. A die is switching when
  // it is in RUN with active phases and has turned a phase on since the
  // last poll.
  int frame_polls = 0;
  int config_errors = 0;  // polls with switching dies that differ
  int model_errors = 0;  // polls with a switching die off the model
  int model_unknown = 0;  // polls with an epoch the frames did not give
  int run_differ = 0;  // polls with dies in RUN on different epochs or N
  int switching_total = 0;

  task automatic frame_poll_die(input int d);
    logic [31:0] status, stack, slots;
    int slot;
    mon_read[d] = 1'b0;
    if (die_rst_n[d] !== 1'b1) begin
      relocking[d] = 1'b0;
      return;
    end
    read_reg(d, KVR_REG_STATUS, status);
    read_reg(d, KVR_REG_STACK, stack);
    read_reg(d, KVR_REG_SLOTS, slots);
    if (die_rst_n[d] !== 1'b1) return;
    mon_read[d] = 1'b1;
    mon_state[d] = status[2:0];
    mon_index[d] = status[7] ? int'(status[6:4]) : -1;
    mon_live[d] = status[19:16];
    mon_active[d] = status[23:20];
    mon_phases[d] = stack[9:4];
    mon_epoch[d] = stack[14:10];
    mon_leader_index[d] = stack[KVR_STACK_LEADER_LSB+:KVR_STACK_LEADER_W];
    for (int p = 0; p < 4; p++) mon_slot[d][p] = (p < P) ? int'(slots[8*p+:5]) : -1;
    slot = mode_count[d] % MODE_POLLS;
    mode_at[d][slot] = $realtime;
    mode_locked[d][slot] = status[KVR_STATUS_LOCKED];
    mode_fallback[d][slot] = status[KVR_STATUS_FALLBACK];
    if (status[KVR_STATUS_FALLBACK]) relocking[d] = 1'b1;
    else if (status[KVR_STATUS_LOCKED] || status[2:0] != KVR_ST_RUN) relocking[d] = 1'b0;
    mode_relock[d][slot] = relocking[d] && !status[KVR_STATUS_FALLBACK];
    mode_count[d]++;
  endtask

  function automatic string mon_line(input int d);
    return $sformatf(
        "die %0d state %0d index %0d epoch %0d N %0d leader %0d live %b active %b slots %0d %0d %0d %0d",
        d,
        mon_state[d],
        mon_index[d],
        mon_epoch[d],
        mon_phases[d],
        mon_leader_index[d],
        mon_live[d],
        mon_active[d],
        mon_slot[d][0],
        mon_slot[d][1],
        mon_slot[d][2],
        mon_slot[d][3]
    );
  endfunction

  task automatic frame_check(input real since);
    bit switching[DIES];
    int used[32], first, count, epoch, n, g, below;
    bit differ, off_model, unknown, run_split;
    string detail;
    first = -1;
    count = 0;
    differ = 1'b0;
    run_split = 1'b0;
    foreach (used[s]) used[s] = 0;
    if (full_switch_frame >= 0 && leader_frames >= full_switch_frame) begin
      full_switch_frame = -1;
      mark_switch_ns = $realtime;
      model_full_switch();
    end
    if (wait_switch_ns >= 0.0 && $realtime >= wait_switch_ns) begin
      if (model_need() || mark_switch_ns >= wait_from_ns) begin
        model_full_switch();
        wait_switches++;
      end
      wait_switch_ns = -1.0;
    end

    for (int d = 0; d < DIES; d++) begin
      switching[d] = mon_read[d] && mon_state[d] == KVR_ST_RUN && mon_active[d] != 0 &&
          last_turn_on[d] >= since;
      if (mon_read[d] && mon_state[d] == KVR_ST_RUN)
        for (int e = 0; e < d; e++)
          if (mon_read[e] && mon_state[e] == KVR_ST_RUN &&
            (mon_epoch[e] != mon_epoch[d] || mon_phases[e] != mon_phases[d]))
            run_split = 1'b1;
      if (!switching[d]) continue;
      count++;
      if (first < 0) begin
        first = d;
        epoch = mon_epoch[d];
        n = mon_phases[d];
      end else if (mon_epoch[d] != epoch || mon_phases[d] != n) differ = 1'b1;
      for (int p = 0; p < P; p++)
        if (mon_active[d][p]) begin
          if (mon_slot[d][p] >= mon_phases[d]) differ = 1'b1;
          else used[mon_slot[d][p]]++;
        end
    end
    foreach (used[s]) if (used[s] > 1) differ = 1'b1;
    if (run_split) run_differ++;
    if (rail_watch)
      for (int d = 0; d < DIES; d++)
        if (rail_dies[d] && mon_read[d] &&
            (mon_state[d] != KVR_ST_RUN || mon_active[d] != mon_live[d] || mon_live[d] == 0)) begin
          rail_off_polls++;
          if (rail_off_polls <= REPORT_LIMIT)
            $display("rail watch: %s, leader frame %0d", mon_line(d), leader_frames);
          break;
        end
    switching_total += count;
    if (count == 0) return;

    // against the stack model
    off_model = 1'b0;
    unknown = 1'b0;
    detail = "";
    for (int d = 0; d < DIES; d++) begin
      if (!switching[d]) continue;
      if (!model_config(mon_epoch[d]) || mon_index[d] < 0 || model_first[mon_index[d]] < 0) begin
        unknown = 1'b1;
        continue;
      end
      if (mon_phases[d] != model_count[mon_epoch[d]]) off_model = 1'b1;
      below = 0;
      for (int p = 0; p < P; p++)
        if (mon_live[d][p]) begin
          g = model_first[mon_index[d]] + below;
          below++;
          if (g >= TLM_PHASES) begin
            off_model = 1'b1;
            continue;
          end
          if (mon_active[d][p] != (model_slot[mon_epoch[d]][g] >= 0)) off_model = 1'b1;
          else if (mon_active[d][p] && mon_slot[d][p] != model_slot[mon_epoch[d]][g])
            off_model = 1'b1;
          detail = {detail, $sformatf(" g%0d:%0d/%0d", g, mon_active[d][p] ? mon_slot[d][p] : -1,
                                      model_slot[mon_epoch[d]][g])};
        end
    end
    if (unknown) model_unknown++;
    if (!differ && !off_model && !unknown) model_force = epoch;

    if (differ) begin
      config_errors++;
      if (config_errors <= REPORT_LIMIT) begin
        $display("frame monitor: switching dies differ in epoch, N or slots, leader frame %0d",
                 leader_frames);
        for (int d = 0; d < DIES; d++)
          $display("  %s%s", mon_line(d), switching[d] ? " switching" : "");
      end
    end
    if (off_model) begin
      model_errors++;
      if (model_errors <= REPORT_LIMIT) begin
        $display("frame monitor: a switching die is off the stack model, leader frame %0d, die/model%s",
                 leader_frames, detail);
        for (int d = 0; d < DIES; d++)
          $display("  %s%s model N %0d", mon_line(d), switching[d] ? " switching" : "",
                   (mon_read[d] && model_ready[mon_epoch[d]]) ? model_count[mon_epoch[d]] : -1);
      end
    end
  endtask

  initial begin
    longint seen, limit;
    real since;
    wait (setup_done);
    forever begin
      wait (frame_watch);
      since = $realtime;
      while (frame_watch) begin
        seen  = leader_frames;
        limit = g_die[0].cycle + 2 * FRAME_CYCLES;
        wait (leader_frames != seen || g_die[0].cycle >= limit || !frame_watch);
        if (!frame_watch) break;
        wait_cycles((leader_frames != seen) ? FRAME_CYCLES / 2 : 0);
        model_update((leader_rises.size() > 0) ? leader_rises[$] : $realtime - FRAME_CYCLES * CLK_NS);
        for (int d = 0; d < DIES; d++) begin
          fork
            automatic int dd = d;
            frame_poll_die(dd);
          join_none
        end
        wait fork;
        frame_polls++;
        frame_check(since);
        since = $realtime;
      end
    end
  end

  task automatic frame_report();
    if (frame_polls == 0) return;
    report("frame_polls", frame_polls);
    report("frame_polls_run_dies_differ", run_differ);
    report("frame_polls_without_model", model_unknown);
    report("switching_die_frames", switching_total);
    report("sync_marks_seen", sync_marks);
    report("model_full_switches", model_full_switches);
    report("model_overridden_commits", model_overrides);
    report("model_wait_switches", wait_switches);
    check(config_errors == 0, "monitor_switching_configuration", $sformatf(
          "%0d of %0d frames with switching dies on different epochs or N, or sharing a slot",
          config_errors, frame_polls));
    check(model_errors == 0, "monitor_configuration_model", $sformatf(
          "%0d of %0d frames with a switching die whose N, active phases or slots differ from the stack model",
          model_errors, frame_polls));
    report("slot_error_worst_locked_counts", worst_locked_error);
    report("slot_error_worst_unlocked_counts", worst_unlocked_error);
    report("slot_error_worst_fallback_counts", worst_fallback_error);
    report("slot_error_worst_leaving_fallback_counts", worst_relock_error);
    report("turn_ons_unlocked", unlocked_checked);
    report("turn_ons_fallback", fallback_checked);
    report("turn_ons_leaving_fallback", relock_checked);
  endtask

  // START-UP
  // Waits end_frame every die is in RUN or JOIN, polling the status registers.
  task automatic wait_settled(input longint timeout, output bit settled);
    longint limit;
    int running, joined, listening, isolated;
    limit   = g_die[0].cycle + timeout;
    settled = 1'b0;
    while (!settled && g_die[0].cycle < limit) begin
      wait_cycles(2000);
      poll_all();
      running  = 0;
      joined   = 0;
      isolated = 0;
      for (int d = 0; d < DIES; d++) begin
        if (die_isolated[d]) isolated++;
        else if (die_state[d] == KVR_ST_RUN) running++;
        else if (die_state[d] == KVR_ST_JOIN) joined++;
      end
      settled = running > 0 && running + joined + isolated == DIES;
    end
    for (int d = 0; d < DIES; d++) $display("tb_stack: %s", die_line(d));
  endtask

  function automatic int find_frames(input logic [3:0] ftype, ref frame_t found[$]);
    found.delete();
    foreach (data_frames[i])
    if (data_frames[i].ftype == ftype && data_frames[i].crc_ok && !data_frames[i].flagged)
      found.push_back(data_frames[i]);
    return found.size();
  endfunction

  enum_result_t expected;
  int table_times[TLM_PHASES];

  task automatic check_startup();
    int starter, leaders, start_count, enum_count, enum_tag;
    bit [3:0] live_mask[TLM_DIES];
    bit stuck[TLM_DIES];
    bit [3:0] absent[TLM_DIES];
    int model_slot[TLM_PHASES];
    int paired_slot[TLM_PHASES];
    frame_t frames[$];
    int voids;
    bit ok, paired_same;
    string detail;

    // one starter, taken as the die with index 0
    starter = -1;
    leaders = 0;
    for (int d = 0; d < DIES; d++) begin
      if (die_index[d] == 0 && starter < 0) starter = d;
      if (die_leader[d]) leaders++;
    end
    check(starter >= 0 && leaders == 1 && die_leader[starter], "one_starter", $sformatf(
          "die %0d has index 0, %0d leaders", starter, leaders));
    ok = 1'b1;
    detail = "";
    for (int a = 0; a < DIES; a++) begin
      if (die_state[a] == KVR_ST_RUN) detail = {detail, $sformatf(" %0d:%0d", a, die_index[a])};
      for (int b = a + 1; b < DIES; b++)
        if (die_state[a] == KVR_ST_RUN && die_state[b] == KVR_ST_RUN && die_index[a] == die_index[b])
          ok = 1'b0;
    end
    check(ok, "unique_indices", {"die:index in RUN", detail});
    if (forced_starter >= 0)
      check(starter == forced_starter, "starter_is_first_released", $sformatf(
            "starter %0d, released first %0d", starter, forced_starter));
    if (starter < 0) return;

    // enumeration against the model
    for (int d = 0; d < TLM_DIES; d++) begin
      live_mask[d] = (d < DIES) ? 4'((1 << P) - 1) : 4'h0;
      stuck[d] = (d < DIES) ? (rin_stuck_high[d] || rin_stuck_low[d]) : 1'b0;
      absent[d] = (d < DIES) ? phase_open[d] : 4'h0;
    end
    expected = predict_enum(DIES, starter, live_mask, stuck, absent);
    $display("tb_stack: model D %0d, N %0d at ENUM, %0d at START, ring %s", expected.dies,
             expected.phases_enum, expected.phases_start,
             expected.ring_closed ? "closed" : "timed out");
    for (int d = 0; d < DIES; d++) begin
      if (expected.index[d] >= 0)
        check(
            die_state[d] == KVR_ST_RUN && die_index[d] == expected.index[d] &&
                  die_dies[d] == expected.dies && die_phases[d] == expected.phases_start,
            $sformatf("die%0d_run", d), $sformatf(
            "state %0d index %0d D %0d N %0d, expected RUN index %0d D %0d N %0d",
            die_state[d],
            die_index[d],
            die_dies[d],
            die_phases[d],
            expected.index[d],
            expected.dies,
            expected.phases_start
            ));
      else
        check(die_state[d] == KVR_ST_JOIN && die_active[d] == 4'h0, $sformatf("die%0d_join", d),
              $sformatf(
              "state %0d active %b, expected JOIN and tri-stated", die_state[d], die_active[d]));
    end

    // frames, of the enumeration that was not voided
    enum_count = find_frames(KVR_FT_ENUM, frames);
    enum_tag = -1;
    voids = 0;
    foreach (frames[i]) if (frames[i].payload[23:20] == 0) voids++;
    foreach (frames[i]) begin
      bit voided = 1'b0;
      foreach (frames[j])
        if (frames[j].payload[23:20] == 0 && frames[j].payload[11:0] == frames[i].payload[11:0])
          voided = 1'b1;
      if (!voided) enum_tag = int'(frames[i].payload[11:0]);
    end
    report("voided_enumerations", voids);
    ok = enum_tag >= 0;
    enum_count = 0;
    foreach (frames[i])
      if (frames[i].payload[11:0] == enum_tag) begin
        enum_count++;
        if (frames[i].payload[23:20] != expected.dies ||
            frames[i].payload[19:14] != expected.phases_enum)
          ok = 1'b0;
      end
    check(ok, "enum_frames", $sformatf(
          "%0d ENUM frames of tag 0x%03h, expected D %0d N %0d", enum_count, enum_tag, expected.dies,
          expected.phases_enum));
    // The die can enter RUN a few cycles before the decoder reports the end
    // of START, so the frame log gets a short grace time.
    start_count = find_frames(KVR_FT_START, frames);
    for (int wait_step = 0; wait_step < 64 && start_count == 0; wait_step++) begin
      wait_cycles(8);
      start_count = find_frames(KVR_FT_START, frames);
    end
    ok = start_count == 1;
    foreach (frames[i])
      if (frames[i].payload[23:20] != expected.dies ||
          frames[i].payload[19:14] != expected.phases_start)
        ok = 1'b0;
    check(ok, "start_frame", start_count > 0 ? $sformatf(
          "%0d START frames, payload 0x%06h, expected D %0d N %0d",
          start_count,
          frames[0].payload,
          expected.dies,
          expected.phases_start
          ) : "none");
    void'(find_frames(KVR_FT_ANNOUNCE, frames));
    for (int d = 0; d < DIES; d++)
      if (expected.index[d] >= 0) begin
        ok = 1'b0;
        foreach (frames[i])
        if (frames[i].id[7:5] == expected.index[d] &&
              frames[i].payload[11:0] == enum_tag &&
              frames[i].payload[23:19] == expected.first_phase[d] &&
              frames[i].payload[18:16] == P)
          ok = 1'b1;
        check(ok, $sformatf("die%0d_first_phase", d), $sformatf(
              "ANNOUNCE of index %0d with first phase %0d and %0d live",
              expected.index[d],
              expected.first_phase[d],
              P
              ));
      end

    // charge-time table from CHARGE and SKIP frames
    for (int g = 0; g < TLM_PHASES; g++) table_times[g] = -1;
    void'(find_frames(KVR_FT_CHARGE, frames));
    foreach (frames[i]) table_times[frames[i].payload[23:19]] = frames[i].payload[18:1];
    void'(find_frames(KVR_FT_SKIP, frames));
    foreach (frames[i]) table_times[frames[i].payload[23:19]] = TLM_CHARGE_ABSENT;
    ok = 1'b1;
    detail = "";
    for (int g = 0; g < expected.phases_enum; g++) begin
      if (table_times[g] < 0) ok = 1'b0;
      detail = {detail, $sformatf(" %0d", table_times[g])};
    end
    check(ok, "charge_table", {"times", detail});
    for (int d = 0; d < DIES; d++)
      for (int p = 0; p < P; p++) begin
        int g;
        g = expected.global_phase[d][p];
        if (g >= 0)
          check((table_times[g] == TLM_CHARGE_ABSENT) == phase_open[d][p], $sformatf(
                "die%0d_phase%0d_charge", d, p), $sformatf(
                "global %0d time %0d, %s", g, table_times[g], phase_open[d][p] ? "open" : "fitted"
                ));
      end

    // slots against the ordering model
    search_slots(expected.phases_enum, table_times, DUTY_NOMINAL, 1'b0, model_slot);
    search_slots(expected.phases_enum, table_times, DUTY_NOMINAL, 1'b1, paired_slot);
    ok = 1'b1;
    paired_same = 1'b1;
    detail = "";
    for (int d = 0; d < DIES; d++)
      for (int p = 0; p < P; p++) begin
        int g;
        g = expected.global_phase[d][p];
        if (g < 0 || model_slot[g] < 0) continue;
        if (die_slot[d][p] != model_slot[g]) ok = 1'b0;
        if (die_slot[d][p] != paired_slot[g]) paired_same = 1'b0;
        detail = {detail, $sformatf(" g%0d:%0d/%0d", g, die_slot[d][p], model_slot[g])};
      end
    check(ok, "slots_match_ordering_model", {"die/model", detail});
    $display("tb_stack: slots %s the paired order of the sequencer section",
             paired_same ? "match" : "differ from");
  endtask

  // Observes the stack for a number of leader frames with the monitors on.
  int verr_low = 0;
  int verr_high = 0;
  bit verr_track = 1'b0;

  always @(posedge g_die[0].clk)
    if (verr_track && g_die[0].verr_valid === 1'b1 && !alert_low && die_regulating[0]) begin
      if (g_die[0].verr < verr_low) verr_low = g_die[0].verr;
      if (g_die[0].verr > verr_high) verr_high = g_die[0].verr;
    end

  task automatic observe(input int frames, input bit fill);
    longint end_frame;
    verr_track = 1'b1;
    pins_on(fill);
    end_frame = leader_frames + frames;
    while (leader_frames < end_frame && leader_die >= 0) wait_cycles(FRAME_CYCLES);
    if (leader_die < 0) check(1'b0, "leader_present", "no die in RUN leads");
    verr_track = 1'b0;
    pins_off();
  endtask

  function automatic bit phases_enabled();
    for (int d = 0; d < DIES; d++)
    if (die_state[d] == KVR_ST_RUN && die_live[d] != 0 && die_active[d] == 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic startup(output bit settled);
    longint timeout;
    // The load is on from power-up. It damps the discharge after each
    // charge measurement, which keeps the walk short.
    u_plant.connect_load(walk_load_ohm);
    #(20);
    die_rst_n = '0;
    #(30);
    stages_armed = 1'b1;
    #(50);
    for (int d = 0; d < DIES; d++) begin
      fork
        automatic int dd = d;
        begin
          #(release_delay_ns[dd]);
          die_rst_n[dd] = 1'b1;
          #(1);
          configure(dd);
        end
      join_none
    end
    wait fork;
    $display("tb_stack: configured at %0.1f us", $realtime / 1000.0);
    // room for one voided enumeration and the listen window after it
    timeout = 160000 + 16000 * PHASES;
    // the reset charge threshold and settle time make each charge longer
    if (reset_values) timeout *= 4;
    void'($value$plusargs("settle_timeout=%d", timeout));
    wait_settled(timeout, settled);
    check(settled, "stack_settled", "every die in RUN or JOIN, at least one in RUN");

    // A die enables its phases only once its offsets are applied, a cycle or
    // more after it enters RUN, so a poll that caught a die in RUN with no
    // phase on is repeated after the two frame starts the lock unit may take.
    if (settled && !phases_enabled()) begin
      wait_cycles(3 * FRAME_CYCLES);
      poll_all();
      for (int d = 0; d < DIES; d++) $display("tb_stack: %s", die_line(d));
    end
    // Twins share index 0 until the run-time rule parts them.
    poll_enable = !twins;
  endtask

  // REGULATION
  task automatic wait_regulating(input longint timeout, output bit reached);
    longint limit;
    limit   = g_die[0].cycle + timeout;
    reached = 1'b0;
    while (!reached && g_die[0].cycle < limit) begin
      wait_cycles(4000);
      poll_all();
      reached = 1'b1;
      for (int d = 0; d < DIES; d++)
      if (die_state[d] == KVR_ST_RUN && !die_regulating[d]) reached = 1'b0;
    end
    check(reached, "regulating", "every die in RUN ends soft-start");
  endtask

  // LOAD STEP ACROSS THE STACK
  // Detection is the edge at which a die takes its second sample beyond
  // the step window. Every live phase of every running die must have its
  // high side on within STEP_LIMIT cycles of the first detection.
  task automatic run_load_step();
    real first_ns, tick, worst, last_detect_ns, released_ns;
    int first_die, late, step_pull, later;
    bit reached;
    u_plant.connect_load(VREF / (AMPS_PER_PHASE * PHASES));
    wait_regulating(400000, reached);
    wait_cycles(20000);
    pins_off();
    for (int d = 0; d < DIES; d++) detect_ns[d] = -1.0;
    for (int g = 0; g < PHASES; g++) first_high_ns[g] = -1.0;
    step_armed = 1'b1;
    step_pull  = alert_starts.size();
    u_plant.set_load_current(STEP_AMPS_PER_PHASE * PHASES);
    step_first_ns = -1.0;
    repeat (3000) begin
      @(posedge g_die[0].clk);
      if (step_first_ns >= 0.0) break;
    end
    check(step_first_ns >= 0.0, "loadstep_detected",
          "a die saw two samples beyond the step window");
    if (step_first_ns < 0.0) return;
    first_ns  = step_first_ns;
    first_die = step_first_die;
    for (int g = 0; g < PHASES; g++)
      if (step_pins[2*g+:2] == KVR_PWM_HIGH) first_high_ns[g] = first_ns;
    wait_cycles(200);
    step_armed = 1'b0;
    tick = clock_ns[first_die];
    worst = 0.0;
    late = 0;
    for (int d = 0; d < DIES; d++)
      for (int p = 0; p < P; p++)
        if (die_state[d] == KVR_ST_RUN && die_active[d][p]) begin
          real delay;
          delay = (first_high_ns[d*P+p] < 0.0) ? 1.0e6 : (first_high_ns[d*P+p] - first_ns) / tick;
          if (delay > worst) worst = delay;
          $display("load step: die %0d phase %0d high side %0.1f cycles after detection at die %0d",
                   d, p, delay, first_die);
          if (delay > STEP_LIMIT) begin
            late++;
          end
        end
    measure("stack_loadstep_to_high_side_cycles", worst, STEP_LIMIT);
    check(late == 0, "loadstep_every_phase", $sformatf(
          "%0d phases later than %0d cycles", late, STEP_LIMIT));

    // ALERT AFTER THE STEP
    // The step's pulls end within STEP_CTRL.LIMIT cycles of the last die's
    // detection, and no die pulls again for 20,000 cycles after that. The 8
    // cycles on top of the limit cover the line and a die's clock offset.
    last_detect_ns = first_ns;
    for (int d = 0; d < DIES; d++)
      if (detect_ns[d] > last_detect_ns) last_detect_ns = detect_ns[d];
    while (alert_ends.size() <= step_pull &&
           $realtime < last_detect_ns + (STEP_LIMIT_RESET + 8) * tick)
      wait_cycles(1);
    released_ns = (alert_ends.size() > step_pull) ? alert_ends[step_pull] : -1.0;
    if (released_ns >= 0.0)
      report("stack_loadstep_alert_released_cycles", (released_ns - first_ns) / tick);
    check(released_ns >= 0.0 && released_ns <= last_detect_ns + (STEP_LIMIT_RESET + 8) * tick,
          "loadstep_alert_ended", (released_ns < 0.0) ? "step pulls still on after the limit" :
          $sformatf("step pulls ended %0.1f cycles after the first detection, limit %0d after the last",
                    (released_ns - first_ns) / tick, STEP_LIMIT_RESET));
    wait_cycles(20000);
    later = alert_starts.size() - step_pull - 1;
    report("stack_loadstep_later_alert_pulls", later);
    check(released_ns >= 0.0 && later == 0 && alert_line === 1'b1, "loadstep_alert_released",
          $sformatf("%0d ALERT pulls in the 20,000 cycles after the step's own", later));
    for (int d = 0; d < DIES; d++) begin
      logic [31:0] fault, status;
      read_reg(d, KVR_REG_FAULT, fault);
      read_reg(d, KVR_REG_STATUS, status);
      $display("tb_stack: die %0d after the load step, FAULT 0x%08h STATUS 0x%08h ALERT pull %b",
               d, fault, status, die_alert_pull[d]);
    end
  endtask

  // DIE RESET AND COMMITS
  // A die held in reset keeps its BFM parked and is left out of the
  // agreement checks.
  task automatic reset_die(input int d, input bit hold);
    while (apb_busy[d]) #(1);
    apb_busy[d] = 1'b1;
    $display("tb_stack: die %0d reset at %0.1f us%s", d, $realtime / 1000.0, hold ? ", held" : "");
    die_rst_n[d] = 1'b0;
    if (hold) begin
      die_isolated[d] = 1'b1;
      return;
    end
    wait_cycles(100);
    die_rst_n[d] = 1'b1;
    apb_busy[d]  = 1'b0;
    configure(d);
  endtask

  function automatic int pick_follower();
    int candidates[$];
    for (int d = 0; d < DIES; d++)
    if (die_state[d] == KVR_ST_RUN && !die_leader[d]) candidates.push_back(d);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // Waits until every die in RUN that the testbench has not cut off reads an
  // epoch other than the one given, which is the switch of the next commit.
  task automatic wait_commit(input int old_epoch, input longint timeout, output bit done);
    longint limit;
    int running;
    limit = g_die[0].cycle + timeout;
    done  = 1'b0;
    while (!done && g_die[0].cycle < limit) begin
      wait_cycles(4000);
      poll_all();
      running = 0;
      done = 1'b1;
      for (int d = 0; d < DIES; d++)
      if (!die_isolated[d] && die_state[d] == KVR_ST_RUN) begin
        running++;
        if (die_epoch[d] == old_epoch) done = 1'b0;
      end
      if (running == 0) done = 1'b0;
    end
    for (int d = 0; d < DIES; d++) $display("tb_stack: %s epoch %0d", die_line(d), die_epoch[d]);
  endtask

  // Every die in RUN that is not cut off holds one epoch and the N given.
  task automatic check_survivors(input string name, input int phases);
    int epoch, running;
    bit same;
    epoch   = -1;
    running = 0;
    same    = 1'b1;
    for (int d = 0; d < DIES; d++)
      if (!die_isolated[d] && die_state[d] == KVR_ST_RUN) begin
        running++;
        if (epoch < 0) epoch = die_epoch[d];
        if (die_epoch[d] != epoch || die_phases[d] != phases) same = 1'b0;
      end
    check(same && running > 0, name, $sformatf(
          "%0d dies in RUN at epoch %0d with N %0d, expected one epoch and N %0d",
          running,
          epoch,
          die_phases[pick_running()],
          phases
          ));
  endtask

  function automatic int pick_running();
    for (int d = 0; d < DIES; d++) if (!die_isolated[d] && die_state[d] == KVR_ST_RUN) return d;
    return 0;
  endfunction

  function automatic int count_frames(input int from, input logic [3:0] ftype);
    int count;
    count = 0;
    for (int i = from; i < data_frames.size(); i++)
    if (data_frames[i].ftype == ftype && data_frames[i].crc_ok && !data_frames[i].flagged) count++;
    return count;
  endfunction

  // SYNC LINE STUCK
  // The line is stuck low, or open so that it reads high and no pull reaches
  // it. The leader keeps its own frames and the followers enter fallback.
  // With no edge on the line the followers count it dead and steer on the
  // leader's timed heartbeats on DATA. Turn-ons are measured against the
  // leader's own frame start, as before the fault.
  task automatic run_sync_stuck();
    string stuck;
    int leader_before, first_frame, claims, configs, followers, in_fallback;
    int timed_beats, follower_timed, intervals;
    longint end_frame;
    bit checked_mode;
    stuck = "high";
    void'($value$plusargs("stuck=%s", stuck));
    poll_all();
    leader_before = leader_die;
    check(leader_before >= 0, "leader_before_fault", $sformatf("die %0d leads", leader_before));
    if (leader_before < 0) return;
    report("slot_error_worst_counts_locked", worst_slot_error);
    worst_slot_error = 0.0;
    slot_limit = FALLBACK_LIMIT;
    first_frame = data_frames.size();
    pins_on(1'b1);
    $display("tb_stack: SYNC stuck %s at %0.1f us", stuck, $realtime / 1000.0);
    if (stuck == "low") u_sync_line.glitch_low = 1'b1;
    else sync_open = 1'b1;

    end_frame = leader_frames + fault_periods;
    checked_mode = 1'b0;
    while (leader_frames < end_frame && leader_die >= 0) begin
      wait_cycles(FRAME_CYCLES);
      if (!checked_mode && leader_frames > end_frame - fault_periods + 16) begin
        poll_all();
        followers   = 0;
        in_fallback = 0;
        for (int d = 0; d < DIES; d++)
        if (die_state[d] == KVR_ST_RUN && !die_leader[d]) begin
          followers++;
          if (die_fallback[d]) in_fallback++;
        end
        check(in_fallback == followers && !die_fallback[leader_before], "followers_in_fallback",
              $sformatf(
              "%0d of %0d followers in fallback, leader fallback %0d",
              in_fallback,
              followers,
              die_fallback[leader_before]
              ));
        checked_mode = 1'b1;
      end
    end
    pins_off();
    poll_all();
    for (int d = 0; d < DIES; d++) $display("tb_stack: %s", die_line(d));
    claims  = count_frames(first_frame, KVR_FT_LEADER_CLAIM);
    configs = count_frames(first_frame, KVR_FT_CONFIG);
    check(checked_mode, "fallback_polled", "the modes were read 16 frames into the fault");

    // only the leader marks its SHARE as timed
    timed_beats = 0;
    follower_timed = 0;
    for (int i = first_frame; i < data_frames.size(); i++)
      if (data_frames[i].ftype == KVR_FT_SHARE && data_frames[i].crc_ok && !data_frames[i].flagged &&
        data_frames[i].payload[KVR_PL_SHARE_TIMED]) begin
        if (int'(data_frames[i].id[7:5]) == die_index[leader_before]) timed_beats++;
        else follower_timed++;
      end
    intervals = int'(longint'(fault_periods) * FRAME_CYCLES / (share_interval * 256));
    report("timed_heartbeats", timed_beats);
    check(timed_beats >= intervals / 2 && follower_timed == 0, "timed_heartbeats", $sformatf(
          "%0d timed SHARE frames of the leader in about %0d intervals, %0d of other dies",
          timed_beats,
          intervals,
          follower_timed
          ));
    check(claims == 0 && configs == 0 && leader_die == leader_before, "no_election", $sformatf(
          "%0d LEADER_CLAIM and %0d CONFIG frames, leader die %0d before and %0d after",
          claims,
          configs,
          leader_before,
          leader_die
          ));
    for (int d = 0; d < DIES; d++)
      check(die_state[d] == KVR_ST_RUN && die_active[d] == die_live[d] && die_live[d] != 0,
            $sformatf("die%0d_switching", d), die_line(d));
    measure("fallback_slot_error_counts", worst_slot_error, FALLBACK_LIMIT);
  endtask

  // DATA PIN OPEN
  // A follower's receiver reads the line recessive and its pull no longer
  // reaches the line. The die must tri-state under the silence rule before
  // the leader's commit that drops it, and the rest re-slot.
  task automatic run_data_open();
    int victim, old_epoch, old_n, first_frame, syncs, claims, config_index;
    real open_ns, config_ns, interval_ns, off_ns;
    bit done;
    logic [31:0] status;
    poll_all();
    victim = pick_follower();
    check(victim >= 0, "data_open_victim", "a follower in RUN");
    if (victim < 0) return;
    old_epoch = die_epoch[victim];
    old_n = die_phases[victim];
    interval_ns = share_interval * 256.0 * CLK_NS;
    first_frame = data_frames.size();
    syncs = sync_pulls[victim];
    stack_transient = 1'b1;
    near_check = 1'b1;
    die_isolated[victim] = 1'b1;
    open_ns = $realtime;
    data_open[victim] = 1'b1;
    $display("tb_stack: DATA pin of die %0d open at %0.1f us", victim, open_ns / 1000.0);
    wait_commit(old_epoch, 1200000, done);
    check(done, "drop_commit", "every other die switched to a new epoch");

    // tri-state ahead of the first CONFIG
    config_index = -1;
    for (int i = first_frame; i < data_frames.size(); i++)
      if (config_index < 0 && data_frames[i].ftype == KVR_FT_CONFIG && data_frames[i].crc_ok &&
        !data_frames[i].flagged)
        config_index = i;
    config_ns = (config_index >= 0) ?
        data_frame_ns[config_index] - (TOTAL_BITS - 1) * bit_cycles * CLK_NS : 1.0e15;
    off_ns = last_turn_on[victim] - open_ns;
    report("data_open_last_turn_on_intervals", off_ns / interval_ns);
    check(config_index >= 0 && last_turn_on[victim] < config_ns, "tristate_before_drop", $sformatf(
          "last turn-on %0.1f us, first CONFIG %0.1f us",
          last_turn_on[victim] / 1000.0,
          config_ns / 1000.0
          ));
    check(off_ns <= 2.0 * interval_ns + PERIOD_COUNTS * CLK_NS, "tristate_within_two_intervals",
          $sformatf("last turn-on %0.2f intervals after the open", off_ns / interval_ns));
    read_reg(victim, KVR_REG_STATUS, status);
    check(status[23:20] == 4'h0, "open_die_tristated", $sformatf("STATUS 0x%08h", status));
    check(sync_pulls[victim] == syncs, "open_die_no_sync", $sformatf(
          "%0d SYNC pulls after the open", sync_pulls[victim] - syncs));
    claims = count_frames(first_frame, KVR_FT_LEADER_CLAIM);
    report("leader_claims_after_open", claims);

    // the rest re-slot
    stack_transient = 1'b0;
    poll_all();
    check_survivors("survivors_reslotted", old_n - P);
    check_agreement(1'b1);
    observe(40, 1'b1);
  endtask

  // GLITCHES ON THE COMMIT FRAMES
  // A follower is held in reset, so the leader drops it by a commit. A
  // glitch of GLITCH_CYCLES lies in the error window of every CONFIG and
  // ACTIVE frame, at offsets taken in turn from +glitch_first.
  task automatic run_commit_glitch();
    int victim, old_epoch, old_n, first_frame, bad, go_frames;
    logic [31:0] events_before[DIES];
    logic [31:0] events_after;
    bit done;
    poll_all();
    victim = pick_follower();
    check(victim >= 0, "glitch_victim", "a follower in RUN");
    if (victim < 0) return;
    old_epoch = die_epoch[victim];
    old_n = die_phases[victim];
    for (int d = 0; d < DIES; d++) read_reg(d, KVR_REG_EVENTS, events_before[d]);
    void'($value$plusargs("glitch_first=%d", glitch_next));
    first_frame = data_frames.size();
    stack_transient = 1'b1;
    near_check = 1'b1;
    glitch_commit = 1'b1;
    reset_die(victim, 1'b1);
    wait_commit(old_epoch, 1200000, done);
    check(done, "drop_commit", "every other die switched to a new epoch");
    wait_cycles(8 * FRAME_CYCLES);
    glitch_commit = 1'b0;
    stack_transient = 1'b0;

    // every glitched frame delivered, every die in one configuration
    bad = 0;
    go_frames = 0;
    for (int i = first_frame; i < data_frames.size(); i++)
      if (data_frames[i].ftype == KVR_FT_CONFIG || data_frames[i].ftype == KVR_FT_ACTIVE) begin
        if (!data_frames[i].crc_ok || data_frames[i].flagged) bad++;
        else if (data_frames[i].ftype == KVR_FT_CONFIG && data_frames[i].payload[KVR_PL_CONFIG_GO])
          go_frames++;
      end
    report("glitches", glitches_done);
    check(glitches_done >= 2 && go_frames > 0, "glitched_commit_frames", $sformatf(
          "%0d glitches, %0d GO frames", glitches_done, go_frames));
    check(bad == 0, "glitched_frames_delivered", $sformatf(
          "%0d commit frames flagged or with a CRC error on the line", bad));
    for (int d = 0; d < DIES; d++)
      if (!die_isolated[d]) begin
        read_reg(d, KVR_REG_EVENTS, events_after);
        $display("tb_stack: die %0d EVENTS 0x%08h before, 0x%08h after", d, events_before[d],
                 events_after);
      end
    poll_all();
    check_survivors("one_configuration", old_n - P);
    check_agreement(1'b1);
    observe(40, 1'b1);
  endtask

  // CURRENT SHARE WITH ADC OFFSETS
  // Alternate dies read the output 1 LSB high and 1 LSB low. The bound is
  // the stated accuracy of the share specification with no stage gain
  // mismatch, 64 / GAIN + 4 codes. Both halves of the run are checked,
  // so a drift shows.
  task automatic run_share_offsets();
    int first_frame, index, gain, settle_frames, count[2][DIES];
    real sum[2][DIES], mean, lowest, highest, bound, spread[2];
    bit reached;
    u_plant.connect_load(VREF / (AMPS_PER_PHASE * PHASES));
    wait_regulating(400000, reached);
    settle_frames = 100;
    wait_cycles(settle_frames * FRAME_CYCLES);
    poll_all();
    first_frame = data_frames.size();
    observe(fault_periods, 1'b0);
    gain  = (share_gain >= 0) ? share_gain : SHARE_GAIN_RESET;
    bound = 64.0 / gain + 4.0;
    foreach (count[h, d]) begin
      count[h][d] = 0;
      sum[h][d]   = 0.0;
    end
    for (int i = first_frame; i < data_frames.size(); i++)
      if (data_frames[i].ftype == KVR_FT_SHARE && data_frames[i].crc_ok && !data_frames[i].flagged &&
        data_frames[i].payload[11:9] != 0) begin
        int h;
        h = (2 * (i - first_frame) < data_frames.size() - first_frame) ? 0 : 1;
        index = data_frames[i].id[7:5];
        for (int d = 0; d < DIES; d++)
        if (die_index[d] == index) begin
          sum[h][d] += data_frames[i].payload[23:12] / data_frames[i].payload[11:9];
          count[h][d]++;
        end
      end
    for (int h = 0; h < 2; h++) begin
      lowest  = 1.0e9;
      highest = -1.0e9;
      for (int d = 0; d < DIES; d++) begin
        check(count[h][d] >= 4, $sformatf("share_frames_half%0d_die%0d", h, d), $sformatf(
              "%0d SHARE frames", count[h][d]));
        mean = (count[h][d] > 0) ? sum[h][d] / count[h][d] : 0.0;
        $display("tb_stack: half %0d die %0d ADC %0.0f LSB, mean sent %0.3f codes over %0d frames",
                 h, d, adc_offset_v[d] / ADC_LSB, mean, count[h][d]);
        if (mean < lowest) lowest = mean;
        if (mean > highest) highest = mean;
      end
      spread[h] = highest - lowest;
    end
    // load carried and no fault, since a stack that shut down sends means of 0
    for (int d = 0; d < DIES; d++) begin
      logic [31:0] fault;
      read_reg(d, KVR_REG_FAULT, fault);
      check(fault == 32'h0, $sformatf("share_die%0d_no_fault", d), $sformatf("FAULT 0x%08h", fault
            ));
    end
    mean = 0.0;
    for (int d = 0; d < DIES; d++) mean += (count[1][d] > 0) ? sum[1][d] / count[1][d] : 0.0;
    mean = mean / DIES;
    check(
        mean >= 0.75 * AMPS_PER_PHASE / AMPS_PER_CODE && mean <= 1.25 * AMPS_PER_PHASE / AMPS_PER_CODE,
        "share_means_carry_load", $sformatf(
        "mean of the dies' sent means %0.1f codes, load %0.1f codes a phase",
        mean,
        AMPS_PER_PHASE / AMPS_PER_CODE
        ));
    report("share_mean_spread_first_half_codes", spread[0]);
    measure("share_mean_spread_codes", spread[1] > spread[0] ? spread[1] : spread[0], bound);
  endtask

  // FRAME STARTS THAT MEET
  // Every die runs on one clock, so the dies enter RUN in the same cycle and
  // their SHARE requests meet at every interval. Each round of arbitration
  // must deliver exactly one frame, with no flag.
  task automatic run_simultaneous();
    int first_frame, first_round, intervals, bad, shares[MAX_DIES], rounds_seen;
    logic [31:0] events_before[DIES];
    logic [31:0] events_after;
    bit fair;
    intervals = 6;
    for (int d = 0; d < DIES; d++) read_reg(d, KVR_REG_EVENTS, events_before[d]);
    first_frame   = data_frames.size();
    first_round   = rounds;
    rounds_shared = 0;
    most_starters = 0;
    wait_cycles(intervals * share_interval * 256);
    rounds_seen = rounds - first_round;
    wait_cycles(4 * TOTAL_BITS * bit_cycles);
    bad = 0;
    foreach (shares[i]) shares[i] = 0;
    for (int i = first_frame; i < data_frames.size(); i++) begin
      if (!data_frames[i].crc_ok || data_frames[i].flagged) bad++;
      else if (data_frames[i].ftype == KVR_FT_SHARE) shares[data_frames[i].id[7:5]]++;
    end
    report("rounds", rounds_seen);
    report("rounds_with_two_or_more_starts", rounds_shared);
    report("most_starts_in_one_round", most_starters);
    check(rounds_shared > 0, "starts_met", $sformatf(
          "%0d rounds with two or more starts, at most %0d", rounds_shared, most_starters));
    check(bad == 0 && data_frames.size() - first_frame >= rounds_seen, "one_frame_a_round",
          $sformatf(
          "%0d frames delivered, %0d flagged or bad, in %0d rounds",
          data_frames.size() - first_frame - bad,
          bad,
          rounds_seen
          ));
    fair = 1'b1;
    for (int d = 0; d < DIES; d++) begin
      if (die_index[d] < 0) continue;
      if (shares[die_index[d]] < intervals - 1 || shares[die_index[d]] > intervals + 1) fair = 1'b0;
      read_reg(d, KVR_REG_EVENTS, events_after);
      $display("tb_stack: die %0d index %0d SHARE frames %0d, retries %0d, flags %0d", d,
               die_index[d], shares[die_index[d]], events_after[23:16] - events_before[d][23:16],
               events_after[31:24] - events_before[d][31:24]);
      if (events_after[31:24] != events_before[d][31:24]) bad++;
    end
    check(fair, "share_every_interval", $sformatf("%0d intervals, one SHARE each per die", intervals
          ));
    check(bad == 0, "no_flags_seen", "EVENTS.FLAGS unchanged at every die");
  endtask

  // JOIN AFTER A STUCK RING
  // The dies left out by the ring must join the running stack. The leader
  // serves one join at a time, so the wait is the specification's per-join
  // bound for each die left out: two intervals, a TABLE pass of every entry
  // and two commit leads of 680 frames, after the three intervals before
  // the first JOIN.
  task automatic run_stuck_join();
    int running, left_out;
    bit joined;
    longint limit, interval, per_join, start;
    joined = 1'b0;
    near_check = 1'b1;
    poll_all();
    left_out = 0;
    for (int d = 0; d < DIES; d++) if (die_state[d] != KVR_ST_RUN) left_out++;
    interval = 256 * longint'(share_interval);
    per_join = 2 * interval + PHASES * 1224 + 2 * longint'(KVR_COMMIT_LEAD + 8) * FRAME_CYCLES;
    limit = g_die[0].cycle + 3 * interval + left_out * per_join;
    report("stuck_join_left_out", left_out);
    running = DIES - left_out;
    start = g_die[0].cycle;
    while (!joined && g_die[0].cycle < limit) begin
      int was_running = running;
      wait_cycles(8000);
      poll_all();
      running = 0;
      for (int d = 0; d < DIES; d++) if (die_state[d] == KVR_ST_RUN) running++;
      if (running != was_running)
        $display("tb_stack: %0d dies in RUN %0d cycles after the wait began", running,
                 g_die[0].cycle - start);
      joined = running == DIES;
    end
    for (int d = 0; d < DIES; d++) $display("tb_stack: %s epoch %0d", die_line(d), die_epoch[d]);
    check(joined, "left_out_dies_joined", $sformatf("%0d of %0d dies in RUN", running, DIES));
    if (joined) begin
      check_survivors("joined_configuration", PHASES);
      check_agreement(1'b1);
      observe(40, 1'b1);
    end
  endtask

  // TWINS
  localparam real TWIN_SKEW_CYCLES = 9.0;  // frame starts apart for a late start, 10 ns line
  localparam int TWIN_JOIN_FRAMES = 700;
  // Identical clocks and reset timing break the distinct-nonce assumption,
  // so both dies take index 0 and lead. A die that receives a frame with its
  // own index that it did not send leaves RUN and joins, which needs the
  // twins' SHARE payloads to differ (ADC offsets with +adc_offsets). The
  // stack must end with unique indices, one leader and every phase slotted.
  // The monitors start once the indices are unique.
  task automatic run_twins();
    int leaders, index0, running, indices;
    bit parted;
    longint start, limit, bound;
    real ppm_apart;
    int drift;
    poll_all();
    leaders = 0;
    index0  = 0;
    for (int d = 0; d < DIES; d++) begin
      if (die_state[d] == KVR_ST_RUN && die_leader[d]) leaders++;
      if (die_index[d] == 0) index0++;
    end
    report("twins_leaders_at_start", leaders);
    report("twins_index0_at_start", index0);

    // Twins with equal clocks must both take index 0. With clocks apart the
    // start-up may already tell them apart, and the end state is checked
    // against the bound of the enumeration specification instead.
    ppm_apart = 0.0;
    for (int d = 1; d < DIES; d++)
      if ((ppm[d] > ppm[0] ? ppm[d] - ppm[0] : ppm[0] - ppm[d]) > ppm_apart)
        ppm_apart = ppm[d] > ppm[0] ? ppm[d] - ppm[0] : ppm[0] - ppm[d];
    if (ppm_apart == 0.0)
      check(index0 == DIES, "twins_share_index0", $sformatf(
            "%0d of %0d dies took index 0 at start-up", index0, DIES));

    // +twin_drift=PPM moves the last twin's clock once both run at index 0,
    // which stands for twins that the start-up could not tell apart.
    if ($value$plusargs("twin_drift=%d", drift)) begin
      ppm[DIES-1] = ppm[0] + real'(drift);
      clock_ns[DIES-1] = CLK_NS / (1.0 + ppm[DIES-1] * 1.0e-6);
      ppm_apart = (drift < 0) ? -real'(drift) : real'(drift);
    end

    start = g_die[0].cycle;
    limit = start + 2 * longint'(KVR_COMMIT_LEAD) * FRAME_CYCLES + 16 * 256 * longint'(share_interval);
    if (ppm_apart > 0.0) begin
      bound = longint'((TWIN_SKEW_CYCLES / (ppm_apart * 1.0e-6))) + 7 * 256 * longint'(share_interval) +
          longint'(TWIN_JOIN_FRAMES) * FRAME_CYCLES;
      limit = start + bound;
      $display("tb_stack: twins %0.1f ppm apart, parting bound %0d cycles", ppm_apart, bound);
    end
    parted = 1'b0;
    while (!parted && g_die[0].cycle < limit) begin
      wait_cycles(8000);
      poll_all();
      leaders = 0;
      running = 0;
      indices = 0;
      for (int d = 0; d < DIES; d++)
        if (die_state[d] == KVR_ST_RUN) begin
          running++;
          if (die_leader[d]) leaders++;
          if (die_index[d] >= 0) indices |= 1 << die_index[d];
        end
      parted = running == DIES && leaders == 1 && $countones(indices) == DIES && phases_enabled();
    end
    for (int d = 0; d < DIES; d++) $display("tb_stack: %s epoch %0d", die_line(d), die_epoch[d]);
    report("twins_parted_frames", real'(g_die[0].cycle - start) / FRAME_CYCLES);
    report("twins_parted_cycles", real'(g_die[0].cycle - start));
    check(parted, "twins_unique_indices", $sformatf(
          "%0d of %0d dies in RUN with distinct indices, %0d leaders", $countones(indices), DIES,
          leaders));
    if (!parted) return;

    poll_enable = 1'b1;
    frame_watch = 1'b1;
    check_survivors("twins_one_configuration", PHASES);
    check_agreement(1'b1);
    observe(40, 1'b1);
  endtask

  // FINISH
  task automatic finish_test();
    int pwm_errors, frame_errors, apb_errors, stage_errors;
    pwm_errors   = 0;
    frame_errors = 0;
    apb_errors   = 0;
    stage_errors = 0;
    pins_off();
    poll_enable = 1'b0;
    frame_watch = 1'b0;
    frame_report();
    check(agree_errors == 0, "monitor_agreement", $sformatf(
          "%0d polls of %0d with dies in RUN disagreeing on D, N or the leader", agree_errors, polls
          ));
    check(perm_errors == 0, "monitor_permutation", $sformatf(
          "%0d polls of %0d with active slots not a bijection", perm_errors, polls));
    check(pin_checked > 0, "monitor_pins_ran", $sformatf("%0d turn-ons checked", pin_checked));
    check(noslot_errors == 0, "monitor_live_phase_slot", $sformatf(
          "%0d turn-ons of phases without a slot", noslot_errors));
    check(double_errors == 0, "monitor_one_turn_on_a_slot", $sformatf(
          "%0d slots with two turn-ons", double_errors));
    if (near_check)
      check(near_errors == 0 && near_checked > 0, "monitor_no_shared_slot", $sformatf(
            "%0d of %0d turn-ons checked across commits with another phase within half a slot",
            near_errors,
            near_checked
            ));
    check(empty_errors == 0, "monitor_no_empty_slot", $sformatf(
          "%0d empty slots in filled frames", empty_errors));
    check(slot_errors == 0, "monitor_slot_timing", $sformatf(
          "%0d of %0d turn-ons beyond their limit, first in leader frame %0d",
          slot_errors,
          pin_checked,
          first_slot_error_frame
          ));
    check(leader_offset_errors == 0, "monitor_leader_offsets", $sformatf(
          "%0d of %0d leader turn-ons not at slot * floor(T / N)",
          leader_offset_errors,
          leader_checked
          ));
    report("slot_error_worst_counts", worst_slot_error);
    report("alert_pulls", alert_pulls);
    report("verr_lowest_regulating_die0", verr_low);
    report("verr_highest_regulating_die0", verr_high);
    report("turn_ons_under_all_on", forced_turn_ons);
    report("turn_ons_before_a_reset", reset_turn_ons);
    for (int d = 0; d < DIES; d++) begin
      pwm_errors += pwm_checker_errors[d];
      frame_errors += frame_checker_errors[d];
      apb_errors += apb_bfm_errors[d];
    end
    check(pwm_errors == 0, "pwm_checker", $sformatf("%0d min time or code errors", pwm_errors));
    check(frame_errors == 0, "frame_checker", $sformatf(
          "%0d ring faults or long pulls", frame_errors));
    for (int d = 0; d < DIES; d++)
      $display(
          "tb_stack: die %0d DATA faults seen, violations %0d CRC %0d timing %0d window %0d",
          d,
          data_faults[d][31:24],
          data_faults[d][23:16],
          data_faults[d][15:8],
          data_faults[d][7:0]
      );
    check(apb_errors == 0, "apb_bfm", $sformatf("%0d transfers without PREADY", apb_errors));
    for (int d = 0; d < DIES; d++)
      if (die_rst_n[d] === 1'b1) begin
        logic [31:0] ontime, status, fault;
        read_reg(d, KVR_REG_ONTIME, ontime);
        read_reg(d, KVR_REG_STATUS, status);
        read_reg(d, KVR_REG_FAULT, fault);
        $display("tb_stack: die %0d at the end, ONTIME %0.2f counts, STATUS 0x%08h, FAULT 0x%08h",
                 d, ontime[17:0] / 256.0, status, fault);
      end
    $display("RESULT checks %0d failed %0d at %0.1f us, die 0 cycle %0d", checks, errors,
             $realtime / 1000.0, g_die[0].cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  // WATCHDOG, in cycles of the first die
  longint watchdog_cycles;

  initial begin
    wait (setup_done);
    wait (g_die[0].cycle >= watchdog_cycles);
    $display("CHECK FAIL watchdog cycle limit %0d reached", watchdog_cycles);
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    if ($test$plusargs("trace_vout"))
      forever begin
        #(500);
        $display("trace %0.1f us vout %0.4f pwm %b verr0 %0d", $realtime / 1000.0, vout, die_pwm,
                 g_die[0].verr);
      end
  end

  // LOOP TRACE
  // +trace_loop=NS prints every die's loop state and phase currents every NS
  // nanoseconds. The flags are run, soft-start pending and regulating.
  initial begin
    int trace_ns;
    if ($value$plusargs("trace_loop=%d", trace_ns))
      forever begin
        #(trace_ns);
        for (int d = 0; d < DIES; d++) begin
          string amps;
          amps = "";
          for (int p = 0; p < P; p++) amps = {amps, $sformatf(" %0.1f", phase_current[d*P+p])};
          $write("trace loop %0.2f us die %0d vout %0.4f verr %0d integ %0d", $realtime / 1000.0,
                 d, vout, trace_verr[d], trace_integ[d]);
          $display(" ontime %0d share %0d soft %0d flags %b amps%s", trace_ontime[d],
                   trace_share[d], trace_softstart[d], trace_flags[d], amps);
        end
      end
  end

  // SCENARIO DISPATCH
  `include "tb_stack_shed.svh"
  `include "tb_stack_fault.svh"
  `include "tb_stack_reslot.svh"
  `include "tb_stack_release.svh"
  `include "tb_stack_corner.svh"
  `include "tb_stack_cut.svh"
  `include "tb_stack_mark.svh"
  `include "tb_stack_allon.svh"
  `include "tb_stack_split.svh"

  task automatic dispatch(output bit handled);
    handled = 1'b1;
    case (scenario)
      "startup", "slot_accuracy", "absent_phase", "equal_charge", "twins": ;
      "stuck_rin": if ($test$plusargs("expect_join")) run_stuck_join();
      "load_step": run_load_step();
      "sync_stuck": run_sync_stuck();
      "data_open": run_data_open();
      "commit_glitch": run_commit_glitch();
      "share_offsets": run_share_offsets();
      "simultaneous": run_simultaneous();
      default: begin
        run_shed_scenario(handled);
        if (!handled) run_fault_scenario(handled);
        if (!handled) run_reslot_scenario(handled);
        if (!handled) run_release_scenario(handled);
        if (!handled) run_corner_scenario(handled);
        if (!handled) run_cut_scenario(handled);
        if (!handled) run_mark_scenario(handled);
        if (!handled) run_allon_scenario(handled);
        if (!handled) run_split_scenario(handled);
      end
    endcase
  endtask

  // SEQUENCE
  initial begin
    bit settled, handled;
    void'($value$plusargs("scenario=%s", scenario));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("periods=%d", periods));
    void'($value$plusargs("report_limit=%d", REPORT_LIMIT));
    void'($value$plusargs("walk_load=%f", walk_load_ohm));
    void'($value$plusargs("line_delay=%d", line_delay));
    void'($value$plusargs("step_window=%d", step_window));
    void'($value$plusargs("release_window=%d", release_window));
    void'($value$plusargs("bit_cycles=%d", bit_cycles));
    void'($value$plusargs("share_interval=%d", share_interval));
    void'($value$plusargs("fault_periods=%d", fault_periods));
    trace_pins = $test$plusargs("trace_pins");
    reset_values = $test$plusargs("reset_values");
    if ($test$plusargs("noiseless")) noise_lsb = 0;
    void'($urandom(seed));
    $display("tb_stack: scenario %s, seed %0d, DIES %0d, PHASES_PER_DIE %0d, DITHER_BITS %0d",
             scenario, seed, DIES, P, DITHER_BITS);
    die_rst_n = '1;

    // after the plant's own time-zero settings
    #(1);
    setup();
    watchdog_cycles = 280000 + 14000 * PHASES + 700 * longint'(periods);
    if (scenario == "load_step") watchdog_cycles += 500000;
    if (scenario == "leader_reset") watchdog_cycles += 2200000;
    if (scenario == "follower_reset") watchdog_cycles += 3200000;
    if (scenario == "data_open" || scenario == "commit_glitch") watchdog_cycles += 1400000;
    if (scenario == "data_outage") watchdog_cycles += 2400000;
    if (scenario == "twins") watchdog_cycles += 1600000;
    if (scenario == "stuck_rin" && $test$plusargs("expect_join"))
      watchdog_cycles += 1600000 + 960000 * DIES;
    if (scenario == "sync_stuck") watchdog_cycles += 700 * longint'(fault_periods);
    if (scenario == "share_offsets") watchdog_cycles += 500000 + 700 * longint'(fault_periods);
    if (scenario == "simultaneous") watchdog_cycles += 8 * 256 * longint'(share_interval);
    watchdog_cycles += release_watchdog_cycles();
    watchdog_cycles += corner_watchdog_cycles();
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    setup_done = 1'b1;

    startup(settled);
    if (settled) begin
      if (twins) begin
        if (scenario == "twins") run_twins();
      end else begin
        if (cut_startup_modelled()) check_startup();
        check_agreement(1'b1);
        frame_watch = 1'b1;
        wait_cycles(4 * FRAME_CYCLES);
        observe(
            periods,
            scenario == "slot_accuracy" || scenario == "absent_phase" || scenario == "equal_charge");
      end
      dispatch(handled);
      check(handled, "scenario_known", scenario);
    end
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
