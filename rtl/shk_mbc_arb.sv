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
  output record_t o_record,  // record of the last cycle's push
  output logic o_record_valid,  // push, with the record one cycle later
  output logic o_record_pending,  // record in flight to the FIFO
  input  logic i_record_ready,
  input  logic i_room,  // the fail-bitmap entry register can take the read, or needs not
  input  fbm_tag_t [MEMS_PER_CTRL-1:0] i_rec_tag,
  output fbm_entry_t o_entry  // read of the last cycle's take, valid with o_record_pending
);

  localparam int unsigned INDEX_W = $clog2(WIDTH);

  logic [SLOT_W-1:0] priority_r;  // slot served first
  logic [MEMS_PER_CTRL-1:0][MEMS_PER_CTRL-1:0] ahead;  // slots served before each slot
  logic [MEMS_PER_CTRL-1:0] request;
  logic [MEMS_PER_CTRL-1:0] take;
  logic [SLOT_W-1:0] slot;
  fail_read_t taken;
  logic picked_valid_r;
  logic [SLOT_W-1:0] picked_slot_r;
  logic [ROW_W-1:0] picked_row_r;
  logic [WIDTH-1:0] picked_bits_r;
  fbm_tag_t taken_tag;
  fbm_tag_t picked_tag_r;
  logic [INDEX_W-1:0] first_io;
  logic [INDEX_W-1:0] last_io;
  logic more;

  // ORDER
  // Slot k is served before slot j when it comes first counting up from the pointer.
  always_comb begin
    for (int j = 0; j < MEMS_PER_CTRL; j++) begin
      for (int k = 0; k < MEMS_PER_CTRL; k++) begin
        ahead[j][k] = (SLOT_W'(k) - priority_r) < (SLOT_W'(j) - priority_r);
      end
    end
  end

  // GRANT
  // The take is combinational, because the collars' hold and record registers use it in the
  // same cycle and the hold reaches the memory enables. Requests come from registers and the
  // order from the pointer alone, so a request passes one AND-OR on its way to the take.
  always_comb begin
    request = i_rec_valid & {MEMS_PER_CTRL{i_record_ready & i_room}};
    for (int j = 0; j < MEMS_PER_CTRL; j++) begin
      take[j] = request[j] & ~|(request & ahead[j]);
    end
  end

  // READ SELECT
  always_comb begin
    slot = '0;
    taken = '0;
    taken_tag = '0;
    for (int j = 0; j < MEMS_PER_CTRL; j++) begin
      if (take[j]) begin
        slot = slot | SLOT_W'(j);
      end
      taken = taken | (i_rec[j] & {$bits(fail_read_t){take[j]}});
      taken_tag = taken_tag | (i_rec_tag[j] & {$bits(fbm_tag_t){take[j]}});
    end
  end

  // PICKED READ
  // The read is encoded and written into the FIFO one cycle after the take, which is when the
  // FIFO and the fail-bitmap unit expect it. The FIFO counts the record from the push. The
  // data registers load every cycle, so they need no enable.
  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      picked_valid_r <= 1'b0;
    end else begin
      picked_valid_r <= |take;
    end
  end

  always_ff @(posedge clk) begin
    picked_slot_r <= slot;
    picked_row_r <= taken.row;
    picked_bits_r <= taken.bits[WIDTH-1:0];
    picked_tag_r <= taken_tag;
  end

  // FAIL ENCODER
  // One encoder serves all collars. Bits above the widest memory are 0.
  shk_mbc_encode #(
    .WIDTH(WIDTH)
  ) u_encode (
    .i_bits(picked_bits_r),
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
    slot: picked_slot_r,
    fault: '{row: picked_row_r, first_io: IO_W'(first_io), last_io: IO_W'(last_io), more: more}
  };
  assign o_record_valid = |take;
  assign o_record_pending = picked_valid_r;

  // The unit adds the sync field and the controller number.
  assign o_entry = '{
    bits: MEM_DATA_W'(picked_bits_r),
    zero: '0,
    column: picked_tag_r.column,
    row: picked_row_r,
    op_index: picked_tag_r.op_index,
    element: picked_tag_r.element,
    slot: picked_slot_r,
    ctrl: '0,
    sync: '0
  };

  // ASSERTIONS
  a_one_take : assert property (@(posedge clk) disable iff (!i_rst_n)
    $onehot0(o_rec_take));

  a_take_valid : assert property (@(posedge clk) disable iff (!i_rst_n)
    (o_rec_take & ~i_rec_valid) == '0);

  a_take_ready : assert property (@(posedge clk) disable iff (!i_rst_n)
    |o_rec_take |-> i_record_ready && i_room);

  a_work_conserving : assert property (@(posedge clk) disable iff (!i_rst_n)
    (i_record_ready && i_room && |i_rec_valid) |-> |o_rec_take);

  a_failing_read : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_record_valid |-> (taken.bits != '0));

  a_picked_read : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_record_valid |=> o_record_pending && (o_record.slot == $past(slot)) &&
        (picked_bits_r == $past(taken.bits[WIDTH-1:0])) && (picked_tag_r == $past(taken_tag)));

  a_picked_failing : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_record_pending |-> (picked_bits_r != '0));

endmodule
