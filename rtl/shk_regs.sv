// APB4 registers for the sequencer, interrupts and the status of every unit.
module shk_regs
  import shk_pkg::*;
#(
  parameter bit IST_EN = 1'b1,
  parameter bit BIRA_EN = 1'b1,
  parameter bit COMPARE_EN = 1'b1,
  parameter bit LBIST_EN = 1'b1,
  parameter bit AUTH_EN = 1'b1,
  parameter bit FBM_EN = 1'b1,
  parameter bit SCHED_EN = 1'b1,
  parameter int unsigned BUS_SEGMENTS = 2
) (
  input  logic clk,
  input  logic i_rst_n,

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
  output logic o_irq,

  // build
  input  logic [LATENCY_W-1:0] i_latency,

  // sequencer
  output logic o_ist_start,  // one cycle
  output logic o_ist_lock,
  output logic [AXI_ADDR_W-1:0] o_ist_prog_addr,
  output logic [AXI_ADDR_W-1:0] o_ist_result_addr,
  input  logic i_ist_busy,
  input  logic i_ist_done,
  input  logic [IST_ERROR_W-1:0] i_ist_error,
  input  logic i_ist_done_set,

  // controllers
  input  logic [NUM_CTRLS-1:0] i_ctrl_busy,
  input  logic [NUM_CTRLS-1:0] i_ctrl_run_start,  // accepted start, one cycle
  input  logic [NUM_CTRLS-1:0] i_ctrl_done,
  input  logic [NUM_CTRLS-1:0][MEMS_PER_CTRL-1:0] i_ctrl_fail,
  input  logic [NUM_CTRLS-1:0] i_ctrl_refused,
  input  logic [NUM_CTRLS-1:0] i_ctrl_pausing,
  input  logic [NUM_CTRLS-1:0] i_analysis_busy,

  // fuse manager
  input  fuse_status_t i_fuse_status,
  input  logic [NUM_MEMS-1:0] i_unfused,
  input  logic i_fuse_done_set,
  output logic o_fuse_apply,  // one cycle
  output logic o_fuse_program,  // one cycle

  // nodes
  input  logic [NUM_NODES-1:0] i_node_fail,
  input  logic [NUM_NODES-1:0] i_node_overrun,
  input  logic [NUM_NODES-1:0] i_node_framing,
  input  logic [NUM_NODES-1:0] i_node_split,

  // analysis results
  input  logic [NUM_MEMS-1:0][1:0] i_repair_status,
  input  logic [NUM_MEMS-1:0] i_repair_changed,

  // fail logs
  input  record_t [NUM_CTRLS-1:0] i_log_head,
  input  logic [NUM_CTRLS-1:0] i_log_head_valid,
  input  logic [NUM_CTRLS-1:0][3:0] i_log_count,
  output logic [NUM_CTRLS-1:0] o_log_pop,  // one cycle

  // logic BIST
  input  lbist_status_t i_lbist_status,
  input  logic i_lbist_done_set,

  // test-access lock
  input  auth_status_t i_auth_status,
  output logic o_auth_relock,  // one cycle

  // diagnosis writer
  output logic o_fbm_enable,
  output logic [AXI_ADDR_W-1:FBM_BASE_LSB] o_fbm_base,
  output logic [FBM_COUNT_W-1:0] o_fbm_size,
  output logic [FBM_COUNT_W-1:0] o_fbm_written,
  input  logic i_fbm_entry_written,  // one cycle
  input  logic i_fbm_entry_dropped,  // one cycle
  input  logic i_fbm_overflow,  // one cycle
  input  logic i_fbm_error,  // one cycle
  input  logic i_fbm_busy,
  input  logic i_fbm_empty,

  // power-budgeted scheduler
  input  sched_status_t i_sched_status,
  output logic o_sched_cancel,  // one cycle

  // bus segments
  input  logic [LATENCY_W-1:0] i_latency1
);

  // REGISTER MAP
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_IST_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_IST_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_IST_PROG_ADDR = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IST_RESULT_ADDR = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_FUSE_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_FUSE_CMD = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_UNFUSED = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_BIST_STATUS = 12'h030;  // + 4c
  localparam logic [APB_ADDR_W-1:0] ADDR_NODE_STATUS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_LBIST_STATUS = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_AUTH_STATUS = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_AUTH_CTRL = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_FBM_CTRL = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_FBM_BASE = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_FBM_SIZE = 12'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_FBM_WRITTEN = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] ADDR_FBM_DROPPED = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_FBM_STATUS = 12'h064;

  localparam logic [APB_ADDR_W-1:0] ADDR_SCHED_STATUS = 12'h068;
  localparam logic [APB_ADDR_W-1:0] ADDR_SCHED_CTRL = 12'h06C;

  localparam logic [APB_ADDR_W-1:0] ADDR_REPAIR_STATUS = 12'h080;  // + 4m
  localparam logic [APB_ADDR_W-1:0] ADDR_FAILLOG = 12'h100;  // head + 8c, pop + 8c + 4

  localparam int unsigned WORD_BYTES = APB_DATA_W / 8;
  localparam int unsigned FAILLOG_STRIDE = 2 * WORD_BYTES;
  localparam int unsigned CTRL_INDEX_W = $clog2(NUM_CTRLS);
  localparam int unsigned MEM_INDEX_W = $clog2(NUM_MEMS);
  localparam int unsigned ADDR_SHIFT = $clog2(WORD_BYTES);
  localparam int unsigned FAILLOG_SHIFT = $clog2(FAILLOG_STRIDE);
  localparam int unsigned CTRL_SLOTS = 1 << CTRL_INDEX_W;
  localparam int unsigned MEM_SLOTS = 1 << MEM_INDEX_W;

  localparam int unsigned IRQ_IST = 0;
  localparam int unsigned IRQ_BIST = 1;
  localparam int unsigned IRQ_FUSE = 2;
  localparam int unsigned IRQ_LBIST = 3;
  localparam int unsigned IRQ_W = 4;

  localparam logic [7:0] FUSE_KEY = 8'hA5;
  localparam int unsigned POP_BIT = 0;

  // REGISTER LAYOUTS
  typedef struct packed {
    logic [7:0] reserved_24;
    logic [LATENCY_W-1:0] latency1;
    logic [LATENCY_W-1:0] latency;
    logic segments;
    logic sched_en;
    logic fbm_en;
    logic auth_en;
    logic lbist_en;
    logic compare_en;
    logic bira_en;
    logic ist_en;
  } build_reg_t;

  typedef struct packed {
    logic [29:0] reserved_2;
    logic lock;
    logic start;
  } ist_ctrl_reg_t;

  typedef struct packed {
    logic [15:0] reserved_16;
    logic [IST_ERROR_W-1:0] error;
    logic [5:0] reserved_2;
    logic done;
    logic busy;
  } ist_status_reg_t;

  typedef struct packed {
    logic [4:0] reserved_27;
    logic [FUSE_POS_W-1:0] fuse_used;
    logic [6:0] reserved_9;
    logic [PROGRAM_ERROR_W-1:0] program_error;
    logic program_done;
    logic program_busy;
    logic apply_busy;
    logic load_error;
    logic load_done;
    logic load_busy;
  } fuse_status_reg_t;

  typedef struct packed {
    logic [7:0] key;
    logic [21:0] reserved_2;
    logic program_fuse;
    logic apply;
  } fuse_cmd_reg_t;

  typedef struct packed {
    logic [18:0] reserved_13;
    logic pausing;
    logic analysis_busy;
    logic refused;
    logic [MEMS_PER_CTRL-1:0] fail;
    logic done;
    logic busy;
  } bist_status_reg_t;

  typedef struct packed {
    logic [NUM_NODES-1:0] split;
    logic [NUM_NODES-1:0] framing;
    logic [NUM_NODES-1:0] overrun;
    logic [NUM_NODES-1:0] fail;
  } node_status_reg_t;

  typedef struct packed {
    logic [15:0] reserved_16;
    logic [NUM_NODES-1:0] overrun;
    logic [4:0] reserved_3;
    logic refused;
    logic done;
    logic busy;
  } lbist_status_reg_t;

  typedef struct packed {
    logic [26:0] reserved_5;
    auth_status_t status;
  } auth_status_reg_t;

  typedef struct packed {
    logic [30:0] reserved_1;
    logic relock;
  } auth_ctrl_reg_t;

  typedef struct packed {
    logic [30:0] reserved_1;
    logic enable;
  } fbm_ctrl_reg_t;

  typedef struct packed {
    logic [27:0] reserved_4;
    logic empty;
    logic busy;
    logic error;
    logic overflow;
  } fbm_status_reg_t;

  typedef struct packed {
    logic [3:0] reserved_28;
    logic [NUM_REQUESTERS-1:0] refused;
    logic [NUM_REQUESTERS-1:0] running;
    logic [NUM_REQUESTERS-1:0] waiting;
    logic [6:0] reserved_9;
    logic [BUDGET_W-1:0] total;
  } sched_status_reg_t;

  typedef struct packed {
    logic [30:0] reserved_1;
    logic cancel;
  } sched_ctrl_reg_t;

  typedef struct packed {
    logic [27:0] reserved_4;
    logic unfused;
    logic changed;
    logic [1:0] status;
  } repair_status_reg_t;

  typedef struct packed {
    logic [3:0] count;
    record_t head;
    logic valid;
  } faillog_head_reg_t;

  // ACCESS DECODE
  logic access;
  logic write;
  logic aligned;
  logic mapped;
  logic [APB_DATA_W-1:0] read_data;

  logic [APB_ADDR_W-1:0] bist_offset;
  logic [APB_ADDR_W-1:0] repair_offset;
  logic [APB_ADDR_W-1:0] faillog_offset;
  logic bist_hit;
  logic repair_hit;
  logic faillog_hit;
  logic [CTRL_INDEX_W-1:0] bist_index;
  logic [MEM_INDEX_W-1:0] repair_index;
  logic [CTRL_INDEX_W-1:0] faillog_index;
  logic faillog_pop_word;

  // The access phase always completes outside reset, so it is also the write strobe.
  assign access = i_apb_psel & i_apb_penable & i_rst_n;
  assign write = access & i_apb_pwrite & mapped;
  assign aligned = i_apb_paddr[ADDR_SHIFT-1:0] == '0;

  // An address below a base wraps to a large offset, so one compare bounds each array.
  assign bist_offset = i_apb_paddr - ADDR_BIST_STATUS;
  assign repair_offset = i_apb_paddr - ADDR_REPAIR_STATUS;
  assign faillog_offset = i_apb_paddr - ADDR_FAILLOG;
  assign bist_hit = aligned & (bist_offset < APB_ADDR_W'(NUM_CTRLS * WORD_BYTES));
  assign repair_hit = aligned & (repair_offset < APB_ADDR_W'(NUM_MEMS * WORD_BYTES));
  assign faillog_hit = aligned & (faillog_offset < APB_ADDR_W'(NUM_CTRLS * FAILLOG_STRIDE));
  assign bist_index = bist_offset[ADDR_SHIFT+:CTRL_INDEX_W];
  assign repair_index = repair_offset[ADDR_SHIFT+:MEM_INDEX_W];
  assign faillog_index = faillog_offset[FAILLOG_SHIFT+:CTRL_INDEX_W];
  assign faillog_pop_word = faillog_offset[ADDR_SHIFT];

  // CONTROL REGISTERS
  logic lock_r;
  logic start_r;
  logic [AXI_ADDR_W-1:ADDR_SHIFT] prog_addr_r;
  logic [AXI_ADDR_W-1:ADDR_SHIFT] result_addr_r;
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_enable_r;
  logic apply_r;
  logic program_r;
  logic [NUM_CTRLS-1:0] pop_r;
  logic [NUM_CTRLS-1:0] run_pending_r;
  logic relock_r;
  logic cancel_r;

  ist_ctrl_reg_t ctrl_write;
  fuse_cmd_reg_t fuse_write;
  auth_ctrl_reg_t auth_write;
  sched_ctrl_reg_t sched_write;
  logic write_ctrl;
  logic write_start;
  logic fuse_key_ok;
  logic [NUM_CTRLS-1:0] bist_end;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  ist_status_reg_t ist_status;

  assign ctrl_write = ist_ctrl_reg_t'(i_apb_pwdata);
  assign fuse_write = fuse_cmd_reg_t'(i_apb_pwdata);
  assign auth_write = auth_ctrl_reg_t'(i_apb_pwdata);
  assign sched_write = sched_ctrl_reg_t'(i_apb_pwdata);
  assign write_ctrl = write & (i_apb_paddr == ADDR_IST_CTRL);
  assign write_start = write_ctrl & ctrl_write.start;
  assign fuse_key_ok = write & (i_apb_paddr == ADDR_FUSE_CMD) & (fuse_write.key == FUSE_KEY);
  assign irq_clear = (write & (i_apb_paddr == ADDR_IRQ_STATUS)) ? i_apb_pwdata[IRQ_W-1:0] : '0;

  // A run ends in the first cycle in which the controller and its analysis are both idle.
  for (genvar c = 0; c < NUM_CTRLS; c++) begin : g_run_end
    assign bist_end[c] = run_pending_r[c] & ~i_ctrl_busy[c] & ~i_analysis_busy[c];
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      lock_r <= 1'b0;
      prog_addr_r <= '0;
      result_addr_r <= '0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      apply_r <= 1'b0;
      program_r <= 1'b0;
      pop_r <= '0;
      run_pending_r <= '0;
      relock_r <= 1'b0;
      cancel_r <= 1'b0;
    end else begin
      if (write_ctrl && ctrl_write.lock) begin
        lock_r <= 1'b1;
      end
      if (write && i_apb_paddr == ADDR_IST_PROG_ADDR) begin
        prog_addr_r <= i_apb_pwdata[AXI_ADDR_W-1:ADDR_SHIFT];
      end
      if (write && i_apb_paddr == ADDR_IST_RESULT_ADDR) begin
        result_addr_r <= i_apb_pwdata[AXI_ADDR_W-1:ADDR_SHIFT];
      end
      if (write && i_apb_paddr == ADDR_IRQ_ENABLE) begin
        irq_enable_r <= i_apb_pwdata[IRQ_W-1:0];
      end

      // A hardware set wins over a clear in the same cycle.
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;

      apply_r <= fuse_key_ok & fuse_write.apply;
      program_r <= fuse_key_ok & fuse_write.program_fuse;
      relock_r <= AUTH_EN & write & (i_apb_paddr == ADDR_AUTH_CTRL) & auth_write.relock;
      cancel_r <= SCHED_EN & write & (i_apb_paddr == ADDR_SCHED_CTRL) & sched_write.cancel;
      for (int c = 0; c < NUM_CTRLS; c++) begin
        pop_r[c] <= write & faillog_hit & faillog_pop_word & i_apb_pwdata[POP_BIT] &
          (faillog_index == CTRL_INDEX_W'(c));
      end

      // A start refused after the scheduler's start check was busy for a while, so only an
      // accepted start makes a run pending.
      run_pending_r <= (run_pending_r | i_ctrl_run_start) & ~bist_end;
    end
  end

  // SEQUENCER
  if (IST_EN) begin : g_ist
    always_ff @(posedge clk) begin
      if (!i_rst_n) begin
        start_r <= 1'b0;
      end else begin
        start_r <= write_start & ~i_ist_busy;
      end
    end

    assign ist_status = '{
        busy: i_ist_busy,
        done: i_ist_done,
        error: i_ist_error,
        default: '0
    };
    assign irq_set[IRQ_IST] = i_ist_done_set;
  end else begin : g_no_ist
    // Without the sequencer a start is refused here, as if it were locked.
    logic refused_r;
    logic unused_ist;

    always_ff @(posedge clk) begin
      if (!i_rst_n) begin
        refused_r <= 1'b0;
      end else if (write_start) begin
        refused_r <= 1'b1;
      end
    end

    assign start_r = 1'b0;
    assign ist_status = '{
        done: refused_r,
        error: refused_r ? IST_REFUSED : IST_OK,
        default: '0
    };
    assign irq_set[IRQ_IST] = write_start;
    assign unused_ist = ^{i_ist_busy, i_ist_done, i_ist_error, i_ist_done_set};
  end

  assign irq_set[IRQ_BIST] = |bist_end;
  assign irq_set[IRQ_FUSE] = i_fuse_done_set;
  assign irq_set[IRQ_LBIST] = LBIST_EN & i_lbist_done_set;

  assign o_ist_start = start_r;
  assign o_ist_lock = lock_r;
  assign o_ist_prog_addr = {prog_addr_r, ADDR_SHIFT'(0)};
  assign o_ist_result_addr = {result_addr_r, ADDR_SHIFT'(0)};
  assign o_fuse_apply = apply_r;
  assign o_fuse_program = program_r;
  assign o_log_pop = pop_r;
  assign o_auth_relock = relock_r;
  assign o_sched_cancel = cancel_r;
  assign o_irq = |(irq_status_r & irq_enable_r);

  // DIAGNOSIS WRITER
  // A new buffer clears the counts only while no entry is in flight, because the address of the
  // burst in flight follows the written count. An error response wins over an enable write.
  logic fbm_enable_r;
  logic [AXI_ADDR_W-1:FBM_BASE_LSB] fbm_base_r;
  logic [FBM_COUNT_W-1:0] fbm_size_r;
  logic [FBM_COUNT_W-1:0] fbm_written_r;
  logic [FBM_COUNT_W-1:0] fbm_dropped_r;
  logic fbm_overflow_r;
  logic fbm_error_r;

  fbm_ctrl_reg_t fbm_ctrl_write;
  logic fbm_write_ctrl;
  logic fbm_new_buffer;

  assign fbm_ctrl_write = fbm_ctrl_reg_t'(i_apb_pwdata);
  assign fbm_write_ctrl = write & (i_apb_paddr == ADDR_FBM_CTRL);
  assign fbm_new_buffer = fbm_write_ctrl & fbm_ctrl_write.enable & ~i_fbm_busy;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      fbm_enable_r <= 1'b0;
      fbm_base_r <= '0;
      fbm_size_r <= '0;
      fbm_written_r <= '0;
      fbm_dropped_r <= '0;
      fbm_overflow_r <= 1'b0;
      fbm_error_r <= 1'b0;
    end else begin
      if (i_fbm_error) begin
        fbm_enable_r <= 1'b0;
      end else if (fbm_write_ctrl) begin
        fbm_enable_r <= IST_EN & fbm_ctrl_write.enable;
      end

      if (write && i_apb_paddr == ADDR_FBM_BASE) begin
        fbm_base_r <= i_apb_pwdata[AXI_ADDR_W-1:FBM_BASE_LSB];
      end
      if (write && i_apb_paddr == ADDR_FBM_SIZE) begin
        fbm_size_r <= i_apb_pwdata[FBM_COUNT_W-1:0];
      end

      // An entry dropped in the cycle of a new buffer is counted in the new one, since the old
      // counts are gone.
      if (fbm_new_buffer) begin
        fbm_written_r <= '0;
        fbm_dropped_r <= FBM_COUNT_W'(i_fbm_entry_dropped);
        fbm_overflow_r <= i_fbm_overflow;
        fbm_error_r <= 1'b0;
      end else begin
        if (i_fbm_entry_written) begin
          fbm_written_r <= fbm_written_r + 1'b1;
        end
        if (i_fbm_entry_dropped && fbm_dropped_r != '1) begin
          fbm_dropped_r <= fbm_dropped_r + 1'b1;
        end
        fbm_overflow_r <= fbm_overflow_r | i_fbm_overflow;
        fbm_error_r <= fbm_error_r | i_fbm_error;
      end
    end
  end

  assign o_fbm_enable = fbm_enable_r;
  assign o_fbm_base = fbm_base_r;
  assign o_fbm_size = fbm_size_r;
  assign o_fbm_written = fbm_written_r;

  // READ VALUES
  build_reg_t build;
  fuse_status_reg_t fuse_status;
  node_status_reg_t node_status;
  lbist_status_reg_t lbist_status;
  auth_status_reg_t auth_status;
  fbm_status_reg_t fbm_status;
  sched_status_reg_t sched_status;
  // The arrays are padded to whole index ranges so that no read falls off the end.
  bist_status_reg_t [CTRL_SLOTS-1:0] bist_status;
  repair_status_reg_t [MEM_SLOTS-1:0] repair_status;
  faillog_head_reg_t [CTRL_SLOTS-1:0] faillog_head;

  assign build = '{
      ist_en: IST_EN,
      bira_en: BIRA_EN,
      compare_en: COMPARE_EN,
      lbist_en: LBIST_EN,
      auth_en: AUTH_EN,
      fbm_en: FBM_EN,
      sched_en: SCHED_EN,
      segments: (BUS_SEGMENTS == 2),
      latency: i_latency,
      latency1: i_latency1,
      default: '0
  };

  assign fuse_status = '{
      load_busy: i_fuse_status.load_busy,
      load_done: i_fuse_status.load_done,
      load_error: i_fuse_status.load_error,
      apply_busy: i_fuse_status.apply_busy,
      program_busy: i_fuse_status.program_busy,
      program_done: i_fuse_status.program_done,
      program_error: i_fuse_status.program_error,
      fuse_used: i_fuse_status.fuse_used,
      default: '0
  };

  assign node_status = '{
      fail: i_node_fail,
      overrun: i_node_overrun,
      framing: i_node_framing,
      split: i_node_split
  };

  // Both read 0 in a build without their unit.
  assign lbist_status = LBIST_EN ? '{
      busy: i_lbist_status.busy,
      done: i_lbist_status.done,
      refused: i_lbist_status.refused,
      overrun: i_lbist_status.overrun,
      default: '0
  } : '0;

  assign auth_status = AUTH_EN ? '{status: i_auth_status, default: '0} : '0;

  assign fbm_status = '{
      overflow: fbm_overflow_r,
      error: fbm_error_r,
      busy: i_fbm_busy,
      empty: i_fbm_empty,
      default: '0
  };
  assign sched_status = SCHED_EN ? '{
      total: i_sched_status.total,
      waiting: i_sched_status.waiting,
      running: i_sched_status.running,
      refused: i_sched_status.refused,
      default: '0
  } : '0;

  for (genvar c = 0; c < NUM_CTRLS; c++) begin : g_ctrl_words
    assign bist_status[c] = '{
        busy: i_ctrl_busy[c],
        done: i_ctrl_done[c],
        fail: i_ctrl_fail[c],
        refused: i_ctrl_refused[c],
        analysis_busy: i_analysis_busy[c],
        pausing: i_ctrl_pausing[c],
        default: '0
    };
    assign faillog_head[c] = '{
        valid: i_log_head_valid[c],
        head: i_log_head[c],
        count: i_log_count[c]
    };
  end

  for (genvar c = NUM_CTRLS; c < CTRL_SLOTS; c++) begin : g_ctrl_pad
    assign bist_status[c] = '0;
    assign faillog_head[c] = '0;
  end

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem_words
    assign repair_status[m] = '{
        status: BIRA_EN ? i_repair_status[m] : REPAIR_UNTESTED,
        changed: i_repair_changed[m],
        unfused: i_unfused[m],
        default: '0
      };
  end

  for (genvar m = NUM_MEMS; m < MEM_SLOTS; m++) begin : g_mem_pad
    assign repair_status[m] = '0;
  end

  // READ MUX
  always_comb begin
    read_data = '0;
    mapped = 1'b1;
    if (bist_hit) begin
      read_data = bist_status[bist_index];
    end else if (repair_hit) begin
      read_data = repair_status[repair_index];
    end else if (faillog_hit) begin
      read_data = faillog_pop_word ? '0 : faillog_head[faillog_index];
    end else begin
      unique case (i_apb_paddr)
        ADDR_BUILD: read_data = build;
        ADDR_IST_CTRL: read_data = ist_ctrl_reg_t'{lock: lock_r, default: '0};
        ADDR_IST_STATUS: read_data = ist_status;
        ADDR_IST_PROG_ADDR: read_data = o_ist_prog_addr;
        ADDR_IST_RESULT_ADDR: read_data = o_ist_result_addr;
        ADDR_IRQ_STATUS: read_data = APB_DATA_W'(irq_status_r);
        ADDR_IRQ_ENABLE: read_data = APB_DATA_W'(irq_enable_r);
        ADDR_FUSE_STATUS: read_data = fuse_status;
        ADDR_FUSE_CMD: read_data = '0;
        ADDR_UNFUSED: read_data = APB_DATA_W'(i_unfused);
        ADDR_NODE_STATUS: read_data = node_status;
        ADDR_LBIST_STATUS: read_data = lbist_status;
        ADDR_AUTH_STATUS: read_data = auth_status;
        ADDR_AUTH_CTRL: read_data = '0;
        ADDR_FBM_CTRL: read_data = fbm_ctrl_reg_t'{enable: fbm_enable_r, default: '0};
        ADDR_FBM_BASE: read_data = {fbm_base_r, FBM_BASE_LSB'(0)};
        ADDR_FBM_SIZE: read_data = APB_DATA_W'(fbm_size_r);
        ADDR_FBM_WRITTEN: read_data = APB_DATA_W'(fbm_written_r);
        ADDR_FBM_DROPPED: read_data = APB_DATA_W'(fbm_dropped_r);
        ADDR_FBM_STATUS: read_data = fbm_status;
        ADDR_SCHED_STATUS: read_data = sched_status;
        ADDR_SCHED_CTRL: read_data = '0;
        default: mapped = 1'b0;
      endcase
    end
  end

  assign o_apb_prdata = read_data;
  assign o_apb_pready = i_rst_n;
  assign o_apb_pslverr = access & ~mapped;

  logic unused_inputs;
  assign unused_inputs = ^{i_apb_pstrb, i_apb_pprot, ctrl_write.reserved_2, fuse_write.reserved_2,
                           auth_write.reserved_1, i_lbist_status.loads,
                           fbm_ctrl_write.reserved_1, sched_write.reserved_1, i_sched_status.cancel};

  // ASSERTIONS
  a_access_after_setup : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) && (i_apb_psel && i_apb_penable) |-> $past(i_apb_psel) &&
      ($past(!i_apb_penable) || $past(!o_apb_pready)));

  a_setup_then_access : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && (i_apb_psel && !i_apb_penable) |=> (i_apb_psel && i_apb_penable));

  a_access_stable : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && (i_apb_psel && !i_apb_penable) |=> ($stable(i_apb_paddr) && $stable(i_apb_pwrite) &&
      (!i_apb_pwrite || $stable(i_apb_pwdata))));

  a_slverr_with_ready : assert property (@(posedge clk)
    o_apb_pslverr |-> (o_apb_pready && i_apb_psel && i_apb_penable));

  a_start_pulse : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_ist_start |=> !o_ist_start);

  a_start_idle : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) && o_ist_start |-> $past(!i_ist_busy));

  a_apply_pulse : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_fuse_apply |=> !o_fuse_apply);

  a_program_pulse : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_fuse_program |=> !o_fuse_program);

  a_cancel_pulse : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_sched_cancel |=> !o_sched_cancel);

  a_relock_pulse : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_auth_relock |=> !o_auth_relock);

  if (!AUTH_EN) begin : g_no_auth_check
    a_relock_built : assert property (@(posedge clk) disable iff (!i_rst_n)
      !o_auth_relock);
  end

  a_pop_pulse : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && (o_log_pop != '0) |=> (o_log_pop == '0));

  a_pop_single : assert property (@(posedge clk) disable iff (!i_rst_n)
    $onehot0(o_log_pop));

  a_lock_held : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_ist_lock |=> o_ist_lock);

  a_fbm_error_disables : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && i_fbm_error |=> !o_fbm_enable && fbm_error_r);

  a_fbm_counted_once : assert property (@(posedge clk) disable iff (!i_rst_n)
    !(i_fbm_entry_written && i_fbm_entry_dropped));

  a_fbm_new_buffer_idle : assert property (@(posedge clk) disable iff (!i_rst_n)
    fbm_new_buffer |-> !i_fbm_entry_written && !i_fbm_error);

  a_fbm_written_stable : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && i_fbm_busy && !i_fbm_entry_written |=> $stable(o_fbm_written));

  a_irq_set_wins : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && (irq_set != '0) |=> ((irq_status_r & $past(irq_set)) == $past(irq_set)));

endmodule
