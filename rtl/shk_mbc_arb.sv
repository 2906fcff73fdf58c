// Round-robin arbiter that moves one failing read per cycle into the fault FIFO as a fault record.
module shk_mbc_arb
  import shk_pkg::*;
#(
  parameter int unsigned WIDTH = MEM_DATA_W  // widest memory of the controller
) (
  input  logic clk,
  input  logic i_rst_n,
  input  logic [MEMS_PER_CTRL-1:0] i_rec_valid,
  input  fail_read_t [MEMS_PER_CTRL-1:0] i_rec,
  output logic [MEMS_PER_CTRL-1:0] o_rec_take,
  output record_t o_record,
  output logic o_record_valid,
  input  logic i_record_ready
);

  localparam int unsigned INDEX_W = $clog2(WIDTH);

  logic [SLOT_W-1:0] priority_r;  // slot served first
  logic [MEMS_PER_CTRL-1:0] request;
  logic [MEMS_PER_CTRL-1:0] upper;
  logic [MEMS_PER_CTRL-1:0] candidates;
  logic [MEMS_PER_CTRL-1:0] take;
  logic [SLOT_W-1:0] slot;
  fail_read_t taken;
  logic [INDEX_W-1:0] first_io;
  logic [INDEX_W-1:0] last_io;
  logic more;

  // GRANT
  // The take is combinational because it feeds the collars' hold in the same cycle.
  always_comb begin
    request = i_rec_valid & {MEMS_PER_CTRL{i_record_ready}};
    upper = request & ~((MEMS_PER_CTRL'(1) << priority_r) - MEMS_PER_CTRL'(1));
    candidates = (|upper) ? upper : request;
    take = candidates & (~candidates + MEMS_PER_CTRL'(1));
  end

  // READ SELECT
  always_comb begin
    slot = '0;
    taken = '0;
    for (int j = 0; j < MEMS_PER_CTRL; j++) begin
      if (take[j]) begin
        slot = slot | SLOT_W'(j);
      end
      taken = taken | (i_rec[j] & {$bits(fail_read_t){take[j]}});
    end
  end

  // FAIL ENCODER
  // One encoder serves all collars. Bits above the widest memory are 0.
  shk_mbc_encode #(
    .WIDTH(WIDTH)
  ) u_encode (
    .i_bits(taken.bits[WIDTH-1:0]),
    .o_first(first_io),
    .o_last(last_io),
    .o_more(more)
  );

  // POINTER
  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      priority_r <= '0;
    end else if (|take) begin
      priority_r <= slot + SLOT_W'(1);
    end
  end

  assign o_rec_take = take;
  assign o_record = '{
    slot: slot,
    fault: '{row: taken.row, first_io: IO_W'(first_io), last_io: IO_W'(last_io), more: more}
  };
  assign o_record_valid = |take;

  // ASSERTIONS
  a_one_take : assert property (@(posedge clk) disable iff (!i_rst_n)
    $onehot0(o_rec_take));

  a_take_valid : assert property (@(posedge clk) disable iff (!i_rst_n)
    (o_rec_take & ~i_rec_valid) == '0);

  a_take_ready : assert property (@(posedge clk) disable iff (!i_rst_n)
    |o_rec_take |-> i_record_ready);

  a_work_conserving : assert property (@(posedge clk) disable iff (!i_rst_n)
    (i_record_ready && |i_rec_valid) |-> |o_rec_take);

  a_failing_read : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_record_valid |-> (taken.bits != '0));

endmodule
