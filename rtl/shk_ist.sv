// In-system sequencer: replays the test stream and setup scans from system memory over AXI4.
module shk_ist
  import shk_pkg::*;
(
  input  logic clk,
  input  logic i_rst_n,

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

  // setup network master
  output scan_strobe_t o_scan,
  input  logic i_scan_tdo,
  output logic o_owner,
  input  logic i_tap_owner,

  // test bus
  output bus_word_t o_bus,
  input  logic [LATENCY_W-1:0] i_latency,

  // controllers
  input  logic [NUM_CTRLS-1:0] i_ctrl_busy,
  input  logic [NUM_CTRLS-1:0] i_ctrl_done,
  input  logic [NUM_CTRLS-1:0] i_analysis_busy,

  // logic BIST
  input  logic i_lbist_busy,
  input  logic i_lbist_done,

  // registers
  input  logic i_start,
  input  logic i_lock,
  input  logic [AXI_ADDR_W-1:0] i_prog_addr,
  input  logic [AXI_ADDR_W-1:0] i_result_addr,
  output logic o_busy,
  output logic o_done,
  output logic [IST_ERROR_W-1:0] o_error,
  output logic o_done_set,  // the run ended, one cycle

  // fail entries
  input  fbm_entry_t i_diag_entry,
  input  logic i_diag_valid,
  output logic o_diag_ready,
  output logic o_diag_pending,

  // diagnosis buffer
  input  logic i_diag_enable,
  input  logic [AXI_ADDR_W-1:FBM_BASE_LSB] i_diag_base,
  input  logic [FBM_COUNT_W-1:0] i_diag_size,
  input  logic [FBM_COUNT_W-1:0] i_diag_written,
  output logic o_diag_entry_written,  // one cycle
  output logic o_diag_entry_dropped,  // one cycle
  output logic o_diag_overflow,  // one cycle
  output logic o_diag_error,  // one cycle

  // bus segments
  output bus_word_t o_bus1,  // lane 1
  input  logic i_parallel,
  input  logic [LATENCY_W-1:0] i_latency1
);

  localparam int unsigned WORD_ADDR_W = AXI_ADDR_W - 2;
  localparam int unsigned FETCH_DEPTH = 4;
  localparam int unsigned FETCH_WINDOW = 32;
  localparam int unsigned FETCH_BURST = 8;
  localparam int unsigned FETCH_OUTSTANDING = 4;
  localparam int unsigned WRITE_DEPTH = 4;
  localparam int unsigned ARGUMENT_W = 28;
  localparam int unsigned PAYLOAD_W = 24;
  localparam int unsigned BIT_INDEX_W = $clog2(AXI_DATA_W);
  localparam int unsigned RECORDED_W = 16;
  localparam int unsigned RESULT_DATA_OFFSET = 2;  // recorded words start at word 2

  // COMMAND HEADER FIELDS
  localparam int unsigned OPCODE_LSB = 28;
  localparam int unsigned RECORD_BIT = 27;
  localparam int unsigned SCAN_BITS_W = 16;
  localparam int unsigned PLAY_WORDS_W = 24;
  localparam int unsigned LANE_LSB = 24;
  localparam int unsigned WAIT_CYCLES_W = 28;
  localparam int unsigned MASK_LSB = 24;
  localparam int unsigned LBIST_BIT = 27;
  localparam int unsigned TIMEOUT_W = 24;

  typedef enum logic [3:0] {
    OPCODE_END = 4'd0,
    OPCODE_SCAN = 4'd1,
    OPCODE_PLAY = 4'd2,
    OPCODE_WAIT = 4'd3,
    OPCODE_WAIT_DONE = 4'd4
  } opcode_e;

  typedef enum logic [1:0] {
    LANE_0 = 2'd0,
    LANE_1 = 2'd1,
    LANE_BOTH = 2'd2
  } lane_e;

  typedef enum logic [2:0] {
    RUN_IDLE,
    RUN_COMMANDS,
    RUN_DRAIN,  // outstanding transfers complete
    RUN_WORD0,
    RUN_WORD1,
    RUN_RESPONSE
  } run_state_e;

  typedef enum logic [3:0] {
    CMD_IDLE,
    CMD_HEADER,
    CMD_SCAN_CAPTURE,
    CMD_SCAN_LOAD,
    CMD_SCAN_SHIFT,
    CMD_SCAN_ALIGN,
    CMD_SCAN_UPDATE,
    CMD_PLAY,
    CMD_WAIT,
    CMD_WAIT_DONE
  } cmd_state_e;

  run_state_e run_r;
  cmd_state_e cmd_r;
  cmd_state_e cmd_nxt;

  // FETCH
  logic fetch_start;
  logic fetch_idle;
  logic [AXI_DATA_W-1:0] head;
  logic head_error;
  logic head_valid;
  logic [WORD_ADDR_W-1:0] head_addr;
  logic pop;
  logic header_pop;
  logic [PAYLOAD_W-1:0] payload_words;

  shk_ist_fetch #(
    .DEPTH(FETCH_DEPTH),
    .WINDOW(FETCH_WINDOW),
    .BURST(FETCH_BURST),
    .MAX_OUTSTANDING(FETCH_OUTSTANDING)
  ) u_fetch (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_start(fetch_start),
    .i_start_addr(i_prog_addr[AXI_ADDR_W-1:2]),
    .i_run(run_r == RUN_COMMANDS),
    .o_idle(fetch_idle),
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
    .i_axi_rdata(i_axi_rdata),
    .i_axi_rresp(i_axi_rresp),
    .i_axi_rlast(i_axi_rlast),
    .o_head(head),
    .o_head_error(head_error),
    .o_head_valid(head_valid),
    .o_head_addr(head_addr),
    .i_pop(pop),
    .i_header(header_pop),
    .i_payload_words(payload_words)
  );

  // RESULT WRITER
  logic write_set_addr;
  logic [WORD_ADDR_W-1:0] write_addr;
  logic write_push;
  logic [AXI_DATA_W-1:0] write_data;
  logic write_full;
  logic write_idle;
  logic write_error;
  logic record_push;
  logic [AXI_DATA_W-1:0] record_word;
  logic recording;
  logic result_awvalid;
  logic result_awready;
  logic [AXI_ADDR_W-1:0] result_awaddr;
  logic [7:0] result_awlen;
  logic result_wvalid;
  logic result_wready;
  logic [AXI_DATA_W-1:0] result_wdata;
  logic result_wlast;
  logic result_bvalid;

  shk_ist_write #(
    .DEPTH(WRITE_DEPTH)
  ) u_write (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_set_addr(write_set_addr),
    .i_addr(write_addr),
    .i_push(write_push),
    .i_data(write_data),
    .o_full(write_full),
    .i_flush(~recording),
    .o_idle(write_idle),
    .o_error(write_error),
    .o_axi_awvalid(result_awvalid),
    .i_axi_awready(result_awready),
    .o_axi_awid(o_axi_awid),
    .o_axi_awaddr(result_awaddr),
    .o_axi_awlen(result_awlen),
    .o_axi_awsize(o_axi_awsize),
    .o_axi_awburst(o_axi_awburst),
    .o_axi_awcache(o_axi_awcache),
    .o_axi_awprot(o_axi_awprot),
    .o_axi_wvalid(result_wvalid),
    .i_axi_wready(result_wready),
    .o_axi_wdata(result_wdata),
    .o_axi_wstrb(o_axi_wstrb),
    .o_axi_wlast(result_wlast),
    .i_axi_bvalid(result_bvalid),
    .o_axi_bready(o_axi_bready),
    .i_axi_bresp(i_axi_bresp)
  );

  // DIAGNOSIS WRITER
  // Entries share the write channel with the result block and go on whether or not a sequence
  // runs, so a diagnosis write error never ends a run.
  shk_ist_diag #(
    .ENTRY_BEATS(FBM_ENTRY_W / AXI_DATA_W),
    .ENTRY_COUNT_W(FBM_COUNT_W)
  ) u_diag (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_entry(i_diag_entry),
    .i_valid(i_diag_valid),
    .o_ready(o_diag_ready),
    .o_pending(o_diag_pending),
    .i_enable(i_diag_enable),
    .i_lock(i_lock),
    .i_base(i_diag_base),
    .i_size(i_diag_size),
    .i_written(i_diag_written),
    .o_written(o_diag_entry_written),
    .o_dropped(o_diag_entry_dropped),
    .o_overflow(o_diag_overflow),
    .o_error(o_diag_error),
    .i_result_awvalid(result_awvalid),
    .o_result_awready(result_awready),
    .i_result_awaddr(result_awaddr),
    .i_result_awlen(result_awlen),
    .i_result_wvalid(result_wvalid),
    .o_result_wready(result_wready),
    .i_result_wdata(result_wdata),
    .i_result_wlast(result_wlast),
    .o_result_bvalid(result_bvalid),
    .o_axi_awvalid(o_axi_awvalid),
    .i_axi_awready(i_axi_awready),
    .o_axi_awaddr(o_axi_awaddr),
    .o_axi_awlen(o_axi_awlen),
    .o_axi_wvalid(o_axi_wvalid),
    .i_axi_wready(i_axi_wready),
    .o_axi_wdata(o_axi_wdata),
    .o_axi_wlast(o_axi_wlast),
    .i_axi_bvalid(i_axi_bvalid),
    .i_axi_bready(o_axi_bready),
    .i_axi_bresp(i_axi_bresp)
  );

  // COMMAND ENGINE
  logic [ARGUMENT_W-1:0] count_r;
  logic [ARGUMENT_W-1:0] count_nxt;
  logic record_r;
  logic [NUM_CTRLS-1:0] mask_r;
  logic lbist_r;  // WAIT_DONE selects the logic BIST
  logic high_half_r;
  logic [1:0] play_lanes_r;  // bit s: the PLAY drives lane s
  logic both_lanes;
  logic play_word;
  logic [BIT_INDEX_W-1:0] bit_index_r;
  logic [AXI_DATA_W-1:0] shift_r;
  logic [AXI_DATA_W-1:0] shift_nxt;
  logic [LATENCY_W-1:0] drain_r;
  logic [LATENCY_W-1:0] drain_latency;
  logic [IST_ERROR_W-1:0] stop_error;
  logic stop;
  logic last_count;
  logic word_end;
  logic scan_stall;
  logic ctrls_ready;
  logic lbist_ready;
  logic wait_ready;
  logic [SCAN_BITS_W-1:0] scan_bits;
  logic [PLAY_WORDS_W-1:0] play_words;
  logic [SCAN_BITS_W:0] scan_round;
  logic [PLAY_WORDS_W:0] play_round;
  lane_e lane;
  logic lane_allowed;
  logic record_write;
  opcode_e opcode;

  assign opcode = opcode_e'(head[AXI_DATA_W-1:OPCODE_LSB]);
  assign scan_bits = head[SCAN_BITS_W-1:0];
  assign play_words = head[PLAY_WORDS_W-1:0];
  assign scan_round = {1'b0, scan_bits} + (SCAN_BITS_W + 1)'(AXI_DATA_W - 1);
  assign play_round = {1'b0, play_words} + 1'b1;
  assign lane = lane_e'(head[LANE_LSB+:2]);
  assign lane_allowed = (lane == LANE_0) | (i_parallel & ((lane == LANE_1) | (lane == LANE_BOTH)));
  assign both_lanes = &play_lanes_r;
  assign drain_latency = (i_latency1 > i_latency) ? i_latency1 : i_latency;
  assign last_count = (count_r == ARGUMENT_W'(1));
  assign word_end = (bit_index_r == '1);
  assign scan_stall = record_r & write_full;
  assign ctrls_ready = &(~mask_r | (~i_ctrl_busy & i_ctrl_done & ~i_analysis_busy));
  assign lbist_ready = ~lbist_r | (~i_lbist_busy & i_lbist_done);
  assign wait_ready = ctrls_ready & lbist_ready;
  assign record_word = shift_nxt;
  assign recording = record_r & ((cmd_r == CMD_SCAN_LOAD) | (cmd_r == CMD_SCAN_SHIFT)
      | (cmd_r == CMD_SCAN_ALIGN));

  always_comb begin
    cmd_nxt = cmd_r;
    count_nxt = count_r;
    shift_nxt = shift_r;
    pop = 1'b0;
    header_pop = 1'b0;
    payload_words = '0;
    record_push = 1'b0;
    stop = 1'b0;
    stop_error = IST_OK;
    o_scan = '0;
    play_word = 1'b0;

    unique case (cmd_r)
      CMD_IDLE: ;

      CMD_HEADER: begin
        if (head_valid) begin
          pop = 1'b1;
          header_pop = 1'b1;
          if (head_error) begin
            stop = 1'b1;
            stop_error = IST_READ_ERROR;
          end else begin
            unique case (opcode)
              OPCODE_END: begin
                stop = 1'b1;
              end
              OPCODE_SCAN: begin
                payload_words = PAYLOAD_W'(scan_round[SCAN_BITS_W:BIT_INDEX_W]);
                count_nxt = ARGUMENT_W'(scan_bits);
                cmd_nxt = CMD_SCAN_CAPTURE;
              end
              OPCODE_PLAY: begin
                payload_words = (lane == LANE_BOTH) ? play_words : play_round[PLAY_WORDS_W:1];
                count_nxt = ARGUMENT_W'(play_words);
                cmd_nxt = CMD_PLAY;
              end
              OPCODE_WAIT: begin
                count_nxt = head[WAIT_CYCLES_W-1:0];
                cmd_nxt = CMD_WAIT;
              end
              OPCODE_WAIT_DONE: begin
                count_nxt = ARGUMENT_W'(head[TIMEOUT_W-1:0]);
                cmd_nxt = CMD_WAIT_DONE;
              end
              default: begin
                stop = 1'b1;
                stop_error = IST_UNKNOWN_COMMAND;
              end
            endcase
            if ((opcode == OPCODE_SCAN && scan_bits == '0)
                || (opcode == OPCODE_PLAY && (play_words == '0 || !lane_allowed))) begin
              stop = 1'b1;
              stop_error = IST_UNKNOWN_COMMAND;
            end
          end
        end
      end

      // A scan after a play waits until the last bus word has left the return register.
      CMD_SCAN_CAPTURE: begin
        if (drain_r == '0) begin
          o_scan.capture = 1'b1;
          cmd_nxt = CMD_SCAN_LOAD;
        end
      end

      CMD_SCAN_LOAD: begin
        if (head_valid) begin
          pop = 1'b1;
          if (head_error) begin
            stop = 1'b1;
            stop_error = IST_READ_ERROR;
          end else begin
            shift_nxt = head;
            cmd_nxt = CMD_SCAN_SHIFT;
          end
        end
      end

      // The bit leaving TDO enters at the top, so a whole word ends up packed LSB first.
      CMD_SCAN_SHIFT: begin
        if (!scan_stall) begin
          o_scan.shift = 1'b1;
          o_scan.tdi = shift_r[0];
          shift_nxt = {i_scan_tdo, shift_r[AXI_DATA_W-1:1]};
          count_nxt = count_r - 1'b1;
          record_push = record_r & word_end;
          if (last_count) begin
            cmd_nxt = (record_r && !word_end) ? CMD_SCAN_ALIGN : CMD_SCAN_UPDATE;
          end else if (word_end) begin
            cmd_nxt = CMD_SCAN_LOAD;
          end
        end
      end

      // A recorded last word that is not full is shifted down to bit 0.
      CMD_SCAN_ALIGN: begin
        shift_nxt = {1'b0, shift_r[AXI_DATA_W-1:1]};
        if (word_end) begin
          record_push = 1'b1;
          cmd_nxt = CMD_SCAN_UPDATE;
        end
      end

      CMD_SCAN_UPDATE: begin
        o_scan.update = 1'b1;
        cmd_nxt = CMD_HEADER;
      end

      CMD_PLAY: begin
        if (head_valid) begin
          if (head_error) begin
            pop = 1'b1;
            stop = 1'b1;
            stop_error = IST_READ_ERROR;
          end else begin
            play_word = 1'b1;
            count_nxt = count_r - 1'b1;
            pop = both_lanes | high_half_r | last_count;
            if (last_count) begin
              cmd_nxt = CMD_HEADER;
            end
          end
        end
      end

      CMD_WAIT: begin
        if (count_r == '0) begin
          cmd_nxt = CMD_HEADER;
        end else begin
          count_nxt = count_r - 1'b1;
        end
      end

      CMD_WAIT_DONE: begin
        if (wait_ready) begin
          cmd_nxt = CMD_HEADER;
        end else if (count_r == '0) begin
          stop = 1'b1;
          stop_error = IST_TIMEOUT;
        end else begin
          count_nxt = count_r - 1'b1;
        end
      end

      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      cmd_r <= CMD_IDLE;
      high_half_r <= 1'b0;
      play_lanes_r <= 2'b01;
      bit_index_r <= '0;
      record_r <= 1'b0;
      mask_r <= '0;
      lbist_r <= 1'b0;
      drain_r <= '0;
    end else begin
      if (run_r != RUN_COMMANDS) begin
        cmd_r <= fetch_start ? CMD_HEADER : CMD_IDLE;
      end else if (stop || i_tap_owner || write_error) begin
        cmd_r <= CMD_IDLE;
      end else begin
        cmd_r <= cmd_nxt;
      end

      if (cmd_r == CMD_HEADER) begin
        high_half_r <= 1'b0;
        record_r <= head[RECORD_BIT] & (opcode == OPCODE_SCAN);
        mask_r <= head[MASK_LSB+:NUM_CTRLS];
        lbist_r <= head[LBIST_BIT];
        play_lanes_r <= {lane != LANE_0, lane != LANE_1};
      end else if (play_word && !both_lanes) begin
        high_half_r <= ~high_half_r;
      end

      if (cmd_r == CMD_SCAN_LOAD) begin
        bit_index_r <= '0;
      end else if (o_scan.shift || cmd_r == CMD_SCAN_ALIGN) begin
        bit_index_r <= bit_index_r + 1'b1;
      end

      if (play_word) begin
        drain_r <= drain_latency;
      end else if (drain_r != '0) begin
        drain_r <= drain_r - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    count_r <= count_nxt;
    shift_r <= shift_nxt;
  end

  // LANES
  // A PLAY on both lanes sends a whole payload word each cycle, bits 15:0 on lane 0 and 31:16 on
  // lane 1. A single lane sends the halves in turn.
  assign o_bus.valid = play_word & play_lanes_r[0];
  assign o_bus.data = high_half_r ? head[AXI_DATA_W-1:BUS_WIDTH] : head[BUS_WIDTH-1:0];
  assign o_bus1.valid = play_word & play_lanes_r[1];
  assign o_bus1.data = (high_half_r | both_lanes) ? head[AXI_DATA_W-1:BUS_WIDTH]
      : head[BUS_WIDTH-1:0];

  // RUN CONTROL
  logic busy_r;
  logic done_r;
  logic [IST_ERROR_W-1:0] error_r;
  logic [IST_ERROR_W-1:0] code_r;  // first cause, written to the result block
  logic header_error_r;
  logic owner_r;
  logic [WORD_ADDR_W-1:0] result_base_r;
  logic [WORD_ADDR_W-1:0] cmd_addr_r;
  logic [RECORDED_W-1:0] recorded_r;
  logic accept;
  logic complete;
  logic [AXI_DATA_W-1:0] word0;
  logic [AXI_DATA_W-1:0] word1;

  assign accept = (run_r == RUN_IDLE) & i_start;
  assign fetch_start = accept & ~i_lock & ~i_tap_owner;
  assign complete = (run_r == RUN_RESPONSE) & write_idle;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      run_r <= RUN_IDLE;
      busy_r <= 1'b0;
      done_r <= 1'b0;
      error_r <= IST_OK;
      code_r <= IST_OK;
      header_error_r <= 1'b0;
      owner_r <= 1'b0;
      recorded_r <= '0;
    end else begin
      unique case (run_r)
        RUN_IDLE: begin
          if (accept) begin
            busy_r <= 1'b1;
            done_r <= 1'b0;
            error_r <= IST_OK;
            header_error_r <= 1'b0;
            recorded_r <= '0;
            if (i_lock) begin
              code_r <= IST_REFUSED;
              run_r <= RUN_DRAIN;
            end else if (i_tap_owner) begin
              code_r <= IST_PREEMPTED;
              run_r <= RUN_DRAIN;
            end else begin
              code_r <= IST_OK;
              owner_r <= 1'b1;
              run_r <= RUN_COMMANDS;
            end
          end
        end

        RUN_COMMANDS: begin
          if (stop) begin
            code_r <= stop_error;
            run_r <= RUN_DRAIN;
          end else if (write_error) begin
            code_r <= IST_WRITE_ERROR;
            run_r <= RUN_DRAIN;
          end else if (i_tap_owner) begin
            code_r <= IST_PREEMPTED;
            run_r <= RUN_DRAIN;
          end
        end

        RUN_DRAIN: begin
          if (code_r == IST_OK && write_error) begin
            code_r <= IST_WRITE_ERROR;
          end else if (code_r == IST_OK && i_tap_owner) begin
            code_r <= IST_PREEMPTED;
          end
          if (fetch_idle && write_idle) begin
            run_r <= RUN_WORD0;
          end
        end

        RUN_WORD0: run_r <= RUN_WORD1;

        RUN_WORD1: run_r <= RUN_RESPONSE;

        RUN_RESPONSE: begin
          if (write_error) begin
            header_error_r <= 1'b1;
          end
          if (complete) begin
            run_r <= RUN_IDLE;
            busy_r <= 1'b0;
            done_r <= 1'b1;
            error_r <= header_error_r ? IST_WRITE_ERROR : code_r;
            owner_r <= 1'b0;
          end
        end

        default: run_r <= RUN_IDLE;
      endcase

      if (i_tap_owner) begin
        owner_r <= 1'b0;
      end

      if (record_write) begin
        recorded_r <= recorded_r + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      result_base_r <= i_result_addr[AXI_ADDR_W-1:2];
      cmd_addr_r <= i_prog_addr[AXI_ADDR_W-1:2];
    end else if (cmd_r == CMD_HEADER) begin
      cmd_addr_r <= head_addr;
    end
  end

  // RESULT BLOCK
  assign word0 = {recorded_r, 7'b0, 1'b1, code_r};
  assign word1 = {cmd_addr_r, 2'b00};

  assign write_set_addr = fetch_start | (run_r == RUN_WORD0);
  assign write_addr = (run_r == RUN_WORD0) ? result_base_r
      : i_result_addr[AXI_ADDR_W-1:2] + WORD_ADDR_W'(RESULT_DATA_OFFSET);
  // A word that ends in a cycle in which the TAP owns the network holds the TAP's bit, so it is
  // dropped.
  assign record_write = record_push & (run_r == RUN_COMMANDS) & ~i_tap_owner;
  assign write_push = record_write | (run_r == RUN_WORD0)
      | (run_r == RUN_WORD1);
  always_comb begin
    unique case (run_r)
      RUN_WORD0: write_data = word0;
      RUN_WORD1: write_data = word1;
      default: write_data = record_word;
    endcase
  end

  // STATUS
  assign o_owner = owner_r;
  assign o_busy = busy_r;
  assign o_done = done_r;
  assign o_error = error_r;
  assign o_done_set = complete;

  logic unused_bits;
  assign unused_bits = ^{i_axi_rid, i_axi_bid, i_prog_addr[1:0], i_result_addr[1:0],
                         scan_round[BIT_INDEX_W-1:0], play_round[0]};

  // ASSERTIONS
  a_strobe_onehot : assert property (@(posedge clk) disable iff (!i_rst_n)
    $onehot0({o_scan.capture, o_scan.shift, o_scan.update}));

  a_tdi_with_shift : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_scan.tdi |-> o_scan.shift);

  a_strobe_owner : assert property (@(posedge clk) disable iff (!i_rst_n)
    (o_scan.capture || o_scan.shift || o_scan.update) |-> o_owner);

  a_bus_while_owner : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_bus.valid |-> o_owner && (cmd_r == CMD_PLAY));

  a_tap_stops_scan : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && i_tap_owner |=> !(o_scan.capture || o_scan.shift || o_scan.update));

  a_tap_stops_bus : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && i_tap_owner |=> !o_bus.valid);

  a_lane1_parallel : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_bus1.valid |-> o_owner && (cmd_r == CMD_PLAY) && i_parallel);

  a_tap_stops_lane1 : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && i_tap_owner |=> !o_bus1.valid);

  a_both_lanes_together : assert property (@(posedge clk) disable iff (!i_rst_n)
    both_lanes && (o_bus.valid || o_bus1.valid) |-> o_bus.valid && o_bus1.valid && pop);

  a_drain_covers_lanes : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && play_word |=> drain_r >= $past(i_latency) && drain_r >= $past(i_latency1));

  a_capture_after_drain : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_scan.capture |-> drain_r == '0);

  a_idle_when_not_busy : assert property (@(posedge clk) disable iff (!i_rst_n)
    !o_busy |-> !o_axi_arvalid && !result_awvalid && !result_wvalid && fetch_idle && write_idle);

  a_done_set_single : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_done_set |=> !o_done_set && o_done && !o_busy);

  a_wait_done_lbist : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && cmd_r == CMD_WAIT_DONE && lbist_r && (i_lbist_busy || !i_lbist_done)
    |=> cmd_r != CMD_HEADER);

  a_record_push_room : assert property (@(posedge clk) disable iff (!i_rst_n)
    write_push |-> !write_full);

endmodule
