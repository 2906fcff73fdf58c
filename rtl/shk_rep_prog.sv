// Fuse Program: end scan, skip records and record writes from the rotating chain.
module shk_rep_prog
  import shk_pkg::*;
#(
  parameter int unsigned FUSE_WORDS = OTP_WORDS,
  localparam int unsigned MEM_W = $clog2(NUM_MEMS),
  localparam int unsigned FIELD_W = 3
) (
  input  logic clk,
  input  logic i_rst_n,
  input  logic i_start,  // an accepted Program with at least one unfused memory
  input  logic [FUSE_POS_W-1:0] i_fuse_used,
  input  logic [NUM_MEMS-1:0] i_unfused,

  // chain walker
  output logic o_walk_clear,
  output logic o_walk_step,
  input  logic [MEM_W-1:0] i_mem,
  input  logic [FIELD_W-1:0] i_field,
  input  logic [1:0] i_enable_bit,  // bit within the enables field
  input  logic i_mem_last,
  input  logic i_chain_last,
  input  logic i_chain_bit,  // chain output, fed back while the chain rotates

  // OTP window and programming
  output logic o_flush,
  output logic o_need,
  output logic o_ahead,
  output logic [OTP_ADDR_W-1:0] o_addr,
  output logic [FUSE_POS_W-1:0] o_pos,
  input  logic i_hit,
  input  logic i_bit,
  input  logic [OTP_DATA_W-1:0] i_word,
  output logic o_prog_valid,
  output logic [OTP_ADDR_W-1:0] o_prog_addr,
  output logic [OTP_DATA_W-1:0] o_prog_data,
  input  logic i_prog_done,

  // result
  output logic o_done,  // one cycle
  output program_error_e o_error,  // with o_done
  output logic [FUSE_POS_W-1:0] o_new_end
);

  localparam logic [FUSE_POS_W-1:0] FUSE_END = FUSE_POS_W'(FUSE_WORDS * OTP_DATA_W);
  localparam int unsigned WORD_BIT_W = $clog2(OTP_DATA_W);
  localparam int unsigned START_W = FUSE_POS_W - 1;
  localparam logic [WORD_BIT_W-1:0] WORD_LAST = '1;
  localparam int unsigned SKIP_BITS = 6;
  localparam logic [7:0] CRC_POLY = 8'h07;
  localparam logic [7:0] CRC_INIT = 8'hFF;

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_SCAN,  // find the last set bit after the list end
    PH_SIZE,  // count the new records
    PH_SKIP,  // skip records, last word first
    PH_WRITE,  // records, each start bit after its record
    PH_GATE  // the bit at the old list end
  } phase_e;

  typedef enum logic [2:0] {
    ENC_IDLE,
    ENC_ENTRY,
    ENC_HEAD,  // start bit and index
    ENC_BODY,  // the memory's shadow bits pass
    ENC_TAIL  // CRC
  } encode_e;

  typedef enum logic [1:0] {
    FL_NONE,
    FL_PROGRAM,
    FL_VERIFY  // read the word back
  } flush_e;

  phase_e phase_r;
  phase_e phase_nxt;
  logic [FUSE_POS_W-1:0] ptr_r;
  logic [FUSE_POS_W-1:0] ptr_nxt;
  logic [2:0] six_r;  // position in the skip record grid
  logic [2:0] six_nxt;
  logic [FUSE_POS_W-1:0] skip_end_r;
  logic [FUSE_POS_W-1:0] skip_end_nxt;
  logic full_r;
  logic full_nxt;
  logic mismatch_r;
  logic mismatch_nxt;
  logic [OTP_DATA_W-1:0] data_r;
  logic [OTP_DATA_W-1:0] data_nxt;
  flush_e flush_r;
  flush_e flush_nxt;
  logic [OTP_ADDR_W-1:0] flush_word_r;
  logic [OTP_ADDR_W-1:0] flush_word_nxt;
  logic start_pending_r;
  logic start_pending_nxt;
  logic [START_W-1:0] record_start_r;
  logic [START_W-1:0] record_start_nxt;

  encode_e encode_r;
  encode_e encode_nxt;
  logic [2:0] count_r;
  logic [2:0] count_nxt;
  logic [7:0] crc_r;
  logic [7:0] crc_nxt;
  logic [3:0] enables_r;
  logic [3:0] enables_nxt;
  logic chain_done_r;
  logic chain_done_nxt;

  logic [2**MEM_W-1:0] unfused_all;  // spare entries are never unfused
  logic [2**$bits(count_r)-1:0] head_index;
  logic unfused;
  logic want;
  logic encode_bit;
  logic hold;
  logic go;
  logic emit;
  logic is_start;
  logic record_end;
  logic encode_done;
  logic encode_start;
  logic word_end;
  logic word_ok;
  logic word_bad;
  logic set_bit;
  logic [WORD_BIT_W-1:0] set_index;
  logic finish;
  program_error_e finish_error;

  function automatic logic [7:0] crc_step(input logic [7:0] crc, input logic data);
    return {crc[6:0], 1'b0} ^ ((crc[7] ^ data) ? CRC_POLY : 8'h00);
  endfunction

  // RECORD ENCODER
  // The chain rotates once. An unfused memory gets its start bit and index before its
  // shadow bits and its CRC after them, with the chain paused. Disabled fields pass
  // through the chain without being emitted.
  assign unfused_all = $bits(unfused_all)'(i_unfused);
  assign unfused = unfused_all[i_mem];
  assign head_index = $bits(head_index)'(i_mem);

  always_comb begin
    want = 1'b0;
    encode_bit = 1'b0;
    unique case (encode_r)
      ENC_HEAD: begin
        want = 1'b1;
        encode_bit = (count_r == '0) ? 1'b1 : head_index[count_r-1'b1];
      end
      ENC_BODY: begin
        want = unfused & ((i_field == '0) | enables_r[2'(i_field-1'b1)]);
        encode_bit = i_chain_bit;
      end
      ENC_TAIL: begin
        want = 1'b1;
        encode_bit = crc_r[7];
      end
      default: ;
    endcase
  end

  assign hold = (phase_r == PH_WRITE) & (flush_r != FL_NONE);
  assign go = (encode_r != ENC_IDLE) & ~hold;
  assign emit = go & want;
  assign is_start = (encode_r == ENC_HEAD) & (count_r == '0);
  assign record_end = emit & (encode_r == ENC_TAIL) & (count_r == 3'd7);
  assign encode_done = go & (encode_r == ENC_ENTRY) & chain_done_r;
  assign o_walk_step = go & (encode_r == ENC_BODY);

  always_comb begin
    encode_nxt = encode_r;
    count_nxt = count_r;
    crc_nxt = crc_r;
    enables_nxt = enables_r;
    chain_done_nxt = chain_done_r;
    if (encode_start) begin
      encode_nxt = ENC_ENTRY;
      chain_done_nxt = 1'b0;
    end else if (go) begin
      unique case (encode_r)
        ENC_ENTRY: begin
          count_nxt = '0;
          if (chain_done_r) begin
            encode_nxt = ENC_IDLE;
          end else if (unfused) begin
            encode_nxt = ENC_HEAD;
          end else begin
            encode_nxt = ENC_BODY;
          end
        end
        ENC_HEAD: begin
          crc_nxt = crc_step((count_r == '0) ? CRC_INIT : crc_r, encode_bit);
          count_nxt = count_r + 1'b1;
          if (count_r == 3'(MEM_W)) begin
            encode_nxt = ENC_BODY;
          end
        end
        ENC_BODY: begin
          if (want) begin
            crc_nxt = crc_step(crc_r, encode_bit);
          end
          if (i_field == '0) begin
            enables_nxt[i_enable_bit] = encode_bit;
          end
          if (i_mem_last) begin
            chain_done_nxt = i_chain_last;
            count_nxt = '0;
            encode_nxt = unfused ? ENC_TAIL : ENC_ENTRY;
          end
        end
        ENC_TAIL: begin
          crc_nxt = {crc_r[6:0], 1'b0};
          count_nxt = count_r + 1'b1;
          if (count_r == 3'd7) begin
            encode_nxt = ENC_ENTRY;
          end
        end
        default: ;
      endcase
    end
  end

  // WORD PROGRAM AND READ-BACK
  // Every programmed word is read back at once, and each bit set in it must read 1.
  assign word_end = ptr_r[WORD_BIT_W-1:0] == WORD_LAST;
  assign word_bad = (flush_r == FL_VERIFY) & i_hit & |(data_r & ~i_word);
  assign word_ok = ((flush_r == FL_PROGRAM) & (data_r == '0)) |
      ((flush_r == FL_VERIFY) & i_hit & ~word_bad);

  // SEQUENCE
  always_comb begin
    phase_nxt = phase_r;
    ptr_nxt = ptr_r;
    six_nxt = six_r;
    skip_end_nxt = skip_end_r;
    full_nxt = full_r;
    mismatch_nxt = mismatch_r;
    flush_nxt = flush_r;
    flush_word_nxt = flush_word_r;
    start_pending_nxt = start_pending_r;
    record_start_nxt = record_start_r;
    encode_start = 1'b0;
    set_bit = 1'b0;
    set_index = ptr_r[WORD_BIT_W-1:0];
    data_nxt = data_r;
    finish = 1'b0;
    finish_error = PROG_OK;
    o_flush = 1'b0;
    o_prog_valid = 1'b0;

    unique case (flush_r)
      FL_PROGRAM: begin
        o_prog_valid = data_r != '0;
        if (i_prog_done) begin
          flush_nxt = FL_VERIFY;
          o_flush = 1'b1;
        end
      end
      FL_VERIFY: begin
        if (word_bad) begin
          mismatch_nxt = 1'b1;
          start_pending_nxt = 1'b0;
        end
      end
      default: ;
    endcase

    if (word_ok || word_bad) begin
      data_nxt = '0;
      flush_nxt = FL_NONE;
    end
    if (start_pending_r && (word_ok || flush_r == FL_NONE)) begin
      flush_nxt = FL_PROGRAM;
      flush_word_nxt = record_start_r[START_W-1:WORD_BIT_W];
      start_pending_nxt = 1'b0;
      set_bit = 1'b1;
      set_index = record_start_r[WORD_BIT_W-1:0];
    end

    unique case (phase_r)
      PH_IDLE: begin
        if (i_start) begin
          phase_nxt = PH_SCAN;
          ptr_nxt = i_fuse_used;
          skip_end_nxt = i_fuse_used;
          six_nxt = '0;
          full_nxt = 1'b0;
          mismatch_nxt = 1'b0;
          o_flush = 1'b1;
        end
      end

      PH_SCAN: begin
        if (ptr_r >= FUSE_END) begin
          phase_nxt = PH_SIZE;
          encode_start = 1'b1;
          ptr_nxt = skip_end_r;
          full_nxt = skip_end_r > FUSE_END;
        end else if (i_hit) begin
          // A set bit at or after the list end is covered up to the next skip boundary.
          if (i_bit) begin
            skip_end_nxt = ptr_r + FUSE_POS_W'(SKIP_BITS) - FUSE_POS_W'(six_r);
          end
          six_nxt = (six_r == 3'(SKIP_BITS - 1)) ? '0 : six_r + 1'b1;
          ptr_nxt = ptr_r + 1'b1;
        end
      end

      PH_SIZE: begin
        if (emit) begin
          if (ptr_r == FUSE_END) begin
            full_nxt = 1'b1;
          end else begin
            ptr_nxt = ptr_r + 1'b1;
          end
        end
        if (encode_done) begin
          if (full_r) begin
            finish = 1'b1;
            finish_error = PROG_FUSE_FULL;
          end else if (skip_end_r != i_fuse_used) begin
            phase_nxt = PH_SKIP;
            ptr_nxt = {skip_end_r[FUSE_POS_W-1:WORD_BIT_W] - 1'b1, WORD_BIT_W'(0)};
            if (skip_end_r[WORD_BIT_W-1:0] != '0) begin
              ptr_nxt = {skip_end_r[FUSE_POS_W-1:WORD_BIT_W], WORD_BIT_W'(0)};
            end
          end else begin
            phase_nxt = PH_WRITE;
            encode_start = 1'b1;
            ptr_nxt = skip_end_r;
          end
        end
      end

      PH_SKIP: begin
        if (flush_r == FL_NONE) begin
          set_bit = (ptr_r > i_fuse_used) & (ptr_r < skip_end_r);
          if (word_end) begin
            flush_nxt = FL_PROGRAM;
            flush_word_nxt = ptr_r[FUSE_POS_W-2:WORD_BIT_W];
          end else begin
            ptr_nxt = ptr_r + 1'b1;
          end
        end else if (word_bad) begin
          finish = 1'b1;
          finish_error = PROG_MISMATCH;
        end else if (word_ok) begin
          if (ptr_r[FUSE_POS_W-1:WORD_BIT_W] == i_fuse_used[FUSE_POS_W-1:WORD_BIT_W]) begin
            phase_nxt = PH_WRITE;
            encode_start = 1'b1;
            ptr_nxt = skip_end_r;
          end else begin
            ptr_nxt = {ptr_r[FUSE_POS_W-1:WORD_BIT_W] - 1'b1, WORD_BIT_W'(0)};
          end
        end
      end

      // After a mismatch the chain still completes its turn, with nothing written.
      PH_WRITE: begin
        if (emit) begin
          ptr_nxt = ptr_r + 1'b1;
          if (is_start) begin
            record_start_nxt = ptr_r[START_W-1:0];
          end
          if (!mismatch_r) begin
            set_bit = encode_bit & ~is_start;
            if (record_end || word_end) begin
              flush_nxt = FL_PROGRAM;
              flush_word_nxt = ptr_r[FUSE_POS_W-2:WORD_BIT_W];
              start_pending_nxt = record_end & ({1'b0, record_start_r} != i_fuse_used);
            end
          end
        end
        if (encode_done) begin
          if (mismatch_r) begin
            finish = 1'b1;
            finish_error = PROG_MISMATCH;
          end else begin
            // The bit at the old list end starts the first skip record or the first
            // record. It goes last, after everything else read back correctly, so the
            // list grows in one step.
            phase_nxt = PH_GATE;
            record_start_nxt = i_fuse_used[START_W-1:0];
            start_pending_nxt = 1'b1;
          end
        end
      end

      // The pointer stays at the new list end.
      PH_GATE: begin
        if (word_ok || word_bad) begin
          finish = 1'b1;
          finish_error = word_bad ? PROG_MISMATCH : PROG_OK;
        end
      end

      default: ;
    endcase

    if (set_bit) begin
      data_nxt[set_index] = 1'b1;
    end
    if (finish) begin
      phase_nxt = PH_IDLE;
    end
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      phase_r <= PH_IDLE;
      ptr_r <= '0;
      six_r <= '0;
      skip_end_r <= '0;
      full_r <= 1'b0;
      mismatch_r <= 1'b0;
      data_r <= '0;
      flush_r <= FL_NONE;
      flush_word_r <= '0;
      start_pending_r <= 1'b0;
      record_start_r <= '0;
      encode_r <= ENC_IDLE;
      count_r <= '0;
      crc_r <= CRC_INIT;
      enables_r <= '0;
      chain_done_r <= 1'b0;
    end else begin
      phase_r <= phase_nxt;
      ptr_r <= ptr_nxt;
      six_r <= six_nxt;
      skip_end_r <= skip_end_nxt;
      full_r <= full_nxt;
      mismatch_r <= mismatch_nxt;
      data_r <= data_nxt;
      flush_r <= flush_nxt;
      flush_word_r <= flush_word_nxt;
      start_pending_r <= start_pending_nxt;
      record_start_r <= record_start_nxt;
      encode_r <= encode_nxt;
      count_r <= count_nxt;
      crc_r <= crc_nxt;
      enables_r <= enables_nxt;
      chain_done_r <= chain_done_nxt;
    end
  end

  // OUTPUTS
  // The scan reads on ahead; a read-back wants its own word only. The scan's next position
  // is formed apart from ptr_nxt, so that a Program start does not reach the read window.
  logic [FUSE_POS_W-1:0] scan_nxt;

  always_comb begin
    scan_nxt = ptr_r;
    if (ptr_r >= FUSE_END) begin
      scan_nxt = skip_end_r;
    end else if (i_hit) begin
      scan_nxt = ptr_r + 1'b1;
    end
  end

  always_comb begin
    o_need = 1'b0;
    o_ahead = 1'b0;
    o_addr = scan_nxt[FUSE_POS_W-2:WORD_BIT_W];
    o_pos = ptr_r;
    if (flush_r == FL_VERIFY) begin
      o_need = 1'b1;
      o_addr = flush_word_r;
      o_pos = {1'b0, flush_word_r, WORD_BIT_W'(0)};
    end else if (phase_r == PH_SCAN) begin
      o_need = scan_nxt < FUSE_END;
      o_ahead = 1'b1;
    end
  end

  assign o_walk_clear = encode_start;
  assign o_prog_addr = flush_word_r;
  assign o_prog_data = data_r;
  assign o_done = finish;
  assign o_error = finish_error;
  assign o_new_end = ptr_r;

  // ASSERTIONS
  a_program_in_write : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_prog_valid |-> phase_r inside {PH_SKIP, PH_WRITE, PH_GATE});
  a_no_read_while_writing : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_prog_valid |-> !o_need);
  a_records_fit : assert property (@(posedge clk) disable iff (!i_rst_n)
    phase_r == PH_WRITE && emit |-> ptr_r < FUSE_END);
  a_no_write_after_mismatch : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_prog_valid |-> !mismatch_r);
  a_gate_last : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_prog_valid && o_prog_addr == i_fuse_used[FUSE_POS_W-2:WORD_BIT_W] &&
    o_prog_data[i_fuse_used[WORD_BIT_W-1:0]] |-> phase_r == PH_GATE);
  a_gate_alone : assert property (@(posedge clk) disable iff (!i_rst_n)
    phase_r == PH_GATE && o_prog_valid |->
    o_prog_data == (OTP_DATA_W'(1) << i_fuse_used[WORD_BIT_W-1:0]));
  a_start_after_read_back : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) && flush_r == FL_PROGRAM && $past(flush_r) == FL_VERIFY |-> $past(word_ok));
  a_mem_in_table : assert property (@(posedge clk) disable iff (!i_rst_n)
    encode_r != ENC_IDLE |-> i_mem < MEM_W'(NUM_MEMS));
  a_scan_next : assert property (@(posedge clk) disable iff (!i_rst_n)
    phase_r == PH_SCAN |-> scan_nxt == ptr_nxt);
  a_head_in_index : assert property (@(posedge clk) disable iff (!i_rst_n)
    encode_r == ENC_HEAD |-> count_r <= 3'(MEM_W));

endmodule
