// Status segment of the setup network with capture bits and commands.
module shk_cfg_status
  import shk_pkg::*;
#(
  parameter int unsigned WIDTH = 8,
  parameter logic [WIDTH-1:0] CMD_MASK = '0  // command bits, capture 0 and act at update
) (
  input  logic clk,
  input  logic i_rst_n,
  input  scan_ctl_t i_scan_ctl,
  input  logic i_sel,
  input  logic i_si,
  output logic o_so,
  input  logic [WIDTH-1:0] i_value,
  output logic o_captured,
  output logic [WIDTH-1:0] o_command
);

  logic [WIDTH-1:0] shift_r;
  logic [WIDTH-1:0] shift_nxt;

  always_comb begin
    shift_nxt = shift_r;
    if (i_sel && i_scan_ctl.capture) begin
      shift_nxt = i_value & ~CMD_MASK;
    end else if (i_sel && i_scan_ctl.shift) begin
      shift_nxt = WIDTH'({i_si, shift_r} >> 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      shift_r <= '0;
    end else begin
      shift_r <= shift_nxt;
    end
  end

  assign o_so = shift_r[0];
  assign o_captured = i_sel & i_scan_ctl.capture;
  assign o_command = (i_sel & i_scan_ctl.update) ? (shift_r & CMD_MASK) : '0;

endmodule
