// APB4 registers for the sequencer, interrupts and the status of every unit.
module shk_regs
  import shk_pkg::*;
#(
  parameter bit IST_EN = 1'b1,
  parameter bit BIRA_EN = 1'b1,
  parameter bit COMPARE_EN = 1'b1
) (
  input  logic clk,
  input  logic i_rst_n,

  // APB4 subordinate
  input  logic i_apb_psel,
  input  logic i_apb_penable,
  input  logic i_apb_pwrite,
  input  logic [APB_ADDR_W-1:0] i_apb_paddr,
  input  logic [APB_DATA_W-1:0] i_apb_pwdata,
  input  logic [APB_DATA_W/8-1:0] i_apb_pstrb,
  input  logic [2:0] i_apb_pprot,
  output logic [APB_DATA_W-1:0] o_apb_prdata,
  output logic o_apb_pready,
  output logic o_apb_pslverr,
  output logic o_irq,

  // build
  input  logic [LATENCY_W-1:0] i_latency,

  // sequencer
  output logic o_ist_start,  // one cycle
  output logic o_ist_lock,
  output logic [AXI_ADDR_W-1:0] o_ist_prog_addr,
  output logic [AXI_ADDR_W-1:0] o_ist_result_addr,
  input  logic i_ist_busy,
  input  logic i_ist_done,
  input  logic [IST_ERROR_W-1:0] i_ist_error,
  input  logic i_ist_done_set,

  // controllers
  input  logic [NUM_CTRLS-1:0] i_ctrl_busy,
  input  logic [NUM_CTRLS-1:0] i_ctrl_done,
  input  logic [NUM_CTRLS-1:0][MEMS_PER_CTRL-1:0] i_ctrl_fail,
  input  logic [NUM_CTRLS-1:0] i_ctrl_refused,
  input  logic [NUM_CTRLS-1:0] i_analysis_busy,

  // fuse manager
  input  fuse_status_t i_fuse_status,
  input  logic [NUM_MEMS-1:0] i_unfused,
  input  logic i_fuse_done_set,
  output logic o_fuse_apply,  // one cycle
  output logic o_fuse_program,  // one cycle

  // nodes
  input  logic [NUM_NODES-1:0] i_node_fail,
  input  logic [NUM_NODES-1:0] i_node_overrun,
  input  logic [NUM_NODES-1:0] i_node_framing,

  // analysis results
  input  logic [NUM_MEMS-1:0][1:0] i_repair_status,
  input  logic [NUM_MEMS-1:0] i_repair_changed,

  // fail logs
  input  record_t [NUM_CTRLS-1:0] i_log_head,
  input  logic [NUM_CTRLS-1:0] i_log_head_valid,
  input  logic [NUM_CTRLS-1:0][3:0] i_log_count,
  output logic [NUM_CTRLS-1:0] o_log_pop  // one cycle
);

  // Not built yet: every access outside reset completes with an error.
  assign o_apb_prdata = '0;
  assign o_apb_pready = i_rst_n;
  assign o_apb_pslverr = 1'b1;
  assign o_irq = 1'b0;
  assign o_ist_start = 1'b0;
  assign o_ist_lock = 1'b0;
  assign o_ist_prog_addr = '0;
  assign o_ist_result_addr = '0;
  assign o_fuse_apply = 1'b0;
  assign o_fuse_program = 1'b0;
  assign o_log_pop = '0;

  logic unused_inputs;
  assign unused_inputs = ^{clk, i_apb_psel, i_apb_penable, i_apb_pwrite, i_apb_paddr,
                           i_apb_pwdata, i_apb_pstrb, i_apb_pprot, i_latency, i_ist_busy,
                           i_ist_done, i_ist_error, i_ist_done_set, i_ctrl_busy, i_ctrl_done,
                           i_ctrl_fail, i_ctrl_refused, i_analysis_busy, i_fuse_status,
                           i_unfused, i_fuse_done_set, i_node_fail, i_node_overrun,
                           i_node_framing, i_repair_status, i_repair_changed, i_log_head,
                           i_log_head_valid, i_log_count, IST_EN, BIRA_EN, COMPARE_EN};

endmodule
