// Candidate update of redundancy analysis, written from the specification's rules.
package bira_rules;
  import shk_pkg::*;

  typedef struct packed {
    logic alive;
    repair_t value;
  } candidate_t;

  typedef enum logic [1:0] {
    KIND_NONE,
    KIND_ROW,
    KIND_IO
  } kind_e;

  function automatic logic [1:0] ones(input logic [1:0] bits);
    return {1'b0, bits[0]} + {1'b0, bits[1]};
  endfunction

  // A letter is consumed when fewer letters of its kind come before it than spares of that
  // kind are in use. The first letter left unconsumed names the next spare.
  function automatic kind_e next_kind(input logic [3:0] order, input logic [1:0] rows,
                                      input logic [1:0] ios);
    logic [3:0] consumed;
    logic [2:0] rows_before;
    logic [2:0] ios_before;
    for (int p = 0; p < 4; p++) begin
      rows_before = '0;
      ios_before = '0;
      for (int q = 0; q < p; q++) begin
        rows_before += {2'b0, order[q]};
        ios_before += {2'b0, !order[q]};
      end
      consumed[p] = order[p] ? (rows_before < {1'b0, rows}) : (ios_before < {1'b0, ios});
    end
    if (!consumed[0]) return order[0] ? KIND_ROW : KIND_IO;
    if (!consumed[1]) return order[1] ? KIND_ROW : KIND_IO;
    if (!consumed[2]) return order[2] ? KIND_ROW : KIND_IO;
    if (!consumed[3]) return order[3] ? KIND_ROW : KIND_IO;
    return KIND_NONE;
  endfunction

  function automatic logic names_row(input repair_t value, input logic [1:0] spares,
                                     input logic [ROW_W-1:0] row);
    return (spares[0] && value.row[0] == row) || (spares[1] && value.row[1] == row);
  endfunction

  function automatic logic names_io(input repair_t value, input logic [1:0] spares,
                                    input logic [IO_W-1:0] io);
    return (spares[0] && value.io[0] == io) || (spares[1] && value.io[1] == io);
  endfunction

  // The lower-numbered free spare takes the line.
  function automatic repair_t with_row(input repair_t value, input logic [ROW_W-1:0] row);
    repair_t result = value;
    if (!value.row_en[0]) begin
      result.row_en[0] = 1'b1;
      result.row[0] = row;
    end else begin
      result.row_en[1] = 1'b1;
      result.row[1] = row;
    end
    return result;
  endfunction

  function automatic repair_t with_io(input repair_t value, input logic [IO_W-1:0] io);
    repair_t result = value;
    if (!value.io_en[0]) begin
      result.io_en[0] = 1'b1;
      result.io[0] = io;
    end else begin
      result.io_en[1] = 1'b1;
      result.io[1] = io;
    end
    return result;
  endfunction

  function automatic candidate_t update(input logic [3:0] order, input candidate_t state,
                                        input logic [1:0] replaced_rows,
                                        input logic [1:0] replaced_ios, input fault_t fault);
    candidate_t result = state;
    repair_t value = state.value;
    logic [1:0] new_rows = value.row_en & ~replaced_rows;
    logic [1:0] new_ios = value.io_en & ~replaced_ios;
    logic [1:0] failing;  // named failing I/Os, first and last
    logic [IO_W-1:0] io_of[2];
    logic replaced_io_fails;
    logic [1:0] open;
    logic [1:0] free_ios;
    logic stop;
    kind_e kind;

    io_of[0] = fault.first_io;
    io_of[1] = fault.last_io;
    failing[0] = !fault.more;
    failing[1] = !fault.more && fault.last_io != fault.first_io;
    replaced_io_fails = (failing[0] && names_io(value, replaced_ios, io_of[0])) ||
                        (failing[1] && names_io(value, replaced_ios, io_of[1]));
    for (int f = 0; f < 2; f++) open[f] = failing[f] && !names_io(value, new_ios, io_of[f]);
    free_ios = 2'd2 - ones(value.io_en);

    if (!state.alive) return result;

    // rule 1, a fault in a spare row
    if (names_row(value, replaced_rows, fault.row)) begin
      if (fault.more || replaced_io_fails) begin
        result.alive = 1'b0;
      end else begin
        for (int f = 0; f < 2; f++) begin
          if (open[f]) begin
            if (&result.value.io_en) result.alive = 1'b0;
            else result.value = with_io(result.value, io_of[f]);
          end
        end
      end

    // rule 2, already a new row
    end else if (names_row(value, new_rows, fault.row)) begin
      result = state;

    // rule 3, a forced row
    end else if (replaced_io_fails || fault.more || ones(open) > free_ios) begin
      if (&value.row_en) result.alive = 1'b0;
      else result.value = with_row(value, fault.row);

    // rule 4, the next spare of the order
    end else begin
      stop = 1'b0;
      for (int f = 0; f < 2; f++) begin
        if (open[f] && !stop) begin
          kind = next_kind(order, ones(result.value.row_en), ones(result.value.io_en));
          if (kind == KIND_ROW) begin
            result.value = with_row(result.value, fault.row);
            stop = 1'b1;
          end else if (kind == KIND_IO) begin
            result.value = with_io(result.value, io_of[f]);
          end else begin
            result.alive = 1'b0;
            stop = 1'b1;
          end
        end
      end
    end
    return result;
  endfunction

  // Physical cover of a record by the lines taken during the test. A fault in a replaced
  // row lies in the spare row, so only new I/Os cover it. A failing replaced I/O lies in the
  // spare I/O's column, so only a new row covers it.
  function automatic logic covers(input repair_t value, input logic [1:0] replaced_rows,
                                  input logic [1:0] replaced_ios, input fault_t fault);
    logic [1:0] new_rows = value.row_en & ~replaced_rows;
    logic [1:0] new_ios = value.io_en & ~replaced_ios;
    logic ios_new;
    logic ios_replaced;
    ios_new = !fault.more && names_io(value, new_ios, fault.first_io) &&
              names_io(value, new_ios, fault.last_io);
    ios_replaced = !fault.more && (names_io(value, replaced_ios, fault.first_io) ||
                                   names_io(value, replaced_ios, fault.last_io));
    return names_row(value, new_rows, fault.row) ||
           (ios_new && (names_row(value, replaced_rows, fault.row) || !ios_replaced));
  endfunction

  // No spare of one kind names the line of another spare of that kind, unless both are
  // replaced lines from the starting value.
  function automatic logic distinct(input repair_t value, input logic [1:0] replaced_rows,
                                    input logic [1:0] replaced_ios);
    logic rows_ok;
    logic ios_ok;
    rows_ok = !(&value.row_en) || (&replaced_rows) || value.row[0] != value.row[1];
    ios_ok = !(&value.io_en) || (&replaced_ios) || value.io[0] != value.io[1];
    return rows_ok && ios_ok;
  endfunction

  // Every spare in use keeps its line, so no spare is assigned twice.
  function automatic logic kept(input repair_t previous, input repair_t updated);
    logic result = 1'b1;
    for (int k = 0; k < 2; k++) begin
      if (previous.row_en[k] && !(updated.row_en[k] && updated.row[k] == previous.row[k])) result = 1'b0;
      if (previous.io_en[k] && !(updated.io_en[k] && updated.io[k] == previous.io[k])) result = 1'b0;
    end
    return result;
  endfunction

endpackage
