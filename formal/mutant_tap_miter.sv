// Equivalence miter of the TAP against its copy with one planted bug applied.
module mutant_tap_miter
  import shk_pkg::*;
(
  input logic clk,
  input logic i_rst_n,
  input logic i_trst_n,
  input logic i_tck,
  input logic i_tms,
  input logic i_tdi,
  input logic i_scan_tdo,
  input logic i_auth_open,
  input logic i_auth_tdo
);

  // DESIGN
  logic golden_tdo;
  logic golden_tdo_en;
  scan_strobe_t golden_scan;
  logic golden_owner;
  logic golden_pinbus_en;
  scan_strobe_t golden_auth_scan;

  shk_tap u_golden (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_trst_n(i_trst_n),
    .i_tck(i_tck),
    .i_tms(i_tms),
    .i_tdi(i_tdi),
    .o_tdo(golden_tdo),
    .o_tdo_en(golden_tdo_en),
    .o_scan(golden_scan),
    .i_scan_tdo(i_scan_tdo),
    .o_owner(golden_owner),
    .o_pinbus_en(golden_pinbus_en),
    .i_auth_open(i_auth_open),
    .o_auth_scan(golden_auth_scan),
    .i_auth_tdo(i_auth_tdo)
  );

  // MUTANT
  logic mutant_tdo;
  logic mutant_tdo_en;
  scan_strobe_t mutant_scan;
  logic mutant_owner;
  logic mutant_pinbus_en;
  scan_strobe_t mutant_auth_scan;

  shk_tap_mutant u_mutant (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_trst_n(i_trst_n),
    .i_tck(i_tck),
    .i_tms(i_tms),
    .i_tdi(i_tdi),
    .o_tdo(mutant_tdo),
    .o_tdo_en(mutant_tdo_en),
    .o_scan(mutant_scan),
    .i_scan_tdo(i_scan_tdo),
    .o_owner(mutant_owner),
    .o_pinbus_en(mutant_pinbus_en),
    .i_auth_open(i_auth_open),
    .o_auth_scan(mutant_auth_scan),
    .i_auth_tdo(i_auth_tdo)
  );

  // RESET AT START
  // Both copies start from arbitrary register values, so the first cycle is a reset and the
  // outputs are compared from the cycle after it.
  logic started_r;

  initial started_r = 1'b0;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // OUTPUTS EQUAL
  always_comb begin
    if (started_r) begin
      a_tdo : assert (golden_tdo == mutant_tdo);
      a_tdo_en : assert (golden_tdo_en == mutant_tdo_en);
      a_scan : assert (golden_scan == mutant_scan);
      a_owner : assert (golden_owner == mutant_owner);
      a_pinbus_en : assert (golden_pinbus_en == mutant_pinbus_en);
      a_auth_scan : assert (golden_auth_scan == mutant_auth_scan);
    end
  end

endmodule
