// One candidate repair of the analysis engine, updated for one fault record.
module shk_bira_candidate
  import shk_pkg::*;
#(
  parameter logic [3:0] ORDER = 4'b0011  // letters from bit 0, 1 for a row and 0 for an I/O
) (
  input  logic i_alive,
  input  repair_t i_value,
  input  logic [1:0] i_replaced_rows,  // spares in use at the start of the test
  input  logic [1:0] i_replaced_ios,
  input  fault_t i_fault,
  output logic o_alive,
  output repair_t o_value
);

  typedef enum logic [1:0] {
    SPARE_NONE,
    SPARE_ROW,
    SPARE_IO
  } spare_e;

  logic [1:0] rows_used;
  logic [1:0] ios_used;
  logic [1:0] new_rows;
  logic [1:0] new_ios;
  logic [1:0] row_hit;
  logic [1:0] first_hit;
  logic [1:0] last_hit;
  logic in_replaced_row;
  logic in_new_row;
  logic two_ios;
  logic io_replaced;
  logic first_open;  // failing I/O that is not a new I/O yet
  logic last_open;
  logic io_shortage;
  spare_e first_kind;
  spare_e second_kind;
  logic take_row;
  logic take_first;
  logic take_last;
  logic drop;
  logic [IO_W-1:0] first_taker;

  // The unconsumed letters are the free spares, and the first of them is the next spare.
  function automatic spare_e next_spare(input logic [1:0] rows, input logic [1:0] ios);
    logic [1:0] row_rank = '0;
    logic [1:0] io_rank = '0;
    spare_e kind = SPARE_NONE;
    for (int p = 0; p < 4; p++) begin
      if (ORDER[p]) begin
        if (kind == SPARE_NONE && row_rank >= rows) kind = SPARE_ROW;
        row_rank++;
      end else begin
        if (kind == SPARE_NONE && io_rank >= ios) kind = SPARE_IO;
        io_rank++;
      end
    end
    return kind;
  endfunction

  // LINE MATCHES
  assign rows_used = 2'(i_value.row_en[0]) + 2'(i_value.row_en[1]);
  assign ios_used = 2'(i_value.io_en[0]) + 2'(i_value.io_en[1]);
  assign new_rows = i_value.row_en & ~i_replaced_rows;
  assign new_ios = i_value.io_en & ~i_replaced_ios;

  for (genvar k = 0; k < 2; k++) begin : g_spare
    assign row_hit[k] = i_value.row_en[k] & (i_value.row[k] == i_fault.row);
    assign first_hit[k] = i_value.io_en[k] & (i_value.io[k] == i_fault.first_io);
    assign last_hit[k] = i_value.io_en[k] & (i_value.io[k] == i_fault.last_io);
  end

  assign in_replaced_row = |(row_hit & i_replaced_rows);
  assign in_new_row = |(row_hit & new_rows);
  assign two_ios = ~i_fault.more & (i_fault.first_io != i_fault.last_io);
  assign io_replaced = (~i_fault.more & |(first_hit & i_replaced_ios))
                     | (two_ios & |(last_hit & i_replaced_ios));
  assign first_open = ~i_fault.more & ~|(first_hit & new_ios);
  assign last_open = two_ios & ~|(last_hit & new_ios);
  assign io_shortage = ((first_open | last_open) & (&i_value.io_en))
                     | (first_open & last_open & (|i_value.io_en));

  // The kinds of the next two spares depend on the enables alone, so they settle in parallel
  // with the compares.
  assign first_kind = next_spare(rows_used, ios_used);
  assign second_kind = next_spare(rows_used, ios_used + 2'd1);

  // RULES
  always_comb begin
    take_row = 1'b0;
    take_first = 1'b0;
    take_last = 1'b0;
    drop = 1'b0;

    if (in_replaced_row) begin
      drop = i_fault.more | io_replaced | io_shortage;
      take_first = first_open;
      take_last = last_open;
    end else if (in_new_row) begin
      drop = 1'b0;
    end else if (io_replaced || i_fault.more || io_shortage) begin
      take_row = 1'b1;
      drop = &i_value.row_en;
    end else if (first_open || last_open) begin
      unique case (first_kind)
        SPARE_ROW: take_row = 1'b1;
        SPARE_IO: begin
          take_first = first_open;
          take_last = ~first_open;
          if (first_open && last_open) begin
            unique case (second_kind)
              SPARE_ROW: take_row = 1'b1;
              SPARE_IO: take_last = 1'b1;
              default: drop = 1'b1;
            endcase
          end
        end
        default: drop = 1'b1;
      endcase
    end
  end

  // ALLOCATION
  // I/Os are taken first to last into the free spares in increasing number.
  assign first_taker = take_first ? i_fault.first_io : i_fault.last_io;

  always_comb begin
    o_value = i_value;

    if (take_row) begin
      if (!i_value.row_en[0]) begin
        o_value.row_en[0] = 1'b1;
        o_value.row[0] = i_fault.row;
      end else begin
        o_value.row_en[1] = 1'b1;
        o_value.row[1] = i_fault.row;
      end
    end

    if (take_first || take_last) begin
      if (!i_value.io_en[0]) begin
        o_value.io_en[0] = 1'b1;
        o_value.io[0] = first_taker;
        if (take_first && take_last) begin
          o_value.io_en[1] = 1'b1;
          o_value.io[1] = i_fault.last_io;
        end
      end else begin
        o_value.io_en[1] = 1'b1;
        o_value.io[1] = first_taker;
      end
    end
  end

  assign o_alive = i_alive & ~drop;

endmodule
