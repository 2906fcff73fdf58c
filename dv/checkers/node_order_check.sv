// Stimulus order of a scan node, followed from the bus words and the configuration.
`timescale 1ns / 1ps

module node_order_check
  import shk_pkg::*;
(
  input logic                  clk,
  input logic                  i_rst_n,
  input logic [NODE_CFG_W-1:0] i_cfg_value,
  input logic                  i_cfg_written,
  input geometry_t             i_geometry,
  input bus_word_t             i_bus,
  input logic                  i_capture_ack,
  input logic [CHANNELS-1:0]   o_scan_in,
  input logic                  o_shift_en,
  input logic                  o_capture_req
);

  localparam int unsigned MAX_WORDS = 16;
  localparam int unsigned SLICE_BITS = MAX_WORDS * BUS_WIDTH;
  localparam int unsigned WORD_INDEX_W = $clog2(MAX_WORDS);

  // CONFIGURATION FIELDS
  logic                    enable;
  logic [3:0]              channels;  // C - 1
  logic [7:0]              offset;
  logic [15:0]             shift_length;  // S - 1
  logic [CHANNELS-1:0]     channel_mask;
  logic [8:0]              field_end;  // bit O + 2C - 1
  logic [WORD_INDEX_W-1:0] field_end_word;

  assign enable = i_cfg_value[0];
  assign channels = i_cfg_value[5:2];
  assign offset = i_cfg_value[13:6];
  assign shift_length = i_cfg_value[37:22];
  assign field_end = 9'(offset) + 9'(channels) + 9'(channels) + 9'd1;
  assign field_end_word = field_end[7:4];

  always_comb begin
    for (int i = 0; i < CHANNELS; i++) begin
      channel_mask[i] = i <= int'(channels);
    end
  end

  // STREAM TRACKER
  typedef enum logic [1:0] {
    TRACK_IDLE,
    TRACK_MASK,
    TRACK_DATA,
    TRACK_CONTROL
  } track_e;

  track_e                  track_r;
  logic [WORD_INDEX_W-1:0] word_r;
  logic [15:0]             slice_r;  // data slice within the pattern
  logic                    framed_r;
  logic [SLICE_BITS-1:0]   slice_bits_r;  // words of the current data slice so far
  logic [SLICE_BITS-1:0]   slice_bits;
  logic                    control_ok;
  logic                    is_start;
  logic                    is_capture;
  logic                    is_end;
  logic                    counted;
  logic                    last_word;
  logic                    capture_word;

  assign control_ok = (i_bus.data[15:4] == 12'hA5C) && !i_bus.data[3];
  assign is_start = control_ok && (i_bus.data[1:0] == 2'b01);
  assign is_capture = control_ok && (i_bus.data[1:0] == 2'b10);
  assign is_end = control_ok && (i_bus.data[1:0] == 2'b11);
  assign counted = i_bus.valid && enable && !framed_r;
  assign last_word = word_r == ((track_r == TRACK_MASK) ? i_geometry.mask_words
                                                        : i_geometry.words);
  assign capture_word = counted && (track_r == TRACK_CONTROL) && is_capture;

  always_comb begin
    slice_bits = slice_bits_r;
    slice_bits[BUS_WIDTH*word_r+:BUS_WIDTH] = i_bus.data;
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n || i_cfg_written) begin
      track_r <= TRACK_IDLE;
      word_r <= '0;
      slice_r <= '0;
      framed_r <= 1'b0;
    end else if (counted) begin
      case (track_r)
        TRACK_IDLE: begin
          if (is_start) begin
            track_r <= i_bus.data[2] ? TRACK_MASK : TRACK_DATA;
            word_r <= '0;
            slice_r <= '0;
          end
        end
        TRACK_MASK: begin
          word_r <= last_word ? '0 : word_r + 1'b1;
          if (last_word) track_r <= TRACK_DATA;
        end
        TRACK_DATA: begin
          word_r <= last_word ? '0 : word_r + 1'b1;
          if (last_word) begin
            if (slice_r == i_geometry.slices) track_r <= TRACK_CONTROL;
            else slice_r <= slice_r + 1'b1;
          end
        end
        default: begin
          slice_r <= '0;
          if (is_capture) track_r <= i_bus.data[2] ? TRACK_MASK : TRACK_DATA;
          else track_r <= TRACK_IDLE;
          if (!is_capture && !is_end) framed_r <= 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (counted && (track_r == TRACK_DATA)) slice_bits_r <= slice_bits;
  end

  // DUE SHIFTS
  // The shift of a slice in the shift range comes two cycles after the word holding the
  // field's last bit, with stimulus bit i of the slice at bit O + i.
  logic                due;
  logic [CHANNELS-1:0] stimulus;
  logic                due_r;
  logic [CHANNELS-1:0] stimulus_r[2];
  logic                apply_r;

  assign due = counted && (track_r == TRACK_DATA) && (word_r == field_end_word)
      && ((i_geometry.slices - slice_r) <= shift_length);
  assign stimulus = CHANNELS'(slice_bits >> offset) & channel_mask;

  // HANDSHAKE
  // The request rises once the acknowledge is low after CAPTURE, and stays high until it
  // is seen high. A shift decided while the handshake is open is dropped.
  logic armed_r;
  logic request_r;
  logic open_now;

  assign open_now = armed_r || (request_r && !i_capture_ack);

  always_ff @(posedge clk) begin
    if (!i_rst_n || i_cfg_written || framed_r) begin
      armed_r <= 1'b0;
      request_r <= 1'b0;
    end else begin
      if (armed_r && !i_capture_ack) begin
        armed_r <= 1'b0;
        request_r <= 1'b1;
      end else if (request_r && i_capture_ack) begin
        request_r <= 1'b0;
      end
      if (capture_word && !open_now) armed_r <= 1'b1;
    end
  end

  // EXPECTED SHIFT
  always_ff @(posedge clk) begin
    if (!i_rst_n || i_cfg_written) begin
      due_r <= '0;
      apply_r <= 1'b0;
    end else begin
      due_r <= due;
      apply_r <= due_r && !open_now;
    end
    stimulus_r[0] <= stimulus;
    stimulus_r[1] <= stimulus_r[0];
  end

  // CHECKS
  logic check_on;

  assign check_on = i_rst_n === 1'b1;

  a_shift_only_when_due : assert property (@(posedge clk) disable iff (!check_on)
    o_shift_en |-> apply_r)
  else $error("%m: shift with no slice due");

  a_due_slice_shifted : assert property (@(posedge clk) disable iff (!check_on)
    apply_r |-> o_shift_en)
  else $error("%m: due slice not shifted");

  a_stimulus_in_order : assert property (@(posedge clk) disable iff (!check_on)
    o_shift_en |-> ((o_scan_in ^ stimulus_r[1]) & channel_mask) == '0)
  else $error("%m: scan-in %h, expected %h on channels %h",
              $sampled(o_scan_in), $sampled(stimulus_r[1]), $sampled(channel_mask));

  a_request_follows_capture : assert property (@(posedge clk) disable iff (!check_on)
    o_capture_req == request_r)
  else $error("%m: capture request %b, expected %b", $sampled(o_capture_req),
              $sampled(request_r));

endmodule

bind shk_node node_order_check u_order_check (
  .clk(clk),
  .i_rst_n(i_rst_n),
  .i_cfg_value(cfg_value),
  .i_cfg_written(i_cfg_sel && i_scan_ctl.update),
  .i_geometry(i_geometry),
  .i_bus(i_bus),
  .i_capture_ack(i_capture_ack),
  .o_scan_in(o_scan_in),
  .o_shift_en(o_shift_en),
  .o_capture_req(o_capture_req)
);
