// OTP port of the fuse manager with a two-word read window and word programming.
module shk_rep_otp
  import shk_pkg::*;
#(
  parameter int unsigned GROUP = 2,  // bits a cycle of the parser
  parameter int unsigned FUSE_WORDS = OTP_WORDS,
  localparam int unsigned WORD_BIT_W = $clog2(OTP_DATA_W),
  localparam int unsigned GROUP_LOW_W = $clog2(GROUP)
) (
  input  logic clk,
  input  logic i_rst_n,

  // read window
  input  logic i_flush,  // drop both words
  input  logic i_need,  // i_addr is wanted from the next cycle
  input  logic i_ahead,  // the word after i_addr is wanted too
  input  logic [OTP_ADDR_W-1:0] i_addr,
  input  logic [FUSE_POS_W-1:0] i_pos,  // fuse bit looked at this cycle
  output logic o_hit,  // the word of i_pos is in the window
  output logic [GROUP-1:0] o_group,  // i_pos rounded down to a group, fuse order
  output logic o_bit,
  output logic [OTP_DATA_W-1:0] o_word,
  output logic o_idle,  // no request raised and no read outstanding

  // word programming
  input  logic i_prog_valid,  // held until o_prog_done
  input  logic [OTP_ADDR_W-1:0] i_prog_addr,
  input  logic [OTP_DATA_W-1:0] i_prog_data,  // held until o_prog_done
  output logic o_prog_done,

  // OTP
  output logic o_otp_req,
  output logic o_otp_we,
  output logic [OTP_ADDR_W-1:0] o_otp_addr,
  output logic [OTP_DATA_W-1:0] o_otp_wdata,
  input  logic i_otp_ready,
  input  logic i_otp_rvalid,
  input  logic [OTP_DATA_W-1:0] i_otp_rdata
);

  localparam logic [OTP_ADDR_W-1:0] LAST_WORD = OTP_ADDR_W'(FUSE_WORDS - 1);
  localparam logic [FUSE_POS_W-1:0] FUSE_END = FUSE_POS_W'(FUSE_WORDS * OTP_DATA_W);

  // window
  logic [OTP_ADDR_W-1:0] cur_addr_r;
  logic cur_valid_r;
  logic [OTP_DATA_W-1:0] cur_data_r;
  logic next_valid_r;
  logic [OTP_DATA_W-1:0] next_data_r;
  logic [OTP_ADDR_W-1:0] cur_addr_nxt;
  logic cur_valid_nxt;
  logic next_valid_nxt;
  logic step_down;
  logic fill_cur;
  logic fill_next;
  logic next_addr_ok;

  // port
  logic req_r;
  logic we_r;
  logic [OTP_ADDR_W-1:0] addr_r;
  logic read_out_r;  // a read was taken and has not returned
  logic [OTP_ADDR_W-1:0] read_addr_r;
  logic prog_wait_r;  // a program was taken, waiting for ready
  logic taken;
  logic read_out_nxt;
  logic prog_wait_nxt;
  logic port_free;
  logic read_returns;

  assign taken = req_r & i_otp_ready;
  assign read_returns = i_otp_rvalid & read_out_r;
  assign o_prog_done = prog_wait_r & i_otp_ready;

  // WINDOW
  // The next word moves down when the consumer steps into it, and any other address
  // empties the window. A returning read then fills whichever half it belongs to.
  always_comb begin
    cur_addr_nxt = cur_addr_r;
    cur_valid_nxt = cur_valid_r & ~i_flush;
    next_valid_nxt = next_valid_r & ~i_flush;
    step_down = 1'b0;

    if (i_need && i_addr != cur_addr_r) begin
      cur_addr_nxt = i_addr;
      step_down = next_valid_nxt && cur_addr_r != LAST_WORD && i_addr == cur_addr_r + 1'b1;
      cur_valid_nxt = step_down;
      next_valid_nxt = 1'b0;
    end

    next_addr_ok = cur_addr_nxt != LAST_WORD;
    fill_cur = read_returns && read_addr_r == cur_addr_nxt && !cur_valid_nxt;
    fill_next = read_returns && !fill_cur && next_addr_ok &&
        read_addr_r == cur_addr_nxt + 1'b1 && !next_valid_nxt;
    cur_valid_nxt = cur_valid_nxt | fill_cur;
    next_valid_nxt = next_valid_nxt | fill_next;
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      cur_addr_r <= '0;
      cur_valid_r <= 1'b0;
      next_valid_r <= 1'b0;
    end else begin
      cur_addr_r <= cur_addr_nxt;
      cur_valid_r <= cur_valid_nxt;
      next_valid_r <= next_valid_nxt;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_cur) begin
      cur_data_r <= i_otp_rdata;
    end else if (step_down) begin
      cur_data_r <= next_data_r;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_next) begin
      next_data_r <= i_otp_rdata;
    end
  end

  // BIT SELECT
  // One select serves the parser's groups, the chain pass and the Program scan.
  assign o_hit = cur_valid_r & (cur_addr_r == i_pos[FUSE_POS_W-2:WORD_BIT_W]) &
      (i_pos < FUSE_END);
  assign o_group = cur_data_r[{i_pos[WORD_BIT_W-1:GROUP_LOW_W], GROUP_LOW_W'(0)}+:GROUP];
  assign o_bit = o_group[i_pos[GROUP_LOW_W-1:0]];
  assign o_word = cur_data_r;

  // REQUESTS
  // One request at a time: a read must have returned and a program must have seen
  // ready again before the next request is raised. Only words the consumer asked for
  // are read.
  assign read_out_nxt = (read_out_r & ~i_otp_rvalid) | (taken & ~we_r);
  assign prog_wait_nxt = (prog_wait_r & ~i_otp_ready) | (taken & we_r);
  assign port_free = ~(req_r & ~taken) & ~read_out_nxt & ~prog_wait_nxt;
  assign o_idle = ~req_r & ~read_out_r;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      req_r <= 1'b0;
      we_r <= 1'b0;
      addr_r <= '0;
      read_out_r <= 1'b0;
      read_addr_r <= '0;
      prog_wait_r <= 1'b0;
    end else begin
      read_out_r <= read_out_nxt;
      prog_wait_r <= prog_wait_nxt;
      if (taken) begin
        req_r <= 1'b0;
        read_addr_r <= addr_r;
      end
      if (port_free) begin
        if (i_prog_valid && !o_prog_done && !prog_wait_r) begin
          req_r <= 1'b1;
          we_r <= 1'b1;
          addr_r <= i_prog_addr;
        end else if (i_need && !cur_valid_nxt) begin
          req_r <= 1'b1;
          we_r <= 1'b0;
          addr_r <= cur_addr_nxt;
        end else if (i_need && i_ahead && !next_valid_nxt && next_addr_ok) begin
          req_r <= 1'b1;
          we_r <= 1'b0;
          addr_r <= cur_addr_nxt + 1'b1;
        end
      end
    end
  end

  assign o_otp_req = req_r;
  assign o_otp_we = we_r;
  assign o_otp_addr = addr_r;
  // The Program unit holds the word until the request is done, so it is not copied here.
  assign o_otp_wdata = we_r ? i_prog_data : '0;

  // ASSERTIONS
  a_request_held : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_otp_req && !i_otp_ready |=> o_otp_req && $stable({o_otp_we, o_otp_addr, o_otp_wdata}));
  a_no_request_while_reading : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_otp_req |-> !read_out_r && !prog_wait_r);
  a_one_at_a_time : assert property (@(posedge clk) disable iff (!i_rst_n)
    !(read_out_r && prog_wait_r));
  a_program_data_held : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_otp_req && o_otp_we |-> i_prog_valid);
  a_read_wanted : assert property (@(posedge clk) disable iff (!i_rst_n)
    $rose(o_otp_req) && !o_otp_we |-> $past(i_need));

endmodule
