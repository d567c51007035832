`timescale 1ns / 1ps

module kvr_frame_decoder #(
    parameter bit    RING = 1'b0,
    parameter string NAME = "data"
) (
    input wire       clk,
    input wire       enable,
    input wire       line,
    input wire [7:0] bit_cycles
);
  import kvr_frame_pkg::*;

  typedef enum {
    IDLE,
    FRAME,
    WINDOW
  } state_t;

  frame_t       last;
  event         frame_done;
  bit           verbose = 1'b0;
  longint       cycle;
  int           frames;
  int           code_violations;
  int           crc_errors;
  int           timing_errors;
  int           window_errors;
  int           flags;
  int           short_starts;
  int           worst_mid_skew;  // cycles, largest distance of a mid-bit transition from nominal
  int           bit_index = -1;  // bit of the frame in progress, -1 when idle
  logic   [3:0] type_seen;  // type field of the frame in progress, once received

  // DECODER
  // The line is sampled at the observing clock. The start fall sets bit
  // position 0 and every mid-bit transition resets the position to the
  // half-bit point, as the receiver in the link does.
  initial begin
    state_t state;
    logic prev, sample, first_half;
    logic [43:0] bits;
    int B, H, pos, bit_number, high_run, low_run, longest_low;
    bit mid_seen, window_low;

    cycle = 0;
    frames = 0;
    code_violations = 0;
    crc_errors = 0;
    timing_errors = 0;
    window_errors = 0;
    flags = 0;
    short_starts = 0;
    worst_mid_skew = 0;
    state = IDLE;
    prev = 1'b1;
    high_run = 0;
    forever begin
      @(posedge clk);
      cycle++;
      sample = (line === 1'b0) ? 1'b0 : 1'b1;
      B = (bit_cycles < 4) ? 4 : int'(bit_cycles);
      H = B / 2;

      if (!enable) begin
        state = IDLE;
        bit_index = -1;
        high_run = 0;
        prev = sample;
        continue;
      end

      case (state)
        IDLE: begin
          if (prev && !sample && high_run >= (RING ? 1 : 3 * B)) begin
            state = FRAME;
            pos = 0;
            bit_number = 0;
            bit_index = 0;
            mid_seen = 1'b0;
            last.start_cycle = cycle;
          end
        end

        FRAME: begin
          if (sample != prev && !mid_seen && pos >= H - B / 4 && pos <= H + B / 4) begin
            mid_seen = 1'b1;
            if ((pos > H ? pos - H : H - pos) > worst_mid_skew)
              worst_mid_skew = pos > H ? pos - H : H - pos;
            if ((pos < H - 1 || pos > H + 1) && RING && bit_number == 0) begin
              // ROUT stops toggling at any point of its low half, which can
              // look like a start bit: dropped as no frame.
              short_starts++;
              state = IDLE;
            end else if (pos < H - 1 || pos > H + 1) begin
              timing_errors++;
              if (verbose)
                $display(
                    "%s: mid-bit transition of bit %0d at %0d, expected %0d",
                    NAME,
                    bit_number,
                    pos,
                    H
                );
            end
            pos = H;
          end
          if (pos == H / 2) first_half = sample;
          if (state == FRAME && pos == H + (B - H) / 2) begin
            if (sample == first_half) begin
              if (bit_number == 0 || (RING && bit_number == 1 && sample)) begin
                short_starts++;
              end else begin
                code_violations++;
                if (verbose) $display("%s: code violation in bit %0d", NAME, bit_number);
              end
              state = IDLE;
            end else if (bit_number == 0 && first_half) begin
              short_starts++;
              state = IDLE;
            end else if (bit_number > 0) begin
              bits = {bits[42:0], first_half};
            end
          end
          if (state == FRAME && pos == B - 1) begin
            bit_number++;
            bit_index = bit_number;
            if (bit_number == 5) type_seen = bits[3:0];
            mid_seen = 1'b0;
            pos = -1;
            if (bit_number == FRAME_BITS) begin
              last.ftype = bits[43:40];
              last.id = bits[39:32];
              last.payload = bits[31:8];
              last.crc = bits[7:0];
              last.crc_ok = (crc8(bits[43:8]) == bits[7:0]);
              last.flagged = 1'b0;
              if (!last.crc_ok) crc_errors++;
              if (RING) begin
                last.end_cycle = cycle;
                frames++;
                if (verbose) report_frame();
                ->frame_done;
                state = IDLE;
              end else begin
                state = WINDOW;
                low_run = 0;
                longest_low = 0;
                window_low = 1'b0;
              end
            end
          end
          pos++;
        end

        WINDOW: begin
          if (!sample) begin
            low_run++;
            window_low = 1'b1;
            if (low_run > longest_low) longest_low = low_run;
          end else begin
            low_run = 0;
          end
          if (pos == 3 * B - 1) begin
            last.flagged = (longest_low >= B);
            if (last.flagged) flags++;
            else if (window_low) window_errors++;
            last.end_cycle = cycle;
            frames++;
            if (verbose) report_frame();
            ->frame_done;
            state = IDLE;
          end
          pos++;
        end

        default: state = IDLE;
      endcase

      if (state == IDLE) bit_index = -1;
      high_run = sample ? high_run + 1 : 0;
      prev = sample;
    end
  end

  task automatic report_frame();
    $display("%0t %s: %s id 0x%02h payload 0x%06h crc %s%s", $realtime, NAME,
             RING ? "TOKEN" : type_name(last.ftype), last.id, last.payload,
             last.crc_ok ? "ok" : "BAD", last.flagged ? " flagged" : "");
  endtask

endmodule
