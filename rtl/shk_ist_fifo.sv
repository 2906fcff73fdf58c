// Word FIFO of the sequencer on a register-file RAM with a registered read.
module shk_ist_fifo #(
  parameter  int unsigned WIDTH  = 32,
  parameter  int unsigned DEPTH  = 4,
  localparam int unsigned ADDR_W = $clog2(DEPTH),
  localparam int unsigned FILL_W = $clog2(DEPTH + 1)
) (
  input  logic clk,
  input  logic i_rst_n,
  input  logic i_clear,  // drop every word

  // push side
  input  logic i_push,
  input  logic [WIDTH-1:0] i_data,
  output logic o_full,

  // head
  input  logic i_pop,
  output logic [WIDTH-1:0] o_head,
  output logic o_head_valid,
  output logic [FILL_W-1:0] o_count
);

  logic [ADDR_W-1:0] write_ptr_r;
  logic [ADDR_W-1:0] read_ptr_r;
  logic [ADDR_W-1:0] read_ptr_next;
  logic [ADDR_W-1:0] ram_raddr;
  logic [FILL_W-1:0] count_r;
  logic fresh_r;  // head written in the last cycle, not yet on the read port
  logic push;
  logic pop;

  function automatic logic [ADDR_W-1:0] next_ptr(input logic [ADDR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // POINTERS AND COUNT
  assign o_full = (count_r == FILL_W'(DEPTH));
  assign o_head_valid = (count_r != '0) & ~fresh_r;
  assign push = i_push & ~i_clear;
  assign pop = i_pop & o_head_valid & ~i_clear;
  assign read_ptr_next = pop ? next_ptr(read_ptr_r) : read_ptr_r;

  always_ff @(posedge clk) begin
    if (!i_rst_n || i_clear) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      count_r <= '0;
      fresh_r <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_r <= next_ptr(write_ptr_r);
      end
      read_ptr_r <= read_ptr_next;
      count_r <= count_r + FILL_W'(push) - FILL_W'(pop);
      fresh_r <= push & (count_r == FILL_W'(pop));
    end
  end

  // STORAGE
  // The next head is read every cycle, so a pop shows the following word one cycle later. The
  // address is forced to 0 in reset to keep an unknown pointer off the RAM's range check.
  assign ram_raddr = i_rst_n ? read_ptr_next : '0;

  shk_ram_1r1w #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_ram (
    .clk(clk),
    .i_we(push),
    .i_waddr(write_ptr_r),
    .i_wdata(i_data),
    .i_re(1'b1),
    .i_raddr(ram_raddr),
    .o_rdata(o_head)
  );

  assign o_count = count_r;

  // ASSERTIONS
  a_no_push_when_full : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_push |-> !o_full || i_clear);

  a_count_in_range : assert property (@(posedge clk) disable iff (!i_rst_n)
    32'(count_r) <= DEPTH);

  a_fresh_single : assert property (@(posedge clk) disable iff (!i_rst_n)
    fresh_r |-> count_r == FILL_W'(1));

  a_head_stable : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_head_valid && !i_pop && !i_clear |=> o_head_valid && $stable(o_head));

endmodule
