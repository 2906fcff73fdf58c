// Repair chain access and fuse manager: power-on load, Apply and Program.
module shk_rep
  import shk_pkg::*;
#(
  parameter mem_table_t MEM_TABLE = MEM_TABLE_DEFAULT,
  parameter int unsigned MEMS = NUM_MEMS,  // memories on the chain, the first of the table
  parameter int unsigned FUSE_WORDS = OTP_WORDS
) (
  input  logic clk,
  input  logic i_rst_n,

  // setup network
  input  scan_ctl_t i_scan_ctl,
  input  logic i_loader_cfg_sel,
  input  logic i_loader_cfg_si,
  output logic o_loader_cfg_so,
  input  logic i_loader_status_sel,
  input  logic i_loader_status_si,
  output logic o_loader_status_so,
  input  logic i_chain_sel,  // the chain SIB is open
  input  logic i_chain_si,
  output logic o_chain_so,
  input  logic i_reload,  // the chain SIB was dropped, one cycle

  // collars
  output logic o_chain_shift,
  output logic o_chain_si,
  input  logic i_chain_so,
  input  repair_t [NUM_MEMS-1:0] i_shadow,  // current shadow registers
  output logic o_chain_busy,  // memories blocked, the chain may shift
  output logic o_load_hold,  // memories held until the load ends
  output logic o_loader_owns,  // locks the chain SIB closed

  // controllers and analysis
  input  logic [NUM_CTRLS-1:0] i_ctrl_busy,
  input  logic [NUM_CTRLS-1:0] i_analysis_busy,
  input  logic [NUM_MEMS-1:0] i_changed,
  output logic o_apply_active,
  output logic [SLOT_W-1:0] o_apply_slot,
  input  repair_t [NUM_CTRLS-1:0] i_solution,
  output logic [NUM_MEMS-1:0] o_clear_changed,

  // OTP
  output logic o_otp_req,
  output logic o_otp_we,
  output logic [OTP_ADDR_W-1:0] o_otp_addr,
  output logic [OTP_DATA_W-1:0] o_otp_wdata,
  input  logic i_otp_ready,
  input  logic i_otp_rvalid,
  input  logic [OTP_DATA_W-1:0] i_otp_rdata,

  // registers
  input  logic i_apb_apply,
  input  logic i_apb_program,
  output fuse_status_t o_fuse_status,
  output logic [NUM_MEMS-1:0] o_unfused,
  output logic o_fuse_done  // load, Apply or Program ended, one cycle
);

  localparam int unsigned MEM_W = $clog2(NUM_MEMS);
  localparam int unsigned MEM_SLOTS = 2 ** MEM_W;
  localparam int unsigned CTRL_SLOTS = 2 ** (MEM_W - SLOT_W);
  localparam int unsigned FIELD_W = 3;
  localparam int unsigned BIT_W = $clog2(ROW_W + 1);
  localparam int unsigned WORD_BIT_W = $clog2(OTP_DATA_W);
  localparam int unsigned TABLE_POS_W = FUSE_POS_W - 1;
  localparam logic [FUSE_POS_W-1:0] FUSE_END = FUSE_POS_W'(FUSE_WORDS * OTP_DATA_W);
  // Two bits a cycle halve the parser's logic and add about 220 cycles to the load at OTP
  // latency 8. Four also works, if the load needs the time.
  localparam int unsigned PARSE_STEP = 2;
  localparam int unsigned RECORD_HEAD = 6;  // start bit and index ahead of the enables
  localparam int unsigned ENABLE_BITS = 4;
  localparam int unsigned LEFT_W = 6;
  localparam int unsigned WAIT_W = MEM_W;
  // The wait clears the position table one entry a cycle, and outlasts the longest OTP read
  // latency (8), so a read taken before the reset has returned.
  localparam int unsigned SETTLE_CYCLES = NUM_MEMS;
  localparam int unsigned SOLUTION_WAIT = 2;
  localparam logic [LOADER_STATUS_W-1:0] STATUS_COMMANDS = LOADER_STATUS_W'(2'b11);

  typedef enum logic [2:0] {
    M_SETTLE,  // a read taken before the reset may still return
    M_PARSE,  // load pass 1
    M_CHAIN,  // load pass 2
    M_IDLE,
    M_APPLY,
    M_PROGRAM
  } mode_e;

  mode_e mode_r;
  logic [WAIT_W-1:0] wait_r;
  logic [FUSE_POS_W-1:0] ptr_r;
  logic [FUSE_POS_W-1:0] ptr_nxt;
  logic ptr_end;  // the whole fuse is parsed
  logic record_r;  // the memory in pass 2 has a record
  logic [LEFT_W-1:0] left_r;  // fuse bits the memory in pass 2 still needs
  logic [3:0] enables_r;
  logic [FUSE_POS_W-1:0] fuse_used_r;
  logic load_done_r;
  logic load_error_r;
  logic program_done_r;
  program_error_e program_error_r;
  logic [NUM_MEMS-1:0] unfused_r;
  logic fuse_done_r;
  logic fuse_done_set;

  // enables position of the newest good record of each memory, 0 for none
  logic [NUM_MEMS-1:0][TABLE_POS_W-1:0] table_pos_r;
  logic [MEM_SLOTS-1:0][TABLE_POS_W-1:0] table_read;

  logic load_busy;
  logic apply_busy;
  logic program_busy;

  // A reload restarts the load state as i_rst_n does, and keeps the Program status and the
  // segments.
  logic load_rst_n;

  assign load_rst_n = i_rst_n & ~i_reload;

  // SEGMENTS
  logic program_enable;
  logic [LOADER_STATUS_W-1:0] status_value;
  // verilator lint_off UNUSEDSIGNAL
  logic [LOADER_STATUS_W-1:0] status_command;  // command bits 1:0 only
  // verilator lint_on UNUSEDSIGNAL

  shk_cfg_seg #(
    .WIDTH(LOADER_CFG_W),
    .RESET('0),
    .RO_MASK('0)
  ) u_cfg_seg (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_scan_ctl(i_scan_ctl),
    .i_sel(i_loader_cfg_sel),
    .i_si(i_loader_cfg_si),
    .o_so(o_loader_cfg_so),
    .i_ro_value('0),
    .o_value(program_enable),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_written()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  shk_cfg_status #(
    .WIDTH(LOADER_STATUS_W),
    .CMD_MASK(STATUS_COMMANDS)
  ) u_status_seg (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_scan_ctl(i_scan_ctl),
    .i_sel(i_loader_status_sel),
    .i_si(i_loader_status_si),
    .o_so(o_loader_status_so),
    .i_value(status_value),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_captured(),
    /* verilator lint_on PINCONNECTEMPTY */
    .o_command(status_command)
  );

  // STATUS
  assign load_busy = (mode_r == M_SETTLE) | (mode_r == M_PARSE) | (mode_r == M_CHAIN);
  assign apply_busy = mode_r == M_APPLY;
  assign program_busy = mode_r == M_PROGRAM;

  assign o_fuse_status = '{
      fuse_used: fuse_used_r,
      program_error: program_error_r,
      program_done: program_done_r,
      program_busy: program_busy,
      apply_busy: apply_busy,
      load_error: load_error_r,
      load_done: load_done_r,
      load_busy: load_busy
  };
  assign status_value = {unfused_r, o_fuse_status, 2'b00};
  assign o_unfused = unfused_r;
  assign o_fuse_done = fuse_done_r;

  // REQUESTS
  // Both sources in one cycle make one request. A setup-network Program also needs
  // program_enable, an APB one carries its own key.
  logic apply_request;
  logic program_request;
  logic program_key;
  logic apply_start;
  logic apply_refused;
  logic program_seen;
  logic program_start;
  program_error_e program_refusal;

  assign apply_request = status_command[0] | i_apb_apply;
  assign program_request = status_command[1] | i_apb_program;
  assign program_key = i_apb_program | (status_command[1] & program_enable);

  assign apply_start = apply_request & (mode_r == M_IDLE) & ~|i_ctrl_busy &
      ~|i_analysis_busy & ~i_chain_sel;
  assign apply_refused = apply_request & ~apply_start & ~apply_busy;

  // A Program request while Program runs is ignored, so the running one keeps its status.
  assign program_seen = program_request & ~program_busy;

  always_comb begin
    if (load_error_r) begin
      program_refusal = PROG_LOAD_ERROR;
    end else if (!program_key) begin
      program_refusal = PROG_DISABLED;
    end else if (mode_r != M_IDLE || |i_ctrl_busy || |i_analysis_busy || i_chain_sel ||
                 apply_start) begin
      program_refusal = PROG_BUSY;
    end else begin
      program_refusal = PROG_OK;
    end
  end

  assign program_start = program_seen & (program_refusal == PROG_OK) & |unfused_r;

  // CHAIN WALKER
  logic walk_clear;
  logic walk_step;
  logic [MEM_W-1:0] walk_mem;
  logic [FIELD_W-1:0] walk_field;
  logic [BIT_W-1:0] walk_bit;
  logic walk_mem_first;
  logic walk_mem_last;
  logic walk_chain_last;

  shk_rep_walk #(
    .MEM_TABLE(MEM_TABLE),
    .MEMS(MEMS)
  ) u_walk (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_clear(walk_clear),
    .i_step(walk_step),
    .o_mem(walk_mem),
    .o_field(walk_field),
    .o_bit(walk_bit),
    .o_mem_first(walk_mem_first),
    .o_mem_last(walk_mem_last),
    .o_chain_last(walk_chain_last)
  );

  // OTP PORT
  logic otp_flush;
  logic otp_need;
  logic otp_want;
  logic otp_ahead;
  logic [OTP_ADDR_W-1:0] otp_addr;
  logic [FUSE_POS_W-1:0] window_pos;
  logic window_hit;
  logic [PARSE_STEP-1:0] window_group;
  logic fuse_bit;
  logic [OTP_DATA_W-1:0] word;
  logic otp_idle;
  logic prog_valid;
  logic [OTP_ADDR_W-1:0] prog_addr;
  logic [OTP_DATA_W-1:0] prog_data;
  logic prog_done;
  logic word_hit;

  shk_rep_otp #(
    .GROUP(PARSE_STEP),
    .FUSE_WORDS(FUSE_WORDS)
  ) u_otp (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_flush(otp_flush),
    .i_need(otp_need),
    .i_want(otp_want),
    .i_ahead(otp_ahead),
    .i_addr(otp_addr),
    .i_pos(window_pos),
    .o_hit(window_hit),
    .o_group(window_group),
    .o_bit(fuse_bit),
    .o_word(word),
    .o_idle(otp_idle),
    .i_prog_valid(prog_valid),
    .i_prog_addr(prog_addr),
    .i_prog_data(prog_data),
    .o_prog_done(prog_done),
    .o_otp_req(o_otp_req),
    .o_otp_we(o_otp_we),
    .o_otp_addr(o_otp_addr),
    .o_otp_wdata(o_otp_wdata),
    .i_otp_ready(i_otp_ready),
    .i_otp_rvalid(i_otp_rvalid),
    .i_otp_rdata(i_otp_rdata)
  );

  assign word_hit = window_hit;

  // LOAD PASS 1
  logic parse_take;
  logic parse_finish;
  logic parse_write;
  logic [MEM_W-1:0] parse_write_mem;
  logic [TABLE_POS_W-1:0] parse_write_pos;
  logic parse_error;
  logic [FUSE_POS_W-1:0] parse_used;

  assign ptr_end = ptr_r >= FUSE_END;
  assign parse_take = (mode_r == M_PARSE) & word_hit;
  assign parse_finish = (mode_r == M_PARSE) & ptr_end;

  shk_rep_parse #(
    .MEM_TABLE(MEM_TABLE),
    .STEP(PARSE_STEP),
    .MEMS(MEMS),
    .FUSE_WORDS(FUSE_WORDS)
  ) u_parse (
    .clk(clk),
    .i_rst_n(load_rst_n),
    .i_valid(parse_take),
    .i_bits(window_group),
    .i_pos(ptr_r),
    .i_finish(parse_finish),
    .o_write(parse_write),
    .o_write_mem(parse_write_mem),
    .o_write_pos(parse_write_pos),
    .o_error(parse_error),
    .o_used(parse_used)
  );

  // POSITION TABLE
  logic table_write;
  logic [MEM_W-1:0] table_write_mem;
  logic [TABLE_POS_W-1:0] table_write_pos;

  assign table_write = (mode_r == M_SETTLE) | parse_write;
  assign table_write_mem = (mode_r == M_SETTLE) ? wait_r : parse_write_mem;
  assign table_write_pos = (mode_r == M_SETTLE) ? '0 :
      parse_write_pos + TABLE_POS_W'(RECORD_HEAD);

  always_ff @(posedge clk) begin
    if (table_write) begin
      table_pos_r[table_write_mem] <= table_write_pos;
    end
  end

  // A spare entry repeats a low one, which is cheaper on the OTP address path than tying it
  // to 0. The walker never reaches a spare entry.
  for (genvar k = 0; k < MEM_SLOTS; k++) begin : g_table_read
    assign table_read[k] = table_pos_r[k % NUM_MEMS];
  end

  // LOAD PASS 2
  // Each memory takes its enables and enabled fields from its record, and zeros elsewhere.
  logic [MEM_W-1:0] next_mem;
  logic [TABLE_POS_W-1:0] next_entry;
  logic next_record;
  logic from_fuse;
  logic load_step;
  logic load_bit;
  logic load_end;
  logic chain_jump;
  logic last_enable;
  logic [3:0] record_enables;
  logic [LEFT_W-1:0] fields_bits;
  logic [LEFT_W-1:0] left_nxt;
  logic [LEFT_W:0] window_span;

  assign next_mem = (mode_r == M_PARSE || walk_chain_last) ? '0 : walk_mem + 1'b1;
  assign next_entry = table_read[next_mem];
  assign next_record = (next_entry != '0) & ~((mode_r == M_CHAIN) & walk_chain_last);
  assign from_fuse = record_r & ((walk_field == '0) | enables_r[2'(walk_field - 1'b1)]);
  assign load_step = (mode_r == M_CHAIN) & (~from_fuse | word_hit);
  assign load_bit = from_fuse & fuse_bit;
  assign load_end = load_step & walk_chain_last;
  assign chain_jump = ((mode_r == M_PARSE) & ptr_end) | (load_step & walk_mem_last);
  assign last_enable = (walk_field == '0) & (walk_bit == BIT_W'(3));
  assign record_enables = {fuse_bit, enables_r[2:0]};

  // Bits of the enabled fields, once the last enable bit is read
  assign fields_bits = LEFT_W'(field_bits(MEM_TABLE, 5'(walk_mem), record_enables));

  // The fuse bits the current memory still needs decide which words are read, so the
  // load reads no word it does not use and ends with no read outstanding.
  always_comb begin
    left_nxt = left_r;
    if (chain_jump) begin
      left_nxt = next_record ? LEFT_W'(ENABLE_BITS) : '0;
    end else if (load_step && from_fuse) begin
      left_nxt = last_enable ? fields_bits : left_r - 1'b1;
    end
  end

  assign window_span = (LEFT_W + 1)'(ptr_r[WORD_BIT_W-1:0]) + (LEFT_W + 1)'(left_r);

  // APPLY
  // The engine shows a slot's solution two cycles after the slot is set, so a memory that
  // takes its solution waits that long at its first bit.
  logic replace;
  logic apply_step;
  logic apply_bit;
  logic apply_end;
  logic [MEM_SLOTS-1:0] changed;  // spare entries never change
  repair_t [CTRL_SLOTS-1:0] solutions;  // the spare slot repeats the last controller
  repair_t solution;
  logic [2**BIT_W-1:0] solution_field;  // zero above the field

  assign changed = MEM_SLOTS'(i_changed);
  for (genvar k = 0; k < CTRL_SLOTS; k++) begin : g_solutions
    assign solutions[k] = i_solution[k < NUM_CTRLS ? k : NUM_CTRLS - 1];
  end

  assign replace = changed[walk_mem];
  assign apply_step = apply_busy & ~(replace & walk_mem_first & (wait_r != WAIT_W'(SOLUTION_WAIT)));
  assign apply_end = apply_step & walk_chain_last;
  assign solution = solutions[walk_mem[MEM_W-1:SLOT_W]];
  assign o_apply_active = apply_busy;
  assign o_apply_slot = walk_mem[SLOT_W-1:0];

  always_comb begin
    unique case (walk_field)
      3'd0: solution_field = $bits(solution_field)'({solution.io_en, solution.row_en});
      3'd1: solution_field = $bits(solution_field)'(solution.row[0]);
      3'd2: solution_field = $bits(solution_field)'(solution.row[1]);
      3'd3: solution_field = $bits(solution_field)'(solution.io[0]);
      default: solution_field = $bits(solution_field)'(solution.io[1]);
    endcase
  end

  assign apply_bit = replace ? solution_field[walk_bit] : i_chain_so;

  always_comb begin
    o_clear_changed = '0;
    if (apply_step && walk_mem_last && replace) begin
      o_clear_changed[walk_mem] = 1'b1;
    end
  end

  // PROGRAM
  logic prog_walk_clear;
  logic prog_walk_step;
  logic prog_flush;
  logic prog_need;
  logic prog_ahead;
  logic [OTP_ADDR_W-1:0] prog_read_addr;
  logic [FUSE_POS_W-1:0] prog_pos;
  logic prog_end;
  program_error_e prog_error;
  logic [FUSE_POS_W-1:0] prog_new_end;

  shk_rep_prog #(
    .FUSE_WORDS(FUSE_WORDS)
  ) u_prog (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_start(program_start),
    .i_fuse_used(fuse_used_r),
    .i_unfused(unfused_r),
    .o_walk_clear(prog_walk_clear),
    .o_walk_step(prog_walk_step),
    .i_mem(walk_mem),
    .i_field(walk_field),
    .i_enable_bit(walk_bit[1:0]),
    .i_mem_last(walk_mem_last),
    .i_chain_last(walk_chain_last),
    .i_chain_bit(i_chain_so),
    .o_flush(prog_flush),
    .o_need(prog_need),
    .o_ahead(prog_ahead),
    .o_addr(prog_read_addr),
    .o_pos(prog_pos),
    .i_hit(window_hit),
    .i_bit(fuse_bit),
    .i_word(word),
    .o_prog_valid(prog_valid),
    .o_prog_addr(prog_addr),
    .o_prog_data(prog_data),
    .i_prog_done(prog_done),
    .o_done(prog_end),
    .o_error(prog_error),
    .o_new_end(prog_new_end)
  );

  // WINDOW ADDRESS
  always_comb begin
    ptr_nxt = ptr_r;
    otp_need = 1'b0;
    unique case (mode_r)
      M_PARSE, M_CHAIN: begin
        if (chain_jump) begin
          if (next_record) begin
            ptr_nxt = FUSE_POS_W'(next_entry);
          end
        end else if (parse_take) begin
          ptr_nxt = ptr_r + FUSE_POS_W'(PARSE_STEP);
        end else if (load_step && from_fuse) begin
          ptr_nxt = ptr_r + 1'b1;
        end
        if (mode_r == M_PARSE && !ptr_end) begin
          otp_need = ptr_nxt < FUSE_END;
        end else begin
          otp_need = left_nxt != '0;
        end
      end
      default: ;
    endcase
    otp_addr = ptr_nxt[FUSE_POS_W-2:WORD_BIT_W];
    if (mode_r == M_PROGRAM) begin
      otp_need = prog_need;
      otp_addr = prog_read_addr;
    end
  end

  // The request is decided a cycle after otp_need, from the registered position.
  always_comb begin
    otp_want = 1'b0;
    otp_ahead = 1'b0;
    unique case (mode_r)
      M_PARSE: begin
        otp_want = ~ptr_end;
        otp_ahead = 1'b1;
      end
      M_CHAIN: begin
        otp_want = left_r != '0;
        otp_ahead = window_span > (LEFT_W + 1)'(OTP_DATA_W);
      end
      M_PROGRAM: begin
        otp_want = 1'b1;
        otp_ahead = prog_ahead;
      end
      default: ;
    endcase
  end

  // A reload starts from an empty window, as the power-on load does.
  assign otp_flush = prog_flush | i_reload;
  assign window_pos = (mode_r == M_PROGRAM) ? prog_pos : ptr_r;

  // CONTROL
  always_ff @(posedge clk) begin
    if (!load_rst_n) begin
      mode_r <= M_SETTLE;
      wait_r <= '0;
      ptr_r <= '0;
      record_r <= 1'b0;
      left_r <= '0;
      enables_r <= '0;
      fuse_used_r <= '0;
      load_done_r <= 1'b0;
      load_error_r <= 1'b0;
    end else begin
      ptr_r <= ptr_nxt;
      left_r <= left_nxt;

      unique case (mode_r)
        M_SETTLE: begin
          wait_r <= wait_r + 1'b1;
          if (wait_r == WAIT_W'(SETTLE_CYCLES - 1)) begin
            mode_r <= M_PARSE;
            wait_r <= '0;
          end
        end

        M_PARSE: begin
          if (ptr_end) begin
            mode_r <= M_CHAIN;
            record_r <= next_record;
          end
        end

        M_CHAIN: begin
          if (load_step && from_fuse && walk_field == '0) begin
            enables_r[walk_bit[1:0]] <= fuse_bit;
          end
          if (load_step && walk_mem_last) begin
            record_r <= next_record;
          end
          if (load_end) begin
            mode_r <= M_IDLE;
            load_done_r <= 1'b1;
            load_error_r <= parse_error;
            fuse_used_r <= parse_used;
          end
        end

        M_APPLY: begin
          if (!apply_step) begin
            wait_r <= wait_r + 1'b1;
          end else if (walk_mem_last) begin
            wait_r <= '0;
          end
          if (apply_end) begin
            mode_r <= M_IDLE;
          end
        end

        M_PROGRAM: begin
          if (prog_end) begin
            mode_r <= M_IDLE;
            if (prog_error == PROG_OK) begin
              fuse_used_r <= prog_new_end;
            end
          end
        end

        default: ;
      endcase

      // new requests
      if (apply_start) begin
        mode_r <= M_APPLY;
        wait_r <= '0;
      end
      if (program_start) begin
        mode_r <= M_PROGRAM;
      end
    end
  end

  // UNFUSED MEMORIES
  // Apply marks one memory at a time, but the word is written whole under one enable,
  // which synthesis turns into a clock gate.
  logic unfused_set;
  logic unfused_clear;
  logic unfused_write;
  logic [NUM_MEMS-1:0] unfused_nxt;

  assign unfused_set = apply_step & walk_mem_last & replace;
  assign unfused_clear = program_busy & prog_end & (prog_error == PROG_OK);
  assign unfused_write = unfused_set | unfused_clear;

  always_comb begin
    unfused_nxt = unfused_clear ? '0 : unfused_r;
    if (unfused_set) begin
      unfused_nxt[walk_mem] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!load_rst_n) begin
      unfused_r <= '0;
    end else if (unfused_write) begin
      unfused_r <= unfused_nxt;
    end
  end

  // PROGRAM STATUS
  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      program_done_r <= 1'b0;
      program_error_r <= PROG_OK;
      fuse_done_r <= 1'b0;
    end else begin
      fuse_done_r <= fuse_done_set;
      if (program_busy && prog_end) begin
        program_done_r <= 1'b1;
        program_error_r <= prog_error;
      end
      if (program_seen) begin
        program_done_r <= ~program_start;
        program_error_r <= program_refusal;
      end
    end
  end

  // Refused requests end at once and count as ended.
  assign fuse_done_set = load_end | apply_end | prog_end | apply_refused |
      (program_seen & ~program_start);

  // CHAIN
  assign walk_clear = parse_finish | apply_start | prog_walk_clear;
  assign walk_step = load_step | apply_step | prog_walk_step;
  assign o_loader_owns = (mode_r != M_IDLE) | apply_start | program_start;
  assign o_load_hold = load_busy;
  assign o_chain_busy = i_chain_sel | o_loader_owns;
  assign o_chain_shift = (i_scan_ctl.shift & i_chain_sel & ~o_loader_owns) | walk_step;
  assign o_chain_so = i_chain_so;

  always_comb begin
    unique case (mode_r)
      M_CHAIN: o_chain_si = load_bit;
      M_APPLY: o_chain_si = apply_bit;
      M_PROGRAM: o_chain_si = i_chain_so;
      default: o_chain_si = i_chain_si;
    endcase
  end

  logic unused_inputs;
  assign unused_inputs = ^i_shadow;

  // ASSERTIONS
  a_reload_idle : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_reload |-> mode_r == M_IDLE && !apply_start && !program_start);
  a_reload_restarts : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && i_reload
    |=> load_busy && !o_fuse_status.load_done && o_unfused == '0 && o_load_hold);
  a_one_owner : assert property (@(posedge clk) disable iff (!i_rst_n)
    !(i_chain_sel && o_loader_owns));
  a_one_operation : assert property (@(posedge clk) disable iff (!i_rst_n)
    $onehot0({load_busy, apply_busy, program_busy}));
  a_loader_shifts_owned : assert property (@(posedge clk) disable iff (!i_rst_n)
    walk_step |-> o_loader_owns && !i_chain_sel);
  a_shift_blocked : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_chain_shift |-> o_chain_busy);
  a_blocked_before_shift : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) && $rose(o_chain_busy) |-> !o_chain_shift);
  a_held_during_load : assert property (@(posedge clk) disable iff (!i_rst_n)
    load_busy |-> o_load_hold && o_chain_busy);
  a_program_only_in_program : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_otp_req && o_otp_we |-> program_busy);
  a_clear_only_in_apply : assert property (@(posedge clk) disable iff (!i_rst_n)
    |o_clear_changed |-> apply_busy);
  a_solution_settled : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) && apply_step && replace
    |-> $past(apply_busy, 2) && o_apply_slot == $past(o_apply_slot) &&
    o_apply_slot == $past(o_apply_slot, 2));
  a_apply_idle_engines : assert property (@(posedge clk) disable iff (!i_rst_n)
    apply_busy |-> !(|i_ctrl_busy) && !(|i_analysis_busy));
  a_table_write_in_pass1 : assert property (@(posedge clk) disable iff (!i_rst_n)
    parse_write |-> mode_r == M_PARSE);
  a_fuse_bit_counted : assert property (@(posedge clk) disable iff (!i_rst_n)
    mode_r == M_CHAIN && from_fuse |-> left_r != '0);
  a_load_ends_quiet : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && load_end |-> otp_idle && !otp_need ##1 !o_otp_req);
  a_otp_only_when_busy : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_otp_req |-> load_busy || program_busy);
  a_next_in_table : assert property (@(posedge clk) disable iff (!i_rst_n)
    chain_jump |-> next_mem < MEM_W'(MEMS));
  a_apply_in_table : assert property (@(posedge clk) disable iff (!i_rst_n)
    apply_busy |-> walk_mem < MEM_W'(MEMS));
  a_apply_in_field : assert property (@(posedge clk) disable iff (!i_rst_n)
    apply_busy |-> (walk_field == 3'd0) ? walk_bit < BIT_W'(4) :
    (walk_field <= 3'd2) ? walk_bit < BIT_W'(ROW_W) : walk_bit < BIT_W'(IO_W));

endmodule
