// Top level of the Shikoku-PSN scan and memory-repair block.
module shk_top
  import shk_pkg::*;
#(
  parameter bit IST_EN = 1'b1,
  parameter bit BIRA_EN = 1'b1,
  parameter bit COMPARE_EN = 1'b1,
  parameter bit LBIST_EN = 1'b1,
  parameter bit AUTH_EN = 1'b1,
  parameter bit FBM_EN = 1'b1,
  parameter bit SCHED_EN = 1'b1,
  parameter int unsigned BUS_SEGMENTS = 2,
  parameter int unsigned PIPE_STAGES = 0,
  parameter int unsigned FIFO_DEPTH = 8,
  parameter logic [31:0] IDCODE = IDCODE_DEFAULT,
  parameter mem_table_t MEM_TABLE = MEM_TABLE_DEFAULT
) (
  // clock and resets
  input  logic clk,
  input  logic i_rst_n,
  input  logic i_trst_n,

  // TAP
  input  logic i_tck,
  input  logic i_tms,
  input  logic i_tdi,
  output logic o_tdo,
  output logic o_tdo_en,

  // test-access lock
  input  logic i_auth_enable,
  input  logic [AUTH_KEY_W-1:0] i_auth_key,
  input  logic [AUTH_BLOCK_W-1:0] i_auth_id,
  output logic o_auth_nonce_req,
  input  logic i_auth_nonce_valid,
  input  logic [AUTH_BLOCK_W-1:0] i_auth_nonce,

  // test bus pins
  input  logic [BUS_WIDTH-1:0] i_tbus_data,
  input  logic i_tbus_valid,
  output logic [BUS_WIDTH-1:0] o_tbus_data,
  output logic o_tbus_valid,
  input  logic [BUS_WIDTH-1:0] i_tbus1_data,
  input  logic i_tbus1_valid,
  output logic [BUS_WIDTH-1:0] o_tbus1_data,
  output logic o_tbus1_valid,

  // cores
  output logic [NUM_NODES-1:0][CHANNELS-1:0] o_core_scan_in,
  output logic [NUM_NODES-1:0] o_core_scan_en,
  output logic [NUM_NODES-1:0] o_core_shift_en,
  output logic [NUM_NODES-1:0] o_core_capture_req,
  input  logic [NUM_NODES-1:0][CHANNELS-1:0] i_core_scan_out,
  input  logic [NUM_NODES-1:0] i_core_capture_ack,

  // memories, system side
  input  logic [NUM_MEMS-1:0] i_sys_ce,
  input  logic [NUM_MEMS-1:0] i_sys_we,
  input  logic [NUM_MEMS-1:0][MEM_ADDR_W-1:0] i_sys_addr,
  input  logic [NUM_MEMS-1:0][MEM_DATA_W-1:0] i_sys_wdata,
  output logic [NUM_MEMS-1:0] o_mem_ready,

  // memories, macro side
  output logic [NUM_MEMS-1:0] o_mem_ce,
  output logic [NUM_MEMS-1:0] o_mem_we,
  output logic [NUM_MEMS-1:0][MEM_ADDR_W-1:0] o_mem_addr,
  output logic [NUM_MEMS-1:0][MEM_DATA_W-1:0] o_mem_wdata,
  input  logic [NUM_MEMS-1:0][MEM_DATA_W-1:0] i_mem_rdata,
  output logic [NUM_MEMS-1:0][1:0] o_mem_row_en,
  output logic [NUM_MEMS-1:0][1:0][ROW_W-1:0] o_mem_row,
  output logic [NUM_MEMS-1:0][1:0] o_mem_io_en,
  output logic [NUM_MEMS-1:0][1:0][IO_W-1:0] o_mem_io,

  // OTP
  output logic o_otp_req,
  output logic o_otp_we,
  output logic [OTP_ADDR_W-1:0] o_otp_addr,
  output logic [OTP_DATA_W-1:0] o_otp_wdata,
  input  logic i_otp_ready,
  input  logic i_otp_rvalid,
  input  logic [OTP_DATA_W-1:0] i_otp_rdata,

  // AXI4 manager
  output logic o_axi_arvalid,
  input  logic i_axi_arready,
  output logic [AXI_ID_W-1:0] o_axi_arid,
  output logic [AXI_ADDR_W-1:0] o_axi_araddr,
  output logic [7:0] o_axi_arlen,
  output logic [2:0] o_axi_arsize,
  output logic [1:0] o_axi_arburst,
  output logic [3:0] o_axi_arcache,
  output logic [2:0] o_axi_arprot,
  input  logic i_axi_rvalid,
  output logic o_axi_rready,
  input  logic [AXI_ID_W-1:0] i_axi_rid,
  input  logic [AXI_DATA_W-1:0] i_axi_rdata,
  input  logic [1:0] i_axi_rresp,
  input  logic i_axi_rlast,
  output logic o_axi_awvalid,
  input  logic i_axi_awready,
  output logic [AXI_ID_W-1:0] o_axi_awid,
  output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
  output logic [7:0] o_axi_awlen,
  output logic [2:0] o_axi_awsize,
  output logic [1:0] o_axi_awburst,
  output logic [3:0] o_axi_awcache,
  output logic [2:0] o_axi_awprot,
  output logic o_axi_wvalid,
  input  logic i_axi_wready,
  output logic [AXI_DATA_W-1:0] o_axi_wdata,
  output logic [AXI_DATA_W/8-1:0] o_axi_wstrb,
  output logic o_axi_wlast,
  input  logic i_axi_bvalid,
  output logic o_axi_bready,
  input  logic [AXI_ID_W-1:0] i_axi_bid,
  input  logic [1:0] i_axi_bresp,

  // APB4 subordinate
  input  logic i_apb_psel,
  input  logic i_apb_penable,
  input  logic i_apb_pwrite,
  input  logic [APB_ADDR_W-1:0] i_apb_paddr,
  input  logic [APB_DATA_W-1:0] i_apb_pwdata,
  input  logic [APB_DATA_W/8-1:0] i_apb_pstrb,
  input  logic [2:0] i_apb_pprot,
  output logic [APB_DATA_W-1:0] o_apb_prdata,
  output logic o_apb_pready,
  output logic o_apb_pslverr,
  output logic o_irq
);

  // SETUP NETWORK WIRING
  scan_strobe_t tap_scan;
  scan_strobe_t ist_scan;
  scan_ctl_t scan_ctl;
  logic tap_scan_tdo;
  logic ist_scan_tdo;
  logic tap_owner;
  logic ist_owner;
  logic pinbus_en;
  logic [NUM_SEGS-1:0] seg_sel;
  logic [NUM_SEGS-1:0] seg_si;
  logic [NUM_SEGS-1:0] seg_so;
  logic [NUM_SEGS-1:0] seg_lock;
  geometry_t geometry;
  logic [LATENCY_W-1:0] latency;
  logic chain_lock;
  logic chain_dropped;
  logic chain_busy;
  logic loader_owns_chain;
  logic load_hold;

  // TEST BUS WIRING
  bus_word_t tbus_in;
  bus_word_t tbus_out;
  bus_word_t ist_bus;
  bus_word_t [NUM_NODES-1:0] node_bus_in;
  bus_word_t [NUM_NODES-1:0] node_bus_out;
  logic [NUM_NODES-1:0] node_enable;
  logic [NUM_NODES-1:0] node_fail;
  logic [NUM_NODES-1:0] node_overrun;
  logic [NUM_NODES-1:0] node_framing_error;
  logic [NUM_NODES-1:0] node_split;
  logic [NUM_NODES-1:0] node_busy;
  logic [NUM_NODES-1:0][CHANNELS-1:0] node_scan_in;
  logic [NUM_NODES-1:0] node_scan_en;
  logic [NUM_NODES-1:0] node_shift_en;
  logic [NUM_NODES-1:0] node_capture_req;

  // BUS SEGMENT WIRING
  bus_word_t tbus1_in;
  bus_word_t tbus1_out;
  bus_word_t ist_bus1;
  geometry_t geometry1;
  logic [LATENCY_W-1:0] latency1;
  logic bus_parallel;

  // LOGIC BIST AND LOCK WIRING
  logic [NUM_NODES-1:0] lbist_own;
  logic [CHANNELS-1:0] lbist_scan_in;
  logic lbist_scan_en;
  logic lbist_shift_en;
  logic [NUM_NODES-1:0] lbist_capture_req;
  logic [NUM_NODES-1:0] node_blocked;
  lbist_status_t lbist_status;
  logic lbist_done_set;
  logic sig_lock;
  scan_strobe_t auth_scan;
  logic auth_tdo;
  logic auth_open;
  logic auth_relock;
  auth_status_t auth_status;

  // MEMORY TEST WIRING
  mem_op_t [NUM_CTRLS-1:0] mem_op;
  logic [NUM_CTRLS-1:0] mem_hold;
  logic [NUM_CTRLS-1:0] ctrl_busy;
  logic [NUM_CTRLS-1:0] ctrl_done;
  logic [NUM_MEMS-1:0] col_enable;
  logic [NUM_MEMS-1:0][GROUP_W-1:0] col_group;
  logic [NUM_MEMS-1:0] col_fail;
  logic [NUM_MEMS-1:0] col_rec_valid;
  fail_read_t [NUM_MEMS-1:0] col_rec;
  logic [NUM_MEMS-1:0] col_rec_take;
  logic [NUM_MEMS-1:0] col_hold;
  record_t [NUM_CTRLS-1:0] record;
  logic [NUM_CTRLS-1:0] record_valid;
  logic [NUM_CTRLS-1:0] record_ready;
  record_t [NUM_CTRLS-1:0] log_head;
  logic [NUM_CTRLS-1:0] log_head_valid;
  logic [NUM_CTRLS-1:0][3:0] log_count;
  logic chain_shift;
  logic [NUM_MEMS:0] chain_link;  // chain_link[m + 1] feeds collar m
  logic [NUM_CTRLS-1:0] run_start;
  logic [NUM_CTRLS-1:0][MEMS_PER_CTRL-1:0] ctrl_fail;
  logic [NUM_CTRLS-1:0] ctrl_refused;
  logic [NUM_CTRLS-1:0] ctrl_pausing;
  logic [NUM_CTRLS-1:0] start_block;
  logic [NUM_CTRLS-1:0] log_pop;

  // REPAIR AND ANALYSIS WIRING
  repair_t [NUM_MEMS-1:0] shadow;
  logic [NUM_MEMS-1:0][1:0] repair_status;
  logic [NUM_MEMS-1:0] repair_changed;
  logic [NUM_CTRLS-1:0] analysis_busy;
  logic apply_active;
  logic [SLOT_W-1:0] apply_slot;
  repair_t [NUM_CTRLS-1:0] solution;
  logic [NUM_MEMS-1:0] clear_changed;
  fuse_status_t fuse_status;
  logic [NUM_MEMS-1:0] unfused;
  logic fuse_done_set;
  logic fuse_apply;
  logic fuse_program;

  // FAIL-BITMAP WIRING
  logic [NUM_MEMS-1:0] col_latency2;
  fbm_entry_t [NUM_CTRLS-1:0] ctrl_entry;
  logic [NUM_CTRLS-1:0] ctrl_entry_valid;
  logic [NUM_CTRLS-1:0] entry_room;
  logic [NUM_CTRLS-1:0] entry_busy;
  logic fbm_pin_select;
  bus_word_t fbm_pin_word;

  // SEQUENCER AND REGISTER WIRING
  logic ist_start;
  logic ist_lock;
  logic [AXI_ADDR_W-1:0] ist_prog_addr;
  logic [AXI_ADDR_W-1:0] ist_result_addr;
  logic ist_busy;
  logic ist_done;
  logic [IST_ERROR_W-1:0] ist_error;
  logic ist_done_set;

  // DIAGNOSIS WRITER WIRING
  fbm_entry_t diag_entry;
  logic diag_valid;
  logic diag_ready;
  logic diag_pending;
  logic diag_empty;
  logic fbm_enable;
  logic [AXI_ADDR_W-1:FBM_BASE_LSB] fbm_base;
  logic [FBM_COUNT_W-1:0] fbm_size;
  logic [FBM_COUNT_W-1:0] fbm_written;
  logic fbm_entry_written;
  logic fbm_entry_dropped;
  logic fbm_overflow;
  logic fbm_error;

  // SCHEDULER WIRING
  logic sched_enable;
  logic [NUM_REQUESTERS-1:0] sched_over;
  logic [NUM_REQUESTERS-1:0] sched_start;
  logic [NUM_REQUESTERS-1:0] sched_refuse;
  logic [NUM_REQUESTERS-1:0] sched_request;
  logic [NUM_REQUESTERS-1:0] sched_grant;
  logic [NUM_REQUESTERS-1:0] sched_release;
  logic sched_cancel;
  logic sched_apb_cancel;
  logic [NUM_CTRLS-1:0][MEMS_PER_CTRL-1:0] sched_members;
  logic [NUM_NODES-1:0] lbist_cores;
  sched_status_t sched_status;

  // TAP
  shk_tap #(
    .AUTH_EN(AUTH_EN),
    .IDCODE(IDCODE)
  ) u_tap (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_trst_n(i_trst_n),
    .i_tck(i_tck),
    .i_tms(i_tms),
    .i_tdi(i_tdi),
    .o_tdo(o_tdo),
    .o_tdo_en(o_tdo_en),
    .o_scan(tap_scan),
    .i_scan_tdo(tap_scan_tdo),
    .o_owner(tap_owner),
    .o_pinbus_en(pinbus_en),
    .i_auth_open(auth_open),
    .o_auth_scan(auth_scan),
    .i_auth_tdo(auth_tdo)
  );

  // TEST-ACCESS LOCK
  if (AUTH_EN) begin : g_auth
    shk_auth u_auth (
      .clk(clk),
      .i_rst_n(i_rst_n),
      .i_auth_enable(i_auth_enable),
      .i_auth_key(i_auth_key),
      .i_auth_id(i_auth_id),
      .o_nonce_req(o_auth_nonce_req),
      .i_nonce_valid(i_auth_nonce_valid),
      .i_nonce(i_auth_nonce),
      .i_scan(auth_scan),
      .o_tdo(auth_tdo),
      .i_apb_relock(auth_relock),
      .o_open(auth_open),
      .o_status(auth_status)
    );
  end else begin : g_no_auth
    logic unused_auth;

    assign unused_auth = ^{i_auth_enable, i_auth_key, i_auth_id, i_auth_nonce_valid, i_auth_nonce,
                           auth_scan, auth_relock};
    assign o_auth_nonce_req = 1'b0;
    assign auth_tdo = 1'b0;
    assign auth_open = 1'b1;
    assign auth_status = '0;
  end

  // SETUP NETWORK
  shk_cfg #(
    .IST_EN(IST_EN),
    .BIRA_EN(BIRA_EN),
    .COMPARE_EN(COMPARE_EN)
  ) u_cfg (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_tap_scan(tap_scan),
    .i_tap_owner(tap_owner),
    .o_tap_tdo(tap_scan_tdo),
    .i_ist_scan(ist_scan),
    .i_ist_owner(ist_owner),
    .o_ist_tdo(ist_scan_tdo),
    .o_scan_ctl(scan_ctl),
    .o_seg_sel(seg_sel),
    .o_seg_si(seg_si),
    .i_seg_so(seg_so),
    .i_seg_lock(seg_lock),
    .o_chain_dropped(chain_dropped),
    .i_latency(latency),
    .o_geometry(geometry)
  );

  // Segment 0 is the global segment inside the network top.
  assign seg_so[SEG_GLOBAL] = 1'b0;

  // TEST BUS PIPE
  assign tbus_in.valid = i_tbus_valid;
  assign tbus_in.data = i_tbus_data;
  assign o_tbus_valid = tbus_out.valid;
  assign o_tbus_data = tbus_out.data;

  assign tbus1_in.valid = i_tbus1_valid;
  assign tbus1_in.data = i_tbus1_data;
  assign o_tbus1_valid = tbus1_out.valid;
  assign o_tbus1_data = tbus1_out.data;

  shk_pipe #(
    .PIPE_STAGES(PIPE_STAGES),
    .BUS_SEGMENTS(BUS_SEGMENTS)
  ) u_pipe (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_pinbus_en(pinbus_en),
    .i_tbus(tbus_in),
    .i_ist_bus(ist_bus),
    .o_node_bus(node_bus_in),
    .i_node_bus(node_bus_out),
    .i_node_enable(node_enable),
    .o_tbus(tbus_out),
    .o_latency(latency),
    .i_fbm_select(fbm_pin_select),
    .i_fbm_word(fbm_pin_word),
    .i_tbus1(tbus1_in),
    .i_ist_bus1(ist_bus1),
    .o_tbus1(tbus1_out),
    .o_latency1(latency1),
    .i_scan_ctl(scan_ctl),
    .i_cfg_sel(seg_sel[SEG_BUS_CFG]),
    .i_cfg_si(seg_si[SEG_BUS_CFG]),
    .o_cfg_so(seg_so[SEG_BUS_CFG]),
    .i_geometry(geometry),
    .o_geometry1(geometry1),
    .o_parallel(bus_parallel)
  );

  assign seg_lock[SEG_BUS_CFG] = (BUS_SEGMENTS == 1);

  // SCAN NODES
  for (genvar n = 0; n < NUM_NODES; n++) begin : g_node
    shk_node #(
      .COMPARE_EN(COMPARE_EN)
    ) u_node (
      .clk(clk),
      .i_rst_n(i_rst_n),
      .i_scan_ctl(scan_ctl),
      .i_cfg_sel(seg_sel[seg_node_cfg(n)]),
      .i_cfg_si(seg_si[seg_node_cfg(n)]),
      .o_cfg_so(seg_so[seg_node_cfg(n)]),
      .i_status_sel(seg_sel[seg_node_status(n)]),
      .i_status_si(seg_si[seg_node_status(n)]),
      .o_status_so(seg_so[seg_node_status(n)]),
      .i_geometry((n < SEGMENT_NODES) ? geometry : geometry1),
      .i_bus(node_bus_in[n]),
      .o_bus(node_bus_out[n]),
      .o_enable(node_enable[n]),
      .o_busy(node_busy[n]),
      .o_scan_in(node_scan_in[n]),
      .o_scan_en(node_scan_en[n]),
      .o_shift_en(node_shift_en[n]),
      .o_capture_req(node_capture_req[n]),
      .i_scan_out(i_core_scan_out[n]),
      .i_capture_ack(i_core_capture_ack[n]),
      .o_fail(node_fail[n]),
      .o_overrun(node_overrun[n]),
      .o_framing_error(node_framing_error[n]),
      .o_split(node_split[n])
    );

    // A logic BIST start is refused on a core whose node could still be driving it.
    assign node_blocked[n] = node_enable[n] | node_busy[n] | node_scan_en[n] | node_shift_en[n] |
        node_capture_req[n];
  end

  // LOGIC BIST AND CORE PORTS
  if (LBIST_EN) begin : g_lbist
    shk_lbist u_lbist (
      .clk(clk),
      .i_rst_n(i_rst_n),
      .i_scan_ctl(scan_ctl),
      .i_cfg_sel(seg_sel[SEG_LBIST_CFG]),
      .i_cfg_si(seg_si[SEG_LBIST_CFG]),
      .o_cfg_so(seg_so[SEG_LBIST_CFG]),
      .i_status_sel(seg_sel[SEG_LBIST_STATUS]),
      .i_status_si(seg_si[SEG_LBIST_STATUS]),
      .o_status_so(seg_so[SEG_LBIST_STATUS]),
      .i_sig_sel(seg_sel[SEG_LBIST_SIG]),
      .i_sig_si(seg_si[SEG_LBIST_SIG]),
      .o_sig_so(seg_so[SEG_LBIST_SIG]),
      .o_sig_lock(sig_lock),
      .i_node_blocked(node_blocked),
      .o_own(lbist_own),
      .o_scan_in(lbist_scan_in),
      .o_scan_en(lbist_scan_en),
      .o_shift_en(lbist_shift_en),
      .o_capture_req(lbist_capture_req),
      .i_scan_out(i_core_scan_out),
      .i_capture_ack(i_core_capture_ack),
      .o_status(lbist_status),
      .o_done_set(lbist_done_set),
      .i_sched_enable(sched_enable),
      .o_sched_cores(lbist_cores),
      .i_sched_over(sched_over[REQ_LBIST]),
      .o_sched_start(sched_start[REQ_LBIST]),
      .o_sched_refuse(sched_refuse[REQ_LBIST]),
      .o_sched_request(sched_request[REQ_LBIST]),
      .i_sched_grant(sched_grant[REQ_LBIST]),
      .o_sched_release(sched_release[REQ_LBIST]),
      .i_sched_cancel(sched_cancel)
    );

    shk_lbist_mux u_core_mux (
      .clk(clk),
      .i_rst_n(i_rst_n),
      .i_own(lbist_own),
      .i_lbist_scan_in(lbist_scan_in),
      .i_lbist_scan_en(lbist_scan_en),
      .i_lbist_shift_en(lbist_shift_en),
      .i_lbist_capture_req(lbist_capture_req),
      .i_node_scan_in(node_scan_in),
      .i_node_scan_en(node_scan_en),
      .i_node_shift_en(node_shift_en),
      .i_node_capture_req(node_capture_req),
      .o_core_scan_in(o_core_scan_in),
      .o_core_scan_en(o_core_scan_en),
      .o_core_shift_en(o_core_shift_en),
      .o_core_capture_req(o_core_capture_req)
    );

    assign seg_lock[SEG_LBIST_SIG] = sig_lock;
    assign seg_lock[SEG_LBIST_STATUS] = 1'b0;
    assign seg_lock[SEG_LBIST_CFG] = 1'b0;
  end else begin : g_no_lbist
    // The three slots stay in the path, locked closed, so every build has the same path.
    logic unused_lbist;

    assign unused_lbist = ^{node_blocked, seg_si[SEG_LBIST_SIG:SEG_LBIST_CFG], lbist_scan_in,
                            lbist_scan_en, lbist_shift_en, lbist_capture_req, sig_lock, lbist_own,
                            sched_over[REQ_LBIST], sched_grant[REQ_LBIST], sched_cancel};
    assign lbist_scan_in = '0;
    assign lbist_scan_en = 1'b0;
    assign lbist_shift_en = 1'b0;
    assign lbist_capture_req = '0;
    assign sig_lock = 1'b0;
    assign lbist_own = '0;
    assign lbist_status = '0;
    assign lbist_done_set = 1'b0;
    assign lbist_cores = '0;
    assign sched_start[REQ_LBIST] = 1'b0;
    assign sched_refuse[REQ_LBIST] = 1'b0;
    assign sched_request[REQ_LBIST] = 1'b0;
    assign sched_release[REQ_LBIST] = 1'b0;
    assign o_core_scan_in = node_scan_in;
    assign o_core_scan_en = node_scan_en;
    assign o_core_shift_en = node_shift_en;
    assign o_core_capture_req = node_capture_req;
    assign seg_so[SEG_LBIST_SIG:SEG_LBIST_CFG] = '0;
    assign seg_lock[SEG_LBIST_SIG:SEG_LBIST_CFG] = '1;
  end

  // FAIL-BITMAP UPLOAD
  if (FBM_EN) begin : g_fbm
    logic [NUM_CTRLS-1:0] ctrl_take;

    shk_fbm #(
      .MEM_TABLE(MEM_TABLE)
    ) u_fbm (
      .clk(clk),
      .i_rst_n(i_rst_n),
      .i_scan_ctl(scan_ctl),
      .i_cfg_sel(seg_sel[SEG_FBM_CFG]),
      .i_cfg_si(seg_si[SEG_FBM_CFG]),
      .o_cfg_so(seg_so[SEG_FBM_CFG]),
      .i_status_sel(seg_sel[SEG_FBM_STATUS]),
      .i_status_si(seg_si[SEG_FBM_STATUS]),
      .o_status_so(seg_so[SEG_FBM_STATUS]),
      .i_entry(ctrl_entry),
      .i_entry_valid(ctrl_entry_valid),
      .i_take(ctrl_take),
      .o_room(entry_room),
      .o_busy(entry_busy),
      .o_pin_select(fbm_pin_select),
      .o_pin_word(fbm_pin_word),
      .o_mem_entry(diag_entry),
      .o_mem_valid(diag_valid),
      .i_mem_ready(diag_ready),
      .i_mem_pending(diag_pending),
      .o_empty(diag_empty)
    );

    // A take is a push into the FIFO.
    assign ctrl_take = record_valid;
    assign seg_lock[SEG_FBM_STATUS:SEG_FBM_CFG] = '0;
  end else begin : g_no_fbm
    // The two slots stay in the path, locked closed, so every build has the same path.
    logic unused_fbm;

    assign unused_fbm = ^{seg_si[SEG_FBM_STATUS:SEG_FBM_CFG], ctrl_entry, ctrl_entry_valid,
                          diag_ready, diag_pending};
    assign entry_room = '1;
    assign entry_busy = '0;
    assign fbm_pin_select = 1'b0;
    assign fbm_pin_word = '0;
    assign diag_entry = '0;
    assign diag_valid = 1'b0;
    assign diag_empty = 1'b1;
    assign seg_so[SEG_FBM_STATUS:SEG_FBM_CFG] = '0;
    assign seg_lock[SEG_FBM_STATUS:SEG_FBM_CFG] = '1;
  end

  // POWER-BUDGETED SCHEDULER
  if (SCHED_EN) begin : g_sched
    shk_sched u_sched (
      .clk(clk),
      .i_rst_n(i_rst_n),
      .i_scan_ctl(scan_ctl),
      .i_cfg_sel(seg_sel[SEG_SCHED_CFG]),
      .i_cfg_si(seg_si[SEG_SCHED_CFG]),
      .o_cfg_so(seg_so[SEG_SCHED_CFG]),
      .i_status_sel(seg_sel[SEG_SCHED_STATUS]),
      .i_status_si(seg_si[SEG_SCHED_STATUS]),
      .o_status_so(seg_so[SEG_SCHED_STATUS]),
      .i_apb_cancel(sched_apb_cancel),
      .i_ctrl_members(sched_members),
      .i_lbist_cores(lbist_cores),
      .o_enable(sched_enable),
      .o_over(sched_over),
      .i_start(sched_start),
      .i_refuse(sched_refuse),
      .i_request(sched_request),
      .o_grant(sched_grant),
      .i_release(sched_release),
      .o_cancel(sched_cancel),
      .o_status(sched_status)
    );

    assign seg_lock[SEG_SCHED_STATUS:SEG_SCHED_CFG] = '0;
  end else begin : g_no_sched
    // Every request is granted in the cycle it is made, as in release 1.1.
    logic unused_sched;

    assign unused_sched = ^{seg_si[SEG_SCHED_STATUS:SEG_SCHED_CFG], sched_apb_cancel,
                            sched_members, lbist_cores, sched_start, sched_refuse, sched_release};
    assign sched_enable = 1'b0;
    assign sched_over = '0;
    assign sched_grant = sched_request;
    assign sched_cancel = 1'b0;
    assign sched_status = '0;
    assign seg_so[SEG_SCHED_STATUS:SEG_SCHED_CFG] = '0;
    assign seg_lock[SEG_SCHED_STATUS:SEG_SCHED_CFG] = '1;
  end

  // MARCH CONTROLLERS, COLLARS AND FAULT FIFOS
  for (genvar c = 0; c < NUM_CTRLS; c++) begin : g_ctrl
    localparam int unsigned FIRST = c * MEMS_PER_CTRL;

    shk_mbc #(
      .CTRL(c),
      .MEM_TABLE(MEM_TABLE)
    ) u_mbc (
      .clk(clk),
      .i_rst_n(i_rst_n),
      .i_scan_ctl(scan_ctl),
      .i_cfg_sel(seg_sel[seg_ctrl(c, CTRL_CFG)]),
      .i_cfg_si(seg_si[seg_ctrl(c, CTRL_CFG)]),
      .o_cfg_so(seg_so[seg_ctrl(c, CTRL_CFG)]),
      .i_status_sel(seg_sel[seg_ctrl(c, CTRL_STATUS)]),
      .i_status_si(seg_si[seg_ctrl(c, CTRL_STATUS)]),
      .o_status_so(seg_so[seg_ctrl(c, CTRL_STATUS)]),
      .i_col_enable(col_enable[FIRST+:MEMS_PER_CTRL]),
      .i_col_group(col_group[FIRST+:MEMS_PER_CTRL]),
      .i_col_fail(col_fail[FIRST+:MEMS_PER_CTRL]),
      .o_op(mem_op[c]),
      .i_col_hold(col_hold[FIRST+:MEMS_PER_CTRL]),
      .o_hold(mem_hold[c]),
      .i_rec_valid(col_rec_valid[FIRST+:MEMS_PER_CTRL]),
      .i_rec(col_rec[FIRST+:MEMS_PER_CTRL]),
      .o_rec_take(col_rec_take[FIRST+:MEMS_PER_CTRL]),
      .o_record(record[c]),
      .o_record_valid(record_valid[c]),
      .i_record_ready(record_ready[c]),
      .i_start_block(start_block[c]),
      .o_run_start(run_start[c]),
      .o_busy(ctrl_busy[c]),
      .o_done(ctrl_done[c]),
      .o_fail(ctrl_fail[c]),
      .o_refused(ctrl_refused[c]),
      .o_pausing(ctrl_pausing[c]),
      .i_col_latency2(col_latency2[FIRST+:MEMS_PER_CTRL]),
      .i_entry_room(entry_room[c]),
      .i_entry_busy(entry_busy[c]),
      .o_entry(ctrl_entry[c]),
      .o_entry_valid(ctrl_entry_valid[c]),
      .i_sched_enable(sched_enable),
      .o_sched_members(sched_members[c]),
      .i_sched_over(sched_over[c]),
      .o_sched_start(sched_start[c]),
      .o_sched_refuse(sched_refuse[c]),
      .o_sched_request(sched_request[c]),
      .i_sched_grant(sched_grant[c]),
      .o_sched_release(sched_release[c])
    );

    // A start waits for the analysis of the last run to finish.
    assign start_block[c] = chain_busy | analysis_busy[c];

    shk_bira #(
      .BIRA_EN(BIRA_EN),
      .FIFO_DEPTH(FIFO_DEPTH)
    ) u_bira (
      .clk(clk),
      .i_rst_n(i_rst_n),
      .i_scan_ctl(scan_ctl),
      .i_cfg_sel(seg_sel[seg_ctrl(c, BIRA_CFG)]),
      .i_cfg_si(seg_si[seg_ctrl(c, BIRA_CFG)]),
      .o_cfg_so(seg_so[seg_ctrl(c, BIRA_CFG)]),
      .i_status_sel(seg_sel[seg_ctrl(c, BIRA_STATUS)]),
      .i_status_si(seg_si[seg_ctrl(c, BIRA_STATUS)]),
      .o_status_so(seg_so[seg_ctrl(c, BIRA_STATUS)]),
      .i_record(record[c]),
      .i_record_valid(record_valid[c]),
      .o_record_ready(record_ready[c]),
      .i_run_start(run_start[c]),
      .i_slot_enable(col_enable[FIRST+:MEMS_PER_CTRL]),
      .i_ctrl_busy(mem_op[c].busy),
      .i_shadow(shadow[FIRST+:MEMS_PER_CTRL]),
      .o_result_status(repair_status[FIRST+:MEMS_PER_CTRL]),
      .o_result_changed(repair_changed[FIRST+:MEMS_PER_CTRL]),
      .o_analysis_busy(analysis_busy[c]),
      .i_apply_active(apply_active),
      .i_apply_slot(apply_slot),
      .o_solution(solution[c]),
      .i_clear_changed(clear_changed[FIRST+:MEMS_PER_CTRL]),
      .i_pop(log_pop[c]),
      .o_head(log_head[c]),
      .o_head_valid(log_head_valid[c]),
      .o_count(log_count[c])
    );

    for (genvar j = 0; j < MEMS_PER_CTRL; j++) begin : g_col
      localparam int unsigned M = FIRST + j;

      shk_col #(
        .CFG(MEM_TABLE[M])
      ) u_col (
        .clk(clk),
        .i_rst_n(i_rst_n),
        .i_scan_ctl(scan_ctl),
        .i_cfg_sel(seg_sel[seg_ctrl(c, COL_CFG + 2 * j)]),
        .i_cfg_si(seg_si[seg_ctrl(c, COL_CFG + 2 * j)]),
        .o_cfg_so(seg_so[seg_ctrl(c, COL_CFG + 2 * j)]),
        .i_status_sel(seg_sel[seg_ctrl(c, COL_STATUS + 2 * j)]),
        .i_status_si(seg_si[seg_ctrl(c, COL_STATUS + 2 * j)]),
        .o_status_so(seg_so[seg_ctrl(c, COL_STATUS + 2 * j)]),
        .i_op(mem_op[c]),
        .i_hold(mem_hold[c]),
        .o_enable(col_enable[M]),
        .o_group(col_group[M]),
        .o_latency2(col_latency2[M]),
        .o_fail(col_fail[M]),
        .o_rec_valid(col_rec_valid[M]),
        .o_rec(col_rec[M]),
        .i_rec_take(col_rec_take[M]),
        .o_hold(col_hold[M]),
        .i_block(chain_busy),
        .i_load_hold(load_hold),
        .i_chain_shift(chain_shift),
        .i_chain_si(chain_link[M+1]),
        .o_chain_so(chain_link[M]),
        .i_sys_ce(i_sys_ce[M]),
        .i_sys_we(i_sys_we[M]),
        .i_sys_addr(i_sys_addr[M]),
        .i_sys_wdata(i_sys_wdata[M]),
        .o_mem_ready(o_mem_ready[M]),
        .o_mem_ce(o_mem_ce[M]),
        .o_mem_we(o_mem_we[M]),
        .o_mem_addr(o_mem_addr[M]),
        .o_mem_wdata(o_mem_wdata[M]),
        .i_mem_rdata(i_mem_rdata[M]),
        .o_row_en(o_mem_row_en[M]),
        .o_row(o_mem_row[M]),
        .o_io_en(o_mem_io_en[M]),
        .o_io(o_mem_io[M])
      );

      assign shadow[M] = '{
          io: o_mem_io[M],
          row: o_mem_row[M],
          io_en: o_mem_io_en[M],
          row_en: o_mem_row_en[M]
      };
    end
  end

  // REPAIR CHAIN AND FUSE MANAGER
  shk_rep #(
    .MEM_TABLE(MEM_TABLE)
  ) u_rep (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_scan_ctl(scan_ctl),
    .i_loader_cfg_sel(seg_sel[SEG_LOADER_CFG]),
    .i_loader_cfg_si(seg_si[SEG_LOADER_CFG]),
    .o_loader_cfg_so(seg_so[SEG_LOADER_CFG]),
    .i_loader_status_sel(seg_sel[SEG_LOADER_STATUS]),
    .i_loader_status_si(seg_si[SEG_LOADER_STATUS]),
    .o_loader_status_so(seg_so[SEG_LOADER_STATUS]),
    .i_chain_sel(seg_sel[SEG_CHAIN]),
    .i_chain_si(seg_si[SEG_CHAIN]),
    .o_chain_so(seg_so[SEG_CHAIN]),
    .o_chain_shift(chain_shift),
    .o_chain_si(chain_link[NUM_MEMS]),
    .i_chain_so(chain_link[0]),
    .i_shadow(shadow),
    .i_reload(chain_dropped),
    .o_chain_busy(chain_busy),
    .o_load_hold(load_hold),
    .o_loader_owns(loader_owns_chain),
    .i_ctrl_busy(ctrl_busy),
    .i_analysis_busy(analysis_busy),
    .i_changed(repair_changed),
    .o_apply_active(apply_active),
    .o_apply_slot(apply_slot),
    .i_solution(solution),
    .o_clear_changed(clear_changed),
    .o_otp_req(o_otp_req),
    .o_otp_we(o_otp_we),
    .o_otp_addr(o_otp_addr),
    .o_otp_wdata(o_otp_wdata),
    .i_otp_ready(i_otp_ready),
    .i_otp_rvalid(i_otp_rvalid),
    .i_otp_rdata(i_otp_rdata),
    .i_apb_apply(fuse_apply),
    .i_apb_program(fuse_program),
    .o_fuse_status(fuse_status),
    .o_unfused(unfused),
    .o_fuse_done(fuse_done_set)
  );

  // The chain SIB cannot open while the loader owns the chain, any March runs or any analysis
  // reads the shadow registers.
  assign chain_lock = loader_owns_chain | (|ctrl_busy) | (|analysis_busy);

  assign seg_lock[SEG_CHAIN-1:0] = '0;
  assign seg_lock[SEG_CHAIN] = chain_lock;

  // IN-SYSTEM SEQUENCER
  if (IST_EN) begin : g_ist
    shk_ist u_ist (
      .clk(clk),
      .i_rst_n(i_rst_n),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_arid(o_axi_arid),
      .o_axi_araddr(o_axi_araddr),
      .o_axi_arlen(o_axi_arlen),
      .o_axi_arsize(o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arcache(o_axi_arcache),
      .o_axi_arprot(o_axi_arprot),
      .i_axi_rvalid(i_axi_rvalid),
      .o_axi_rready(o_axi_rready),
      .i_axi_rid(i_axi_rid),
      .i_axi_rdata(i_axi_rdata),
      .i_axi_rresp(i_axi_rresp),
      .i_axi_rlast(i_axi_rlast),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_awid(o_axi_awid),
      .o_axi_awaddr(o_axi_awaddr),
      .o_axi_awlen(o_axi_awlen),
      .o_axi_awsize(o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_awcache(o_axi_awcache),
      .o_axi_awprot(o_axi_awprot),
      .o_axi_wvalid(o_axi_wvalid),
      .i_axi_wready(i_axi_wready),
      .o_axi_wdata(o_axi_wdata),
      .o_axi_wstrb(o_axi_wstrb),
      .o_axi_wlast(o_axi_wlast),
      .i_axi_bvalid(i_axi_bvalid),
      .o_axi_bready(o_axi_bready),
      .i_axi_bid(i_axi_bid),
      .i_axi_bresp(i_axi_bresp),
      .o_scan(ist_scan),
      .i_scan_tdo(ist_scan_tdo),
      .o_owner(ist_owner),
      .i_tap_owner(tap_owner),
      .o_bus(ist_bus),
      .i_latency(latency),
      .i_ctrl_busy(ctrl_busy),
      .i_ctrl_done(ctrl_done),
      .i_analysis_busy(analysis_busy),
      .i_lbist_busy(lbist_status.busy),
      .i_lbist_done(lbist_status.done),
      .i_start(ist_start),
      .i_lock(ist_lock),
      .i_prog_addr(ist_prog_addr),
      .i_result_addr(ist_result_addr),
      .o_busy(ist_busy),
      .o_done(ist_done),
      .o_error(ist_error),
      .o_done_set(ist_done_set),
      .i_diag_entry(diag_entry),
      .i_diag_valid(diag_valid),
      .o_diag_ready(diag_ready),
      .o_diag_pending(diag_pending),
      .i_diag_enable(fbm_enable),
      .i_diag_base(fbm_base),
      .i_diag_size(fbm_size),
      .i_diag_written(fbm_written),
      .o_diag_entry_written(fbm_entry_written),
      .o_diag_entry_dropped(fbm_entry_dropped),
      .o_diag_overflow(fbm_overflow),
      .o_diag_error(fbm_error),
      .o_bus1(ist_bus1),
      .i_parallel(bus_parallel),
      .i_latency1(latency1)
    );
  end else begin : g_no_ist
    // The register block answers a start itself in this build.
    logic unused_ist;

    assign unused_ist = ^{i_axi_arready, i_axi_rvalid, i_axi_rid, i_axi_rdata, i_axi_rresp,
                          i_axi_rlast, i_axi_awready, i_axi_wready, i_axi_bvalid, i_axi_bid,
                          i_axi_bresp, ist_scan_tdo, ist_start, ist_lock, ist_prog_addr,
                          ist_result_addr, diag_entry, fbm_enable, fbm_base, fbm_size,
                          fbm_written, bus_parallel};
    // Every memory-target entry is taken at once and counted as dropped.
    assign diag_ready = 1'b1;
    assign diag_pending = 1'b0;
    assign fbm_entry_written = 1'b0;
    assign fbm_entry_dropped = diag_valid;
    assign fbm_overflow = 1'b0;
    assign fbm_error = 1'b0;
    assign ist_scan = '0;
    assign ist_owner = 1'b0;
    assign ist_bus = '0;
    assign ist_bus1 = '0;
    assign ist_busy = 1'b0;
    assign ist_done = 1'b0;
    assign ist_error = '0;
    assign ist_done_set = 1'b0;
    assign o_axi_arvalid = 1'b0;
    assign o_axi_arid = '0;
    assign o_axi_araddr = '0;
    assign o_axi_arlen = '0;
    assign o_axi_arsize = '0;
    assign o_axi_arburst = '0;
    assign o_axi_arcache = '0;
    assign o_axi_arprot = '0;
    assign o_axi_rready = 1'b0;
    assign o_axi_awvalid = 1'b0;
    assign o_axi_awid = '0;
    assign o_axi_awaddr = '0;
    assign o_axi_awlen = '0;
    assign o_axi_awsize = '0;
    assign o_axi_awburst = '0;
    assign o_axi_awcache = '0;
    assign o_axi_awprot = '0;
    assign o_axi_wvalid = 1'b0;
    assign o_axi_wdata = '0;
    assign o_axi_wstrb = '0;
    assign o_axi_wlast = 1'b0;
    assign o_axi_bready = 1'b0;
  end

  // REGISTERS
  shk_regs #(
    .IST_EN(IST_EN),
    .BIRA_EN(BIRA_EN),
    .COMPARE_EN(COMPARE_EN),
    .LBIST_EN(LBIST_EN),
    .AUTH_EN(AUTH_EN),
    .FBM_EN(FBM_EN),
    .SCHED_EN(SCHED_EN),
    .BUS_SEGMENTS(BUS_SEGMENTS)
  ) u_regs (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_apb_psel(i_apb_psel),
    .i_apb_penable(i_apb_penable),
    .i_apb_pwrite(i_apb_pwrite),
    .i_apb_paddr(i_apb_paddr),
    .i_apb_pwdata(i_apb_pwdata),
    .i_apb_pstrb(i_apb_pstrb),
    .i_apb_pprot(i_apb_pprot),
    .o_apb_prdata(o_apb_prdata),
    .o_apb_pready(o_apb_pready),
    .o_apb_pslverr(o_apb_pslverr),
    .o_irq(o_irq),
    .i_latency(latency),
    .o_ist_start(ist_start),
    .o_ist_lock(ist_lock),
    .o_ist_prog_addr(ist_prog_addr),
    .o_ist_result_addr(ist_result_addr),
    .i_ist_busy(ist_busy),
    .i_ist_done(ist_done),
    .i_ist_error(ist_error),
    .i_ist_done_set(ist_done_set),
    .i_ctrl_busy(ctrl_busy),
    .i_ctrl_run_start(run_start),
    .i_ctrl_done(ctrl_done),
    .i_ctrl_fail(ctrl_fail),
    .i_ctrl_refused(ctrl_refused),
    .i_ctrl_pausing(ctrl_pausing),
    .i_analysis_busy(analysis_busy),
    .i_fuse_status(fuse_status),
    .i_unfused(unfused),
    .i_fuse_done_set(fuse_done_set),
    .o_fuse_apply(fuse_apply),
    .o_fuse_program(fuse_program),
    .i_node_fail(node_fail),
    .i_node_overrun(node_overrun),
    .i_node_framing(node_framing_error),
    .i_node_split(node_split),
    .i_repair_status(repair_status),
    .i_repair_changed(repair_changed),
    .i_log_head(log_head),
    .i_log_head_valid(log_head_valid),
    .i_log_count(log_count),
    .o_log_pop(log_pop),
    .i_lbist_status(lbist_status),
    .i_lbist_done_set(lbist_done_set),
    .i_auth_status(auth_status),
    .o_auth_relock(auth_relock),
    .o_fbm_enable(fbm_enable),
    .o_fbm_base(fbm_base),
    .o_fbm_size(fbm_size),
    .o_fbm_written(fbm_written),
    .i_fbm_entry_written(fbm_entry_written),
    .i_fbm_entry_dropped(fbm_entry_dropped),
    .i_fbm_overflow(fbm_overflow),
    .i_fbm_error(fbm_error),
    .i_fbm_busy(diag_pending),
    .i_fbm_empty(diag_empty),
    .i_sched_status(sched_status),
    .o_sched_cancel(sched_apb_cancel),
    .i_latency1(latency1)
  );

endmodule
