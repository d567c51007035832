// Charge-time table of the sequencer, its TABLE frames and the join requests.
module kvr_seq_table #(
    parameter MAX_PHASES = 32,
    parameter ADDR_W = 5
) (
    clk,
    rst_n,
    table_start_i,
    table_abort_i,
    table_done_i,
    table_walk_i,
    table_append_i,
    table_send_i,
    table_serve_i,
    table_cfg_start_i,
    table_cfg_defer_i,
    table_recompute_i,
    table_phase_i,
    table_phases_i,
    table_join_rise_o,
    table_rx_o,
    table_rx_phase_o,
    table_rx_time_o,
    table_rx_last_o,
    table_serve_add_o,
    table_serve_sum_o,
    table_serve_send_o,
    table_serve_cfg_o,
    table_append_end_o,
    table_append_write_o,
    table_load_o,
    table_send_finish_o,
    table_sent_o,
    table_walk_wr_i,
    table_walk_entry_i,
    table_add_time_i,
    table_rd_addr_i,
    table_rd_o,
    table_load_charge_i,
    table_load_skip_i,
    table_charge_time_i,
    enum_joining_i,
    enum_join_add_i,
    enum_join_index_i,
    enum_join_live_i,
    enum_table_send_i,
    enum_index_i,
    enum_epoch_i,
    rx_valid_i,
    rx_type_i,
    rx_id_i,
    rx_payload_i,
    tx_req_o,
    tx_type_o,
    tx_id_o,
    tx_payload_o,
    tx_done_i
);
  `include "kvr_widths.vh"
  `include "kvr_frames.vh"

  localparam ENTRY_W = KVR_DIE_W + KVR_CHARGE_W;  // owner die and charge time

  input wire clk;
  input wire rst_n;

  // SEQUENCER
  input wire table_start_i;  // charge walk starts
  input wire table_abort_i;  // walk stopped unfinished
  input wire table_done_i;  // slots in force
  input wire table_walk_i;
  input wire table_append_i;
  input wire table_send_i;
  input wire table_serve_i;  // idle and free to take a request
  input wire table_cfg_start_i;
  input wire table_cfg_defer_i;
  input wire table_recompute_i;
  input wire [KVR_NPHASE_W-1:0] table_phase_i;
  input wire [KVR_NPHASE_W-1:0] table_phases_i;  // N, entries in the table
  output wire table_join_rise_o;
  output wire table_rx_o;
  output wire [KVR_PHASE_W-1:0] table_rx_phase_o;
  output wire [KVR_CHARGE_W-1:0] table_rx_time_o;
  output wire table_rx_last_o;
  output wire table_serve_add_o;
  output wire table_serve_sum_o;
  output wire table_serve_send_o;
  output wire table_serve_cfg_o;
  output wire table_append_end_o;
  output wire table_append_write_o;
  output wire table_load_o;
  output wire table_send_finish_o;
  output wire table_sent_o;

  // TABLE ACCESS
  input wire table_walk_wr_i;
  input wire [ENTRY_W-1:0] table_walk_entry_i;
  input wire [KVR_CHARGE_W-1:0] table_add_time_i;  // median of the table
  input wire [ADDR_W-1:0] table_rd_addr_i;
  output wire [ENTRY_W-1:0] table_rd_o;

  // CHARGE AND SKIP FRAMES
  input wire table_load_charge_i;
  input wire table_load_skip_i;
  input wire [KVR_CHARGE_W-1:0] table_charge_time_i;

  // ENUMERATION
  input wire enum_joining_i;
  input wire enum_join_add_i;
  input wire [KVR_DIE_W-1:0] enum_join_index_i;
  input wire [KVR_NPHASE_W-1:0] enum_join_live_i;
  input wire enum_table_send_i;
  input wire [KVR_DIE_W-1:0] enum_index_i;
  input wire [KVR_EPOCH_W-1:0] enum_epoch_i;

  // BUS
  input wire rx_valid_i;
  input wire [KVR_FTYPE_W-1:0] rx_type_i;
  // A frame counts whatever epoch its id carries.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [KVR_FID_W-1:0] rx_id_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [KVR_PAYLOAD_W-1:0] rx_payload_i;
  output wire tx_req_o;
  output wire [KVR_FTYPE_W-1:0] tx_type_o;
  output wire [KVR_FID_W-1:0] tx_id_o;
  output wire [KVR_PAYLOAD_W-1:0] tx_payload_o;
  input wire tx_done_i;

  reg [MAX_PHASES-1:0] table_entry_valid_q;
  reg table_joining_prev_q;
  reg table_sum_due_q;
  reg table_add_due_q;
  reg table_send_due_q;
  reg table_cfg_due_q;
  reg [KVR_DIE_W-1:0] table_add_index_q;
  reg [KVR_NPHASE_W-1:0] table_add_live_q;  // entries still to append
  reg table_send_last_q;  // last entry is in the frame holder
  reg table_sent_q;
  reg table_tx_req_q;
  reg [KVR_FTYPE_W-1:0] table_tx_type_q;
  reg [KVR_FID_W-1:0] table_tx_id_q;
  reg [KVR_PAYLOAD_W-1:0] table_tx_payload_q;
  wire [ENTRY_W-1:0] table_raw;

  // RECEIVED TABLE ENTRIES
  wire table_join_rise = enum_joining_i && !table_joining_prev_q && !table_start_i;
  wire table_rx = rx_valid_i && (rx_type_i == KVR_FT_TABLE) &&
      (table_done_i || enum_joining_i) && !table_walk_i && !table_start_i && !table_join_rise;
  wire [KVR_PHASE_W-1:0] table_rx_phase = rx_payload_i[KVR_PL_TABLE_PHASE_LSB+:KVR_PHASE_W];
  wire [KVR_CHARGE_W-1:0] table_rx_time = rx_payload_i[KVR_PL_TABLE_TIME_LSB+:KVR_CHARGE_W];

  // REQUESTS SERVED IN ORDER
  wire table_serve_add = table_serve_i && table_add_due_q;
  wire table_serve_sum = table_serve_i && !table_add_due_q && table_sum_due_q;
  wire table_serve_send = table_serve_i && !table_add_due_q && !table_sum_due_q && table_send_due_q;
  wire table_serve_cfg = table_serve_i && !table_add_due_q && !table_sum_due_q &&
      !table_send_due_q && table_cfg_due_q;

  // JOIN ADD
  wire table_append_room = table_phases_i != MAX_PHASES[KVR_NPHASE_W-1:0];
  wire table_append_end = table_append_i &&
      ((table_add_live_q == {KVR_NPHASE_W{1'b0}}) || !table_append_room);
  wire table_append_write = table_append_i && !table_append_end && !table_rx;

  // TABLE SENDING
  wire table_load = table_send_i && !table_tx_req_q && !table_send_last_q &&
      (table_phases_i != {KVR_NPHASE_W{1'b0}});
  wire table_send_finish = table_send_i && ((table_phases_i == {KVR_NPHASE_W{1'b0}}) ||
                                            (table_send_last_q && table_tx_req_q && tx_done_i));
  wire table_last_entry = table_phase_i == table_phases_i - 1'b1;

  // TABLE WRITE
  wire table_wr_en = table_walk_wr_i || table_rx || table_append_write;
  wire [ADDR_W-1:0] table_wr_addr = table_walk_wr_i ? table_phase_i[ADDR_W-1:0] :
      table_rx ? table_rx_phase[ADDR_W-1:0] : table_phases_i[ADDR_W-1:0];
  wire [ENTRY_W-1:0] table_wr_data = table_walk_wr_i ? table_walk_entry_i :
      table_rx ? {rx_id_i[KVR_FID_INDEX_LSB+:KVR_DIE_W], table_rx_time} :
      {table_add_index_q, table_add_time_i};

  // An entry never written since the last grant reads as absent.
  wire [ENTRY_W-1:0] table_rd = table_entry_valid_q[table_rd_addr_i] ? table_raw :
      {{KVR_DIE_W{1'b0}}, KVR_CHARGE_ABSENT};

  // REQUEST FLAGS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_entry_valid_q <= {MAX_PHASES{1'b0}};
      table_joining_prev_q <= 1'b0;
      table_sum_due_q <= 1'b0;
      table_add_due_q <= 1'b0;
      table_send_due_q <= 1'b0;
      table_cfg_due_q <= 1'b0;
      table_add_index_q <= {KVR_DIE_W{1'b0}};
      table_add_live_q <= {KVR_NPHASE_W{1'b0}};
      table_send_last_q <= 1'b0;
      table_sent_q <= 1'b0;
    end else begin
      table_joining_prev_q <= enum_joining_i;
      table_sent_q <= table_send_finish;

      if (table_wr_en) begin
        table_entry_valid_q[table_wr_addr] <= 1'b1;
      end

      // requests wait until the sequencer is done
      if (enum_join_add_i && table_done_i) begin
        table_add_due_q   <= 1'b1;
        table_add_index_q <= enum_join_index_i;
        table_add_live_q  <= enum_join_live_i;
      end else if (table_serve_add) begin
        table_add_due_q <= 1'b0;
      end
      if (table_append_write) begin
        table_add_live_q <= table_add_live_q - 1'b1;
      end
      if (enum_table_send_i && table_done_i) begin
        table_send_due_q <= 1'b1;
      end else if (table_serve_send) begin
        table_send_due_q <= 1'b0;
      end
      if (table_rx && !table_recompute_i) begin
        table_sum_due_q <= 1'b1;
      end else if (table_serve_sum || table_cfg_start_i) begin
        table_sum_due_q <= 1'b0;
      end
      if (table_cfg_defer_i) begin
        table_cfg_due_q <= 1'b1;
      end else if (table_cfg_start_i) begin
        table_cfg_due_q <= 1'b0;
      end
      if (table_load && table_last_entry) begin
        table_send_last_q <= 1'b1;
      end else if (table_send_finish) begin
        table_send_last_q <= 1'b0;
      end

      // a die that takes a grant starts from an empty table
      if (table_join_rise) begin
        table_entry_valid_q <= {MAX_PHASES{1'b0}};
        table_sum_due_q <= 1'b1;
      end
      if (table_start_i || table_join_rise) begin
        table_add_due_q   <= 1'b0;
        table_send_due_q  <= 1'b0;
        table_cfg_due_q   <= 1'b0;
        table_send_last_q <= 1'b0;
      end
    end
  end

  // FRAME HOLDER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_tx_req_q <= 1'b0;
      table_tx_type_q <= {KVR_FTYPE_W{1'b0}};
      table_tx_id_q <= {KVR_FID_W{1'b0}};
      table_tx_payload_q <= {KVR_PAYLOAD_W{1'b0}};
    end else if (table_tx_req_q) begin
      // The abort comes one cycle after a delivery or after a quiet charge
      // timeout, so the CHARGE or SKIP frame it drops is not on the line.
      if (tx_done_i || table_abort_i) begin
        table_tx_req_q <= 1'b0;
      end
    end else if (table_load) begin
      table_tx_req_q <= 1'b1;
      table_tx_type_q <= KVR_FT_TABLE;
      table_tx_id_q <= {table_rd[KVR_CHARGE_W+:KVR_DIE_W], enum_epoch_i};
      table_tx_payload_q <= {
        table_phase_i[KVR_PHASE_W-1:0], table_rd[KVR_CHARGE_W-1:0], table_last_entry
      };
    end else if (table_load_charge_i || table_load_skip_i) begin
      table_tx_req_q <= 1'b1;
      table_tx_type_q <= table_load_charge_i ? KVR_FT_CHARGE : KVR_FT_SKIP;
      table_tx_id_q <= {enum_index_i, enum_epoch_i};
      table_tx_payload_q <= {
        table_phase_i[KVR_PHASE_W-1:0],
        table_load_charge_i ? table_charge_time_i : {KVR_CHARGE_W{1'b0}},
        1'b0
      };
    end
  end

  // CHARGE-TIME TABLE, owner die and time of each global phase
  kvr_regfile #(
      .WIDTH (ENTRY_W),
      .DEPTH (MAX_PHASES),
      .ADDR_W(ADDR_W)
  ) u_charge_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .rf_wr_en_i  (table_wr_en),
      .rf_wr_addr_i(table_wr_addr),
      .rf_wr_data_i(table_wr_data),
      .rf_rd_addr_i(table_rd_addr_i),
      .rf_rd_data_o(table_raw)
  );

  // OUTPUTS
  assign table_join_rise_o = table_join_rise;
  assign table_rx_o = table_rx;
  assign table_rx_phase_o = table_rx_phase;
  assign table_rx_time_o = table_rx_time;
  assign table_rx_last_o = rx_payload_i[KVR_PL_TABLE_LAST];
  assign table_serve_add_o = table_serve_add;
  assign table_serve_sum_o = table_serve_sum;
  assign table_serve_send_o = table_serve_send;
  assign table_serve_cfg_o = table_serve_cfg;
  assign table_append_end_o = table_append_end;
  assign table_append_write_o = table_append_write;
  assign table_load_o = table_load;
  assign table_send_finish_o = table_send_finish;
  assign table_sent_o = table_sent_q;
  assign table_rd_o = table_rd;
  assign tx_req_o = table_tx_req_q;
  assign tx_type_o = table_tx_type_q;
  assign tx_id_o = table_tx_id_q;
  assign tx_payload_o = table_tx_payload_q;

endmodule
