module tb_dpwm_model #(
    parameter int PHASES = 4,
    parameter int DITHER = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [17:0] period,
    input logic signed [9:0] adjust,
    input logic adjust_valid,
    input logic align,
    input logic load,
    input logic [9:0] load_count,
    input logic [PHASES*18-1:0] offset,
    input logic [17:0] ontime_s4,
    input logic [PHASES*12-1:0] trim,
    input logic [17:0] charge_ontime,
    input logic [7:0] min_on,
    input logic [7:0] min_off,
    input logic [PHASES-1:0] enable,
    input logic [PHASES-1:0] charge,
    input logic [PHASES-1:0] force_on,
    input logic [PHASES-1:0] force_low,
    input logic [PHASES-1:0] force_tri,
    input logic [PHASES-1:0] cut,
    output logic frame_start,
    output logic [9:0] count,
    output logic [2*PHASES-1:0] pwm,
    output logic [PHASES*18-1:0] ontime_s5
);

  localparam int DITHER_STEPS = 1 << DITHER;
  localparam int TRI = 0;
  localparam int LOW = 1;
  localparam int HIGH = 2;

  // TIMEBASE STATE
  int last;
  int fraction;
  int held_adjust;
  int hold;  // cycles the count still stands
  int frame_period;
  int upper;

  // CHANNEL STATE
  int pin[PHASES];
  int run[PHASES];
  int ontime_now[PHASES];
  bit requested[PHASES];
  bit waiting[PHASES];
  bit cut_seen[PHASES];
  bit force_held[PHASES];
  bit match_before[PHASES];
  int offset_acc[PHASES];
  bit offset_carry[PHASES];
  int ontime_acc[PHASES];
  bit ontime_carry[PHASES];

  function automatic int limit_count(int value);
    if (value < 0) return 0;
    if (value > 1023) return 1023;
    return value;
  endfunction

  function automatic int top_fraction(int value);
    return (value & 255) >> (8 - DITHER);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_start <= 1'b1;
      count <= '0;
      last <= 0;
      fraction <= 0;
      held_adjust <= 0;
      hold <= 0;
      frame_period <= 0;
      upper <= 0;
      for (int ch = 0; ch < PHASES; ch++) begin
        pin[ch] <= TRI;
        run[ch] <= 0;
        ontime_now[ch] <= 0;
        requested[ch] <= 1'b0;
        waiting[ch] <= 1'b0;
        cut_seen[ch] <= 1'b0;
        force_held[ch] <= 1'b0;
        match_before[ch] <= 1'b0;
        offset_acc[ch] <= 0;
        offset_carry[ch] <= 1'b0;
        ontime_acc[ch] <= 0;
        ontime_carry[ch] <= 1'b0;
      end
    end else begin
      int step;
      int length;
      int sum;
      bit closes;
      bit hold_start;
      bit holding;
      step   = adjust_valid ? int'(adjust) : 0;
      closes = align || (!frame_start && int'(count) >= last);
      hold_start = step > 0 && !frame_start && !closes;
      holding = hold_start || hold != 0;

      // frame
      if (frame_start) begin
        sum = fraction + (period & 255);
        length = (period >> 8) + (sum >> 8);
        last <= limit_count(length - 1 + held_adjust + step);
        fraction <= sum & 255;
        frame_period <= period;
        upper <= int'(period) - int'(min_off) * 256;
      end else begin
        if (adjust_valid && !hold_start) last <= limit_count(last + step);
        upper <= frame_period - int'(min_off) * 256;
      end
      if (closes) held_adjust <= step;
      else if (frame_start) held_adjust <= 0;
      count <= load ? load_count : closes ? 10'd0 : holding ? count : count + 10'd1;
      if (load || closes || !holding) hold <= 0;
      else if (hold_start) hold <= limit_count(hold + step - 1);
      else hold <= hold - 1;
      frame_start <= closes && !load;

      for (int ch = 0; ch < PHASES; ch++) begin
        int sum_trim;
        int clamped;
        int want;
        int next;
        int ontime;
        int target;
        int offset_value;
        bit forced;
        bit forcing_on;
        bit force_cut;
        bit charging;
        bit switching;
        bit is_high;
        bit match;
        bit hit;
        bit slot_request;
        bit request;
        bit done;

        // trim stage
        sum_trim = int'(ontime_s4) + int'($signed(trim[ch*12+:12]));
        if (sum_trim >= upper) clamped = upper;
        else if (sum_trim < int'(min_on) * 256) clamped = int'(min_on) * 256;
        else clamped = sum_trim;
        ontime_now[ch] <= clamped & 18'h3ffff;

        // mode
        forced = force_tri[ch] || force_low[ch] || force_on[ch];
        charging = !forced && charge[ch];
        switching = !forced && (charge[ch] || enable[ch]);
        is_high = (pin[ch] == HIGH);

        // cut in force on, held until a frame start finds the pin not high
        forcing_on = !force_tri[ch] && !force_low[ch] && force_on[ch];
        force_cut = (cut[ch] && is_high) || (force_held[ch] && !(frame_start && !is_high));

        // request
        offset_value = int'(offset[ch*18+:18]);
        match = (int'(count) == (offset_value >> 8));
        hit = (DITHER > 0 && offset_carry[ch]) ? match_before[ch] : match;
        slot_request = switching && !charging && hit && (frame_start || !requested[ch]);
        request = charging ? frame_start : slot_request;

        // on-time
        ontime = charging ? int'(charge_ontime) : ontime_now[ch];
        target = (ontime >> 8) + ((DITHER > 0 && ontime_carry[ch]) ? 1 : 0);
        done = run[ch] >= target;

        if (force_tri[ch]) want = TRI;
        else if (force_low[ch]) want = LOW;
        else if (force_on[ch]) want = force_cut ? LOW : HIGH;
        else if (switching && is_high) want = (done || cut[ch] || cut_seen[ch]) ? LOW : HIGH;
        else if (switching) want = (request || waiting[ch]) ? HIGH : LOW;
        else want = TRI;

        next = want;
        if (is_high && want != HIGH && run[ch] < int'(min_on)) next = HIGH;
        if (!is_high && want == HIGH && run[ch] < int'(min_off)) next = pin[ch];

        pin[ch] <= next;
        if (is_high != (next == HIGH)) run[ch] <= 1;
        else if (run[ch] < 1023) run[ch] <= run[ch] + 1;
        match_before[ch] <= match;
        if (frame_start || slot_request) requested[ch] <= slot_request;
        waiting[ch] <= switching && !is_high && next != HIGH && (request || waiting[ch]);
        cut_seen[ch] <= switching && is_high && next == HIGH && (cut[ch] || cut_seen[ch]);
        force_held[ch] <= forcing_on && force_cut;

        // dither
        if (DITHER > 0) begin
          if (slot_request) begin
            int total;
            total = offset_acc[ch] + top_fraction(offset_value);
            offset_acc[ch]   <= total % DITHER_STEPS;
            offset_carry[ch] <= (total >= DITHER_STEPS);
          end
          if (switching && !is_high && next == HIGH) begin
            int total;
            total = ontime_acc[ch] + top_fraction(ontime);
            ontime_acc[ch]   <= total % DITHER_STEPS;
            ontime_carry[ch] <= (total >= DITHER_STEPS);
          end
        end
      end
    end
  end

  always_comb begin
    for (int ch = 0; ch < PHASES; ch++) begin
      ontime_s5[ch*18+:18] = 18'(ontime_now[ch]);
      pwm[2*ch+:2] = 2'(pin[ch]);
    end
  end

endmodule
