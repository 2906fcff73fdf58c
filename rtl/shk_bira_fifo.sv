// Fault FIFO of records on a register-file RAM with a registered read.
module shk_bira_fifo
  import shk_pkg::*;
#(
  parameter int unsigned DEPTH = 8,
  localparam int unsigned FILL_W = 4,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic clk,
  input  logic i_rst_n,

  // push side
  input  logic i_push,
  input  record_t i_record,  // record of the last cycle's push
  output logic o_ready,

  // head
  input  logic i_pop,
  output record_t o_head,
  output logic o_head_valid,
  output logic [FILL_W-1:0] o_count
);

  logic write_r;  // pushed in the last cycle, written in this one
  logic [ADDR_W-1:0] write_ptr_r;
  logic [ADDR_W-1:0] read_ptr_r;
  logic [ADDR_W-1:0] read_ptr_next;
  logic [ADDR_W-1:0] ram_raddr;
  logic [FILL_W-1:0] count_r;  // records written
  logic fresh_r;  // head written in the last cycle, not yet on the read port
  logic pop;
  record_t ram_rdata;

  function automatic logic [ADDR_W-1:0] next_ptr(input logic [ADDR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // POINTERS AND COUNT
  // The record of a push arrives a cycle after it, so the RAM write follows the registered push.
  // Room includes that record, which keeps its write from finding the FIFO full.
  assign o_ready = (count_r + FILL_W'(write_r)) != FILL_W'(DEPTH);
  assign o_head_valid = (count_r != '0) & ~fresh_r;
  assign pop = i_pop & o_head_valid;
  assign read_ptr_next = pop ? next_ptr(read_ptr_r) : read_ptr_r;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      write_r <= 1'b0;
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      count_r <= '0;
      fresh_r <= 1'b0;
    end else begin
      write_r <= i_push;
      if (write_r) begin
        write_ptr_r <= next_ptr(write_ptr_r);
      end
      read_ptr_r <= read_ptr_next;
      count_r <= count_r + FILL_W'(write_r) - FILL_W'(pop);
      fresh_r <= write_r & (count_r == FILL_W'(pop));
    end
  end

  // STORAGE
  // The head address is read every cycle, so a pop shows the next record one cycle later. The
  // address is forced to 0 in reset to keep an unknown pointer off the RAM's range check.
  assign ram_raddr = i_rst_n ? read_ptr_next : '0;

  shk_ram_1r1w #(
    .WIDTH(RECORD_W),
    .DEPTH(DEPTH)
  ) u_ram (
    .clk(clk),
    .i_we(write_r),
    .i_waddr(write_ptr_r),
    .i_wdata(i_record),
    .i_re(1'b1),
    .i_raddr(ram_raddr),
    .o_rdata(ram_rdata)
  );

  assign o_head = o_head_valid ? ram_rdata : '0;
  assign o_count = fresh_r ? '0 : count_r;

  // ASSERTIONS
  a_no_push_when_full : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_push |-> o_ready);
  a_write_lands : assert property (@(posedge clk) disable iff (!i_rst_n)
    write_r |-> count_r != FILL_W'(DEPTH));
  a_count_in_range : assert property (@(posedge clk) disable iff (!i_rst_n)
    32'(count_r) + 32'(write_r) <= DEPTH);
  a_no_pop_when_empty : assert property (@(posedge clk) disable iff (!i_rst_n)
    pop |-> count_r != '0);
  a_fresh_single : assert property (@(posedge clk) disable iff (!i_rst_n)
    fresh_r |-> count_r == FILL_W'(1));
  a_head_stable : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_head_valid && !pop |=> o_head_valid && $stable(o_head));

endmodule
