// Fuse record parser against a record decoder of its own, bit by bit in fuse order.
module rep_parse_check
  import shk_pkg::*;
#(
  parameter mem_table_t MEM_TABLE = MEM_TABLE_DEFAULT,
  parameter int unsigned STEP = 2,
  parameter int unsigned MEMS = NUM_MEMS,
  parameter int unsigned FUSE_WORDS = OTP_WORDS,
  localparam int unsigned MEM_W = $clog2(NUM_MEMS)
) (
  input logic clk,
  input logic i_rst_n,
  input logic i_valid,
  input logic [STEP-1:0] i_bits,
  input logic [FUSE_POS_W-1:0] i_pos,
  input logic i_finish,
  input logic o_write,
  input logic [MEM_W-1:0] o_write_mem,
  input logic [FUSE_POS_W-2:0] o_write_pos,
  input logic o_error,
  input logic [FUSE_POS_W-1:0] o_used
);

  localparam int unsigned FUSE_SIZE = FUSE_WORDS * OTP_DATA_W;
  localparam int unsigned HEAD_BITS = 10;  // start, index and enables
  localparam int unsigned SKIP_BITS = 6;
  localparam int unsigned CRC_BITS = 8;
  localparam int unsigned RECORD_MAX = 64;

  // DECODER
  // The bits of the record under way are kept in order, and every decision is taken from
  // them at the record lengths the record format gives.
  typedef struct packed {
    logic stopped;  // list end or error
    logic failed;
    logic [FUSE_POS_W-1:0] used;
    logic in_record;
    logic [FUSE_POS_W-1:0] start;
    logic [6:0] count;  // record bits kept
    logic [RECORD_MAX-1:0] bits;  // record bit k in bit k
  } decoder_t;

  typedef struct packed {
    logic write;
    logic [MEM_W-1:0] mem;
    logic [FUSE_POS_W-1:0] start;
  } found_t;

  function automatic int unsigned record_bits(input logic [4:0] index, input logic [3:0] enables);
    /*verilator no_inline_task*/
    int unsigned rows = MEM_TABLE[index].row_bits;
    int unsigned ios = io_bits(MEM_TABLE[index]);
    return HEAD_BITS + CRC_BITS + (enables[0] ? rows : 0) + (enables[1] ? rows : 0) +
        (enables[2] ? ios : 0) + (enables[3] ? ios : 0);
  endfunction

  function automatic logic [7:0] crc_of(input logic [RECORD_MAX-1:0] bits,
                                        input int unsigned count);  /*verilator no_inline_task*/
    logic [7:0] crc = 8'hFF;
    logic feedback;
    for (int k = 0; k < RECORD_MAX; k++) begin
      if (k < int'(count)) begin
        feedback = crc[7] ^ bits[k];
        crc = {crc[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
      end
    end
    return crc;
  endfunction

  typedef struct packed {
    decoder_t state;
    found_t found;
  } step_t;

  function automatic step_t take_bit(input step_t previous, input logic data,
                                     input logic [FUSE_POS_W-1:0] pos);
    /*verilator no_inline_task*/
    decoder_t state = previous.state;
    found_t found = previous.found;
    logic [4:0] index;
    logic [3:0] enables;
    logic [7:0] received;
    int unsigned length;
    int unsigned body;

    if (state.stopped) return previous;
    if (!state.in_record) begin
      if (!data) begin
        state.stopped = 1'b1;
        state.used = pos;
        return '{state: state, found: found};
      end
      state.in_record = 1'b1;
      state.start = pos;
      state.count = '0;
      state.bits = '0;
    end
    state.bits[state.count] = data;
    state.count = state.count + 1'b1;

    index = state.bits[5:1];
    enables = state.bits[9:6];
    if (state.count == 7'(SKIP_BITS) && index == 5'd31) begin
      state.in_record = 1'b0;
    end else if (state.count == 7'(SKIP_BITS) && 32'(index) >= MEMS) begin
      state.stopped = 1'b1;
      state.failed = 1'b1;
      state.used = state.start;
    end else if (state.count > 7'(HEAD_BITS)) begin
      length = record_bits(index, enables);
      if (int'(state.count) == length) begin
        body = length - CRC_BITS;
        for (int k = 0; k < CRC_BITS; k++) received[7-k] = state.bits[body+k];
        state.in_record = 1'b0;
        if (crc_of(state.bits, body) == received) begin
          found.write = 1'b1;
          found.mem = MEM_W'(index);
          found.start = state.start;
        end else begin
          state.stopped = 1'b1;
          state.failed = 1'b1;
          state.used = state.start;
        end
      end
    end
    return '{state: state, found: found};
  endfunction

  decoder_t state_r;
  decoder_t state_next;
  found_t found;
  step_t step;

  always_comb begin
    step = '{state: state_r, found: '0};
    if (i_valid) begin
      for (int b = 0; b < STEP; b++) begin
        step = take_bit(step, i_bits[b], i_pos + FUSE_POS_W'(b));
      end
    end
    state_next = step.state;
    found = step.found;
    if (i_finish && !state_next.stopped) begin
      // the list fills the fuse, or a record runs past its last bit
      state_next.stopped = 1'b1;
      state_next.failed = state_next.in_record;
      state_next.used = state_next.in_record ? state_next.start : FUSE_POS_W'(FUSE_SIZE);
    end
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      state_r <= '0;
    end else begin
      state_r <= state_next;
    end
  end

  // CHECKS
  a_parse_write : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_write == found.write)
  else
    $error("fuse parser: record end %0b where the decoder has %0b", $sampled(o_write),
           $sampled(found.write));

  a_parse_record : assert property (@(posedge clk) disable iff (!i_rst_n)
    found.write |-> o_write_mem == found.mem &&
    o_write_pos == found.start[FUSE_POS_W-2:0])
  else
    $error("fuse parser: record of memory %0d at bit %0d where the decoder has %0d at %0d",
           $sampled(o_write_mem), $sampled(o_write_pos), $sampled(found.mem),
           $sampled(found.start));

  // The error and the list end are compared when either side changes, so a divergence is
  // reported once rather than in every later cycle.
  a_parse_error : assert property (@(posedge clk) disable iff (!i_rst_n)
    $changed({o_error, state_r.failed}) |-> o_error == state_r.failed)
  else
    $error("fuse parser: error %0b where the decoder has %0b", $sampled(o_error),
           $sampled(state_r.failed));

  a_parse_used : assert property (@(posedge clk) disable iff (!i_rst_n)
    $changed({o_used, state_r.stopped, state_r.used}) && state_r.stopped |->
    o_used == state_r.used)
  else
    $error("fuse parser: list ends at %0d where the decoder has %0d", $sampled(o_used),
           $sampled(state_r.used));

endmodule

bind shk_rep_parse rep_parse_check #(
  .MEM_TABLE(MEM_TABLE),
  .STEP(STEP),
  .MEMS(MEMS),
  .FUSE_WORDS(FUSE_WORDS)
) u_parse_check (
  .clk(clk),
  .i_rst_n(i_rst_n),
  .i_valid(i_valid),
  .i_bits(i_bits),
  .i_pos(i_pos),
  .i_finish(i_finish),
  .o_write(o_write),
  .o_write_mem(o_write_mem),
  .o_write_pos(o_write_pos),
  .o_error(o_error),
  .o_used(o_used)
);
