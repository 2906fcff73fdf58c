// Scan node between the test bus and the scan chains of one core.
module shk_node
  import shk_pkg::*;
#(
  parameter bit COMPARE_EN = 1'b1
) (
  input  logic                clk,
  input  logic                i_rst_n,
  input  scan_ctl_t           i_scan_ctl,
  input  logic                i_cfg_sel,
  input  logic                i_cfg_si,
  output logic                o_cfg_so,
  input  logic                i_status_sel,
  input  logic                i_status_si,
  output logic                o_status_so,
  input  geometry_t           i_geometry,
  input  bus_word_t           i_bus,
  output bus_word_t           o_bus,
  output logic                o_enable,
  output logic                o_busy,
  output logic [CHANNELS-1:0] o_scan_in,
  output logic                o_scan_en,
  output logic                o_shift_en,
  output logic                o_capture_req,
  input  logic [CHANNELS-1:0] i_scan_out,
  input  logic                i_capture_ack,
  output logic                o_fail,
  output logic                o_overrun,
  output logic                o_framing_error,
  output logic                o_split
);

  localparam int unsigned CHANNEL_W = $clog2(CHANNELS);
  localparam int unsigned BIT_W = $clog2(BUS_WIDTH);
  localparam int unsigned WORD_INDEX_W = OFFSET_W - BIT_W;
  localparam int unsigned FIELD_WORDS = 3;  // 2C bits at any offset touch at most three words
  localparam int unsigned STAGES = NODE_LATENCY - 1;  // stages ahead of the output register
  localparam int unsigned INSERT_W = 2 * BUS_WIDTH;

  typedef struct packed {
    logic [WINDOW_W-1:0] window;
    logic [COUNT_W-1:0]  shift_length;
    logic [OFFSET_W-1:0] mask_offset;
    logic [OFFSET_W-1:0] offset;
    logic [CHANNEL_W-1:0] channels;
    logic                compare;
    logic                enable;
  } node_cfg_t;

  typedef struct packed {
    logic               split;
    logic [COUNT_W-1:0] pattern_count;
    logic [COUNT_W-1:0] fail_count;
    logic               busy;
    logic               framing;
    logic               overrun;
    logic               fail;
  } node_status_t;

  typedef enum logic [1:0] {
    PH_IDLE,
    PH_MASK,
    PH_DATA,
    PH_CONTROL
  } phase_e;

  // The response of a shift is inserted into the returned stream two cycles after
  // it is sampled, while the last field word and the word that arrived one cycle
  // earlier sit in the last two stages.
  if (NODE_LATENCY != 5) begin : g_latency_check
    $error("shk_node: the compare-off insertion is placed for NODE_LATENCY = 5");
  end

  // CONFIGURATION SEGMENT
  localparam logic [NODE_CFG_W-1:0] CFG_RO_MASK = COMPARE_EN ? '0 : NODE_CFG_W'(2);

  logic [NODE_CFG_W-1:0] cfg_value;
  logic                  cfg_written;
  node_cfg_t             cfg;

  shk_cfg_seg #(
    .WIDTH(NODE_CFG_W),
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
    .o_written(cfg_written)
  );

  assign cfg = node_cfg_t'(cfg_value);

  // FIELD GEOMETRY
  logic                    compare_on;
  logic [CHANNELS-1:0]     channel_mask;
  logic [WORD_INDEX_W-1:0] field_last_word;
  logic [WORD_INDEX_W-1:0] mask_last_word;
  logic [BIT_W-1:0]        expected_low;  // expected bit 0 within its word
  logic [BIT_W:0]          expected_span;
  logic [BIT_W:0]          insert_shift;  // expected bit 0 in the last two field words
  logic                    expected_two_words;

  assign compare_on = COMPARE_EN && cfg.compare;

  always_comb begin
    for (int i = 0; i < CHANNELS; i++) begin
      channel_mask[i] = CHANNEL_W'(i) <= cfg.channels;
    end
  end

  assign field_last_word = WORD_INDEX_W'((cfg.offset + OFFSET_W'({cfg.channels, 1'b1})) >> BIT_W);
  assign mask_last_word = WORD_INDEX_W'((cfg.mask_offset + OFFSET_W'(cfg.channels)) >> BIT_W);
  assign expected_low = cfg.offset[BIT_W-1:0] + cfg.channels + 1'b1;
  assign expected_span = {1'b0, expected_low} + {1'b0, cfg.channels};
  assign insert_shift = {~expected_span[BIT_W], expected_low};
  assign expected_two_words = expected_span[BIT_W];

  // CONTROL WORD DECODE
  logic [11:0] word_sync;
  logic        word_is_control;
  logic        word_is_start;
  logic        word_is_capture;
  logic        word_is_end;
  logic        word_mask_follows;

  assign word_sync = i_bus.data[BUS_WIDTH-1:4];
  assign word_is_control = (word_sync == CTRL_SYNC) && !i_bus.data[3];
  assign word_is_start = word_is_control && (i_bus.data[1:0] == OP_START);
  assign word_is_capture = word_is_control && (i_bus.data[1:0] == OP_CAPTURE);
  assign word_is_end = word_is_control && (i_bus.data[1:0] == OP_END);
  assign word_mask_follows = i_bus.data[2];

  // STREAM COUNTING
  phase_e                  phase_r;
  logic [WORD_INDEX_W-1:0] word_index_r;
  logic [COUNT_W-1:0]      slices_left_r;  // data slices after the current one
  logic                    framing_r;
  logic                    take;
  logic                    start_taken;
  logic                    capture_taken;
  logic                    end_taken;
  logic                    slice_last_word;
  logic                    in_shift_range;

  assign take = i_bus.valid && cfg.enable && !framing_r;
  assign start_taken = take && (phase_r == PH_IDLE) && word_is_start;
  assign capture_taken = take && (phase_r == PH_CONTROL) && word_is_capture;
  assign end_taken = take && (phase_r == PH_CONTROL) && word_is_end;
  assign slice_last_word = word_index_r == ((phase_r == PH_MASK) ? i_geometry.mask_words
                                                                 : i_geometry.words);
  assign in_shift_range = slices_left_r <= cfg.shift_length;

  always_ff @(posedge clk) begin
    if (!i_rst_n || cfg_written) begin
      phase_r <= PH_IDLE;
      word_index_r <= '0;
      slices_left_r <= '0;
      framing_r <= 1'b0;
    end else if (take) begin
      case (phase_r)
        PH_IDLE: begin
          if (word_is_start) begin
            phase_r <= word_mask_follows ? PH_MASK : PH_DATA;
            word_index_r <= '0;
            slices_left_r <= i_geometry.slices;
          end
        end
        PH_MASK: begin
          if (slice_last_word) begin
            phase_r <= PH_DATA;
            word_index_r <= '0;
          end else begin
            word_index_r <= word_index_r + 1'b1;
          end
        end
        PH_DATA: begin
          if (slice_last_word) begin
            word_index_r <= '0;
            if (slices_left_r == '0) begin
              phase_r <= PH_CONTROL;
            end else begin
              slices_left_r <= slices_left_r - 1'b1;
            end
          end else begin
            word_index_r <= word_index_r + 1'b1;
          end
        end
        PH_CONTROL: begin
          if (word_is_capture) begin
            phase_r <= word_mask_follows ? PH_MASK : PH_DATA;
            slices_left_r <= i_geometry.slices;
          end else if (word_is_end) begin
            phase_r <= PH_IDLE;
          end else begin
            phase_r <= PH_IDLE;
            framing_r <= 1'b1;
          end
        end
        default: begin
          phase_r <= PH_IDLE;
        end
      endcase
    end
  end

  // FIELD CAPTURE
  // Words are kept by their place in the field, so the extraction shifts depend
  // on the configuration only.
  logic [WORD_INDEX_W-1:0]            field_base;
  logic [WORD_INDEX_W:0]              field_word;
  logic                               field_slot_load;
  logic [FIELD_WORDS-1:0][BUS_WIDTH-1:0] field_slot_r;
  logic                               data_ready_r;  // last field word taken in the previous cycle
  logic                               mask_ready_r;

  assign field_base = (phase_r == PH_MASK) ? cfg.mask_offset[OFFSET_W-1:BIT_W]
                                           : cfg.offset[OFFSET_W-1:BIT_W];
  assign field_word = {1'b0, word_index_r} - {1'b0, field_base};
  assign field_slot_load = take && ((phase_r == PH_MASK) || (phase_r == PH_DATA))
      && !field_word[WORD_INDEX_W] && (field_word < (WORD_INDEX_W + 1)'(FIELD_WORDS));

  always_ff @(posedge clk) begin
    for (int k = 0; k < FIELD_WORDS; k++) begin
      if (field_slot_load && (field_word[1:0] == 2'(k))) begin
        field_slot_r[k] <= i_bus.data;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n || cfg_written) begin
      data_ready_r <= 1'b0;
      mask_ready_r <= 1'b0;
    end else begin
      data_ready_r <= take && (phase_r == PH_DATA) && (word_index_r == field_last_word)
          && in_shift_range;
      mask_ready_r <= take && (phase_r == PH_MASK)
          && (word_index_r == mask_last_word);
    end
  end

  // FIELD EXTRACTION
  logic [FIELD_WORDS*BUS_WIDTH-1:0] field_window;
  logic [BIT_W-1:0]                 low_shift;
  logic [CHANNELS-1:0]              low_bits;  // stimulus, or mask bits after a mask slice

  assign field_window = field_slot_r;
  assign low_shift = mask_ready_r ? cfg.mask_offset[BIT_W-1:0] : cfg.offset[BIT_W-1:0];
  assign low_bits = CHANNELS'(field_window >> low_shift) & channel_mask;

  // CAPTURE HANDSHAKE
  logic                armed_r;  // CAPTURE taken, request not yet raised
  logic                request_r;
  logic [WINDOW_W-1:0] wait_r;
  logic                handshake_open;
  logic                request_rise;
  logic                request_done;

  // A shift decided in this cycle would land at or before the acknowledge.
  assign handshake_open = armed_r || (request_r && !i_capture_ack);
  assign request_rise = armed_r && !i_capture_ack;
  assign request_done = request_r && i_capture_ack;

  always_ff @(posedge clk) begin
    if (!i_rst_n || cfg_written || framing_r) begin
      armed_r <= 1'b0;
      request_r <= 1'b0;
      wait_r <= '0;
    end else begin
      if (request_rise) begin
        armed_r <= 1'b0;
        request_r <= 1'b1;
        wait_r <= '0;
      end else if (request_done) begin
        request_r <= 1'b0;
      end else if (request_r && (wait_r != cfg.window)) begin
        wait_r <= wait_r + 1'b1;
      end

      if (capture_taken && !handshake_open) begin
        armed_r <= 1'b1;
      end
    end
  end

  // SCAN ENABLE
  logic start_seen_r;
  logic end_seen_r;
  logic scan_en_r;

  always_ff @(posedge clk) begin
    if (!i_rst_n || cfg_written) begin
      start_seen_r <= 1'b0;
      end_seen_r <= 1'b0;
      scan_en_r <= 1'b0;
    end else begin
      start_seen_r <= start_taken;
      end_seen_r <= end_taken;
      if (framing_r || end_seen_r || armed_r) begin
        scan_en_r <= 1'b0;
      end else if (start_seen_r && !armed_r && !request_r) begin
        scan_en_r <= 1'b1;
      end else if (request_done && (phase_r != PH_IDLE)) begin
        scan_en_r <= 1'b1;
      end
    end
  end

  // SHIFT
  logic                shift_next;
  logic                shift_r;
  logic [CHANNELS-1:0] scan_in_r;
  logic [CHANNELS-1:0] response_r;
  logic                insert_r;
  logic                split_shift;
  logic                split_r;
  bus_word_t [STAGES-1:0] stage_r;

  assign shift_next = data_ready_r && !handshake_open && !framing_r;

  // The word before the last field word is two stages on in the shift cycle. When it
  // is a gap, the earlier expected word has already passed the insertion point, so
  // the slice is returned unchanged and marked split.
  assign split_shift = shift_r && !compare_on && expected_two_words
      && !stage_r[STAGES-2].valid;

  always_ff @(posedge clk) begin
    if (!i_rst_n || cfg_written) begin
      shift_r <= 1'b0;
      scan_in_r <= '0;
      insert_r <= 1'b0;
      split_r <= 1'b0;
    end else begin
      shift_r <= shift_next;
      scan_in_r <= shift_next ? low_bits : '0;
      insert_r <= shift_r && !compare_on && !split_shift;
      if (split_shift) begin
        split_r <= 1'b1;
      end
    end
  end

  // Loaded every cycle, because it is read only in the cycle after a shift.
  always_ff @(posedge clk) begin
    response_r <= i_scan_out;
  end

  // OVERRUN
  logic overrun_r;
  logic late_ack;
  logic slice_dropped;
  logic ack_still_high;

  assign late_ack = request_r && !i_capture_ack && (wait_r == cfg.window);
  assign slice_dropped = data_ready_r && handshake_open && !framing_r;
  assign ack_still_high = capture_taken && i_capture_ack;

  always_ff @(posedge clk) begin
    if (!i_rst_n || cfg_written) begin
      overrun_r <= 1'b0;
    end else if (late_ack || slice_dropped || ack_still_high) begin
      overrun_r <= 1'b1;
    end
  end

  // PATTERN COUNT
  logic [COUNT_W-1:0] pattern_count_r;

  always_ff @(posedge clk) begin
    if (!i_rst_n || cfg_written) begin
      pattern_count_r <= '0;
    end else if (capture_taken || end_taken) begin
      pattern_count_r <= pattern_count_r + 1'b1;
    end
  end

  // COMPARE
  logic               fail_r;
  logic [COUNT_W-1:0] fail_count_r;

  if (COMPARE_EN) begin : g_compare
    logic [CHANNELS-1:0] mask_r;
    logic [BIT_W:0]      expected_shift;  // expected bit 0 in the field window
    logic [CHANNELS-1:0] expected_r;  // held for the shift cycle only
    logic                mismatch_r;

    assign expected_shift = {1'b0, cfg.offset[BIT_W-1:0]} + {1'b0, cfg.channels} + 1'b1;

    always_ff @(posedge clk) begin
      expected_r <= CHANNELS'(field_window >> expected_shift);
    end

    always_ff @(posedge clk) begin
      if (!i_rst_n || cfg_written) begin
        mask_r <= '0;
        mismatch_r <= 1'b0;
        fail_r <= 1'b0;
        fail_count_r <= '0;
      end else begin
        if (mask_ready_r) begin
          mask_r <= low_bits;
        end

        mismatch_r <= shift_r && compare_on
            && |((expected_r ^ i_scan_out) & channel_mask & ~mask_r);

        if (mismatch_r) begin
          fail_r <= 1'b1;
          if (fail_count_r != '1) begin
            fail_count_r <= fail_count_r + 1'b1;
          end
        end
      end
    end
  end else begin : g_no_compare
    assign fail_r = 1'b0;
    assign fail_count_r = '0;
  end

  // BUS PIPELINE
  bus_word_t               out_r;
  logic [INSERT_W-1:0]     insert_bits;
  logic [INSERT_W-1:0]     insert_mask;
  bus_word_t               stage_last_next;
  bus_word_t               out_next;

  assign insert_bits = (INSERT_W'(response_r & channel_mask) << insert_shift)
      & {INSERT_W{insert_r}};
  assign insert_mask = (INSERT_W'(channel_mask) << insert_shift) & {INSERT_W{insert_r}};

  // The upper half goes to the last field word, entering the last stage, and the
  // lower half to the word before it, entering the output register.
  always_comb begin
    stage_last_next = stage_r[STAGES-2];
    stage_last_next.data = (stage_r[STAGES-2].data & ~insert_mask[INSERT_W-1:BUS_WIDTH])
        | insert_bits[INSERT_W-1:BUS_WIDTH];

    out_next = stage_r[STAGES-1];
    out_next.data = (stage_r[STAGES-1].data & ~insert_mask[BUS_WIDTH-1:0])
        | insert_bits[BUS_WIDTH-1:0];
    if (!cfg.enable) begin
      out_next = i_bus;
    end
  end

  // Only the valid bits are reset.
  always_ff @(posedge clk) begin
    stage_r[0] <= i_bus;
    for (int k = 1; k < STAGES - 1; k++) begin
      stage_r[k] <= stage_r[k-1];
    end
    stage_r[STAGES-1] <= stage_last_next;
    out_r <= out_next;

    if (!i_rst_n) begin
      for (int k = 0; k < STAGES; k++) begin
        stage_r[k].valid <= 1'b0;
      end
      out_r.valid <= 1'b0;
    end
  end

  // STATUS SEGMENT
  node_status_t status;

  assign status = '{
      split: split_r,
      pattern_count: pattern_count_r,
      fail_count: fail_count_r,
      busy: phase_r != PH_IDLE,
      framing: framing_r,
      overrun: overrun_r,
      fail: fail_r
  };

  // verilator lint_off PINCONNECTEMPTY
  shk_cfg_status #(
    .WIDTH(NODE_STATUS_W),
    .CMD_MASK('0)
  ) u_status_seg (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_scan_ctl(i_scan_ctl),
    .i_sel(i_status_sel),
    .i_si(i_status_si),
    .o_so(o_status_so),
    .i_value(status),
    .o_captured(),
    .o_command()
  );
  // verilator lint_on PINCONNECTEMPTY

  // OUTPUTS
  assign o_bus = out_r;
  assign o_enable = cfg.enable;
  assign o_busy = status.busy;
  assign o_scan_in = scan_in_r;
  assign o_scan_en = scan_en_r;
  assign o_shift_en = shift_r;
  assign o_capture_req = request_r;
  assign o_fail = fail_r;
  assign o_overrun = overrun_r;
  assign o_framing_error = framing_r;
  assign o_split = split_r;

  // ASSERTIONS
  // The configuration shifts in place while its SIB is open, so the window and the
  // handshake may change under the checks until the write ends the handshake.
  logic assert_off;

  assign assert_off = !i_rst_n || cfg_written || framing_r || i_cfg_sel;

  a_request_held : assert property (@(posedge clk) disable iff (assert_off)
    i_rst_n && request_r && !i_capture_ack |=> request_r);

  a_no_shift_in_capture : assert property (@(posedge clk) disable iff (!i_rst_n)
    !(shift_r && request_r));

  a_scan_en_off_in_capture : assert property (@(posedge clk) disable iff (!i_rst_n)
    !(scan_en_r && request_r));

  a_shift_needs_scan_en : assert property (@(posedge clk) disable iff (!i_rst_n)
    shift_r |-> scan_en_r);

  a_one_handshake_phase : assert property (@(posedge clk) disable iff (!i_rst_n)
    !(armed_r && request_r));

  a_request_after_ack_low : assert property (@(posedge clk) disable iff (assert_off)
    $past(i_rst_n) && $rose(request_r) |-> !$past(i_capture_ack));

  a_wait_in_window : assert property (@(posedge clk) disable iff (assert_off)
    request_r |-> wait_r <= cfg.window);

  a_word_index_in_slice : assert property (@(posedge clk) disable iff (!i_rst_n)
    (phase_r == PH_MASK) |-> word_index_r <= i_geometry.mask_words);

  a_word_index_in_data : assert property (@(posedge clk) disable iff (!i_rst_n)
    (phase_r == PH_DATA) |-> word_index_r <= i_geometry.words);

  a_control_word_aligned : assert property (@(posedge clk) disable iff (!i_rst_n)
    (phase_r == PH_CONTROL) |-> word_index_r == '0);

  a_framing_stops_core : assert property (@(posedge clk) disable iff (!i_rst_n || cfg_written)
    i_rst_n && framing_r |=> !scan_en_r && !shift_r && !request_r);

  a_fail_count_sets_fail : assert property (@(posedge clk) disable iff (!i_rst_n)
    fail_count_r != '0 |-> fail_r);

  a_scan_in_only_when_shifting : assert property (@(posedge clk) disable iff (!i_rst_n)
    !shift_r |-> scan_in_r == '0);

  // Bus data is not reset, so only valid words are compared.
  a_deselected_latency : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && !cfg.enable |=> (out_r.valid == $past(i_bus.valid))
                    && (!out_r.valid || out_r.data == $past(i_bus.data)));

  // Scan enable falls in cycle c + 2 of a CAPTURE that arms a handshake, even while the
  // acknowledge of the previous one is still high and the request waits for it to fall.
  a_scan_en_off_after_armed : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && armed_r |=> !scan_en_r);

endmodule
