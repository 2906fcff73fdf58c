// Shadow registers after each fuse load against a decode of the OTP words the load read.
module rep_chain_check
  import shk_pkg::*;
#(
  parameter mem_table_t MEM_TABLE = MEM_TABLE_DEFAULT,
  parameter int unsigned MEMS = NUM_MEMS,
  parameter int unsigned FUSE_WORDS = OTP_WORDS
) (
  input logic clk,
  input logic i_rst_n,
  input logic i_reload,
  input logic o_otp_req,
  input logic o_otp_we,
  input logic [OTP_ADDR_W-1:0] o_otp_addr,
  input logic i_otp_ready,
  input logic i_otp_rvalid,
  input logic [OTP_DATA_W-1:0] i_otp_rdata,
  input fuse_status_t o_fuse_status,
  input repair_t [NUM_MEMS-1:0] i_shadow
);

  localparam int unsigned FUSE_SIZE = FUSE_WORDS * OTP_DATA_W;
  localparam int unsigned HEAD_BITS = 10;
  localparam int unsigned CRC_BITS = 8;

  // OTP READS
  // The image is rebuilt from the reads of every load, so the check needs no testbench model
  // and judges the block on the data it was given. A read's address is kept from the cycle it
  // is taken until its data returns.
  logic [FUSE_WORDS-1:0][OTP_DATA_W-1:0] image_r;
  logic [FUSE_WORDS-1:0] seen_r;
  logic [OTP_ADDR_W-1:0] read_addr_r;
  logic read_out_r;

  always_ff @(posedge clk) begin
    if (o_otp_req && i_otp_ready && !o_otp_we) begin
      read_addr_r <= o_otp_addr;
      read_out_r <= 1'b1;
    end else if (i_otp_rvalid) begin
      read_out_r <= 1'b0;
    end
    if (!i_rst_n) begin
      seen_r <= '0;
      read_out_r <= 1'b0;
    end else begin
      if (i_reload) begin
        seen_r <= '0;
      end
      if (i_otp_rvalid && read_out_r && 32'(read_addr_r) < FUSE_WORDS) begin
        image_r[read_addr_r] <= i_otp_rdata;
        seen_r[read_addr_r] <= 1'b1;
      end
    end
  end

  // DECODE
  // The whole image is decoded at once, record by record, as soon as the load has read
  // every word.
  typedef struct packed {
    logic error;
    logic [FUSE_POS_W-1:0] used;
    repair_t [NUM_MEMS-1:0] shadow;
  } load_t;

  function automatic load_t decode(input logic [FUSE_WORDS-1:0][OTP_DATA_W-1:0] image);
    /*verilator no_inline_task*/
    logic [FUSE_SIZE-1:0] fuse = image;
    load_t result = '0;
    int unsigned pos = 0;
    int unsigned start;
    int unsigned index;
    int unsigned rows;
    int unsigned ios;
    int unsigned fields;
    int unsigned next;
    logic [3:0] enables;
    logic [7:0] crc;
    logic [7:0] received;
    logic feedback;
    repair_t value;

    result.used = FUSE_POS_W'(FUSE_SIZE);
    while (pos < FUSE_SIZE) begin
      if (!fuse[pos]) begin
        result.used = FUSE_POS_W'(pos);
        break;
      end
      start = pos;

      // a record that runs past the last bit stops the list
      if (start + 6 > FUSE_SIZE) begin
        result.error = 1'b1;
        result.used = FUSE_POS_W'(start);
        break;
      end
      index = 0;
      for (int b = 0; b < 5; b++) index[b] = fuse[start+1+b];
      if (index == 31) begin
        pos = start + 6;
        continue;
      end
      if (index >= MEMS || start + HEAD_BITS > FUSE_SIZE) begin
        result.error = 1'b1;
        result.used = FUSE_POS_W'(start);
        break;
      end
      for (int b = 0; b < 4; b++) enables[b] = fuse[start+6+b];
      rows = MEM_TABLE[index].row_bits;
      ios = io_bits(MEM_TABLE[index]);
      fields = (enables[0] ? rows : 0) + (enables[1] ? rows : 0) + (enables[2] ? ios : 0) +
          (enables[3] ? ios : 0);
      if (start + HEAD_BITS + fields + CRC_BITS > FUSE_SIZE) begin
        result.error = 1'b1;
        result.used = FUSE_POS_W'(start);
        break;
      end

      crc = 8'hFF;
      for (int unsigned k = start; k < start + HEAD_BITS + fields; k++) begin
        feedback = crc[7] ^ fuse[k];
        crc = {crc[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
      end
      for (int b = 0; b < CRC_BITS; b++) received[7-b] = fuse[start+HEAD_BITS+fields+b];
      if (crc != received) begin
        result.error = 1'b1;
        result.used = FUSE_POS_W'(start);
        break;
      end

      // fields of the enabled spares, in the order of the enables
      value = '0;
      value.row_en = enables[1:0];
      value.io_en = enables[3:2];
      next = start + HEAD_BITS;
      for (int s = 0; s < 2; s++) begin
        if (enables[s]) begin
          for (int b = 0; b < int'(rows); b++) value.row[s][b] = fuse[next+b];
          next += rows;
        end
      end
      for (int s = 0; s < 2; s++) begin
        if (enables[2+s]) begin
          for (int b = 0; b < int'(ios); b++) value.io[s][b] = fuse[next+b];
          next += ios;
        end
      end
      result.shadow[index] = value;
      pos = start + HEAD_BITS + fields + CRC_BITS;
    end
    return result;
  endfunction

  load_t expected_r;
  logic decoded_r;
  logic load_ended;
  logic [NUM_MEMS-1:0] mismatch;

  always_ff @(posedge clk) begin
    if (!i_rst_n || i_reload) begin
      decoded_r <= 1'b0;
    end else if (o_fuse_status.load_busy && &seen_r && !decoded_r) begin
      expected_r <= decode(image_r);
      decoded_r <= 1'b1;
    end
  end

  assign load_ended = o_fuse_status.load_done && !o_fuse_status.load_busy;

  always_comb begin
    for (int m = 0; m < NUM_MEMS; m++) begin
      mismatch[m] = m < MEMS && i_shadow[m] != expected_r.shadow[m];
    end
  end

  // CHECKS
  a_load_read_all : assert property (@(posedge clk) disable iff (!i_rst_n)
    $rose(load_ended) |-> decoded_r)
  else
    $error("fuse load: ended without reading every OTP word (words seen %b)", $sampled(seen_r));

  a_load_shadow : assert property (@(posedge clk) disable iff (!i_rst_n)
    $rose(load_ended) |-> mismatch == '0)
  else $error("fuse load: shadow registers of memories %b differ from the decoded fuse",
              $sampled(mismatch));

  a_load_error : assert property (@(posedge clk) disable iff (!i_rst_n)
    $rose(load_ended) |-> o_fuse_status.load_error == expected_r.error)
  else $error("fuse load: load_error %0b where the decoded fuse gives %0b",
              $sampled(o_fuse_status.load_error), $sampled(expected_r.error));

  a_load_used : assert property (@(posedge clk) disable iff (!i_rst_n)
    $rose(load_ended) |-> o_fuse_status.fuse_used == expected_r.used)
  else $error("fuse load: fuse_used %0d where the decoded fuse gives %0d",
              $sampled(o_fuse_status.fuse_used), $sampled(expected_r.used));

endmodule

bind shk_rep rep_chain_check #(
  .MEM_TABLE(MEM_TABLE),
  .MEMS(MEMS),
  .FUSE_WORDS(FUSE_WORDS)
) u_chain_check (
  .clk(clk),
  .i_rst_n(i_rst_n),
  .i_reload(i_reload),
  .o_otp_req(o_otp_req),
  .o_otp_we(o_otp_we),
  .o_otp_addr(o_otp_addr),
  .i_otp_ready(i_otp_ready),
  .i_otp_rvalid(i_otp_rvalid),
  .i_otp_rdata(i_otp_rdata),
  .o_fuse_status(o_fuse_status),
  .i_shadow(i_shadow)
);
