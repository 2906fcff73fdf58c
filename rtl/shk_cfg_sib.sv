// Segment-insertion bit of the setup network.
module shk_cfg_sib
  import shk_pkg::*;
(
  input  logic clk,
  input  logic i_rst_n,
  input  logic i_clear,  // close and clear the shift bit
  input  logic i_lock,  // capture 0 and stay closed
  input  scan_ctl_t i_scan_ctl,
  input  logic i_si,  // from the next slot toward TDI
  input  logic i_seg_so,  // from the hosted segment
  output logic o_so,
  output logic o_open
);

  logic shift_r;
  logic open_r;

  always_ff @(posedge clk) begin
    if (!i_rst_n || i_clear) begin
      shift_r <= 1'b0;
    end else if (i_scan_ctl.capture) begin
      shift_r <= open_r & ~i_lock;
    end else if (i_scan_ctl.shift) begin
      shift_r <= open_r ? i_seg_so : i_si;
    end
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n || i_clear) begin
      open_r <= 1'b0;
    end else if (i_scan_ctl.update) begin
      open_r <= shift_r & ~i_lock;
    end
  end

  assign o_so = shift_r;
  assign o_open = open_r;

  // ASSERTIONS
  a_locked_stays_closed : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && i_lock |=> !$rose(open_r));

endmodule
