// Position counter of the repair chain by memory, shadow field and bit.
module shk_rep_walk
  import shk_pkg::*;
#(
  parameter mem_table_t MEM_TABLE = MEM_TABLE_DEFAULT,
  parameter int unsigned MEMS = NUM_MEMS,  // memories on the chain, the first of the table
  localparam int unsigned MEM_W = $clog2(NUM_MEMS),
  localparam int unsigned FIELD_W = 3,
  localparam int unsigned BIT_W = $clog2(ROW_W + 1)
) (
  input  logic clk,
  input  logic i_rst_n,
  input  logic i_clear,  // back to bit 0 of memory 0
  input  logic i_step,  // the chain shifts one bit
  output logic [MEM_W-1:0] o_mem,
  output logic [FIELD_W-1:0] o_field,
  output logic [BIT_W-1:0] o_bit,
  output logic o_mem_first,
  output logic o_mem_last,
  output logic o_chain_last
);

  // shadow fields in chain order
  localparam logic [FIELD_W-1:0] FIELD_ENABLES = 3'd0;
  localparam logic [FIELD_W-1:0] FIELD_IO1 = 3'd4;

  logic [MEM_W-1:0] mem_r;
  logic [FIELD_W-1:0] field_r;
  logic [BIT_W-1:0] bit_r;
  logic [BIT_W-1:0] field_last;
  logic field_end;

  // Last bit index of the current field, from the memory table.
  always_comb begin
    field_last = BIT_W'(3);
    for (int m = 0; m < MEMS; m++) begin
      if (mem_r == MEM_W'(m)) begin
        if (field_r == 3'd1 || field_r == 3'd2) begin
          field_last = BIT_W'(MEM_TABLE[m].row_bits - 1);
        end else if (field_r != FIELD_ENABLES) begin
          field_last = BIT_W'(io_bits(MEM_TABLE[m]) - 1);
        end
      end
    end
  end

  assign field_end = bit_r == field_last;

  always_ff @(posedge clk) begin
    if (!i_rst_n || i_clear) begin
      mem_r <= '0;
      field_r <= FIELD_ENABLES;
      bit_r <= '0;
    end else if (i_step) begin
      if (!field_end) begin
        bit_r <= bit_r + 1'b1;
      end else begin
        bit_r <= '0;
        if (field_r == FIELD_IO1) begin
          field_r <= FIELD_ENABLES;
          mem_r <= (mem_r == MEM_W'(MEMS - 1)) ? '0 : mem_r + 1'b1;
        end else begin
          field_r <= field_r + 1'b1;
        end
      end
    end
  end

  assign o_mem = mem_r;
  assign o_field = field_r;
  assign o_bit = bit_r;
  assign o_mem_first = (field_r == FIELD_ENABLES) && (bit_r == '0);
  assign o_mem_last = (field_r == FIELD_IO1) && field_end;
  assign o_chain_last = o_mem_last && (mem_r == MEM_W'(MEMS - 1));

  // ASSERTIONS
  a_mem_in_range : assert property (@(posedge clk) disable iff (!i_rst_n)
    mem_r < MEM_W'(MEMS));
  a_field_in_range : assert property (@(posedge clk) disable iff (!i_rst_n)
    field_r <= FIELD_IO1);

endmodule
