// March controller for the eight collars of one controller, with its record arbiter.
module shk_mbc
  import shk_pkg::*;
#(
  parameter int unsigned CTRL = 0,
  parameter mem_table_t MEM_TABLE = MEM_TABLE_DEFAULT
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

  // collar settings and results
  input  logic [MEMS_PER_CTRL-1:0] i_col_enable,
  input  logic [MEMS_PER_CTRL-1:0][GROUP_W-1:0] i_col_group,
  input  logic [MEMS_PER_CTRL-1:0] i_col_fail,

  // operation bus and hold
  output mem_op_t o_op,
  input  logic [MEMS_PER_CTRL-1:0] i_col_hold,
  output logic o_hold,

  // fault records
  input  logic [MEMS_PER_CTRL-1:0] i_rec_valid,
  input  fail_read_t [MEMS_PER_CTRL-1:0] i_rec,
  output logic [MEMS_PER_CTRL-1:0] o_rec_take,
  output record_t o_record,  // record of the last cycle's push
  output logic o_record_valid,  // push, with the record one cycle later
  input  logic i_record_ready,

  // run control
  input  logic i_start_block,
  output logic o_run_start,  // accepted start, one cycle
  output logic o_busy,
  output logic o_done,
  output logic [MEMS_PER_CTRL-1:0] o_fail,
  output logic o_refused,
  output logic o_pausing,

  // fail-bitmap upload
  input  logic [MEMS_PER_CTRL-1:0] i_col_latency2,
  input  logic i_entry_room,
  input  logic i_entry_busy,  // an entry of this controller has not left yet
  output fbm_entry_t o_entry,
  output logic o_entry_valid,

  // power-budgeted scheduler
  input  logic i_sched_enable,
  output logic [MEMS_PER_CTRL-1:0] o_sched_members,  // collars of the group checked or requested
  input  logic i_sched_over,  // the members weigh more than the budget
  output logic o_sched_start,  // a start acts on the idle controller
  output logic o_sched_refuse,  // refused for its weight
  output logic o_sched_request,
  input  logic i_sched_grant,
  output logic o_sched_release  // the cycle after the group's last access
);

  // GEOMETRY
  localparam int unsigned FIRST = CTRL * MEMS_PER_CTRL;
  localparam int unsigned COL_BITS = int'(MEM_TABLE[FIRST].col_bits);
  localparam int unsigned RB_W = $bits(MEM_TABLE[FIRST].row_bits);

  function automatic int unsigned max_row_bits();
    int unsigned result = 0;
    for (int j = 0; j < MEMS_PER_CTRL; j++) begin
      if (int'(MEM_TABLE[FIRST+j].row_bits) > result) begin
        result = int'(MEM_TABLE[FIRST+j].row_bits);
      end
    end
    return result;
  endfunction

  function automatic int unsigned max_width();
    int unsigned result = 0;
    for (int j = 0; j < MEMS_PER_CTRL; j++) begin
      if (int'(MEM_TABLE[FIRST+j].width) > result) begin
        result = int'(MEM_TABLE[FIRST+j].width);
      end
    end
    return result;
  endfunction

  localparam int unsigned INDEX_W = max_row_bits() + COL_BITS;
  localparam int unsigned DATA_W = max_width();
  localparam logic [INDEX_W-1:0] COL_MASK = INDEX_W'((1 << COL_BITS) - 1);
  localparam logic [INDEX_W-1:0] ALL_ONES = '1;
  localparam int unsigned ELEMENT_INDEX_W = $clog2(NUM_ELEMENTS);
  localparam int unsigned GROUPS = 1 << GROUP_W;
  localparam int unsigned OP_INDEX_W = $clog2(OPS_PER_ELEMENT);
  localparam logic [OP_INDEX_W-1:0] OP_INDEX_MAX = OP_INDEX_W'(OPS_PER_ELEMENT - 1);
  localparam logic [NUM_ELEMENTS-1:0] ELEMENTS_ALL = '1;

  // Records can still arrive a few cycles after the last access (read latency 2,
  // then the collar's record register), so the run ends only after
  // this many cycles without an operation, a hold, a pending record or a record
  // on its way into the FIFO.
  localparam int unsigned QUIET_CYCLES = 4;
  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);

  // CONFIGURATION AND STATUS LAYOUT
  typedef struct packed {
    logic [MEM_ADDR_W-1:0] xor_mask;
    logic fast_row;
    logic [1:0] background;
    logic [ELEMENT_INDEX_W-1:0] last;
    logic [NUM_ELEMENTS-1:0][ELEMENT_W-1:0] microcode;
  } ctrl_cfg_t;

  typedef struct packed {
    logic pausing;
    logic refused;
    logic [GROUP_W-1:0] group;
    logic [MEMS_PER_CTRL-1:0] fail;
    logic done;
    logic busy;
    logic start;
  } ctrl_status_t;

  localparam ctrl_cfg_t CFG_RESET = '{
    xor_mask: '0,
    fast_row: 1'b0,
    background: BG_SOLID,
    last: MARCH_C_MINUS_LAST,
    microcode: MARCH_C_MINUS
  };
  localparam ctrl_status_t STATUS_COMMANDS = '{start: 1'b1, default: '0};

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SELECT,
    ST_SETUP,
    ST_RUN,
    ST_DRAIN
  } state_e;

  // SEGMENT WIRING
  logic [CTRL_CFG_W-1:0] cfg_value;
  ctrl_cfg_t cfg;
  ctrl_status_t status;
  // verilator lint_off UNUSEDSIGNAL
  logic [CTRL_STATUS_W-1:0] command;  // only start is a command
  // verilator lint_on UNUSEDSIGNAL
  logic start;

  // RUN STATE
  state_e state_r;
  logic busy_r;
  logic done_r;
  logic refused_r;
  logic [MEMS_PER_CTRL-1:0] fail_r;
  logic issued_r;  // an operation of this run has reached the bus
  logic [GROUP_W-1:0] group_r;
  logic group_valid_r;  // group_r names a group of this run
  logic [RB_W-1:0] row_bits_r;
  logic [QUIET_W-1:0] quiet_r;
  logic record_pending;  // taken, not yet written into the FIFO
  fbm_tag_t [MEMS_PER_CTRL-1:0] rec_tag;

  // SEQUENCE STATE
  logic [ELEMENT_INDEX_W-1:0] element_r;
  logic [OP_INDEX_W-1:0] op_index_r;
  logic [INDEX_W-1:0] index_r;

  // OPERATION REGISTER
  logic op_valid_r;
  logic op_write_r;
  logic op_polarity_r;
  logic [INDEX_W-1:0] op_addr_r;

  // NEXT-STATE SIGNALS
  logic advance;
  logic stepping;  // sequence state takes its step
  logic step_free;  // it steps whatever hold is
  state_e step_state;
  logic [GROUP_W-1:0] step_group;
  logic step_group_valid;
  logic [RB_W-1:0] step_row_bits;
  logic [ELEMENT_INDEX_W-1:0] step_element;
  logic [OP_INDEX_W-1:0] step_op_index;
  logic [INDEX_W-1:0] step_index;
  logic [GROUPS-1:0] groups_present;
  logic [GROUPS-1:0] groups_left;
  logic [GROUPS-1:0] groups_first;
  logic [GROUP_W-1:0] next_group;
  logic [RB_W-1:0] next_row_bits;
  logic [INDEX_W-1:0] row_mask;
  logic [INDEX_W-1:0] index_mask;
  element_t element;
  logic next_down;  // order of the following element
  logic [2*(1<<OP_INDEX_W)-1:0] element_ops;  // padded to a power of two
  logic [1:0] op_code;
  logic op_last;
  logic index_last;
  logic element_last;
  logic [INDEX_W-1:0] index_step;
  logic [INDEX_W-1:0] address;
  logic quiet;
  logic op_load;

  // PAUSES AND ACCESS ELEMENTS
  element_t [NUM_ELEMENTS-1:0] elements;
  // verilator lint_off UNUSEDSIGNAL
  pause_element_t pause;  // only mantissa and exponent are read
  // verilator lint_on UNUSEDSIGNAL
  logic pause_element;  // the sequence stands on a pause element
  logic pause_count;  // the pause counts this cycle
  logic pause_end;
  logic [INDEX_W-1:0] pause_index;
  logic lead_pause;  // the microcode begins with a pause
  logic count_down;
  logic [NUM_ELEMENTS-1:0] up_to_last;
  logic [NUM_ELEMENTS-1:0] access_in_run;
  logic [NUM_ELEMENTS-1:0] access_from;  // an access element from e to last
  logic access_any;
  logic access_ahead;  // an access element from the current one to last

  // START CHECK AND GRANT
  logic start_taken;  // a start acts on the idle controller
  logic accept;
  logic check_r;
  logic [GROUP_W-1:0] check_group_r;
  logic check_over_r;  // a group checked so far weighs too much
  logic check_last;
  logic check_over;
  logic start_blocked;
  logic grant_r;  // granted while hold kept the controller in setup
  logic granted;
  logic release_r;

  // CONFIGURATION SEGMENT
  shk_cfg_seg #(
    .WIDTH(CTRL_CFG_W),
    .RESET(CFG_RESET),
    .RO_MASK('0)
  ) u_cfg (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_scan_ctl(i_scan_ctl),
    .i_sel(i_cfg_sel),
    .i_si(i_cfg_si),
    .o_so(o_cfg_so),
    .i_ro_value('0),
    .o_value(cfg_value),
    // verilator lint_off PINCONNECTEMPTY
    .o_written()
    // verilator lint_on PINCONNECTEMPTY
  );

  assign cfg = ctrl_cfg_t'(cfg_value);

  // STATUS SEGMENT
  // The start check counts as busy, as on the ports.
  assign status = '{
    pausing: o_pausing,
    refused: refused_r,
    group: group_r,
    fail: fail_r,
    done: o_done,
    busy: o_busy,
    start: 1'b0
  };

  shk_cfg_status #(
    .WIDTH(CTRL_STATUS_W),
    .CMD_MASK(STATUS_COMMANDS)
  ) u_status (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_scan_ctl(i_scan_ctl),
    .i_sel(i_status_sel),
    .i_si(i_status_si),
    .o_so(o_status_so),
    .i_value(status),
    // verilator lint_off PINCONNECTEMPTY
    .o_captured(),
    // verilator lint_on PINCONNECTEMPTY
    .o_command(command)
  );

  assign start = command[0];

  // RECORD ARBITER
  shk_mbc_arb #(
    .WIDTH(DATA_W)
  ) u_arb (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_rec_valid(i_rec_valid),
    .i_rec(i_rec),
    .o_rec_take(o_rec_take),
    .o_record(o_record),
    .o_record_valid(o_record_valid),
    .o_record_pending(record_pending),
    .i_record_ready(i_record_ready),
    .i_room(i_entry_room),
    .i_rec_tag(rec_tag),
    .o_entry(o_entry)
  );

  assign o_entry_valid = record_pending;

  // HOLD
  // Everything that moves the operation sequence stalls while hold is high, so
  // the operation on the bus repeats exactly in the next cycle.
  assign o_hold = |i_col_hold;
  assign advance = !o_hold;

  // GROUP SELECTION
  always_comb begin
    groups_present = '0;
    for (int j = 0; j < MEMS_PER_CTRL; j++) begin
      if (i_col_enable[j]) begin
        groups_present[i_col_group[j]] = 1'b1;
      end
    end

    groups_left = groups_present;
    if (group_valid_r) begin
      groups_left = groups_present & ~((GROUPS'(2) << group_r) - 1'b1);
    end
    groups_first = groups_left & (~groups_left + 1'b1);

    next_group = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (groups_first[g]) begin
        next_group = next_group | GROUP_W'(g);
      end
    end
  end

  // GROUP DEPTH
  always_comb begin
    next_row_bits = '0;
    for (int j = 0; j < MEMS_PER_CTRL; j++) begin
      if (i_col_enable[j] && (i_col_group[j] == group_r) &&
          (MEM_TABLE[FIRST+j].row_bits > next_row_bits)) begin
        next_row_bits = MEM_TABLE[FIRST+j].row_bits;
      end
    end
  end

  assign row_mask = ~(ALL_ONES << row_bits_r);
  assign index_mask = (row_mask << COL_BITS) | COL_MASK;

  // ELEMENT DECODE
  always_comb begin
    element = element_t'(cfg.microcode[element_r]);
    next_down = cfg.microcode[element_r+1'b1][0];
    element_ops = '0;
    element_ops[2*OPS_PER_ELEMENT-1:0] = {
      element.op5, element.op4, element.op3, element.op2, element.op1, element.op0
    };
    op_code = element_ops[2*op_index_r+:2];
    pause = pause_element_t'(cfg.microcode[element_r]);
    pause_element = (state_r == ST_RUN) && (element.count == '0);
    count_down = element.down && (element.count != '0);

    // The reserved counts run as one operation (0) and six operations (7).
    op_last = (op_index_r == OP_INDEX_MAX) || ((OP_INDEX_W'(1) + op_index_r) >= element.count);
    index_last = element.down ? (index_r == '0) : (index_r == index_mask);
    element_last = (element_r == cfg.last);
    index_step = count_down ? (index_r - 1'b1) : (index_r + 1'b1);
  end

  // ACCESS ELEMENTS
  // A start whose microcode has no access element up to last is refused, and a group's last
  // access is the one before the pauses that remain up to last.
  assign elements = cfg.microcode;

  assign up_to_last = ELEMENTS_ALL >> (ELEMENT_INDEX_W'(NUM_ELEMENTS - 1) - cfg.last);

  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_access
    assign access_in_run[e] = (elements[e].count != '0) && up_to_last[e];
  end

  assign access_from = access_in_run | {1'b0, access_from[NUM_ELEMENTS-1:1]};
  assign access_any = access_from[0];
  assign access_ahead = access_from[element_r];

  assign lead_pause = (elements[0].count == '0);

  // PAUSE
  // Hold never stops a pause. Only its first cycle waits for the operation before it to issue.
  assign pause_count = pause_element && (advance || !op_valid_r);

  shk_mbc_pause #(
    .LOW_W(INDEX_W)
  ) u_pause (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_on_pause(pause_element),
    .i_count(pause_count),
    .i_mantissa(pause.mantissa),
    .i_exponent(pause.exponent),
    .i_low(index_r),
    .i_low_up(index_step),
    .o_low_next(pause_index),
    .o_end(pause_end),
    .o_pausing(o_pausing)
  );

  // ADDRESS MAPPING
  always_comb begin
    address = index_r;
    if (cfg.fast_row) begin
      address = ((index_r & row_mask) << COL_BITS) | ((index_r >> row_bits_r) & COL_MASK);
    end
    address = address ^ (cfg.xor_mask[INDEX_W-1:0] & index_mask);
  end

  // SEQUENCE STEP
  // The sequence state once the operation on the bus has issued. Hold comes through the record
  // arbiter, and in a collar with latency2 set from the compare, so it only chooses between
  // this step and the current state.
  always_comb begin
    step_state = state_r;
    step_group = group_r;
    step_group_valid = group_valid_r;
    step_row_bits = row_bits_r;
    step_element = element_r;
    step_op_index = op_index_r;
    step_index = index_r;

    unique case (state_r)
      ST_IDLE: begin
        if (accept) begin
          step_state = ST_SELECT;
          step_group_valid = 1'b0;
        end
      end

      ST_SELECT: begin
        if (|groups_left) begin
          step_state = ST_SETUP;
          step_group = next_group;
          step_group_valid = 1'b1;
        end else begin
          step_state = ST_DRAIN;
        end
      end

      ST_SETUP: begin
        step_state = granted ? ST_RUN : ST_SETUP;
        step_row_bits = next_row_bits;
        step_element = '0;
        step_op_index = '0;
        step_index = cfg.microcode[0][0] ? ~(ALL_ONES << (int'(next_row_bits) + COL_BITS)) : '0;
      end

      ST_RUN: begin
        if (pause_element && !pause_end) begin
          step_index = pause_index;
        end else if (!pause_element && !op_last) begin
          step_op_index = op_index_r + 1'b1;
        end else if (!pause_element && !index_last) begin
          step_op_index = '0;
          step_index = index_step;
        end else if (!element_last) begin
          step_op_index = '0;
          step_element = element_r + 1'b1;
          step_index = next_down ? index_mask : '0;
        end else begin
          step_state = ST_SELECT;
        end
      end

      ST_DRAIN: begin
        if (quiet && (quiet_r == QUIET_W'(QUIET_CYCLES - 1))) begin
          step_state = ST_IDLE;
        end
      end

      default: begin
        step_state = ST_IDLE;
      end
    endcase
  end

  // Selection with no operation on the bus, a leading pause and a counting pause step under
  // hold, because nothing waits to issue. Hold enters last, for the reason above.
  assign step_free = !(state_r inside {ST_SELECT, ST_SETUP, ST_RUN}) ||
      ((state_r == ST_SELECT) && !op_valid_r) || ((state_r == ST_SETUP) && lead_pause) ||
      (pause_element && !op_valid_r);
  assign stepping = advance || step_free;

  // SEQUENCE STATE
  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      group_r <= '0;
      group_valid_r <= 1'b0;
      row_bits_r <= '0;
      element_r <= '0;
      op_index_r <= '0;
      index_r <= '0;
    end else if (stepping) begin
      state_r <= step_state;
      group_r <= step_group;
      group_valid_r <= step_group_valid;
      row_bits_r <= step_row_bits;
      element_r <= step_element;
      op_index_r <= step_op_index;
      index_r <= step_index;
    end
  end

  // RUN STATUS
  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      done_r <= 1'b0;
      refused_r <= 1'b0;
      quiet_r <= '0;
    end else begin
      if (start_taken) begin
        refused_r <= start_blocked;
      end
      if (o_sched_refuse) begin
        refused_r <= 1'b1;
      end
      if (accept) begin
        busy_r <= 1'b1;
        done_r <= 1'b0;
      end

      if (state_r == ST_DRAIN) begin
        if (!quiet) begin
          quiet_r <= '0;
        end else if (quiet_r == QUIET_W'(QUIET_CYCLES - 1)) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
          quiet_r <= '0;
        end else begin
          quiet_r <= quiet_r + 1'b1;
        end
      end
    end
  end

  assign quiet = !op_valid_r && !o_hold && !(|i_rec_valid) && !record_pending && !i_entry_busy;

  // OPERATION REGISTER
  // The register keeps its address while a pause counts, so the macro inputs stay still.
  assign op_load = advance && !(pause_element && !op_valid_r);

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
      op_write_r <= 1'b0;
      op_polarity_r <= 1'b0;
      op_addr_r <= '0;
    end else if (op_load) begin
      op_valid_r <= (state_r == ST_RUN) && !pause_element;
      op_write_r <= op_code[0];
      op_polarity_r <= op_code[1];
      op_addr_r <= address;
    end
  end

  assign o_op = '{
    busy: busy_r,
    valid: op_valid_r,
    write: op_write_r,
    polarity: op_polarity_r,
    group: group_r,
    background: cfg.background,
    addr: MEM_ADDR_W'(op_addr_r)
  };

  // READ TAGS
  // Each failing read's element, operation and column follow it to the take.
  fbm_tag_t bus_tag;
  logic issue_read;
  logic [ELEMENT_INDEX_W-1:0] op_element_r;
  logic [OP_INDEX_W-1:0] op_op_index_r;

  always_ff @(posedge clk) begin
    if (op_load) begin
      op_element_r <= element_r;
      op_op_index_r <= op_index_r;
    end
  end

  assign bus_tag.element = FBM_ELEMENT_W'(op_element_r);
  assign bus_tag.op_index = FBM_OP_W'(op_op_index_r);
  if (COL_BITS > 0) begin : g_tag_column
    assign bus_tag.column = COL_W'(op_addr_r[COL_BITS-1:0]);
  end else begin : g_tag_no_column
    assign bus_tag.column = '0;
  end

  assign issue_read = op_valid_r & ~op_write_r & ~o_hold;

  shk_mbc_tag #(
    .CTRL(CTRL),
    .MEM_TABLE(MEM_TABLE)
  ) u_tag (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_issue_read(issue_read),
    .i_bus_tag(bus_tag),
    .i_col_latency2(i_col_latency2),
    .i_rec_valid(i_rec_valid),
    .i_rec_take(o_rec_take),
    .o_rec_tag(rec_tag)
  );

  // FAIL STATUS
  // A collar's own fail may still show the previous run for a cycle or two
  // after the start, so it is sampled only once this run has issued.
  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      fail_r <= '0;
      issued_r <= 1'b0;
    end else if (state_r == ST_IDLE) begin
      if (accept) begin
        fail_r <= '0;
        issued_r <= 1'b0;
      end
    end else begin
      fail_r <= fail_r | o_rec_take | (i_col_fail & {MEMS_PER_CTRL{issued_r}});
      issued_r <= issued_r | op_valid_r;
    end
  end

  // START CHECK
  // With the scheduler on, an accepted start first checks one group number a cycle against the
  // budget while the controller stays idle, so a refusal leaves the run state as it was.
  assign start_taken = (state_r == ST_IDLE) && !check_r && start;
  assign start_blocked = i_start_block || !access_any;
  assign check_last = check_r && (check_group_r == GROUP_W'(GROUPS - 1));
  assign check_over = check_over_r || i_sched_over;
  assign accept = (start_taken && !start_blocked && !i_sched_enable) || (check_last && !check_over);

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      check_r <= 1'b0;
      check_group_r <= '0;
      check_over_r <= 1'b0;
    end else if (check_r) begin
      check_r <= !check_last;
      check_group_r <= check_group_r + 1'b1;
      check_over_r <= check_over && !check_last;
    end else if (start_taken && !start_blocked && i_sched_enable) begin
      check_r <= 1'b1;
    end
  end

  always_comb begin
    for (int j = 0; j < MEMS_PER_CTRL; j++) begin
      o_sched_members[j] = i_col_enable[j] &&
          (i_col_group[j] == (check_r ? check_group_r : group_r));
    end
  end

  // GRANT AND RELEASE
  // A grant that comes while hold keeps the controller in setup is kept until it steps. The
  // weight goes back at the group's last access, ahead of any pauses that end the microcode.
  assign granted = i_sched_grant || grant_r;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      grant_r <= 1'b0;
      release_r <= 1'b0;
    end else begin
      grant_r <= (state_r == ST_SETUP) && granted && !stepping;
      release_r <= op_valid_r && advance &&
          ((state_r == ST_SELECT) || ((state_r == ST_RUN) && !access_ahead));
    end
  end

  assign o_sched_start = start_taken;
  assign o_sched_refuse = check_last && check_over;
  assign o_sched_request = (state_r == ST_SETUP) && !grant_r;
  assign o_sched_release = release_r;

  assign o_busy = busy_r | check_r;
  assign o_done = done_r & ~check_r;
  assign o_fail = fail_r;
  assign o_refused = refused_r;
  assign o_run_start = accept;

  // ASSERTIONS
  a_op_stable_on_hold : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && (o_hold && o_op.valid) |=> (o_op == $past(o_op)));

  a_busy_before_op : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) && o_op.valid |-> (o_op.busy && $past(o_op.busy) && $past(o_op.busy, 2)));

  a_addr_in_group : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_op.valid |-> ((op_addr_r & ~index_mask) == '0));

  a_busy_not_done : assert property (@(posedge clk) disable iff (!i_rst_n)
    !(o_busy && o_done));

  a_record_taken : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_record_valid |-> (|o_rec_take && i_record_ready));

  a_record_slot : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_record_valid |=> ($past(o_rec_take) == (MEMS_PER_CTRL'(1) << o_record.slot)));

  a_record_before_done : assert property (@(posedge clk) disable iff (!i_rst_n)
    (o_record_valid || record_pending) |-> o_busy);

  a_idle_quiet : assert property (@(posedge clk) disable iff (!i_rst_n)
    !o_busy |-> !o_op.valid);

  a_state_known : assert property (@(posedge clk) disable iff (!i_rst_n)
    state_r inside {ST_IDLE, ST_SELECT, ST_SETUP, ST_RUN, ST_DRAIN});

  a_check_idle : assert property (@(posedge clk) disable iff (!i_rst_n)
    check_r |-> (state_r == ST_IDLE) && !busy_r && !o_op.valid);

  a_request_held : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_sched_request && !i_sched_grant |=> o_sched_request);

  a_run_granted : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) && (state_r == ST_RUN) && $past(state_r == ST_SETUP) |-> $past(granted));

  a_release_after_run : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) && o_sched_release |-> $past(o_op.valid && !o_hold) &&
        (($past(state_r == ST_SELECT) && (state_r inside {ST_SETUP, ST_DRAIN})) ||
         ($past(pause_element) && pause_element)));

  a_no_op_in_pause : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_pausing |-> !o_op.valid);

  a_pause_index_up : assert property (@(posedge clk) disable iff (!i_rst_n)
    pause_count |-> (index_step == index_r + 1'b1));

  a_pause_index_loaded : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && pause_count && !pause_end |=> (index_r == $past(pause_index)));

  a_pause_holds_element : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && pause_count && !pause_end
    |=> (state_r == ST_RUN) && (element_r == $past(element_r)));

  a_pause_leaves_on_end : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && pause_count && pause_end
    |=> (state_r == ST_SELECT) || (element_r == $past(element_r) + 1'b1));

endmodule
