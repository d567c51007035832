// APB3 register file.
module kvr_regs (
    clk,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    prdata,
    pready,
    pslverr,
    regs_ctrl_o,
    regs_period_o,
    regs_min_time_o,
    regs_kp_o,
    regs_ki_o,
    regs_kd_o,
    regs_step_window_o,
    regs_step_ctrl_o,
    regs_softstart_o,
    regs_share_o,
    regs_shed_o,
    regs_bus_o,
    regs_lock_o,
    regs_lock_bin_o,
    regs_charge_o,
    regs_charge_time_o,
    regs_prot_o,
    regs_prot_count_o,
    regs_fault_clear_o,
    status_i,
    stack_i,
    frame_num_i,
    slots_i,
    fault_i,
    ontime_i,
    local_charge_i,
    events_i
);
  `include "kvr_widths.vh"
  `include "kvr_regmap.vh"

  input wire clk;
  input wire rst_n;

  // APB
  input wire [KVR_APB_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [KVR_APB_DATA_W-1:0] pwdata;
  output wire [KVR_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // SETTINGS
  output wire [31:0] regs_ctrl_o;
  output wire [31:0] regs_period_o;
  output wire [31:0] regs_min_time_o;
  output wire [31:0] regs_kp_o;
  output wire [31:0] regs_ki_o;
  output wire [31:0] regs_kd_o;
  output wire [31:0] regs_step_window_o;
  output wire [31:0] regs_step_ctrl_o;
  output wire [31:0] regs_softstart_o;
  output wire [31:0] regs_share_o;
  output wire [31:0] regs_shed_o;
  output wire [31:0] regs_bus_o;
  output wire [31:0] regs_lock_o;
  output wire [31:0] regs_lock_bin_o;
  output wire [31:0] regs_charge_o;
  output wire [31:0] regs_charge_time_o;
  output wire [31:0] regs_prot_o;
  output wire [31:0] regs_prot_count_o;
  output wire [6:0] regs_fault_clear_o;

  // STATUS
  input wire [31:0] status_i;
  input wire [31:0] stack_i;
  input wire [31:0] frame_num_i;
  input wire [31:0] slots_i;
  input wire [6:0] fault_i;
  input wire [31:0] ontime_i;
  input wire [127:0] local_charge_i;
  input wire [31:0] events_i;

endmodule
