// Power-on load into a modelled repair chain against a decoder of its own, at a small size.
module rep_chain_harness
  import shk_pkg::*;
  import rep_parse_formal_pkg::*;
#(
  localparam int unsigned MEMS = 3,
  localparam int unsigned FUSE_WORDS = 2
) (
  input logic clk,
  input logic i_rst_n,
  input logic [FUSE_WORDS-1:0][OTP_DATA_W-1:0] i_content,
  input logic i_otp_ready,
  input logic [3:0] i_latency,
  input logic [OTP_DATA_W-1:0] i_noise
);

  // SIZE
  localparam int unsigned FUSE_SIZE = FUSE_WORDS * OTP_DATA_W;
  localparam int unsigned WORD_W = $clog2(FUSE_WORDS);
  localparam int unsigned MAX_LATENCY = 8;
  localparam int unsigned SHADOW_MAX = 4 + 2 * ROW_W + 2 * IO_W;
  localparam int unsigned SETTLE_CYCLES = NUM_MEMS;

  function automatic mem_table_t proof_table();
    mem_table_t table_out;
    for (int m = 0; m < NUM_MEMS; m++) begin
      case (m)
        1: table_out[m] = '{row_bits: 4'd1, col_bits: 2'd1, width: 7'd2, max_read_latency: 2'd1};
        2: table_out[m] = '{row_bits: 4'd3, col_bits: 2'd1, width: 7'd2, max_read_latency: 2'd1};
        default:
          table_out[m] = '{row_bits: 4'd2, col_bits: 2'd1, width: 7'd4, max_read_latency: 2'd1};
      endcase
    end
    return table_out;
  endfunction

  localparam mem_table_t TABLE = proof_table();

  function automatic int unsigned chain_offset(input int unsigned mem);
    int unsigned total = 0;
    for (int m = 0; m < int'(mem); m++) total += shadow_width(TABLE[m]);
    return total;
  endfunction

  localparam int unsigned CHAIN_BITS = chain_offset(MEMS);
  localparam int unsigned SHIFTED_W = $clog2(CHAIN_BITS + 1);

  // Bits of shadow field 0 (enables) to 4 (spare I/O 1) of a memory.
  function automatic int unsigned field_length(input int unsigned mem, input int unsigned field);
    if (field == 0) return 4;
    if (field <= 2) return TABLE[mem].row_bits;
    return io_bits(TABLE[mem]);
  endfunction

  // RESET
  logic started_r;

  initial started_r = 1'b0;

  always_ff @(posedge clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // DESIGN
  logic otp_req;
  logic otp_we;
  logic [OTP_ADDR_W-1:0] otp_addr;
  logic [OTP_DATA_W-1:0] otp_wdata;
  logic otp_rvalid;
  logic [OTP_DATA_W-1:0] otp_rdata;
  logic chain_shift;
  logic chain_si;
  logic [CHAIN_BITS-1:0] chain_r;
  fuse_status_t status;

  shk_rep #(
    .MEM_TABLE(TABLE),
    .MEMS(MEMS),
    .FUSE_WORDS(FUSE_WORDS)
  ) u_rep (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_scan_ctl('0),
    .i_loader_cfg_sel(1'b0),
    .i_loader_cfg_si(1'b0),
    .o_loader_cfg_so(),
    .i_loader_status_sel(1'b0),
    .i_loader_status_si(1'b0),
    .o_loader_status_so(),
    .i_chain_sel(1'b0),
    .i_chain_si(1'b0),
    .o_chain_so(),
    .o_chain_shift(chain_shift),
    .o_chain_si(chain_si),
    .i_chain_so(chain_r[0]),
    .i_shadow('0),
    .i_reload(1'b0),
    .o_chain_busy(),
    .o_load_hold(),
    .o_loader_owns(),
    .i_ctrl_busy('0),
    .i_analysis_busy('0),
    .i_changed('0),
    .o_apply_active(),
    .o_apply_slot(),
    .i_solution('0),
    .o_clear_changed(),
    .o_otp_req(otp_req),
    .o_otp_we(otp_we),
    .o_otp_addr(otp_addr),
    .o_otp_wdata(otp_wdata),
    .i_otp_ready(i_otp_ready),
    .i_otp_rvalid(otp_rvalid),
    .i_otp_rdata(otp_rdata),
    .i_apb_apply(1'b0),
    .i_apb_program(1'b0),
    .o_fuse_status(status),
    .o_unfused(),
    .o_fuse_done()
  );

  // REPAIR CHAIN
  // Position 0 is bit 0 of memory 0. The loader feeds the far end and reads position 0, and
  // the shadow registers clear on reset like the collars' own.
  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      chain_r <= '0;
    end else if (chain_shift) begin
      chain_r <= {chain_si, chain_r[CHAIN_BITS-1:1]};
    end
  end

  // OTP
  // The content is fixed for the whole trace. A read answers once, 1 to 8 cycles after it
  // was taken, and a reset of the block does not cancel it. Read data is noise otherwise.
  logic [FUSE_WORDS-1:0][OTP_DATA_W-1:0] content_r;
  logic [FUSE_SIZE-1:0] fuse;
  logic pending_r;
  logic [3:0] latency_r;  // cycles until the read answers, less one
  logic [OTP_ADDR_W-1:0] read_addr_r;
  logic taken;

  always_ff @(posedge clk) content_r <= i_content;

  assign fuse = content_r;
  assign taken = otp_req && i_otp_ready;
  assign otp_rvalid = pending_r && latency_r == '0;
  assign otp_rdata = otp_rvalid ? content_r[read_addr_r[WORD_W-1:0]] : i_noise;

  always_ff @(posedge clk) begin
    if (!started_r) begin
      pending_r <= 1'b0;
      latency_r <= '0;
      read_addr_r <= '0;
    end else begin
      if (otp_rvalid) pending_r <= 1'b0;
      if (pending_r && latency_r != '0) latency_r <= latency_r - 1'b1;
      if (taken && !otp_we) begin
        pending_r <= 1'b1;
        latency_r <= i_latency - 1'b1;
        read_addr_r <= otp_addr;
      end
    end
  end

  always_comb begin
    if (started_r) assume (i_content == content_r);
    assume (i_latency >= 4'd1 && i_latency <= 4'(MAX_LATENCY));
  end

  // DECODER
  // The decoder takes two bits at its own position in each cycle in which the block's parser
  // takes a group, so the two run in step, and it restarts with the block. It keeps the start
  // of the newest good record of each memory.
  typedef enum logic [1:0] {
    D_START,
    D_RECORD,
    D_DONE
  } decode_e;

  typedef struct packed {
    decode_e phase;
    logic failed;
    logic [FUSE_POS_W-1:0] used;
    logic [5:0] taken;  // record bits taken
    logic [FUSE_POS_W-1:0] start;
    logic [4:0] index;
    logic [3:0] enables;
    logic [5:0] crc_end;  // record bit where the CRC field starts
    logic [7:0] crc;
    logic [7:0] received;
    logic wrote;  // a good record ended in this cycle
    logic [4:0] wrote_index;
    logic [FUSE_POS_W-1:0] wrote_start;
    logic [MEMS-1:0] has;
    logic [MEMS-1:0][FUSE_POS_W-1:0] newest;
  } decoder_t;

  function automatic logic [5:0] fields_length(input logic [4:0] index, input logic [3:0] enables);
    logic [5:0] rows = 6'(TABLE[index].row_bits);
    logic [5:0] ios = 6'(io_bits(TABLE[index]));
    return (enables[0] ? rows : 6'd0) + (enables[1] ? rows : 6'd0) +
        (enables[2] ? ios : 6'd0) + (enables[3] ? ios : 6'd0);
  endfunction

  function automatic decoder_t take_bit(input decoder_t state, input logic data,
                                        input logic [FUSE_POS_W-1:0] pos);
    logic feedback;
    if (state.phase == D_DONE) return state;
    if (state.phase == D_START) begin
      if (!data) begin
        state.phase = D_DONE;
        state.used = pos;
        return state;
      end
      state.phase = D_RECORD;
      state.start = pos;
      state.taken = '0;
      state.crc = 8'hFF;
      state.crc_end = 6'd63;
    end

    feedback = state.crc[7] ^ data;
    if (state.taken < state.crc_end) begin
      state.crc = {state.crc[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
    end else begin
      state.received = {state.received[6:0], data};
    end
    if (state.taken >= 6'd1 && state.taken <= 6'd5) state.index[state.taken-6'd1] = data;
    if (state.taken >= 6'd6 && state.taken <= 6'd9) state.enables[state.taken-6'd6] = data;
    state.taken = state.taken + 6'd1;

    if (state.taken == 6'd6 && state.index == 5'd31) begin
      state.phase = D_START;  // skip record
    end else if (state.taken == 6'd6 && 32'(state.index) >= MEMS) begin
      state.phase = D_DONE;
      state.failed = 1'b1;
      state.used = state.start;
    end else if (state.taken == 6'd10) begin
      state.crc_end = 6'd10 + fields_length(state.index, state.enables);
    end else if (state.taken > 6'd10 && state.taken == state.crc_end + 6'd8) begin
      state.phase = D_START;
      if (state.received == state.crc) begin
        state.wrote = 1'b1;
        state.wrote_index = state.index;
        state.wrote_start = state.start;
        for (int m = 0; m < MEMS; m++) begin
          if (state.index == 5'(m)) begin
            state.has[m] = 1'b1;
            state.newest[m] = state.start;
          end
        end
      end else begin
        state.phase = D_DONE;
        state.failed = 1'b1;
        state.used = state.start;
      end
    end
    return state;
  endfunction

  logic parse_take;
  logic parse_finish;
  decoder_t decoder_r;
  decoder_t decoder_next;
  logic [FUSE_POS_W-1:0] pos_r;

  assign parse_take = u_rep.parse_take;
  assign parse_finish = u_rep.parse_finish;

  always_comb begin
    decoder_next = decoder_r;
    decoder_next.wrote = 1'b0;
    if (parse_take) begin
      decoder_next = take_bit(decoder_next, fuse[pos_r], pos_r);
      decoder_next = take_bit(decoder_next, fuse[pos_r+1'b1], pos_r + 1'b1);
    end else if (parse_finish && decoder_r.phase != D_DONE) begin
      // the list fills the fuse, or a record runs past its last bit
      decoder_next.phase = D_DONE;
      decoder_next.failed = decoder_r.phase == D_RECORD;
      decoder_next.used = (decoder_r.phase == D_RECORD) ? decoder_r.start :
          FUSE_POS_W'(FUSE_SIZE);
    end
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      decoder_r <= '0;
      pos_r <= '0;
    end else begin
      decoder_r <= decoder_next;
      if (parse_take) pos_r <= pos_r + 2'd2;
    end
  end

  // EXPECTED CHAIN
  // Each memory with a good record takes the enables and the enabled fields of its newest
  // one, in the order of the enables, and 0 elsewhere.
  function automatic logic [SHADOW_MAX-1:0] shadow_value(input int unsigned mem,
                                                         input logic [FUSE_SIZE-1:0] bits,
                                                         input logic [FUSE_POS_W-1:0] start);
    logic [SHADOW_MAX-1:0] record = SHADOW_MAX'(bits >> (start + 6));
    logic [3:0] enables = record[3:0];
    int unsigned rows = TABLE[mem].row_bits;
    int unsigned ios = io_bits(TABLE[mem]);
    int unsigned next = 4;
    int unsigned base;
    int unsigned length;
    logic [SHADOW_MAX-1:0] value = '0;
    value[3:0] = enables;
    for (int f = 0; f < 4; f++) begin
      base = (f < 2) ? 4 + f * rows : 4 + 2 * rows + (f - 2) * ios;
      length = (f < 2) ? rows : ios;
      if (enables[f]) begin
        for (int b = 0; b < ROW_W; b++) begin
          if (b < int'(length)) value[base+b] = record[next+b];
        end
        next += length;
      end
    end
    return value;
  endfunction

  logic [CHAIN_BITS-1:0] expected;
  logic [SHADOW_MAX-1:0] value;

  always_comb begin
    expected = '0;
    for (int m = 0; m < MEMS; m++) begin
      value = decoder_r.has[m] ? shadow_value(m, fuse, decoder_r.newest[m]) : '0;
      for (int b = 0; b < int'(shadow_width(TABLE[m])); b++) begin
        expected[chain_offset(m)+b] = value[b];
      end
    end
  end

  // LOAD RESULT
  always_ff @(posedge clk) begin
    if (started_r && i_rst_n) begin
      a_no_program : assert (!(otp_req && otp_we));
      a_one_read : assert (!(otp_req && pending_r && !otp_rvalid));
      if (taken) a_read_in_fuse : assert (32'(otp_addr) < FUSE_WORDS);
      if (status.load_done) begin
        a_decoded : assert (decoder_r.phase == D_DONE);
        a_chain : assert (chain_r == expected);
        a_error : assert (status.load_error == decoder_r.failed);
        a_used : assert (status.fuse_used == decoder_r.used);
      end
    end
  end

  // INVARIANTS
  // These hold in every cycle and make the proof inductive. They tie the decoder to the
  // parser, the position table and the read window to the fuse, and the chain pass to the
  // walker. The position table keeps the position of a record's enables, six bits after its
  // start.
  localparam logic [2:0] MODE_SETTLE = 3'd0;
  localparam logic [2:0] MODE_PARSE = 3'd1;
  localparam logic [2:0] MODE_CHAIN = 3'd2;
  localparam logic [2:0] MODE_IDLE = 3'd3;
  logic [2:0] mode;
  logic [4:0] walk_mem;
  logic [2:0] walk_field;
  logic [3:0] walk_bit;
  logic [SHIFTED_W-1:0] shifted_r;

  assign mode = u_rep.mode_r;
  assign walk_mem = u_rep.u_walk.mem_r;
  assign walk_field = u_rep.u_walk.field_r;
  assign walk_bit = u_rep.u_walk.bit_r;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      shifted_r <= '0;
    end else if (chain_shift) begin
      shifted_r <= shifted_r + 1'b1;
    end
  end

  // Parser against decoder. The parser holds the record bits taken so far, with index and
  // enables shifted in from the top, and its CRC has also taken the CRC bits received.
  logic parse_ok;
  logic [2:0] parse_state;
  logic [5:0] parse_count;
  logic [4:0] parse_index;
  logic [3:0] parse_enables;
  logic [7:0] parse_crc;

  assign parse_state = u_rep.u_parse.state_r;
  assign parse_count = u_rep.u_parse.count_r;
  assign parse_index = u_rep.u_parse.index_r;
  assign parse_enables = u_rep.u_parse.enables_r;
  assign parse_crc = u_rep.u_parse.crc_r;

  always_comb begin
    parse_ok = 1'b1;
    unique case (decoder_r.phase)
      D_START: parse_ok = parse_state == PARSE_START && !decoder_r.failed;
      D_DONE: begin
        parse_ok = parse_state == (decoder_r.failed ? PARSE_ERROR : PARSE_END) &&
            u_rep.u_parse.used_r == decoder_r.used;
      end
      D_RECORD: begin
        parse_ok = u_rep.u_parse.start_r == decoder_r.start && !decoder_r.failed &&
            decoder_r.taken >= 6'd1 && 32'(decoder_r.start) + 32'(decoder_r.taken) == 32'(pos_r);
        if (decoder_r.taken <= 6'd5) begin
          parse_ok &= parse_state == PARSE_INDEX && parse_count == 6'd5 - decoder_r.taken &&
              parse_crc == decoder_r.crc && decoder_r.crc_end == 6'd63;
          for (int i = 0; i < 5; i++) begin
            if (i < int'(decoder_r.taken) - 1) begin
              parse_ok &= parse_index[6-int'(decoder_r.taken)+i] == decoder_r.index[i];
            end
          end
        end else if (decoder_r.taken <= 6'd9) begin
          parse_ok &= parse_state == PARSE_ENABLES && parse_count == 6'd9 - decoder_r.taken &&
              parse_crc == decoder_r.crc && parse_index == decoder_r.index &&
              32'(decoder_r.index) < MEMS && decoder_r.crc_end == 6'd63;
          for (int i = 0; i < 4; i++) begin
            if (i < int'(decoder_r.taken) - 6) begin
              parse_ok &= parse_enables[10-int'(decoder_r.taken)+i] == decoder_r.enables[i];
            end
          end
        end else begin
          parse_ok &= parse_state == PARSE_BODY && parse_count == decoder_r.taken - 6'd10 &&
              parse_index == decoder_r.index && parse_enables == decoder_r.enables &&
              32'(decoder_r.index) < MEMS &&
              decoder_r.crc_end == 6'd10 + fields_length(decoder_r.index, decoder_r.enables) &&
              decoder_r.taken < decoder_r.crc_end + 6'd8 &&
              parse_crc == crc_feed(decoder_r.crc, decoder_r.received,
                                    (decoder_r.taken > decoder_r.crc_end) ?
                                    decoder_r.taken - decoder_r.crc_end : 6'd0);
        end
      end
      default: parse_ok = 1'b0;
    endcase
  end

  // Position table against the newest records.
  logic table_ok;

  always_comb begin
    table_ok = 1'b1;
    for (int m = 0; m < MEMS; m++) begin
      if (mode == MODE_SETTLE) begin
        if (m < int'(u_rep.wait_r)) table_ok &= u_rep.table_pos_r[m] == '0;
      end else begin
        table_ok &= u_rep.table_pos_r[m] == (decoder_r.has[m] ?
            decoder_r.newest[m][FUSE_POS_W-2:0] + 10'd6 : 10'd0);
      end
      if (decoder_r.has[m]) begin
        table_ok &= 32'(decoder_r.newest[m]) + 18 <= FUSE_SIZE;
      end
    end
  end

  // Read window and OTP port against the fuse and the OTP model.
  logic port_ok;
  logic [OTP_ADDR_W-1:0] ptr_word;
  logic [FUSE_POS_W-1:0] last_bit;
  logic [OTP_ADDR_W-1:0] last_word;

  assign ptr_word = u_rep.ptr_r[FUSE_POS_W-2:5];
  assign last_bit = u_rep.ptr_r + FUSE_POS_W'(u_rep.left_r) - 1'b1;
  assign last_word = last_bit[FUSE_POS_W-2:5];

  always_comb begin
    port_ok = !u_rep.u_otp.we_r && !u_rep.u_otp.prog_wait_r &&
        !(u_rep.u_otp.req_r && u_rep.u_otp.read_out_r) &&
        32'(u_rep.u_otp.cur_addr_r) < FUSE_WORDS;
    if (u_rep.u_otp.cur_valid_r) begin
      port_ok &= 32'(u_rep.u_otp.cur_addr_r) < FUSE_WORDS &&
          u_rep.u_otp.cur_data_r == content_r[u_rep.u_otp.cur_addr_r[WORD_W-1:0]];
    end
    if (u_rep.u_otp.next_valid_r) begin
      port_ok &= 32'(u_rep.u_otp.cur_addr_r) + 1 < FUSE_WORDS &&
          u_rep.u_otp.next_data_r == content_r[u_rep.u_otp.cur_addr_r[WORD_W-1:0]+1'b1];
    end
    if (u_rep.u_otp.req_r) port_ok &= 32'(u_rep.u_otp.addr_r) < FUSE_WORDS;
    if (mode == MODE_SETTLE) begin
      // a read taken before the reset answers within the wait
      port_ok &= !u_rep.u_otp.req_r && !u_rep.u_otp.read_out_r &&
          !u_rep.u_otp.cur_valid_r && !u_rep.u_otp.next_valid_r &&
          (!pending_r || 32'(latency_r) + 32'(u_rep.wait_r) < MAX_LATENCY);
    end else begin
      port_ok &= pending_r == u_rep.u_otp.read_out_r;
      if (pending_r) port_ok &= u_rep.u_otp.read_addr_r == read_addr_r &&
          32'(read_addr_r) < FUSE_WORDS;
    end
    if (mode == MODE_IDLE) port_ok &= !pending_r && !u_rep.u_otp.req_r;

    // a word is read only while the load still needs it, and only once
    if (u_rep.u_otp.read_out_r) begin
      port_ok &= !(u_rep.u_otp.cur_valid_r &&
                   u_rep.u_otp.cur_addr_r == u_rep.u_otp.read_addr_r) &&
          !(u_rep.u_otp.next_valid_r &&
            u_rep.u_otp.cur_addr_r + 1'b1 == u_rep.u_otp.read_addr_r);
    end
    if (u_rep.u_otp.req_r) begin
      port_ok &= !(u_rep.u_otp.cur_valid_r && u_rep.u_otp.cur_addr_r == u_rep.u_otp.addr_r) &&
          !(u_rep.u_otp.next_valid_r && u_rep.u_otp.cur_addr_r + 1'b1 == u_rep.u_otp.addr_r);
    end
    if (mode == MODE_PARSE) begin
      if (u_rep.u_otp.read_out_r) port_ok &= u_rep.u_otp.read_addr_r >= ptr_word;
      if (u_rep.u_otp.req_r) port_ok &= u_rep.u_otp.addr_r >= ptr_word;
    end
    if (mode == MODE_CHAIN) begin
      if (u_rep.u_otp.read_out_r) begin
        port_ok &= u_rep.left_r != '0 && u_rep.u_otp.read_addr_r >= ptr_word &&
            u_rep.u_otp.read_addr_r <= last_word;
      end
      if (u_rep.u_otp.req_r) begin
        port_ok &= u_rep.left_r != '0 && u_rep.u_otp.addr_r >= ptr_word &&
            u_rep.u_otp.addr_r <= last_word;
      end
    end
  end

  // Load state, the walker and the chain pass.
  logic [3:0] enables;
  logic [FUSE_POS_W-1:0] consumed;
  logic [5:0] fields;
  logic [SHIFTED_W-1:0] walk_position;
  logic load_ok;

  always_comb begin
    enables = 4'(fuse >> (decoder_r.newest[walk_mem] + 6));
    fields = fields_length(walk_mem, enables);
    consumed = FUSE_POS_W'(walk_bit);
    walk_position = SHIFTED_W'(walk_bit);
    for (int m = 0; m < MEMS; m++) begin
      if (m < int'(walk_mem)) walk_position += SHIFTED_W'(shadow_width(TABLE[m]));
    end
    for (int f = 0; f < 5; f++) begin
      if (f < int'(walk_field)) begin
        walk_position += SHIFTED_W'(field_length(walk_mem, f));
        if (f == 0 || enables[f-1]) consumed += FUSE_POS_W'(field_length(walk_mem, f));
      end
    end
    if (walk_field != '0 && !enables[walk_field-1'b1]) begin
      consumed -= FUSE_POS_W'(walk_bit);
    end

    load_ok = mode <= MODE_IDLE && u_rep.load_done_r == (mode == MODE_IDLE) &&
        !u_rep.program_done_r && u_rep.unfused_r == '0 &&
        u_rep.u_prog.phase_r == '0 && u_rep.u_prog.flush_r == '0 &&
        u_rep.u_prog.encode_r == '0 && !u_rep.u_prog.start_pending_r;

    unique case (mode)
      MODE_SETTLE: begin
        load_ok &= decoder_r == '0 && pos_r == '0 && u_rep.ptr_r == '0 && u_rep.left_r == '0 &&
            !u_rep.record_r && walk_mem == '0 && walk_field == '0 && walk_bit == '0 &&
            shifted_r == '0 && chain_r == '0 && 32'(u_rep.wait_r) < SETTLE_CYCLES &&
            !u_rep.load_error_r && u_rep.fuse_used_r == '0;
      end
      MODE_PARSE: begin
        load_ok &= u_rep.ptr_r == pos_r && !pos_r[0] && 32'(pos_r) <= FUSE_SIZE &&
            u_rep.left_r == '0 && !u_rep.record_r && walk_mem == '0 && walk_field == '0 &&
            walk_bit == '0 && shifted_r == '0 && chain_r == '0 && u_rep.wait_r == '0 &&
            !u_rep.load_error_r && u_rep.fuse_used_r == '0;
      end
      MODE_CHAIN: begin
        load_ok &= 32'(pos_r) == FUSE_SIZE && decoder_r.phase == D_DONE &&
            32'(walk_mem) < MEMS && walk_field <= 3'd4 &&
            32'(walk_bit) < field_length(walk_mem, walk_field) && shifted_r == walk_position &&
            u_rep.record_r == decoder_r.has[walk_mem] && u_rep.wait_r == '0 &&
            !u_rep.load_error_r && u_rep.fuse_used_r == '0;
        if (decoder_r.has[walk_mem]) begin
          load_ok &= u_rep.ptr_r == decoder_r.newest[walk_mem] + 11'd6 + consumed &&
              u_rep.left_r == ((walk_field == '0) ? 6'd4 - 6'(walk_bit) :
              6'd4 + fields - 6'(consumed));
          for (int i = 0; i < 4; i++) begin
            if (walk_field != '0 || i < int'(walk_bit)) load_ok &= u_rep.enables_r[i] == enables[i];
          end
        end else begin
          load_ok &= u_rep.left_r == '0;
        end
      end
      default: begin
        load_ok &= 32'(pos_r) == FUSE_SIZE && decoder_r.phase == D_DONE && walk_mem == '0 &&
            walk_field == '0 && walk_bit == '0 && 32'(shifted_r) == CHAIN_BITS &&
            u_rep.left_r == '0 && !u_rep.record_r && u_rep.load_error_r == decoder_r.failed &&
            u_rep.fuse_used_r == decoder_r.used;
      end
    endcase

    // chain bits shifted so far
    for (int i = 0; i < CHAIN_BITS; i++) begin
      if (i + int'(shifted_r) >= CHAIN_BITS) begin
        load_ok &= chain_r[i] == expected[i+int'(shifted_r)-CHAIN_BITS];
      end else begin
        load_ok &= !chain_r[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started_r) a_model : assert (latency_r < 4'(MAX_LATENCY));
    if (started_r && i_rst_n) begin
      a_parser : assert (parse_ok);
      a_table : assert (table_ok);
      a_port : assert (port_ok);
      a_load : assert (load_ok);
      if (parse_take) a_in_order : assert (u_rep.ptr_r == pos_r);
      a_record : assert (u_rep.parse_write == decoder_next.wrote);
      if (decoder_next.wrote) begin
        a_record_mem : assert (32'(u_rep.parse_write_mem) == 32'(decoder_next.wrote_index));
        a_record_pos : assert (u_rep.parse_write_pos == decoder_next.wrote_start[FUSE_POS_W-2:0]);
      end
    end
  end

endmodule
