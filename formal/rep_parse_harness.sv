// Fuse record parser of the power-on load against a decoder of its own, on the small table.
module rep_parse_harness
  import shk_pkg::*;
  import rep_parse_formal_pkg::*;
(
  input logic clk,
  input logic i_valid,
  input logic [1:0] i_bits,
  input logic i_finish
);

  localparam mem_table_t TABLE = MEM_TABLE_SMALL;
  localparam int unsigned MEM_W = $clog2(NUM_MEMS);

  // DESIGN
  logic started_r;
  logic [FUSE_POS_W-1:0] pos_r;
  logic write;
  logic [MEM_W-1:0] write_mem;
  logic [FUSE_POS_W-2:0] write_pos;
  logic error;
  logic [FUSE_POS_W-1:0] used;

  shk_rep_parse #(
    .MEM_TABLE(TABLE),
    .STEP(2)
  ) u_parse (
    .clk(clk),
    .i_rst_n(started_r),
    .i_valid(i_valid && started_r),
    .i_bits(i_bits),
    .i_pos(pos_r),
    .i_finish(i_finish && started_r),
    .o_write(write),
    .o_write_mem(write_mem),
    .o_write_pos(write_pos),
    .o_error(error),
    .o_used(used)
  );

  // ENVIRONMENT
  // The first cycle is a reset. Bits come in fuse order from bit 0, two a cycle with gaps,
  // and the finish comes alone once the whole fuse is taken.
  logic finished_r;

  initial started_r = 1'b0;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
    if (!started_r) begin
      pos_r <= '0;
      finished_r <= 1'b0;
    end else begin
      if (i_valid) pos_r <= pos_r + 2'd2;
      if (i_finish) finished_r <= 1'b1;
    end
  end

  always_comb begin
    if (i_finish) assume (!i_valid && !finished_r);
    if (finished_r) assume (!i_valid);
  end

  // DECODER
  // Record bit k counts from the start bit. The index is bits 1 to 5 and the enables bits 6
  // to 9, LSB first, then the enabled fields and eight CRC bits, MSB first.
  typedef struct packed {
    logic in_record;
    logic stopped;  // list end or error
    logic failed;
    logic [5:0] bit_count;
    logic [FUSE_POS_W-1:0] start;
    logic [MEM_W-1:0] index;
    logic [3:0] enables;
    logic [5:0] length;
    logic [7:0] crc;
    logic [7:0] received;
    logic [FUSE_POS_W-1:0] used;
  } decoder_t;

  typedef struct packed {
    logic write;
    logic [MEM_W-1:0] mem;
    logic [FUSE_POS_W-1:0] pos;
  } found_t;

  function automatic logic [5:0] record_length(input logic [MEM_W-1:0] index,
                                               input logic [3:0] enables);
    logic [5:0] rows = 6'(TABLE[index].row_bits);
    logic [5:0] ios = 6'($clog2(int'(TABLE[index].width)));
    return 6'd18 + (enables[0] ? rows : 6'd0) + (enables[1] ? rows : 6'd0) +
           (enables[2] ? ios : 6'd0) + (enables[3] ? ios : 6'd0);
  endfunction

  typedef struct packed {
    decoder_t state;
    found_t found;
  } step_t;

  function automatic step_t take_bit(input step_t previous, input logic data,
                                     input logic [FUSE_POS_W-1:0] pos);
    decoder_t state = previous.state;
    found_t found = previous.found;
    logic feedback;
    if (state.stopped) return previous;
    if (!state.in_record) begin
      if (!data) begin
        state.stopped = 1'b1;
        state.used = pos;
        return '{state: state, found: found};
      end
      state.in_record = 1'b1;
      state.start = pos;
      state.bit_count = 6'd0;
      state.crc = 8'hFF;
      state.length = 6'd63;
    end

    // CRC over the record bits ahead of the CRC field
    if (state.bit_count < state.length - 6'd8) begin
      feedback = state.crc[7] ^ data;
      state.crc = {state.crc[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
    end else begin
      state.received = {state.received[6:0], data};
    end

    if (state.bit_count >= 6'd1 && state.bit_count <= 6'd5) begin
      state.index[state.bit_count-6'd1] = data;
    end
    if (state.bit_count >= 6'd6 && state.bit_count <= 6'd9) begin
      state.enables[state.bit_count-6'd6] = data;
    end

    if (state.bit_count == 6'd5 && state.index == '1) begin
      state.in_record = 1'b0;  // skip record
    end else if (state.bit_count == 6'd5 && 32'(state.index) >= NUM_MEMS) begin
      state.stopped = 1'b1;
      state.failed = 1'b1;
      state.used = state.start;
    end else begin
      if (state.bit_count == 6'd9) state.length = record_length(state.index, state.enables);
      if (state.bit_count == state.length - 6'd1) begin
        state.in_record = 1'b0;
        if (state.crc == state.received) begin
          found = '{write: 1'b1, mem: state.index, pos: state.start};
        end else begin
          state.stopped = 1'b1;
          state.failed = 1'b1;
          state.used = state.start;
        end
      end
      state.bit_count = state.bit_count + 6'd1;
    end
    return '{state: state, found: found};
  endfunction

  decoder_t decoder_r;
  decoder_t decoder_next;
  found_t found;
  step_t first_step;
  step_t second_step;

  always_comb begin
    first_step = take_bit('{state: decoder_r, found: '0}, i_bits[0], pos_r);
    second_step = take_bit(first_step, i_bits[1], pos_r + 1'b1);
    decoder_next = decoder_r;
    found = '0;
    if (started_r && i_valid) begin
      decoder_next = second_step.state;
      found = second_step.found;
    end

    // A record cut off at the end of the fuse is an error.
    if (started_r && i_finish && !decoder_next.stopped) begin
      decoder_next.stopped = 1'b1;
      decoder_next.failed = decoder_next.in_record;
      decoder_next.used = decoder_next.in_record ? decoder_next.start : FUSE_POS_W'(FUSE_BITS);
    end
  end

  always_ff @(posedge clk) begin
    if (!started_r) begin
      decoder_r <= '0;
    end else begin
      decoder_r <= decoder_next;
    end
  end

  // CHECKS
  always_ff @(posedge clk) begin
    if (started_r) begin
      a_write : assert (write == found.write);
      if (found.write) begin
        a_write_mem : assert (write_mem == found.mem);
        a_write_pos : assert (write_pos == found.pos[FUSE_POS_W-2:0]);
      end
      a_error : assert (error == decoder_r.failed);
      if (decoder_r.stopped) a_used : assert (used == decoder_r.used);
    end
  end

  // INVARIANTS
  // These tie the parser's state to the decoder's in every cycle, so the proof closes by
  // induction. Index and enables shift into the parser from the top, and its CRC has also
  // taken the CRC bits received so far.
  logic parse_ok;
  logic [2:0] parse_state;
  logic [5:0] parse_count;
  logic [MEM_W-1:0] parse_index;
  logic [3:0] parse_enables;
  logic [5:0] taken;
  logic [5:0] crc_start;  // record bit where the CRC field starts

  assign parse_state = u_parse.state_r;
  assign parse_count = u_parse.count_r;
  assign parse_index = u_parse.index_r;
  assign parse_enables = u_parse.enables_r;
  assign taken = decoder_r.bit_count;
  assign crc_start = decoder_r.length - 6'd8;

  always_comb begin
    parse_ok = !pos_r[0] && (finished_r ? decoder_r.stopped : 1'b1);
    if (decoder_r.stopped) begin
      parse_ok &= parse_state == (decoder_r.failed ? PARSE_ERROR : PARSE_END) &&
          used == decoder_r.used;
    end else if (!decoder_r.in_record) begin
      parse_ok &= parse_state == PARSE_START && !decoder_r.failed;
    end else begin
      parse_ok &= u_parse.start_r == decoder_r.start && !decoder_r.failed && taken >= 6'd1 &&
          decoder_r.start + FUSE_POS_W'(taken) == pos_r;
      if (taken <= 6'd5) begin
        parse_ok &= parse_state == PARSE_INDEX && parse_count == 6'd5 - taken &&
            u_parse.crc_r == decoder_r.crc && decoder_r.length == 6'd63;
        for (int i = 0; i < MEM_W; i++) begin
          if (i < int'(taken) - 1) parse_ok &= parse_index[6-int'(taken)+i] == decoder_r.index[i];
        end
      end else if (taken <= 6'd9) begin
        parse_ok &= parse_state == PARSE_ENABLES && parse_count == 6'd9 - taken &&
            u_parse.crc_r == decoder_r.crc && parse_index == decoder_r.index &&
            32'(decoder_r.index) < NUM_MEMS && decoder_r.length == 6'd63;
        for (int i = 0; i < 4; i++) begin
          if (i < int'(taken) - 6) parse_ok &= parse_enables[10-int'(taken)+i] == decoder_r.enables[i];
        end
      end else begin
        parse_ok &= parse_state == PARSE_BODY && parse_count == taken - 6'd10 &&
            parse_index == decoder_r.index && parse_enables == decoder_r.enables &&
            32'(decoder_r.index) < NUM_MEMS &&
            decoder_r.length == record_length(decoder_r.index, decoder_r.enables) &&
            taken < decoder_r.length &&
            u_parse.crc_r == crc_feed(decoder_r.crc, decoder_r.received,
                                      (taken > crc_start) ? taken - crc_start : 6'd0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started_r) a_parser : assert (parse_ok);
  end

endmodule
