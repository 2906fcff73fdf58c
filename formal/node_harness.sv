// Stimulus delivery and returned data of one scan node at a small size, against a stream tracker of its own.
module node_harness
  import shk_pkg::*;
(
  input logic clk,
  input bus_word_t i_bus,
  input geometry_t i_geometry,
  input logic [CHANNELS-1:0] i_scan_out,
  input logic i_capture_ack,
  input logic i_status_sel,
  input logic i_cfg_shift,
  input logic i_cfg_update,
  input logic i_cfg_si
);

  localparam int unsigned SLICE_BITS = 2 * BUS_WIDTH;  // at most two words a slice
  localparam int unsigned RETURN_STAGES = NODE_LATENCY;

  // DESIGN
  logic [CHANNELS-1:0] scan_in;
  logic scan_en;
  logic shift_en;
  logic capture_req;
  logic split;
  bus_word_t bus_out;
  logic started_r;
  scan_ctl_t scan_ctl;

  // The first cycle writes the configuration segment, whose content is free within the
  // small size, so the node starts idle with that configuration. Later writes shift in
  // free bits between pattern sets.
  assign scan_ctl = '{
      capture: 1'b0,
      shift: started_r && i_cfg_shift,
      update: !started_r || i_cfg_update
  };

  /* verilator lint_off PINCONNECTEMPTY */
  shk_node #(
    .COMPARE_EN(1'b1)
  ) u_node (
    .clk(clk),
    .i_rst_n(1'b1),
    .i_scan_ctl(scan_ctl),
    .i_cfg_sel(1'b1),
    .i_cfg_si(i_cfg_si),
    .o_cfg_so(),
    .i_status_sel(i_status_sel),
    .i_status_si(1'b0),
    .o_status_so(),
    .i_geometry(i_geometry),
    .i_bus(i_bus),
    .o_bus(bus_out),
    .o_enable(),
    .o_busy(),
    .o_scan_in(scan_in),
    .o_scan_en(scan_en),
    .o_shift_en(shift_en),
    .o_capture_req(capture_req),
    .i_scan_out(i_scan_out),
    .i_capture_ack(i_capture_ack),
    .o_fail(),
    .o_overrun(),
    .o_framing_error(),
    .o_split(split)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // CONFIGURATION
  // Two channels or one, a data slice of one or two words, one mask word and at most two
  // slices a pattern. The field may cross the word boundary. The limits hold from each
  // write on, and between pattern sets the segment may be shifted and written again.
  logic [3:0] channels;  // C - 1
  logic [7:0] offset;
  logic [7:0] mask_offset;
  logic [15:0] shift_length;  // S - 1
  logic compare;
  geometry_t geometry_r;
  logic cfg_open_r;  // shifted and not yet written
  logic cfg_legal;

  assign channels = u_node.cfg.channels;
  assign offset = u_node.cfg.offset;
  assign mask_offset = u_node.cfg.mask_offset;
  assign shift_length = u_node.cfg.shift_length;
  assign compare = u_node.cfg.compare;
  assign cfg_legal = !cfg_open_r && !scan_ctl.shift;

  initial started_r = 1'b0;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
    geometry_r <= geometry_r;
    if (!started_r) cfg_open_r <= 1'b0;
    else cfg_open_r <= (cfg_open_r || i_cfg_shift) && !i_cfg_update;
  end

  always_comb begin
    assume (i_geometry == geometry_r);
    assume (geometry_r.words <= 4'd1);
    assume (geometry_r.mask_words == 4'd0);
    assume (geometry_r.slices <= 16'd1);
    if (cfg_legal) begin
      assume (u_node.cfg.enable);
      assume (channels <= 4'd1);
      assume ({1'b0, offset} + 9'd2 * (9'(channels) + 9'd1) <= 9'd16 * (9'(geometry_r.words) + 9'd1));
      assume ({1'b0, mask_offset} + 9'(channels) + 9'd1 <= 9'd16);
    end
    if (!started_r) assume (!i_bus.valid);
    if (started_r) assume (!(i_cfg_shift && i_cfg_update));
  end

  // STREAM TRACKER
  // A well-formed pattern set: START, then per pattern an optional mask slice, P data slices
  // of W words and CAPTURE or END. Words while idle are free, and only START leaves idle.
  typedef enum logic [1:0] {
    TRACK_IDLE,
    TRACK_MASK,
    TRACK_DATA,
    TRACK_CONTROL
  } track_e;

  track_e track_r;
  logic [3:0] word_r;
  logic [15:0] slice_r;
  logic [BUS_WIDTH-1:0] first_word_r;
  logic control_ok;
  logic is_start;
  logic is_capture;
  logic is_end;

  assign control_ok = i_bus.data[15:4] == 12'hA5C && !i_bus.data[3];
  assign is_start = control_ok && i_bus.data[1:0] == 2'b01;
  assign is_capture = control_ok && i_bus.data[1:0] == 2'b10;
  assign is_end = control_ok && i_bus.data[1:0] == 2'b11;

  always_comb begin
    if (i_bus.valid && track_r == TRACK_CONTROL) assume (is_capture || is_end);
  end

  always_ff @(posedge clk) begin
    if (!started_r) begin
      track_r <= TRACK_IDLE;
      word_r <= '0;
      slice_r <= '0;
    end else if (i_bus.valid) begin
      unique case (track_r)
        TRACK_IDLE: begin
          if (is_start) begin
            track_r <= i_bus.data[2] ? TRACK_MASK : TRACK_DATA;
            word_r <= '0;
            slice_r <= '0;
          end
        end
        TRACK_MASK: begin
          track_r <= TRACK_DATA;
          word_r <= '0;
        end
        TRACK_DATA: begin
          if (word_r == geometry_r.words) begin
            word_r <= '0;
            if (slice_r == geometry_r.slices) track_r <= TRACK_CONTROL;
            else slice_r <= slice_r + 1'b1;
          end else begin
            word_r <= word_r + 1'b1;
          end
          if (word_r == '0) first_word_r <= i_bus.data;
        end
        TRACK_CONTROL: begin
          slice_r <= '0;
          if (is_capture) track_r <= i_bus.data[2] ? TRACK_MASK : TRACK_DATA;
          else track_r <= TRACK_IDLE;
        end
      endcase
    end
  end

  // EXPECTED SHIFTS
  // The shift of a slice comes two cycles after the word holding the field's last bit, with
  // stimulus bit i of the slice at bit O + i. Slices before the last S of a pattern shift not.
  logic [4:0] field_end;
  logic [0:0] last_word;
  logic [SLICE_BITS-1:0] slice_bits;
  logic [1:0] stimulus;
  logic in_range;
  logic due;
  logic [1:0] due_r;
  logic [1:0][1:0] stimulus_r;

  assign field_end = 5'(offset + 8'd2 * (8'(channels) + 8'd1) - 8'd1);
  assign last_word = field_end[4];
  assign slice_bits = last_word ? {i_bus.data, first_word_r} : {16'h0, i_bus.data};
  assign in_range = (geometry_r.slices - slice_r) <= shift_length;
  assign due = started_r && i_bus.valid && track_r == TRACK_DATA &&
               word_r == 4'(last_word) && in_range;

  always_comb begin
    for (int i = 0; i < 2; i++) stimulus[i] = slice_bits[5'(offset) + 5'(i)];
    if (channels == 4'd0) stimulus[1] = 1'b0;
  end

  always_ff @(posedge clk) begin
    due_r <= {due_r[0], due && started_r};
    stimulus_r <= {stimulus_r[0], stimulus};
    if (!started_r) due_r <= '0;
  end

  // HANDSHAKE
  // The request is high from two cycles after CAPTURE until the acknowledge is seen, and a
  // slice whose shift falls in that time is dropped. The clock controller acknowledges only
  // a request, and the stream leaves the handshake closed before the next CAPTURE.
  logic [1:0] capture_r;
  logic open_r;
  logic open_now;

  assign open_now = open_r || capture_r[1];

  always_comb begin
    if (i_capture_ack) assume (open_now);
    if (i_bus.valid && track_r == TRACK_CONTROL && is_capture) assume (!open_now && !capture_r[0]);
  end

  always_ff @(posedge clk) begin
    if (!started_r) begin
      capture_r <= '0;
      open_r <= 1'b0;
    end else begin
      capture_r <= {capture_r[0], i_bus.valid && track_r == TRACK_CONTROL && is_capture};
      open_r <= open_now && !i_capture_ack;
    end
  end

  // RETURNED STREAM
  // Words leave NODE_LATENCY cycles after they arrive. With compare off, the response of a
  // shift replaces the expected bits O + C + i of its slice, in the last field word and, when
  // they span two words, in the word before it, unless that word arrived earlier than one
  // cycle before the last one. Then the slice is returned as it came and split is set.
  bus_word_t [RETURN_STAGES-1:0] return_r;
  logic [1:0][3:0] expected_index;  // bit within its word
  logic [1:0] expected_last;  // in the last field word
  logic [1:0] channel_on;
  logic [2:0] age_r;  // the node's stages start free and hold only harness words from cycle 5
  logic two_words;
  logic insert;
  logic split_now;
  logic split_r;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      logic [5:0] position;
      position = 6'(offset) + 6'(channels) + 6'd1 + 6'(i);
      channel_on[i] = (i == 0) || (channels != 4'd0);
      expected_last[i] = position[4] == last_word;
      expected_index[i] = position[3:0];
    end
  end

  // The word before the last field word is two stages on at the shift.
  assign two_words = channel_on[1] && (expected_last[0] != expected_last[1]);
  assign insert = due_r[1] && !open_now && !compare;
  assign split_now = insert && two_words && !return_r[2].valid;

  always_ff @(posedge clk) begin
    return_r[0] <= i_bus;
    for (int k = 1; k < RETURN_STAGES; k++) return_r[k] <= return_r[k-1];
    if (insert && !split_now) begin
      for (int i = 0; i < 2; i++) begin
        if (channel_on[i] && expected_last[i]) return_r[2].data[expected_index[i]] <= i_scan_out[i];
        if (channel_on[i] && !expected_last[i]) return_r[3].data[expected_index[i]] <= i_scan_out[i];
      end
    end
    if (!started_r) begin
      for (int k = 0; k < RETURN_STAGES; k++) return_r[k].valid <= 1'b0;
      age_r <= '0;
      split_r <= 1'b0;
    end else begin
      if (age_r != 3'(RETURN_STAGES)) age_r <= age_r + 1'b1;
      if (scan_ctl.update) split_r <= 1'b0;
      else if (split_now) split_r <= 1'b1;
    end
  end

  // A configuration write comes only once the node and the returned stream are quiet.
  logic quiet;

  assign quiet = track_r == TRACK_IDLE && due_r == '0 && !open_now && capture_r == '0 &&
                 !shift_en;

  always_comb begin
    if (started_r && (i_cfg_shift || i_cfg_update)) begin
      assume (quiet);
      for (int k = 0; k < RETURN_STAGES; k++) assume (!return_r[k].valid);
    end
    if (started_r && (cfg_open_r || i_cfg_shift || i_cfg_update)) assume (!i_bus.valid);
  end

  // CHECKS
  always_ff @(posedge clk) begin
    if (started_r) begin
      a_shift : assert (shift_en == (due_r[1] && !open_now));
      if (shift_en) a_stimulus : assert (scan_in[1:0] == stimulus_r[1]);
      a_request : assert (capture_req == open_now);
      if (age_r == 3'(RETURN_STAGES)) begin
        a_return_valid : assert (bus_out.valid == return_r[RETURN_STAGES-1].valid);
        if (bus_out.valid) a_return_data : assert (bus_out.data == return_r[RETURN_STAGES-1].data);
      end
      a_split : assert (split == split_r);
    end
  end

  // COVERS
  // The cover run must reach each of these, so that the proof cannot pass for want of traffic.
  logic crossing;  // the field crosses into the last word of a two-word slice
  logic [7:0] shift_offset_r;
  logic shifted_r;
  logic offset_changed;
  logic second_pattern_r;
  logic [1:0] masks_r;  // mask slices in the pattern set
  logic [2:0] changed_insert_r;  // insertion after an offset change, on its way out

  assign crossing = geometry_r.words == 4'd1 && offset < 8'd16 && last_word;
  assign offset_changed = shifted_r && shift_offset_r != offset;

  always_ff @(posedge clk) begin
    if (!started_r) begin
      shifted_r <= 1'b0;
      second_pattern_r <= 1'b0;
      masks_r <= '0;
    end else begin
      if (shift_en) begin
        shifted_r <= 1'b1;
        shift_offset_r <= offset;
      end
      if (capture_r[1]) second_pattern_r <= 1'b1;
      if (i_bus.valid && track_r == TRACK_MASK && masks_r != 2'd3) masks_r <= masks_r + 1'b1;
      if (i_bus.valid && track_r == TRACK_IDLE && is_start) begin
        second_pattern_r <= 1'b0;
        masks_r <= '0;
      end
    end
    changed_insert_r <= {changed_insert_r[1:0], insert && crossing && offset_changed};
    if (!started_r) changed_insert_r <= '0;
  end

  always_ff @(posedge clk) begin
    if (started_r) begin
      c_crossing : cover (shift_en && crossing && geometry_r.slices == 16'd1);
      c_crossing_after_capture : cover (shift_en && crossing && second_pattern_r && !compare);
      c_offset_change : cover (shift_en && crossing && offset_changed);
      c_offset_change_returned : cover (changed_insert_r[2] && bus_out.valid);
      c_two_patterns : cover (due && slice_r == 16'd1 && geometry_r.words == 4'd1 && masks_r == 2'd2
                              && second_pattern_r);
      c_split : cover (split_now);
      c_gap_in_field : cover (insert && crossing && !two_words && !return_r[2].valid);
      c_dropped : cover (due_r[1] && open_now);
    end
  end

endmodule
