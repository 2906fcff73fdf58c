// Fuse record parser of the power-on load, one group of fuse bits a cycle.
module shk_rep_parse
  import shk_pkg::*;
#(
  parameter mem_table_t MEM_TABLE = MEM_TABLE_DEFAULT,
  parameter int unsigned STEP = 2,  // 2 or 4
  parameter int unsigned MEMS = NUM_MEMS,  // valid indices
  parameter int unsigned FUSE_WORDS = OTP_WORDS,
  localparam int unsigned MEM_W = $clog2(NUM_MEMS)
) (
  input  logic clk,
  input  logic i_rst_n,
  input  logic i_valid,  // a group of bits is taken this cycle
  input  logic [STEP-1:0] i_bits,  // fuse order, first bit in bit 0
  input  logic [FUSE_POS_W-1:0] i_pos,  // fuse position of i_bits[0]
  input  logic i_finish,  // the whole fuse has been taken
  output logic o_write,  // a good record ended
  output logic [MEM_W-1:0] o_write_mem,
  output logic [FUSE_POS_W-2:0] o_write_pos,  // its start bit
  output logic o_error,
  output logic [FUSE_POS_W-1:0] o_used
);

  localparam int unsigned LEFT_W = 6;
  localparam logic [MEM_W-1:0] SKIP_INDEX = '1;
  localparam logic [7:0] CRC_POLY = 8'h07;
  localparam logic [7:0] CRC_INIT = 8'hFF;
  localparam logic [FUSE_POS_W-1:0] FUSE_END = FUSE_POS_W'(FUSE_WORDS * OTP_DATA_W);

  typedef enum logic [2:0] {
    ST_START,
    ST_INDEX,
    ST_ENABLES,
    ST_BODY,  // enabled fields and CRC
    ST_END,
    ST_ERROR
  } state_e;

  state_e state_r;
  state_e state_nxt;
  logic [LEFT_W-1:0] count_r;  // bits left in the index or enables, bits taken of the body
  logic [LEFT_W-1:0] count_nxt;
  logic [LEFT_W-1:0] body_last;
  logic [MEM_W-1:0] index_r;
  logic [MEM_W-1:0] index_nxt;
  logic [3:0] enables_r;
  logic [3:0] enables_nxt;
  logic [7:0] crc_r;
  logic [7:0] crc_nxt;
  logic [FUSE_POS_W-1:0] start_r;
  logic [FUSE_POS_W-1:0] start_nxt;
  logic [FUSE_POS_W-1:0] used_r;
  logic [FUSE_POS_W-1:0] used_nxt;
  logic used_write;
  logic write_nxt;
  logic [MEM_W-1:0] write_mem;
  logic [FUSE_POS_W-2:0] write_pos;

  function automatic logic [7:0] crc_step(input logic [7:0] crc, input logic data);
    return {crc[6:0], 1'b0} ^ ((crc[7] ^ data) ? CRC_POLY : 8'h00);
  endfunction

  // Last bit of the body, from the registered index and enables. The body is at least
  // the 8 CRC bits long, so its end always falls in a later cycle than the enables.
  assign body_last = LEFT_W'(7) + LEFT_W'(field_bits(MEM_TABLE, 5'(index_r), enables_r));

  // BIT STEPS
  // The record fields are walked one bit at a time, unrolled over the group. Records are at
  // least 18 bits long, so at most one good record ends in a group.
  localparam int unsigned LOW_W = $clog2(STEP);

  // At most one record starts and at most one list end or error falls in a group, so only
  // the offset within the group goes through the steps.
  logic data;
  logic started;
  logic [LOW_W-1:0] start_low;
  logic ended;
  logic [LOW_W-1:0] end_low;
  logic failed;
  logic write_started;
  logic [LOW_W-1:0] write_low;
  logic [FUSE_POS_W-1:0] group_start;

  always_comb begin
    data = 1'b0;
    started = 1'b0;
    start_low = '0;
    ended = 1'b0;
    end_low = '0;
    failed = 1'b0;
    write_started = 1'b0;
    write_low = '0;
    state_nxt = state_r;
    count_nxt = count_r;
    index_nxt = index_r;
    enables_nxt = enables_r;
    crc_nxt = crc_r;
    write_nxt = 1'b0;
    write_mem = index_r;

    if (i_valid) begin
      for (int unsigned b = 0; b < STEP; b++) begin
        data = i_bits[b];
        unique case (state_nxt)
          ST_START: begin
            if (!data) begin
              state_nxt = ST_END;
              ended = 1'b1;
              end_low = LOW_W'(b);
            end else begin
              state_nxt = ST_INDEX;
              count_nxt = LEFT_W'(MEM_W - 1);
              crc_nxt = crc_step(CRC_INIT, data);
              started = 1'b1;
              start_low = LOW_W'(b);
            end
          end
          ST_INDEX: begin
            index_nxt = {data, index_nxt[MEM_W-1:1]};
            crc_nxt = crc_step(crc_nxt, data);
            if (count_nxt != '0) begin
              count_nxt = count_nxt - 1'b1;
            end else if (index_nxt == SKIP_INDEX) begin
              state_nxt = ST_START;
            end else if (index_nxt >= MEM_W'(MEMS)) begin
              state_nxt = ST_ERROR;
              failed = 1'b1;
            end else begin
              state_nxt = ST_ENABLES;
              count_nxt = LEFT_W'(3);
            end
          end
          ST_ENABLES: begin
            enables_nxt = {data, enables_nxt[3:1]};
            crc_nxt = crc_step(crc_nxt, data);
            if (count_nxt != '0) begin
              count_nxt = count_nxt - 1'b1;
            end else begin
              state_nxt = ST_BODY;
            end
          end
          ST_BODY: begin
            // Taking the CRC bits through the CRC leaves 0 exactly when they match.
            crc_nxt = crc_step(crc_nxt, data);
            if (count_nxt != body_last) begin
              count_nxt = count_nxt + 1'b1;
            end else if (crc_nxt == '0) begin
              state_nxt = ST_START;
              write_nxt = 1'b1;
              write_mem = index_nxt;
              write_started = started;
              write_low = start_low;
            end else begin
              state_nxt = ST_ERROR;
              failed = 1'b1;
            end
          end
          default: ;
        endcase
      end
    end

    group_start = {i_pos[FUSE_POS_W-1:LOW_W], LOW_W'(0)};
    start_nxt = started ? (group_start | FUSE_POS_W'(start_low)) : start_r;
    write_pos = write_started ? (group_start[FUSE_POS_W-2:0] | (FUSE_POS_W - 1)'(write_low)) :
        start_r[FUSE_POS_W-2:0];
    used_write = ended | failed;
    used_nxt = ended ? (group_start | FUSE_POS_W'(end_low)) : start_nxt;

    // A full list ends at the last bit, and a record cut off there is an error.
    if (i_finish) begin
      if (state_r == ST_START) begin
        state_nxt = ST_END;
        used_write = 1'b1;
        used_nxt = FUSE_END;
      end else if (state_r != ST_END && state_r != ST_ERROR) begin
        state_nxt = ST_ERROR;
        used_write = 1'b1;
        used_nxt = start_r;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      state_r <= ST_START;
      count_r <= '0;
      index_r <= '0;
      enables_r <= '0;
      crc_r <= CRC_INIT;
    end else begin
      state_r <= state_nxt;
      count_r <= count_nxt;
      index_r <= index_nxt;
      enables_r <= enables_nxt;
      crc_r <= crc_nxt;
    end
  end

  // The start and used positions are written under enables of their own, which synthesis
  // turns into clock gates.
  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      start_r <= '0;
    end else if (started) begin
      start_r <= start_nxt;
    end
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else if (used_write) begin
      used_r <= used_nxt;
    end
  end

  assign o_write = write_nxt;
  assign o_write_mem = write_mem;
  assign o_write_pos = write_pos;
  assign o_error = state_r == ST_ERROR;
  assign o_used = used_r;

  // ASSERTIONS
  a_finish_alone : assert property (@(posedge clk) disable iff (!i_rst_n)
    !(i_finish && i_valid));
  a_write_valid_index : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_write |-> o_write_mem < MEM_W'(MEMS));
  a_group_aligned : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_valid |-> i_pos[LOW_W-1:0] == '0);
  a_bits_in_order : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && i_valid |=> !i_valid || i_pos == $past(i_pos) + FUSE_POS_W'(STEP));

endmodule
