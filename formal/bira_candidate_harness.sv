// Candidate update of the analysis engine against the rules, for any state and record.
module bira_candidate_harness
  import shk_pkg::*;
  import bira_rules::*;
(
  input logic i_alive,
  input repair_t i_value,
  input logic [1:0] i_replaced_rows,
  input logic [1:0] i_replaced_ios,
  input fault_t i_fault
);

  // RRCC, RCRC, RCCR, CRRC, CRCR, CCRR, first letter in bit 0 and 1 for a row
  localparam logic [5:0][3:0] ORDERS = {4'b1100, 4'b1010, 4'b0110, 4'b1001, 4'b0101, 4'b0011};

  candidate_t state;

  assign state = '{alive: i_alive, value: i_value};

  // STATES OF A TEST
  // A candidate starts from the shadow value and only adds spares, so the replaced lines
  // stay enabled, and an earlier update left its new lines distinct.
  always_comb begin
    assume ((i_value.row_en & i_replaced_rows) == i_replaced_rows);
    assume ((i_value.io_en & i_replaced_ios) == i_replaced_ios);
    assume (distinct(i_value, i_replaced_rows, i_replaced_ios));
  end

  for (genvar c = 0; c < 6; c++) begin : g_order
    logic alive;
    repair_t value;
    candidate_t expected;

    shk_bira_candidate #(
      .ORDER(ORDERS[c])
    ) u_candidate (
      .i_alive(i_alive),
      .i_value(i_value),
      .i_replaced_rows(i_replaced_rows),
      .i_replaced_ios(i_replaced_ios),
      .i_fault(i_fault),
      .o_alive(alive),
      .o_value(value)
    );

    assign expected = update(ORDERS[c], state, i_replaced_rows, i_replaced_ios, i_fault);

    always_comb begin
      a_dead_stays : assert (i_alive || !alive);
      a_covered : assert (!alive || covers(value, i_replaced_rows, i_replaced_ios, i_fault));
      a_distinct : assert (!alive || distinct(value, i_replaced_rows, i_replaced_ios));
      a_kept : assert (!alive || kept(i_value, value));
      a_rules_alive : assert (alive == expected.alive);
      a_rules_value : assert (!alive || value == expected.value);
    end
  end

endmodule
