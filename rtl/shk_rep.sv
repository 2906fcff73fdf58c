// Repair chain access from the setup network.
module shk_rep
  import shk_pkg::*;
(
  input  logic clk,
  input  logic i_rst_n,

  // setup network
  // verilator lint_off UNUSEDSIGNAL
  input  scan_ctl_t i_scan_ctl,  // the chain is shifted in place, so only shift acts
  // verilator lint_on UNUSEDSIGNAL
  input  logic i_chain_sel,
  input  logic i_chain_si,
  output logic o_chain_so,

  // loader
  input  logic i_loader_owns,

  // collars
  output logic o_chain_shift,
  output logic o_chain_si,
  input  logic i_chain_so,
  output logic o_chain_busy
);

  assign o_chain_shift = i_scan_ctl.shift & i_chain_sel & ~i_loader_owns;
  assign o_chain_si = i_chain_si;
  assign o_chain_so = i_chain_so;
  assign o_chain_busy = i_chain_sel | i_loader_owns;

  // ASSERTIONS
  a_one_owner : assert property (@(posedge clk) disable iff (!i_rst_n)
    !(i_chain_sel && i_loader_owns));

endmodule
