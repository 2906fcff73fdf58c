// Cover points of the test plan, bound into the block for coverage runs.
`timescale 1ns / 1ps

// PINS OF THE BLOCK
module shk_top_cover
  import shk_pkg::*;
(
    input logic clk,
    input logic i_rst_n,
    input logic i_trst_n,
    input logic i_tck,
    input logic i_tms,
    input logic i_tdi,
    input logic [NUM_NODES-1:0] o_core_shift_en,
    input logic [NUM_NODES-1:0] o_core_capture_req,
    input logic [NUM_NODES-1:0] i_core_capture_ack,
    input logic [NUM_MEMS-1:0] i_sys_ce,
    input logic [NUM_MEMS-1:0] o_mem_ready,
    input logic [NUM_MEMS-1:0] o_mem_ce,
    input logic o_otp_req,
    input logic o_otp_we,
    input logic i_otp_ready,
    input logic o_axi_arvalid,
    input logic i_axi_arready,
    input logic i_axi_rvalid,
    input logic o_axi_rready,
    input logic [1:0] i_axi_rresp,
    input logic i_axi_rlast,
    input logic i_axi_bvalid,
    input logic o_axi_bready,
    input logic [1:0] i_axi_bresp,
    input logic i_apb_psel,
    input logic i_apb_penable,
    input logic i_apb_pwrite,
    input logic [APB_ADDR_W-1:0] i_apb_paddr,
    input logic [APB_DATA_W-1:0] i_apb_pwdata,
    input logic [APB_DATA_W-1:0] o_apb_prdata,
    input logic o_apb_pready,
    input logic o_apb_pslverr,
    input logic auth_open,
    input logic chain_dropped,
    input logic [NUM_CTRLS-1:0] ctrl_pausing
);

  localparam logic [APB_ADDR_W-1:0] IST_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] IRQ_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] FBM_STATUS = 12'h064;
  localparam logic [APB_ADDR_W-1:0] SCHED_STATUS = 12'h068;
  localparam logic [APB_ADDR_W-1:0] SCHED_CTRL = 12'h06C;

  // TAP CONTROLLER OF IEEE 1149.1, FOLLOWED FROM THE PINS
  typedef enum logic [3:0] {
    TEST_LOGIC_RESET,
    RUN_TEST_IDLE,
    SELECT_DR,
    CAPTURE_DR,
    SHIFT_DR,
    EXIT1_DR,
    PAUSE_DR,
    EXIT2_DR,
    UPDATE_DR,
    SELECT_IR,
    CAPTURE_IR,
    SHIFT_IR,
    EXIT1_IR,
    PAUSE_IR,
    EXIT2_IR,
    UPDATE_IR
  } tap_state_e;

  tap_state_e tap_state;
  tap_state_e tap_next;
  logic [3:0] ir_shift;
  logic [3:0] instruction;
  logic tck_last;
  logic tck_rise;

  assign tck_rise = i_tck && !tck_last;

  always_comb begin
    case (tap_state)
      TEST_LOGIC_RESET: tap_next = i_tms ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE: tap_next = i_tms ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_DR: tap_next = i_tms ? SELECT_IR : CAPTURE_DR;
      CAPTURE_DR: tap_next = i_tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR: tap_next = i_tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR: tap_next = i_tms ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR: tap_next = i_tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR: tap_next = i_tms ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR: tap_next = i_tms ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_IR: tap_next = i_tms ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR: tap_next = i_tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR: tap_next = i_tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR: tap_next = i_tms ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR: tap_next = i_tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR: tap_next = i_tms ? UPDATE_IR : SHIFT_IR;
      default: tap_next = i_tms ? SELECT_DR : RUN_TEST_IDLE;
    endcase
  end

  // The pins are followed in clk, with both resets sampled as levels, because a
  // reset that is already low when the simulation starts gives no edge.
  always @(posedge clk) begin
    tck_last <= i_tck;
    if (!i_trst_n || !i_rst_n) begin
      tap_state <= TEST_LOGIC_RESET;
      instruction <= 4'b0001;
      ir_shift <= '0;
    end else if (tck_rise) begin
      tap_state <= tap_next;
      if (tap_next == TEST_LOGIC_RESET) instruction <= 4'b0001;
      if (tap_state == SHIFT_IR) ir_shift <= {i_tdi, ir_shift[3:1]};
      if (tap_state == UPDATE_IR) instruction <= ir_shift;
    end
  end

  cover_tap_idcode :
  cover property (@(posedge clk) tck_rise && tap_state == CAPTURE_DR && instruction == 4'b0001);
  cover_tap_setup :
  cover property (@(posedge clk) tck_rise && tap_state == UPDATE_DR && instruction == 4'b1000);
  cover_tap_pinbus :
  cover property (@(posedge clk) tck_rise && tap_state == UPDATE_DR && instruction == 4'b1001);
  cover_tap_bypass :
  cover property (@(posedge clk) tck_rise && tap_state == SHIFT_DR && instruction == 4'b1111);
  cover_tap_unlisted :
  cover property (@(posedge clk) tck_rise && tap_state == SHIFT_DR &&
                  !(instruction inside {4'b0001, 4'b1000, 4'b1001, 4'b1111}));
  cover_tap_reset_by_tms :
  cover property (@(posedge clk) disable iff (!i_rst_n || !i_trst_n)
                  tck_rise && tap_state != TEST_LOGIC_RESET && tap_next == TEST_LOGIC_RESET);
  cover_tap_trst :
  cover property (@(posedge clk) i_rst_n && !i_trst_n);

  // CORES, MEMORIES AND OTP
  cover_capture_handshake :
  cover property (@(posedge clk) disable iff (!i_rst_n) |(o_core_capture_req & i_core_capture_ack));
  cover_dropped_system_access :
  cover property (@(posedge clk) disable iff (!i_rst_n) |(i_sys_ce & ~o_mem_ready));
  cover_otp_program :
  cover property (@(posedge clk) disable iff (!i_rst_n) o_otp_req && i_otp_ready && o_otp_we);
  cover_otp_ready_kept :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  $past(o_otp_req && i_otp_ready && o_otp_we) && i_otp_ready);

  // AXI
  int bursts_open;

  always @(posedge clk) begin
    if (!i_rst_n) begin
      bursts_open <= 0;
    end else begin
      bursts_open <= bursts_open + int'(o_axi_arvalid && i_axi_arready)
                     - int'(i_axi_rvalid && o_axi_rready && i_axi_rlast);
    end
  end

  cover_axi_two_reads_open :
  cover property (@(posedge clk) disable iff (!i_rst_n) bursts_open >= 2);
  cover_axi_read_held :
  cover property (@(posedge clk) disable iff (!i_rst_n) i_axi_rvalid && !o_axi_rready);
  cover_axi_read_error :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  i_axi_rvalid && o_axi_rready && i_axi_rresp[1]);
  cover_axi_write_error :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  i_axi_bvalid && o_axi_bready && i_axi_bresp[1]);

  // RESETS
  // The reset points are not disabled by the reset that they watch. $past(i_rst_n) would give
  // the random power-up value of its register at the first edge, so the last sample of i_rst_n
  // is kept in a flag that starts at 0. The synchronized TRST is the pin two cycles late.
  bit rst_n_last = 1'b0;

  always @(posedge clk) rst_n_last <= i_rst_n;

  cover_pause_trst :
  cover property (@(posedge clk) i_rst_n && !(i_trst_n && $past(i_trst_n, 2)) &&
                  ctrl_pausing != '0);
  cover_reset_apb :
  cover property (@(posedge clk) !i_rst_n && i_apb_psel && i_apb_penable);
  cover_reset_axi_burst :
  cover property (@(posedge clk) rst_n_last && !i_rst_n && bursts_open > 0);

  // APB
  logic apb_done;
  logic status_read;

  assign apb_done = i_apb_psel && i_apb_penable && o_apb_pready;
  assign status_read = apb_done && !i_apb_pwrite && i_apb_paddr == IST_STATUS && o_apb_prdata[1];

  cover_apb_unmapped :
  cover property (@(posedge clk) apb_done && o_apb_pslverr && i_apb_paddr[1:0] == 2'b00);
  cover_apb_misaligned :
  cover property (@(posedge clk) apb_done && o_apb_pslverr && i_apb_paddr[1:0] != 2'b00);
  cover_irq_clear_and_set :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  apb_done && i_apb_pwrite && i_apb_paddr == IRQ_STATUS && i_apb_pwdata[0] &&
                  i_axi_bvalid && o_axi_bready);

  // DIAGNOSIS WRITER
  logic fbm_status_read;

  assign fbm_status_read = apb_done && !i_apb_pwrite && i_apb_paddr == FBM_STATUS;

  cover_fbm_overflow :
  cover property (@(posedge clk) disable iff (!i_rst_n) fbm_status_read && o_apb_prdata[0]);
  cover_fbm_error :
  cover property (@(posedge clk) disable iff (!i_rst_n) fbm_status_read && o_apb_prdata[1]);
  // SCHEDULER
  logic sched_read;

  assign sched_read = apb_done && !i_apb_pwrite && i_apb_paddr == SCHED_STATUS && !o_apb_pslverr;

  cover_sched_waiting :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  sched_read && o_apb_prdata[19:16] != '0 && o_apb_prdata[23:20] != '0);
  cover_sched_refused_controller :
  cover property (@(posedge clk) disable iff (!i_rst_n) sched_read && o_apb_prdata[26:24] != '0);
  cover_sched_refused_lbist :
  cover property (@(posedge clk) disable iff (!i_rst_n) sched_read && o_apb_prdata[27]);
  cover_sched_cancel_apb :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  apb_done && i_apb_pwrite && i_apb_paddr == SCHED_CTRL && i_apb_pwdata[0]);
  cover_sched_lbist_with_march :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  o_core_shift_en != '0 && (o_mem_ce & ~o_mem_ready) != '0);

  // CHANGE OF MASTER BY A RELOCK
  cover_chain_reload_relock :
  cover property (@(posedge clk) disable iff (!i_rst_n) chain_dropped && $fell(auth_open));

  // SEQUENCER RESULTS
  cover_ist_end :
  cover property (@(posedge clk) status_read && o_apb_prdata[15:8] == 8'd0);
  cover_ist_read_error :
  cover property (@(posedge clk) status_read && o_apb_prdata[15:8] == 8'd1);
  cover_ist_write_error :
  cover property (@(posedge clk) status_read && o_apb_prdata[15:8] == 8'd2);
  cover_ist_unknown_command :
  cover property (@(posedge clk) status_read && o_apb_prdata[15:8] == 8'd3);
  cover_ist_timeout :
  cover property (@(posedge clk) status_read && o_apb_prdata[15:8] == 8'd4);
  cover_ist_preempted :
  cover property (@(posedge clk) status_read && o_apb_prdata[15:8] == 8'd5);
  cover_ist_refused :
  cover property (@(posedge clk) status_read && o_apb_prdata[15:8] == 8'd6);

endmodule

// NODES
module shk_node_cover (
    input logic clk,
    input logic i_rst_n,
    input logic o_fail,
    input logic o_overrun,
    input logic o_framing_error
);

  cover_node_fail :
  cover property (@(posedge clk) disable iff (!i_rst_n) $rose(o_fail));
  cover_node_overrun :
  cover property (@(posedge clk) disable iff (!i_rst_n) $rose(o_overrun));
  cover_node_framing :
  cover property (@(posedge clk) disable iff (!i_rst_n) $rose(o_framing_error));

endmodule

// MARCH CONTROLLERS
module shk_mbc_cover
  import shk_pkg::*;
(
    input logic clk,
    input logic i_rst_n,
    input logic o_busy,
    input logic o_refused,
    input logic i_record_ready,
    input logic [MEMS_PER_CTRL-1:0] i_rec_valid,
    input mem_op_t o_op,
    input logic i_entry_room,
    input logic i_entry_busy,
    input logic o_entry_valid,
    input logic o_hold,
    input logic i_start_block,
    input logic o_sched_start,
    input logic o_sched_release,
    input logic o_pausing,
    input logic pause_element,  // the sequence stands on a pause element
    input logic pause_count,
    input logic pause_end,
    input logic access_ahead,
    input logic [$clog2(NUM_ELEMENTS)-1:0] element_r
);

  cover_fifo_full_pause :
  cover property (@(posedge clk) disable iff (!i_rst_n) o_busy && !i_record_ready);
  cover_two_collars_fail :
  cover property (@(posedge clk) disable iff (!i_rst_n) $countones(i_rec_valid) >= 2);
  cover_march_refused :
  cover property (@(posedge clk) disable iff (!i_rst_n) $rose(o_refused));
  cover_background_solid :
  cover property (@(posedge clk) disable iff (!i_rst_n) o_op.valid && o_op.background == 2'd0);
  cover_background_checkerboard :
  cover property (@(posedge clk) disable iff (!i_rst_n) o_op.valid && o_op.background == 2'd1);
  cover_background_row_stripe :
  cover property (@(posedge clk) disable iff (!i_rst_n) o_op.valid && o_op.background == 2'd2);
  cover_background_column_stripe :
  cover property (@(posedge clk) disable iff (!i_rst_n) o_op.valid && o_op.background == 2'd3);
  cover_entry_wait_fifo_full :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  i_entry_busy && !i_record_ready && |i_rec_valid);
  cover_entry_room_pause :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  !i_entry_room && i_record_ready && |i_rec_valid);

  // PAUSE ELEMENTS
  cover_pause :
  cover property (@(posedge clk) disable iff (!i_rst_n) o_pausing);
  cover_pause_leading :
  cover property (@(posedge clk) disable iff (!i_rst_n) pause_count && element_r == '0);
  cover_pause_in_row :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  $past(pause_count && pause_end) && pause_element);
  cover_pause_mid :
  cover property (@(posedge clk) disable iff (!i_rst_n) pause_count && access_ahead);
  cover_pause_trailing :
  cover property (@(posedge clk) disable iff (!i_rst_n) o_sched_release && pause_element);
  cover_pause_held_start :
  cover property (@(posedge clk) disable iff (!i_rst_n) pause_element && !pause_count);
  cover_pause_hold_end :
  cover property (@(posedge clk) disable iff (!i_rst_n) pause_count && pause_end && o_hold);
  cover_pause_hold :
  cover property (@(posedge clk) disable iff (!i_rst_n) pause_count && o_hold);
  cover_pause_entry :
  cover property (@(posedge clk) disable iff (!i_rst_n) o_pausing && o_entry_valid);

  // With the start block low, a start refused in the next cycle without a start check has
  // no access element up to last.
  cover_pause_refused :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  $past(o_sched_start && !i_start_block) && o_refused && !o_busy);
  // The last sample of i_rst_n starts at 0, in place of $past and its random power-up value.
  bit rst_n_last = 1'b0;

  always @(posedge clk) rst_n_last <= i_rst_n;

  cover_pause_reset :
  cover property (@(posedge clk) rst_n_last && !i_rst_n && o_pausing);

endmodule

// READ TAGS
module shk_mbc_tag_cover
  import shk_pkg::*;
(
    input logic clk,
    input logic i_rst_n,
    input logic i_issue_read,
    input logic [MEMS_PER_CTRL-1:0] i_col_latency2,
    input logic [MEMS_PER_CTRL-1:0] i_rec_valid,
    input logic [MEMS_PER_CTRL-1:0] i_rec_take
);

  // A latency-2 record waits for its take while later reads issue, so its tag is kept.
  cover_tag_latency2_kept :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  i_issue_read && |(i_rec_valid & ~i_rec_take & i_col_latency2));

endmodule

// FAIL-BITMAP UPLOAD
module shk_fbm_cover
  import shk_pkg::*;
(
    input logic clk,
    input logic i_rst_n,
    input logic [NUM_CTRLS-1:0] entry_valid_r,
    input logic [NUM_CTRLS-1:0] accepted,
    input logic [NUM_CTRLS-1:0] past,
    input logic [NUM_CTRLS-1:0] i_take,
    input logic [NUM_CTRLS-1:0] early,
    input logic send_r,
    input logic to_memory_r,
    input logic start,
    input logic finish,
    input logic o_mem_valid,
    input logic i_mem_ready
);

  cover_fbm_three_waiting :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  entry_valid_r == '1 && send_r && !to_memory_r);
  cover_fbm_back_to_back :
  cover property (@(posedge clk) disable iff (!i_rst_n) finish && start && !to_memory_r);
  cover_fbm_early_room_take :
  cover property (@(posedge clk) disable iff (!i_rst_n) |(i_take & early));
  cover_fbm_past_limit :
  cover property (@(posedge clk) disable iff (!i_rst_n) past != '0);
  cover_fbm_limit_in_take :
  cover property (@(posedge clk) disable iff (!i_rst_n) accepted != '0 && past != '0);
  cover_fbm_writer_waits :
  cover property (@(posedge clk) disable iff (!i_rst_n) o_mem_valid && !i_mem_ready);

endmodule

// FAULT FIFOS
module shk_fifo_cover (
    input logic clk,
    input logic i_rst_n,
    input logic o_ready,
    input logic i_pop,
    input logic o_head_valid
);

  cover_fifo_pop_when_full :
  cover property (@(posedge clk) disable iff (!i_rst_n) !o_ready && i_pop && o_head_valid);

endmodule

// ANALYSIS ENGINES
module shk_engine_cover
  import shk_pkg::*;
(
    input logic clk,
    input logic i_rst_n,
    input logic [MEMS_PER_CTRL-1:0][1:0] o_status,
    input logic repaired_shown,  // the solution shown is of a repaired slot
    input logic [NUM_CANDIDATES-1:0] best
);

  cover_order_rrcc_wins :
  cover property (@(posedge clk) disable iff (!i_rst_n) repaired_shown && best[0]);
  cover_order_rcrc_wins :
  cover property (@(posedge clk) disable iff (!i_rst_n) repaired_shown && best[1]);
  cover_order_rccr_wins :
  cover property (@(posedge clk) disable iff (!i_rst_n) repaired_shown && best[2]);
  cover_order_crrc_wins :
  cover property (@(posedge clk) disable iff (!i_rst_n) repaired_shown && best[3]);
  cover_order_crcr_wins :
  cover property (@(posedge clk) disable iff (!i_rst_n) repaired_shown && best[4]);
  cover_order_ccrr_wins :
  cover property (@(posedge clk) disable iff (!i_rst_n) repaired_shown && best[5]);
  cover_unrepairable :
  cover property (@(posedge clk) disable iff (!i_rst_n) |{o_status[0] == REPAIR_UNREPAIRABLE,
                                                           o_status[1] == REPAIR_UNREPAIRABLE,
                                                           o_status[2] == REPAIR_UNREPAIRABLE,
                                                           o_status[3] == REPAIR_UNREPAIRABLE,
                                                           o_status[4] == REPAIR_UNREPAIRABLE,
                                                           o_status[5] == REPAIR_UNREPAIRABLE,
                                                           o_status[6] == REPAIR_UNREPAIRABLE,
                                                           o_status[7] == REPAIR_UNREPAIRABLE});

endmodule

// FUSE MANAGER
module shk_fuse_cover
  import shk_pkg::*;
(
    input logic clk,
    input logic i_rst_n,
    input logic i_reload,
    input fuse_status_t o_fuse_status
);

  logic program_ended;

  assign program_ended = o_fuse_status.program_done && !o_fuse_status.program_busy;

  cover_load_error :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  o_fuse_status.load_done && o_fuse_status.load_error);
  cover_apply :
  cover property (@(posedge clk) disable iff (!i_rst_n) $fell(o_fuse_status.apply_busy));
  cover_program_ok :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  program_ended && o_fuse_status.program_error == PROG_OK);
  cover_program_load_error :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  program_ended && o_fuse_status.program_error == PROG_LOAD_ERROR);
  cover_program_fuse_full :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  program_ended && o_fuse_status.program_error == PROG_FUSE_FULL);
  cover_program_mismatch :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  program_ended && o_fuse_status.program_error == PROG_MISMATCH);
  cover_program_disabled :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  program_ended && o_fuse_status.program_error == PROG_DISABLED);
  cover_program_busy :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  program_ended && o_fuse_status.program_error == PROG_BUSY);
  cover_chain_reload :
  cover property (@(posedge clk) disable iff (!i_rst_n) i_reload);

endmodule

// SETUP NETWORK
module shk_cfg_cover
  import shk_pkg::*;
(
    input logic clk,
    input logic i_rst_n,
    input scan_ctl_t o_scan_ctl,
    input logic [NUM_SEGS-1:0] sib_so,
    input logic [NUM_SEGS-1:0] i_seg_lock
);

  // A build without the logic BIST locks all three of its slots, and a run locks only the
  // signature slot, so the configuration slot tells the two apart.
  cover_lbist_sig_locked :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  o_scan_ctl.update && sib_so[SEG_LBIST_SIG] && i_seg_lock[SEG_LBIST_SIG] &&
                  !i_seg_lock[SEG_LBIST_CFG]);

endmodule

// SEQUENCER
module shk_ist_cover (
    input logic clk,
    input logic i_rst_n,
    input logic wait_done,  // in WAIT_DONE
    input logic lbist_r,
    input logic lbist_ready,
    input logic wait_ready
);

  cover_lbist_wait_done :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  wait_done && lbist_r && wait_ready && $past(wait_done && !lbist_ready));

endmodule

// BUS SEGMENTS
module shk_seg_ist_cover (
    input logic clk,
    input logic i_rst_n,
    input logic lane0_valid,
    input logic lane1_valid,
    input logic scan_drain,  // a SCAN waits for the bus to drain
    input logic latencies_differ,
    input logic lane_refused  // a PLAY header whose lane field the mode does not allow
);

  cover_seg_two_lane_word :
  cover property (@(posedge clk) disable iff (!i_rst_n) lane0_valid && lane1_valid);
  cover_seg_lane1_only :
  cover property (@(posedge clk) disable iff (!i_rst_n) lane1_valid && !lane0_valid);
  cover_seg_scan_after_two_lanes :
  cover property (@(posedge clk) disable iff (!i_rst_n) scan_drain && latencies_differ);
  cover_seg_lane_refused :
  cover property (@(posedge clk) disable iff (!i_rst_n) lane_refused);

endmodule

module shk_seg_pipe_cover
  import shk_pkg::*;
(
    input logic clk,
    input logic i_rst_n,
    input logic o_parallel,
    input logic i_pinbus_en,
    input bus_word_t i_tbus,
    input bus_word_t i_tbus1,
    input bus_word_t o_tbus1
);

  cover_seg_parallel_on :
  cover property (@(posedge clk) disable iff (!i_rst_n) $rose(o_parallel));
  cover_seg_parallel_off :
  cover property (@(posedge clk) disable iff (!i_rst_n) $fell(o_parallel));
  cover_seg_both_pins :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  o_parallel && i_pinbus_en && i_tbus.valid && i_tbus1.valid);
  cover_seg_pair1_return :
  cover property (@(posedge clk) disable iff (!i_rst_n) o_tbus1.valid);

endmodule

// DIAGNOSIS WRITER
module shk_ist_diag_cover (
    input logic clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic i_enable,
    input logic i_lock,
    input logic o_written,
    input logic o_dropped,
    input logic o_overflow,
    input logic o_error,
    input logic entry_waits_result,  // an entry burst waits while a result burst holds the channel
    input logic entry_waits_answer  // an entry waits for the response of the one before
);

  cover_diag_written :
  cover property (@(posedge clk) disable iff (!i_rst_n) o_written);

  cover_diag_drop_disabled :
  cover property (@(posedge clk) disable iff (!i_rst_n) o_dropped && !o_error && !i_enable);

  cover_diag_drop_locked :
  cover property (@(posedge clk) disable iff (!i_rst_n) o_dropped && i_enable && i_lock);

  cover_diag_overflow :
  cover property (@(posedge clk) disable iff (!i_rst_n) o_overflow);

  cover_diag_error :
  cover property (@(posedge clk) disable iff (!i_rst_n) o_error);

  cover_diag_waits_result :
  cover property (@(posedge clk) disable iff (!i_rst_n) entry_waits_result);

  cover_diag_waits_answer :
  cover property (@(posedge clk) disable iff (!i_rst_n) i_valid && entry_waits_answer);

endmodule

// LOGIC BIST
module shk_lbist_cover
  import shk_pkg::*;
(
    input logic clk,
    input logic i_rst_n,
    input lbist_cfg_t cfg,
    input logic [NUM_NODES-1:0] own_r,
    input logic [NUM_NODES-1:0] i_node_blocked,
    input logic i_sig_sel,
    input logic start,
    input logic start_refuse,
    input logic run_complete,
    input logic phase_request,
    input logic phase_wait,
    input logic all_low,
    input logic timeout,
    input logic load_next,
    input logic request_raise,
    input logic overrun_end
);

  logic busy;
  bit rst_n_last = 1'b0;  // last sample of i_rst_n, in place of $past

  assign busy = |own_r;

  always @(posedge clk) rst_n_last <= i_rst_n;

  // RUNS
  cover_lbist_all_cores :
  cover property (@(posedge clk) disable iff (!i_rst_n) run_complete && own_r == '1);
  cover_lbist_shortest :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  run_complete && cfg.length == '0 && cfg.patterns == '0);
  cover_lbist_wait_low :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  request_raise && $past(phase_wait && !all_low));
  cover_lbist_at_window :
  cover property (@(posedge clk) disable iff (!i_rst_n) load_next && timeout);
  cover_lbist_reset :
  cover property (@(posedge clk) rst_n_last && !i_rst_n && busy);

  // OVERRUNS
  cover_lbist_overrun_unacked :
  cover property (@(posedge clk) disable iff (!i_rst_n) overrun_end && phase_request);
  cover_lbist_overrun_high :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  overrun_end && !phase_request && !all_low);
  cover_lbist_overrun_unraised :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  overrun_end && !phase_request && all_low);

  // STARTS
  // Each refusal is counted under its own cause, with the causes before it absent.
  cover_lbist_refused_cores :
  cover property (@(posedge clk) disable iff (!i_rst_n) start_refuse && cfg.cores == '0);
  cover_lbist_refused_seed :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  start_refuse && cfg.cores != '0 && cfg.seed == '0);
  cover_lbist_refused_node :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  start_refuse && cfg.cores != '0 && cfg.seed != '0 &&
                  (cfg.cores & i_node_blocked) != '0);
  cover_lbist_start_busy :
  cover property (@(posedge clk) disable iff (!i_rst_n) start && busy);
  cover_lbist_sig_idle :
  cover property (@(posedge clk) disable iff (!i_rst_n) $rose(i_sig_sel) && !busy);

endmodule

// POWER-BUDGETED SCHEDULER
module shk_sched_cover
  import shk_pkg::*;
(
    input logic clk,
    input logic i_rst_n,
    input sched_cfg_t cfg,
    input logic [NUM_REQUESTERS-1:0] arrive,
    input logic [NUM_REQUESTERS-1:0] waiting_r,
    input logic [NUM_REQUESTERS-1:0] running_r,
    input logic [NUM_REQUESTERS-1:0] head,
    input logic [NUM_REQUESTERS-1:0][RUN_WEIGHT_W-1:0] weight,
    input logic [BUDGET_W-1:0] total,
    input logic fits,
    input logic [NUM_REQUESTERS-1:0] grant,
    input logic [NUM_REQUESTERS-1:0] i_release,
    input logic [NUM_REQUESTERS-1:0] i_refuse,
    input logic cancel,
    input logic cancel_hit
);

  // A waiting request behind the head that would fit if the head did not hold it back.
  logic [NUM_REQUESTERS-1:0] held_back;
  bit rst_n_last = 1'b0;  // last sample of i_rst_n, in place of $past

  always @(posedge clk) rst_n_last <= i_rst_n;

  always_comb begin
    for (int r = 0; r < NUM_REQUESTERS; r++) begin
      held_back[r] = waiting_r[r] && !head[r] &&
          ((BUDGET_W + 1)'(total) + (BUDGET_W + 1)'(weight[r]) <= (BUDGET_W + 1)'(cfg.budget));
    end
  end

  // GRANTS
  cover_sched_four_requests :
  cover property (@(posedge clk) disable iff (!i_rst_n) cfg.enable && arrive == '1);
  cover_sched_release_and_grant :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  cfg.enable && grant != '0 && (i_release & running_r) != '0);
  cover_sched_heavy_holds_light :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  cfg.enable && head != '0 && !fits && held_back != '0);
  cover_sched_budget_full :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  cfg.enable && total != '0 && total == cfg.budget);
  cover_sched_reset_waiting :
  cover property (@(posedge clk) rst_n_last && !i_rst_n && waiting_r != '0);

  // REFUSALS AND CANCELS
  cover_sched_ctrl_refused :
  cover property (@(posedge clk) disable iff (!i_rst_n) i_refuse[NUM_CTRLS-1:0] != '0);
  cover_sched_lbist_refused :
  cover property (@(posedge clk) disable iff (!i_rst_n) i_refuse[REQ_LBIST]);
  cover_sched_cancel_waiting :
  cover property (@(posedge clk) disable iff (!i_rst_n) cancel_hit && waiting_r[REQ_LBIST]);
  cover_sched_cancel_at_grant :
  cover property (@(posedge clk) disable iff (!i_rst_n) cancel && grant[REQ_LBIST]);

endmodule

// TEST-ACCESS LOCK
module shk_auth_cover
  import shk_pkg::*;
(
    input logic clk,
    input logic i_rst_n,
    input logic i_auth_enable,
    input scan_strobe_t i_scan,
    input logic i_apb_relock,
    input logic i_nonce_valid,
    input logic o_nonce_req,
    input auth_cmd_e command,
    input lock_state_e state_r,
    input logic [1:0] failures_r,
    input logic ready_r,
    input logic encrypting,
    input logic take,
    input logic verify,
    input logic relock,
    input logic success
);

  logic update;

  assign update = i_scan.update;

  // LOCK STATES
  cover_auth_open :
  cover property (@(posedge clk) disable iff (!i_rst_n) i_auth_enable && state_r == LOCK_OPEN);
  cover_auth_locked :
  cover property (@(posedge clk) disable iff (!i_rst_n) state_r == LOCK_LOCKED);
  cover_auth_locked_out :
  cover property (@(posedge clk) disable iff (!i_rst_n) state_r == LOCK_OUT);

  // COMMANDS AT UPDATE-DR
  cover_auth_cmd_none :
  cover property (@(posedge clk) disable iff (!i_rst_n) update && command == AUTH_NONE);
  cover_auth_cmd_challenge :
  cover property (@(posedge clk) disable iff (!i_rst_n) update && command == AUTH_CHALLENGE);
  cover_auth_cmd_identity :
  cover property (@(posedge clk) disable iff (!i_rst_n) update && command == AUTH_IDENTITY);
  cover_auth_cmd_verify :
  cover property (@(posedge clk) disable iff (!i_rst_n) update && command == AUTH_VERIFY);
  cover_auth_cmd_relock :
  cover property (@(posedge clk) disable iff (!i_rst_n) update && command == AUTH_RELOCK);
  cover_auth_cmd_unlisted :
  cover property (@(posedge clk) disable iff (!i_rst_n) update && command > AUTH_RELOCK);

  // VERIFY AND RELOCK
  cover_auth_verify_match :
  cover property (@(posedge clk) disable iff (!i_rst_n) success);
  cover_auth_verify_not_ready :
  cover property (@(posedge clk) disable iff (!i_rst_n) verify && !ready_r);
  cover_auth_verify_open :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  i_auth_enable && update && command == AUTH_VERIFY && state_r == LOCK_OPEN);
  cover_auth_lockout :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  verify && !success && !relock && failures_r == 2'd2);
  cover_auth_relock_apb :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  i_auth_enable && i_apb_relock && state_r == LOCK_OPEN);
  cover_auth_relock_command :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  i_auth_enable && update && command == AUTH_RELOCK && state_r == LOCK_OPEN);
  cover_auth_relock_verify :
  cover property (@(posedge clk) disable iff (!i_rst_n) relock && verify);

  // CHALLENGES
  cover_auth_challenge_pending :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  update && command == AUTH_CHALLENGE && o_nonce_req);
  cover_auth_challenge_encrypting :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  update && command == AUTH_CHALLENGE && encrypting);
  cover_auth_challenge_ready :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  update && command == AUTH_CHALLENGE && ready_r);
  cover_auth_nonce_held :
  cover property (@(posedge clk) disable iff (!i_rst_n)
                  take && !$past(o_nonce_req) && $past(i_nonce_valid));

endmodule

// BINDINGS
bind shk_top shk_top_cover u_top_cover (.*);
bind shk_node shk_node_cover u_node_cover (.*);
bind shk_mbc shk_mbc_cover u_mbc_cover (.*);
bind shk_mbc_tag shk_mbc_tag_cover u_mbc_tag_cover (.*);
bind shk_fbm shk_fbm_cover u_fbm_cover (.*);
bind shk_bira_fifo shk_fifo_cover u_fifo_cover (.*);
bind shk_rep shk_fuse_cover u_fuse_cover (.*);
bind shk_cfg shk_cfg_cover u_cfg_cover (.*);
bind shk_ist shk_ist_cover u_ist_cover (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .wait_done(cmd_r == CMD_WAIT_DONE),
    .lbist_r(lbist_r),
    .lbist_ready(lbist_ready),
    .wait_ready(wait_ready)
);
bind shk_ist shk_seg_ist_cover u_seg_ist_cover (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .lane0_valid(o_bus.valid),
    .lane1_valid(o_bus1.valid),
    .scan_drain(cmd_r == CMD_SCAN_CAPTURE && drain_r != '0),
    .latencies_differ(i_latency1 != '0 && i_latency1 != i_latency),
    .lane_refused(cmd_r == CMD_HEADER && head_valid && !head_error && opcode == OPCODE_PLAY
                  && !lane_allowed)
);
bind shk_pipe shk_seg_pipe_cover u_seg_pipe_cover (.*);
bind shk_ist_diag shk_ist_diag_cover u_diag_cover (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_valid),
    .i_enable(i_enable),
    .i_lock(i_lock),
    .o_written(o_written),
    .o_dropped(o_dropped),
    .o_overflow(o_overflow),
    .o_error(o_error),
    .entry_waits_result(diag_awvalid_r && grant_r && !owner_diag_r),
    .entry_waits_answer(!active_r && answer_wait_r)
);
bind shk_lbist shk_lbist_cover u_lbist_cover (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .cfg(cfg),
    .own_r(own_r),
    .i_node_blocked(i_node_blocked),
    .i_sig_sel(i_sig_sel),
    .start(start),
    .start_refuse(start_refuse),
    .run_complete(run_complete),
    .phase_request(phase_request),
    .phase_wait(phase_wait),
    .all_low(all_low),
    .timeout(timeout),
    .load_next(load_next),
    .request_raise(request_raise),
    .overrun_end(overrun_end)
);
bind shk_sched shk_sched_cover u_sched_cover (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .cfg(cfg),
    .arrive(arrive),
    .waiting_r(waiting_r),
    .running_r(running_r),
    .head(head),
    .weight(weight),
    .total(total),
    .fits(fits),
    .grant(grant),
    .i_release(i_release),
    .i_refuse(i_refuse),
    .cancel(cancel),
    .cancel_hit(cancel_hit)
);
bind shk_auth shk_auth_cover u_auth_cover (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_auth_enable(i_auth_enable),
    .i_scan(i_scan),
    .i_apb_relock(i_apb_relock),
    .i_nonce_valid(i_nonce_valid),
    .o_nonce_req(o_nonce_req),
    .command(command),
    .state_r(state_r),
    .failures_r(failures_r),
    .ready_r(ready_r),
    .encrypting(u_present.active),
    .take(take),
    .verify(verify),
    .relock(relock),
    .success(success)
);
// The winner is taken from the engine's choice of solution, which no port shows.
bind shk_bira_engine shk_engine_cover u_engine_cover (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .o_status(o_status),
    .repaired_shown(solution_shown && status_r[slot_r] == REPAIR_REPAIRED),
    .best(best)
);
