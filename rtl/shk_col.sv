// Memory collar with test mux, read compare, failing-read record and shadow repair register.
module shk_col
  import shk_pkg::*;
#(
  parameter mem_cfg_t CFG = MEM_TABLE_DEFAULT[0]
) (
  input  logic clk,
  input  logic i_rst_n,

  // setup network
  input  scan_ctl_t i_scan_ctl,
  input  logic i_cfg_sel,
  input  logic i_cfg_si,
  output logic o_cfg_so,
  input  logic i_status_sel,
  input  logic i_status_si,
  output logic o_status_so,

  // controller
  input  mem_op_t i_op,
  input  logic i_hold,
  output logic o_enable,
  output logic [GROUP_W-1:0] o_group,
  output logic o_latency2,
  output logic o_fail,
  output logic o_rec_valid,
  output fail_read_t o_rec,
  input  logic i_rec_take,
  output logic o_hold,

  // system blocks
  input  logic i_block,
  input  logic i_load_hold,

  // repair chain
  input  logic i_chain_shift,
  input  logic i_chain_si,
  output logic o_chain_so,

  // system port
  // verilator lint_off UNUSEDSIGNAL
  input  logic i_sys_ce,
  input  logic i_sys_we,
  input  logic [MEM_ADDR_W-1:0] i_sys_addr,  // bits above the memory's own widths are ignored
  input  logic [MEM_DATA_W-1:0] i_sys_wdata,
  output logic o_mem_ready,

  // macro
  output logic o_mem_ce,
  output logic o_mem_we,
  output logic [MEM_ADDR_W-1:0] o_mem_addr,
  output logic [MEM_DATA_W-1:0] o_mem_wdata,
  input  logic [MEM_DATA_W-1:0] i_mem_rdata,
  // verilator lint_on UNUSEDSIGNAL
  output logic [1:0] o_row_en,
  output logic [1:0][ROW_W-1:0] o_row,
  output logic [1:0] o_io_en,
  output logic [1:0][IO_W-1:0] o_io
);

  // GEOMETRY
  localparam int unsigned ROW_BITS = int'(CFG.row_bits);
  localparam int unsigned COL_BITS = int'(CFG.col_bits);
  localparam int unsigned WIDTH = int'(CFG.width);
  localparam int unsigned IO_BITS = io_bits(CFG);
  localparam int unsigned ADDR_BITS = ROW_BITS + COL_BITS;
  localparam int unsigned SHADOW_W = shadow_width(CFG);
  localparam bit LATENCY2_EN = int'(CFG.max_read_latency) >= 2;

  // The physical column is b * mux + k, so the expected bit alternates between I/Os only
  // without a column mux. Otherwise one bit serves the whole word.
  localparam bit IO_ALTERNATES = COL_BITS == 0;

  // configuration fields
  localparam int unsigned CFG_ENABLE = 0;
  localparam int unsigned CFG_GROUP = 1;
  localparam int unsigned CFG_LATENCY2 = CFG_GROUP + GROUP_W;
  localparam logic [COL_CFG_W-1:0] CFG_RO_MASK = LATENCY2_EN ? '0 : COL_CFG_W'(1) << CFG_LATENCY2;

  // shadow register fields
  localparam int unsigned SH_ROW_EN = 0;
  localparam int unsigned SH_IO_EN = 2;
  localparam int unsigned SH_ROW0 = 4;
  localparam int unsigned SH_ROW1 = SH_ROW0 + ROW_BITS;
  localparam int unsigned SH_IO0 = SH_ROW1 + ROW_BITS;
  localparam int unsigned SH_IO1 = SH_IO0 + IO_BITS;

  // compare stage contents
  typedef struct packed {
    logic [ROW_BITS-1:0] row;
    logic [1:0] expected;  // expected bit of even and odd I/Os
  } read_info_t;

  logic [COL_CFG_W-1:0] cfg_value;
  logic enable;
  logic [GROUP_W-1:0] group;
  logic latency2;  // read-only 0 in collars built for latency 1
  logic under_test;
  logic participates;
  logic test_ce;
  logic issue_read;
  logic ready_r;
  logic busy_r;
  logic fail_r;
  logic [ROW_BITS-1:0] op_row;
  logic [1:0] op_expect;
  read_info_t issue_info;
  logic compare_valid_r;
  read_info_t compare_info_r;
  logic [WIDTH-1:0] expect_word;
  logic [WIDTH-1:0] mismatch;
  logic compare_fail;
  logic compare_stuck;
  logic record_valid_r;
  fail_read_t record_r;
  logic record_free;  // empty, or taken in this cycle
  logic record_load;
  logic [SHADOW_W-1:0] shadow_r;

  // Bit value of a background before polarity.
  function automatic logic background_bit(input logic [1:0] background, input logic row_odd,
                                          input logic column_odd);
    unique case (background)
      BG_CHECKER: return row_odd ^ column_odd;
      BG_ROW_STRIPE: return row_odd;
      BG_COL_STRIPE: return column_odd;
      default: return 1'b0;
    endcase
  endfunction

  // CONFIGURATION AND STATUS SEGMENTS
  shk_cfg_seg #(
    .WIDTH(COL_CFG_W),
    .RESET('0),
    .RO_MASK(CFG_RO_MASK)
  ) u_cfg_seg (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_scan_ctl(i_scan_ctl),
    .i_sel(i_cfg_sel),
    .i_si(i_cfg_si),
    .o_so(o_cfg_so),
    .i_ro_value('0),
    .o_value(cfg_value),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_written()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  shk_cfg_status #(
    .WIDTH(COL_STATUS_W),
    .CMD_MASK('0)
  ) u_status_seg (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_scan_ctl(i_scan_ctl),
    .i_sel(i_status_sel),
    .i_si(i_status_si),
    .o_so(o_status_so),
    .i_value({ready_r, fail_r}),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_captured(),
    .o_command()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign enable = cfg_value[CFG_ENABLE];
  assign group = cfg_value[CFG_GROUP+:GROUP_W];
  assign latency2 = LATENCY2_EN & cfg_value[CFG_LATENCY2];
  assign o_enable = enable;
  assign o_group = group;
  assign o_latency2 = latency2;

  // TEST ACCESS
  assign under_test = i_op.busy & enable;
  assign op_row = i_op.addr[COL_BITS+:ROW_BITS];

  if (ADDR_BITS < MEM_ADDR_W) begin : g_range
    assign participates = i_op.valid & under_test & (i_op.group == group) &
        ~|i_op.addr[MEM_ADDR_W-1:ADDR_BITS];
  end else begin : g_full_range
    assign participates = i_op.valid & under_test & (i_op.group == group);
  end

  assign test_ce = participates & ~i_hold;
  assign issue_read = test_ce & ~i_op.write;

  if (COL_BITS > 0) begin : g_column
    logic column_odd;
    assign column_odd = i_op.addr[0];
    assign op_expect[0] = i_op.polarity ^ background_bit(i_op.background, op_row[0], column_odd);
    assign op_expect[1] = i_op.polarity ^ background_bit(i_op.background, op_row[0], ~column_odd);
  end else begin : g_no_column
    assign op_expect[0] = i_op.polarity ^ background_bit(i_op.background, op_row[0], 1'b0);
    assign op_expect[1] = i_op.polarity ^ background_bit(i_op.background, op_row[0], 1'b1);
  end

  assign issue_info.row = op_row;
  assign issue_info.expected = op_expect;

  // SYSTEM PORT AND MUX
  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= ~(under_test | i_block | i_load_hold);
    end
  end

  assign o_mem_ready = ready_r;

  always_comb begin
    o_mem_addr = '0;
    o_mem_wdata = '0;
    if (ready_r) begin
      o_mem_ce = i_sys_ce;
      o_mem_we = i_sys_we;
      o_mem_addr[ADDR_BITS-1:0] = i_sys_addr[ADDR_BITS-1:0];
      o_mem_wdata[WIDTH-1:0] = i_sys_wdata[WIDTH-1:0];
    end else begin
      o_mem_ce = test_ce;
      o_mem_we = i_op.write;
      o_mem_addr[ADDR_BITS-1:0] = i_op.addr[ADDR_BITS-1:0];
      for (int unsigned b = 0; b < WIDTH; b++) begin
        o_mem_wdata[b] = op_expect[IO_ALTERNATES&&b%2==1];
      end
    end
  end

  // COMPARE
  always_comb begin
    for (int unsigned b = 0; b < WIDTH; b++) begin
      expect_word[b] = compare_info_r.expected[IO_ALTERNATES&&b%2==1];
    end
  end

  assign mismatch = i_mem_rdata[WIDTH-1:0] ^ expect_word;
  assign compare_fail = compare_valid_r & |mismatch;

  // FAULT RECORD
  // The register loads in every cycle in which it is free, so its enable comes from registers
  // and the take alone. Only the valid bit waits for the compare.
  assign record_free = ~record_valid_r | i_rec_take;
  assign record_load = compare_fail & record_free;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      record_valid_r <= 1'b0;
    end else begin
      record_valid_r <= record_load | (record_valid_r & ~i_rec_take);
    end
  end

  always_ff @(posedge clk) begin
    if (record_free) begin
      record_r.row <= ROW_W'(compare_info_r.row);
      record_r.bits <= MEM_DATA_W'(mismatch);
    end
  end

  assign o_rec_valid = record_valid_r;
  assign o_rec = record_r;

  // COMPARE STAGE AND HOLD
  if (LATENCY2_EN) begin : g_latency2
    // A second read may already be in the macro when a compare fails, so with latency2 set
    // the hold follows the compare. With it clear the collar holds as a latency-1 build does.
    logic inside_r;
    read_info_t inside_info_r;

    assign compare_stuck = (latency2 ? compare_fail : compare_valid_r) & ~record_free;

    always_ff @(posedge clk) begin
      if (!i_rst_n) begin
        inside_r <= 1'b0;
        compare_valid_r <= 1'b0;
      end else begin
        inside_r <= issue_read & latency2;
        compare_valid_r <= compare_stuck | inside_r | (issue_read & ~latency2);
      end
    end

    always_ff @(posedge clk) begin
      if (issue_read) begin
        inside_info_r <= issue_info;
      end
      if (!compare_stuck) begin
        compare_info_r <= latency2 ? inside_info_r : issue_info;
      end
    end

    assign o_hold = compare_stuck | (inside_r & ((record_valid_r & ~i_rec_take) | record_load));

    // ASSERTIONS
    a_stuck_without_inside : assert property (@(posedge clk) disable iff (!i_rst_n)
      compare_stuck |-> !inside_r);
  end else begin : g_latency1
    // A read at compare waits behind a full register whether it fails or not, so the hold
    // comes from registers and never from the read data. The macro keeps the word meanwhile.
    assign compare_stuck = compare_valid_r & ~record_free;

    always_ff @(posedge clk) begin
      if (!i_rst_n) begin
        compare_valid_r <= 1'b0;
      end else begin
        compare_valid_r <= compare_stuck | issue_read;
      end
    end

    always_ff @(posedge clk) begin
      if (issue_read) begin
        compare_info_r <= issue_info;
      end
    end

    assign o_hold = compare_stuck;
  end

  // FAIL FLAG
  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      fail_r <= 1'b0;
    end else begin
      busy_r <= i_op.busy;
      if (i_op.busy && !busy_r) begin
        fail_r <= 1'b0;
      end else if (compare_fail) begin
        fail_r <= 1'b1;
      end
    end
  end

  assign o_fail = fail_r;

  // SHADOW REPAIR REGISTER
  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      shadow_r <= '0;
    end else if (i_chain_shift) begin
      shadow_r <= {i_chain_si, shadow_r[SHADOW_W-1:1]};
    end
  end

  assign o_chain_so = shadow_r[0];
  assign o_row_en = shadow_r[SH_ROW_EN+:2];
  assign o_io_en = shadow_r[SH_IO_EN+:2];
  assign o_row[0] = ROW_W'(shadow_r[SH_ROW0+:ROW_BITS]);
  assign o_row[1] = ROW_W'(shadow_r[SH_ROW1+:ROW_BITS]);
  assign o_io[0] = IO_W'(shadow_r[SH_IO0+:IO_BITS]);
  assign o_io[1] = IO_W'(shadow_r[SH_IO1+:IO_BITS]);

  // ASSERTIONS
  a_ready_not_under_test : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && under_test |=> !o_mem_ready);
  a_no_test_access_while_ready : assert property (@(posedge clk) disable iff (!i_rst_n)
    participates |-> !ready_r);
  a_shadow_shift_blocked : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_chain_shift |-> !under_test && !ready_r);
  a_hold_blocks_access : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_hold |-> i_hold && !test_ce);
  a_take_only_valid : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rec_take |-> o_rec_valid);
  a_record_stable : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && record_valid_r && !i_rec_take |=> record_valid_r && $stable(record_r));
  a_full_register_holds : assert property (@(posedge clk) disable iff (!i_rst_n)
    compare_valid_r && record_valid_r && !i_rec_take && !latency2 |-> o_hold && !test_ce);
  a_stuck_read_kept : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && compare_stuck |=> compare_valid_r && $stable(compare_info_r));
  a_compare_once : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && compare_valid_r && !compare_stuck
    |=> !compare_valid_r || $past(issue_read && !latency2) ||
        $past(issue_read && latency2, 2));

endmodule
