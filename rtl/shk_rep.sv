// Repair chain access and fuse manager: power-on load, Apply and Program.
module shk_rep
  import shk_pkg::*;
#(
  parameter mem_table_t MEM_TABLE = MEM_TABLE_DEFAULT
) (
  input  logic clk,
  input  logic i_rst_n,

  // setup network
  input  scan_ctl_t i_scan_ctl,
  input  logic i_loader_cfg_sel,
  input  logic i_loader_cfg_si,
  output logic o_loader_cfg_so,
  input  logic i_loader_status_sel,
  input  logic i_loader_status_si,
  output logic o_loader_status_so,
  input  logic i_chain_sel,  // the chain SIB is open
  input  logic i_chain_si,
  output logic o_chain_so,

  // collars
  output logic o_chain_shift,
  output logic o_chain_si,
  input  logic i_chain_so,
  input  repair_t [NUM_MEMS-1:0] i_shadow,  // current shadow registers
  output logic o_chain_busy,  // memories blocked, the chain may shift
  output logic o_load_hold,  // memories held until the load ends
  output logic o_loader_owns,  // locks the chain SIB closed

  // controllers and analysis
  input  logic [NUM_CTRLS-1:0] i_ctrl_busy,
  input  logic [NUM_CTRLS-1:0] i_analysis_busy,
  input  logic [NUM_MEMS-1:0] i_changed,
  output logic o_apply_active,
  output logic [SLOT_W-1:0] o_apply_slot,
  input  repair_t [NUM_CTRLS-1:0] i_solution,
  output logic [NUM_MEMS-1:0] o_clear_changed,

  // OTP
  output logic o_otp_req,
  output logic o_otp_we,
  output logic [OTP_ADDR_W-1:0] o_otp_addr,
  output logic [OTP_DATA_W-1:0] o_otp_wdata,
  input  logic i_otp_ready,
  input  logic i_otp_rvalid,
  input  logic [OTP_DATA_W-1:0] i_otp_rdata,

  // registers
  input  logic i_apb_apply,
  input  logic i_apb_program,
  output fuse_status_t o_fuse_status,
  output logic [NUM_MEMS-1:0] o_unfused,
  output logic o_fuse_done  // load, Apply or Program ended, one cycle
);

  // Fuse manager not built yet: no load, no loader segments.
  assign o_loader_owns = 1'b0;
  assign o_load_hold = 1'b0;
  assign o_loader_cfg_so = i_loader_cfg_si;
  assign o_loader_status_so = i_loader_status_si;
  assign o_apply_active = 1'b0;
  assign o_apply_slot = '0;
  assign o_clear_changed = '0;
  assign o_otp_req = 1'b0;
  assign o_otp_we = 1'b0;
  assign o_otp_addr = '0;
  assign o_otp_wdata = '0;
  assign o_fuse_status = '0;
  assign o_unfused = '0;
  assign o_fuse_done = 1'b0;

  logic unused_inputs;
  assign unused_inputs = ^{i_scan_ctl, MEM_TABLE, i_loader_cfg_sel, i_loader_status_sel, i_shadow, i_ctrl_busy,
                           i_analysis_busy, i_changed, i_solution, i_otp_ready, i_otp_rvalid,
                           i_otp_rdata, i_apb_apply, i_apb_program};

  // CHAIN ACCESS
  assign o_chain_shift = i_scan_ctl.shift & i_chain_sel & ~o_loader_owns;
  assign o_chain_si = i_chain_si;
  assign o_chain_so = i_chain_so;
  assign o_chain_busy = i_chain_sel | o_loader_owns;

  // ASSERTIONS
  a_one_owner : assert property (@(posedge clk) disable iff (!i_rst_n)
    !(i_chain_sel && o_loader_owns));

endmodule
