// Stimulus delivery of one scan node at a small size, against a stream tracker of its own.
module node_harness
  import shk_pkg::*;
(
  input logic clk,
  input bus_word_t i_bus,
  input geometry_t i_geometry,
  input logic [CHANNELS-1:0] i_scan_out,
  input logic i_capture_ack,
  input logic i_status_sel
);

  localparam int unsigned SLICE_BITS = 2 * BUS_WIDTH;  // at most two words a slice

  // DESIGN
  logic [CHANNELS-1:0] scan_in;
  logic scan_en;
  logic shift_en;
  logic capture_req;
  logic started_r;
  scan_ctl_t scan_ctl;

  // The first cycle writes the configuration segment, whose content is free within the
  // small size, so the node starts idle with that configuration.
  assign scan_ctl = '{capture: 1'b0, shift: 1'b0, update: !started_r};

  /* verilator lint_off PINCONNECTEMPTY */
  shk_node #(
    .COMPARE_EN(1'b1)
  ) u_node (
    .clk(clk),
    .i_rst_n(1'b1),
    .i_scan_ctl(scan_ctl),
    .i_cfg_sel(!started_r),
    .i_cfg_si(1'b0),
    .o_cfg_so(),
    .i_status_sel(i_status_sel),
    .i_status_si(1'b0),
    .o_status_so(),
    .i_geometry(i_geometry),
    .i_bus(i_bus),
    .o_bus(),
    .o_enable(),
    .o_scan_in(scan_in),
    .o_scan_en(scan_en),
    .o_shift_en(shift_en),
    .o_capture_req(capture_req),
    .i_scan_out(i_scan_out),
    .i_capture_ack(i_capture_ack),
    .o_fail(),
    .o_overrun(),
    .o_framing_error()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // CONFIGURATION
  // Two channels or one, a data slice of one or two words, one mask word and at most two
  // slices a pattern. The field may cross the word boundary.
  logic [3:0] channels;  // C - 1
  logic [7:0] offset;
  logic [7:0] mask_offset;
  logic [15:0] shift_length;  // S - 1
  geometry_t geometry_r;

  assign channels = u_node.cfg.channels;
  assign offset = u_node.cfg.offset;
  assign mask_offset = u_node.cfg.mask_offset;
  assign shift_length = u_node.cfg.shift_length;

  initial started_r = 1'b0;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
    geometry_r <= geometry_r;
  end

  always_comb begin
    assume (i_geometry == geometry_r);
    assume (geometry_r.words <= 4'd1);
    assume (geometry_r.mask_words == 4'd0);
    assume (geometry_r.slices <= 16'd1);
    assume (u_node.cfg.enable);
    assume (channels <= 4'd1);
    assume ({1'b0, offset} + 9'd2 * (9'(channels) + 9'd1) <= 9'd16 * (9'(geometry_r.words) + 9'd1));
    assume ({1'b0, mask_offset} + 9'(channels) + 9'd1 <= 9'd16);
    if (!started_r) assume (!i_bus.valid);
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

  // CHECKS
  always_ff @(posedge clk) begin
    if (started_r) begin
      a_shift : assert (shift_en == (due_r[1] && !open_now));
      if (shift_en) a_stimulus : assert (scan_in[1:0] == stimulus_r[1]);
      a_request : assert (capture_req == open_now);
    end
  end

endmodule
