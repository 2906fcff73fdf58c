// Round-robin arbiter that moves one collar fault record per cycle into the fault FIFO.
module shk_mbc_arb
  import shk_pkg::*;
(
  input  logic clk,
  input  logic i_rst_n,
  input  logic [MEMS_PER_CTRL-1:0] i_rec_valid,
  input  fault_t [MEMS_PER_CTRL-1:0] i_rec,
  output logic [MEMS_PER_CTRL-1:0] o_rec_take,
  output record_t o_record,
  output logic o_record_valid,
  input  logic i_record_ready
);

  logic [SLOT_W-1:0] priority_r;  // slot served first
  logic [MEMS_PER_CTRL-1:0] request;
  logic [MEMS_PER_CTRL-1:0] upper;
  logic [MEMS_PER_CTRL-1:0] candidates;
  logic [MEMS_PER_CTRL-1:0] take;
  logic [SLOT_W-1:0] slot;
  fault_t fault;

  // GRANT
  // The take is combinational because it feeds the collars' hold in the same cycle.
  always_comb begin
    request = i_rec_valid & {MEMS_PER_CTRL{i_record_ready}};
    upper = request & ~((MEMS_PER_CTRL'(1) << priority_r) - MEMS_PER_CTRL'(1));
    candidates = (|upper) ? upper : request;
    take = candidates & (~candidates + MEMS_PER_CTRL'(1));
  end

  // RECORD SELECT
  always_comb begin
    slot = '0;
    fault = '0;
    for (int j = 0; j < MEMS_PER_CTRL; j++) begin
      if (take[j]) begin
        slot = slot | SLOT_W'(j);
      end
      fault = fault | (i_rec[j] & {$bits(fault_t){take[j]}});
    end
  end

  // POINTER
  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      priority_r <= '0;
    end else if (|take) begin
      priority_r <= slot + SLOT_W'(1);
    end
  end

  assign o_rec_take = take;
  assign o_record = '{slot: slot, fault: fault};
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

endmodule
