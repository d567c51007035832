`timescale 1ns / 1fs
// Frame-level model of the DATA line for the enumeration testbench.
module tb_enum_bus #(
    parameter DUTS = 1,
    parameter REQS = 2 * DUTS,  // requester r belongs to die r % DUTS
    parameter FRAME_CYCLES = 1152,
    parameter IDLE_CYCLES = 72
) (
    input logic clk,
    input logic [REQS-1:0] tx_req,
    input logic [REQS-1:0][3:0] tx_type,
    input logic [REQS-1:0][7:0] tx_id,
    input logic [REQS-1:0][23:0] tx_payload,
    input logic [DUTS-1:0][DUTS-1:0] lose,  // [sender][receiver]
    input logic [15:0] lose_types,  // frame types that lose applies to
    input logic [DUTS-1:0] open_pin,  // DATA pin open, the die neither sends nor hears
    input logic hold,  // no arbitration while high
    input logic merge,  // equal frames requested together are one frame, own at each sender
    input logic drop_arm,  // lose the next frame of drop_type from drop_sender at drop_receiver
    input logic [3:0] drop_type,
    input int drop_sender,
    input int drop_receiver,
    input logic [23:0] drop_mask,  // payload bits that must match drop_value
    input logic [23:0] drop_value,
    output logic drop_done,
    output int sent_by[DUTS][16],  // frames delivered, by sender and type
    output logic bus_idle,
    output logic bus_active,
    output logic [DUTS-1:0] active_seen,  // activity seen by each receiver
    output int delivered[DUTS],  // frames handed to each receiver
    output logic [3:0] last_type[DUTS],
    output logic [7:0] last_id[DUTS],
    output logic [23:0] last_payload[DUTS],
    output logic last_own[DUTS],
    output int done_count[REQS],
    output int first_claim_sender,
    output int frames_sent
);
  int count;
  int sender;
  int port;
  logic [35:0] frame;
  logic [35:0] best;
  typedef enum {
    IDLE,
    BUSY,
    GAP
  } phase_t;
  phase_t phase;
  logic drop_now;
  logic [DUTS-1:0] lost;  // receivers that miss the frame in flight
  logic [REQS-1:0] alike;  // requests merged into the frame in flight

  initial begin
    bus_idle = 1'b1;
    bus_active = 1'b0;
    active_seen = '0;
    phase = IDLE;
    count = 0;
    sender = -1;
    first_claim_sender = -1;
    frames_sent = 0;
    drop_done = 1'b0;
    drop_now = 1'b0;
    for (int i = 0; i < DUTS; i++) for (int t = 0; t < 16; t++) sent_by[i][t] = 0;
    for (int i = 0; i < REQS; i++) done_count[i] = 0;
    for (int i = 0; i < DUTS; i++) begin
      delivered[i] = 0;
      last_type[i] = '0;
      last_id[i] = '0;
      last_payload[i] = '0;
      last_own[i] = 1'b0;
    end
    forever begin
      @(posedge clk);
      case (phase)
        // ARBITRATION, lowest type, id and payload among the requests
        IDLE: begin
          if (!drop_arm) drop_done = 1'b0;
          best   = '1;
          sender = -1;
          port   = -1;
          for (int i = 0; i < REQS; i++) begin
            frame = {tx_type[i], tx_id[i], tx_payload[i]};
            if (tx_req[i] && !hold && !open_pin[i%DUTS] && (port < 0 || frame < best)) begin
              best   = frame;
              port   = i;
              sender = i % DUTS;
            end
          end
          for (int i = 0; i < REQS; i++)
            alike[i] = merge && sender >= 0 && tx_req[i] && !open_pin[i%DUTS] &&
                {tx_type[i], tx_id[i], tx_payload[i]} == best;
          if (sender >= 0) begin
            phase = BUSY;
            count = FRAME_CYCLES;
            bus_idle = 1'b0;
            bus_active = 1'b1;
            drop_now = drop_arm && !drop_done && sender == drop_sender &&
                best[35:32] == drop_type && (best[23:0] & drop_mask) == drop_value;
            for (int r = 0; r < DUTS; r++) begin
              lost[r] = (lose[sender][r] && lose_types[best[35:32]]) || open_pin[r] ||
                  (drop_now && r == drop_receiver);
              active_seen[r] = !lost[r];
            end
          end
        end
        // DELIVERY at the end of the error window
        BUSY: begin
          count--;
          if (count == 0) begin
            frames_sent++;
            $display("%0t bus: die %0d type %0d id %02h payload %06h", $time, sender, best[35:32],
                     best[31:24], best[23:0]);
            if (best[35:32] == 4'd11 && first_claim_sender < 0) first_claim_sender = sender;
            sent_by[sender][best[35:32]]++;
            if (drop_now) begin
              drop_done = 1'b1;
              $display("%0t bus: frame lost at die %0d", $time, drop_receiver);
            end
            for (int r = 0; r < DUTS; r++) begin
              if (r == sender || !lost[r]) begin
                last_type[r] = best[35:32];
                last_id[r] = best[31:24];
                last_payload[r] = best[23:0];
                last_own[r] = (r == sender);
                delivered[r]++;
              end
            end
            for (int i = 0; i < REQS; i++)
              if (alike[i] && i != port) begin
                last_own[i%DUTS] = 1'b1;
                done_count[i]++;
              end
            done_count[port]++;
            bus_active = 1'b0;
            active_seen = '0;
            phase = GAP;
            count = IDLE_CYCLES;
          end
        end
        default: begin
          count--;
          if (count == 0) begin
            bus_idle = 1'b1;
            phase = IDLE;
          end
        end
      endcase
    end
  end

endmodule
