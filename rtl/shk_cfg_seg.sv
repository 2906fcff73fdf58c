// Configuration segment of the setup network, shifted in place.
module shk_cfg_seg
  import shk_pkg::*;
#(
  parameter int unsigned WIDTH = 8,
  parameter logic [WIDTH-1:0] RESET = '0,
  parameter logic [WIDTH-1:0] RO_MASK = '0  // read-only bits, loaded at capture
) (
  input  logic clk,
  input  logic i_rst_n,
  input  scan_ctl_t i_scan_ctl,
  input  logic i_sel,
  input  logic i_si,
  output logic o_so,
  input  logic [WIDTH-1:0] i_ro_value,
  output logic [WIDTH-1:0] o_value,
  output logic o_written
);

  logic [WIDTH-1:0] shift_r;
  logic [WIDTH-1:0] shift_nxt;

  always_comb begin
    shift_nxt = shift_r;
    if (i_sel && i_scan_ctl.capture) begin
      shift_nxt = (shift_r & ~RO_MASK) | (i_ro_value & RO_MASK);
    end else if (i_sel && i_scan_ctl.shift) begin
      shift_nxt = WIDTH'({i_si, shift_r} >> 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      shift_r <= RESET;
    end else begin
      shift_r <= shift_nxt;
    end
  end

  assign o_so = shift_r[0];
  assign o_value = shift_r;
  assign o_written = i_sel & i_scan_ctl.update;

  // ASSERTIONS
  a_one_strobe : assert property (@(posedge clk) disable iff (!i_rst_n)
    $onehot0({i_scan_ctl.capture, i_scan_ctl.shift, i_scan_ctl.update}));

endmodule
