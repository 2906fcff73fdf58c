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
  input  logic i_want,  // the word of i_pos is still wanted, from registers
  input  logic i_ahead,  // with i_want, the word after it is wanted too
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
  logic moving;
  logic step_down;
  logic read_is_cur;
  logic read_is_next;
  logic fill_cur;
  logic fill_next;
  logic cur_load;
  logic next_load;
  logic next_addr_ok;
  logic [OTP_ADDR_W-1:0] following;
  logic [OTP_ADDR_W-1:0] read_before;

  // decision
  logic need_r;  // the word of cur_addr_r was wanted a cycle ahead
  logic prog_r;  // a program was waiting a cycle ahead
  logic pos_match;
  logic wanted;
  logic port_free;
  logic raise_prog;
  logic raise_cur;
  logic raise_next;
  logic raise;
  logic [OTP_ADDR_W-1:0] raise_addr;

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
  logic read_returns;

  assign taken = req_r & i_otp_ready;
  assign read_returns = i_otp_rvalid & read_out_r;
  assign o_prog_done = prog_wait_r & i_otp_ready;

  // WINDOW
  // The next word moves down when the consumer steps into it, and any other address
  // empties the window. A returning read then fills whichever half it belongs to.
  // The read's address is compared with i_addr and with the window side by side, which
  // keeps the compares short behind the position arithmetic.
  assign following = cur_addr_r + 1'b1;
  assign read_before = read_addr_r - 1'b1;
  assign moving = i_need && i_addr != cur_addr_r;

  always_comb begin
    cur_addr_nxt = cur_addr_r;
    cur_valid_nxt = cur_valid_r & ~i_flush;
    next_valid_nxt = next_valid_r & ~i_flush;
    step_down = 1'b0;
    next_addr_ok = cur_addr_r != LAST_WORD;
    read_is_cur = read_addr_r == cur_addr_r;
    read_is_next = read_addr_r == following;

    if (moving) begin
      cur_addr_nxt = i_addr;
      step_down = next_valid_nxt && cur_addr_r != LAST_WORD && i_addr == following;
      cur_valid_nxt = step_down;
      next_valid_nxt = 1'b0;
      next_addr_ok = i_addr != LAST_WORD;
      read_is_cur = read_addr_r == i_addr;
      read_is_next = read_before == i_addr;
    end

    fill_cur = read_returns && read_is_cur && !cur_valid_nxt;
    fill_next = read_returns && !fill_cur && next_addr_ok && read_is_next && !next_valid_nxt;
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

  // A half that is not valid afterwards may hold any word, so every half that lacks or loses
  // its word takes a returning read, and the fill only sets the valid bit. This keeps the
  // compares off the data enables.
  assign cur_load = step_down | (read_returns & (~cur_valid_r | moving | i_flush));
  assign next_load = read_returns & (~next_valid_r | moving | i_flush);

  always_ff @(posedge clk) begin
    if (cur_load) begin
      cur_data_r <= step_down ? next_data_r : i_otp_rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (next_load) begin
      next_data_r <= i_otp_rdata;
    end
  end

  // BIT SELECT
  // One select serves the parser's groups, the chain pass and the Program scan.
  assign pos_match = cur_addr_r == i_pos[FUSE_POS_W-2:WORD_BIT_W];
  assign o_hit = cur_valid_r & pos_match & (i_pos < FUSE_END);
  assign o_group = cur_data_r[{i_pos[WORD_BIT_W-1:GROUP_LOW_W], GROUP_LOW_W'(0)}+:GROUP];
  assign o_bit = o_group[i_pos[GROUP_LOW_W-1:0]];
  assign o_word = cur_data_r;

  // DECISION
  // The want is registered a cycle ahead and the request is decided from registers alone,
  // which keeps the position arithmetic and the window update off the request registers at
  // the cost of a cycle per request. A restart clears the want before it is registered.
  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      need_r <= 1'b0;
      prog_r <= 1'b0;
    end else begin
      need_r <= i_need & ~i_flush;
      prog_r <= i_prog_valid & ~o_prog_done;
    end
  end

  // The registered want is checked against the current position and Program word, so a
  // want left over from an earlier position can never raise a request.
  assign wanted = need_r & i_want & pos_match;

  // One request at a time: a read must have returned and a program must have seen
  // ready again before the next request is decided. Only words the consumer asked for
  // are read.
  assign port_free = ~req_r & ~read_out_r & ~prog_wait_r;
  assign raise_prog = port_free & prog_r & i_prog_valid;
  assign raise_cur = port_free & ~raise_prog & wanted & ~cur_valid_r;
  assign raise_next = port_free & ~raise_prog & wanted & i_ahead & cur_valid_r & ~next_valid_r &
      (cur_addr_r != LAST_WORD);
  assign raise = raise_prog | raise_cur | raise_next;

  always_comb begin
    raise_addr = cur_addr_r;
    if (raise_prog) begin
      raise_addr = i_prog_addr;
    end else if (raise_next) begin
      raise_addr = following;
    end
  end

  // REQUESTS
  assign read_out_nxt = (read_out_r & ~i_otp_rvalid) | (taken & ~we_r);
  assign prog_wait_nxt = (prog_wait_r & ~i_otp_ready) | (taken & we_r);
  assign o_idle = ~req_r & ~read_out_r & ~raise;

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
      if (raise) begin
        req_r <= 1'b1;
        we_r <= raise_prog;
        addr_r <= raise_addr;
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
    i_rst_n && o_otp_req && !i_otp_ready
    |=> o_otp_req && $stable({o_otp_we, o_otp_addr, o_otp_wdata}));
  a_no_request_while_reading : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_otp_req |-> !read_out_r && !prog_wait_r);
  a_one_at_a_time : assert property (@(posedge clk) disable iff (!i_rst_n)
    !(read_out_r && prog_wait_r));
  a_program_data_held : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_otp_req && o_otp_we |-> i_prog_valid);
  a_read_wanted : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) && $rose(o_otp_req) && !o_otp_we |-> $past(i_need, 2));
  a_decision_raised : assert property (@(posedge clk) disable iff (!i_rst_n)
    raise && i_rst_n |=> o_otp_req && o_otp_we == $past(raise_prog) &&
    o_otp_addr == $past(raise_addr));
  a_decision_port_free : assert property (@(posedge clk) disable iff (!i_rst_n)
    raise |-> !o_otp_req && !read_out_r && !prog_wait_r);
  a_decision_missing : assert property (@(posedge clk) disable iff (!i_rst_n)
    raise_cur || raise_next |-> !(cur_valid_r && raise_addr == cur_addr_r) &&
    !(next_valid_r && raise_addr == following));
  a_no_request_after_return : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && (read_returns || o_prog_done) |=> !o_otp_req);
  a_flush_without_decision : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_flush |-> !raise);
  a_fill_cur_loaded : assert property (@(posedge clk) disable iff (!i_rst_n)
    fill_cur |-> cur_load);
  a_fill_next_loaded : assert property (@(posedge clk) disable iff (!i_rst_n)
    fill_next |-> next_load);
  a_want_current : assert property (@(posedge clk) disable iff (!i_rst_n)
    need_r && !cur_valid_r |-> i_want && pos_match);

endmodule
