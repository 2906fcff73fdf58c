// Duration counter of a March pause element, with the index register as its low part.
module shk_mbc_pause
  import shk_pkg::*;
#(
  parameter int unsigned LOW_W = 8  // width of the index register
) (
  input  logic clk,
  input  logic i_rst_n,
  input  logic i_on_pause,  // the sequence stands on a pause element
  input  logic i_count,  // the pause counts this cycle
  input  logic [PAUSE_MANTISSA_W-1:0] i_mantissa,
  input  logic [PAUSE_EXPONENT_W-1:0] i_exponent,
  input  logic [LOW_W-1:0] i_low,  // index register
  input  logic [LOW_W-1:0] i_low_up,  // index register plus one
  output logic [LOW_W-1:0] o_low_next,  // index register after a counted cycle
  output logic o_end,  // last cycle of the pause
  output logic o_pausing
);

  // The prescaler ticks when its low min(exponent, 18) + 2 bits are all ones, and the pause
  // ends at the tick that takes the count of 16 + mantissa ticks to zero. The index register
  // is idle during a pause, so it forms the prescaler's low bits.
  localparam int unsigned PRESCALE_W = PAUSE_EXPONENT_MAX + 2;
  localparam int unsigned HIGH_W = PRESCALE_W - LOW_W;
  localparam int unsigned TICKS_W = PAUSE_MANTISSA_W + 1;

  logic started_r;  // the pause has counted its first cycle
  logic pausing_r;
  logic [HIGH_W-1:0] high_r;
  logic [TICKS_W-1:0] ticks_left_r;
  logic [PRESCALE_W-1:0] prescaler;
  logic [PRESCALE_W:0] carry;  // the bits below are all ones
  logic [PAUSE_EXPONENT_W-1:0] tap;
  logic tick;

  // TICK
  // The increment's carries give every tap, so no shifter is needed.
  assign prescaler = {high_r, i_low};

  assign carry = {carry[PRESCALE_W-1:0] & prescaler, 1'b1};

  assign tap = (i_exponent > PAUSE_EXPONENT_W'(PAUSE_EXPONENT_MAX)) ?
      PAUSE_EXPONENT_W'(PAUSE_EXPONENT_MAX) : i_exponent;
  assign tick = carry[tap+PAUSE_EXPONENT_W'(2)];
  assign o_end = started_r && tick && (ticks_left_r == TICKS_W'(1));

  // COUNT
  // The first cycle stands for prescaler value 0, so the prescaler leaves it at 1. Hold comes
  // late in the cycle and matters only in the first cycle, which loads constants, so the wide
  // registers step without it and only the two flags below see it.
  assign o_low_next = started_r ? i_low_up : LOW_W'(1);

  always_ff @(posedge clk) begin
    if (i_on_pause) begin
      if (!started_r) begin
        high_r <= '0;
        ticks_left_r <= {1'b1, i_mantissa};
      end else begin
        high_r <= high_r ^ carry[PRESCALE_W-1:LOW_W];
        if (tick) begin
          ticks_left_r <= ticks_left_r - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      pausing_r <= 1'b0;
    end else begin
      started_r <= i_count && !o_end;
      pausing_r <= i_count;
    end
  end

  assign o_pausing = pausing_r;

  // ASSERTIONS
  // A reference count of the cycles of the pause, and the duration of the code seen at its first
  // cycle. The exact duration holds while the code stays as it was.
  localparam int unsigned AGE_W = TICKS_W + PRESCALE_W;
  localparam logic [AGE_W-1:0] LONGEST = AGE_W'((1 << TICKS_W) - 1) << PRESCALE_W;

  logic [AGE_W-1:0] age_r;  // counted cycles of the pause before this one
  logic [PAUSE_MANTISSA_W-1:0] mantissa_r;
  logic [PAUSE_EXPONENT_W-1:0] exponent_r;
  logic code_moved_r;
  logic [AGE_W-1:0] duration;
  int unsigned shift;

  always_ff @(posedge clk) begin
    if (!i_rst_n || !i_count || o_end) begin
      age_r <= '0;
      code_moved_r <= 1'b0;
    end else begin
      age_r <= age_r + 1'b1;
      if (!started_r) begin
        mantissa_r <= i_mantissa;
        exponent_r <= i_exponent;
      end else if ((i_mantissa != mantissa_r) || (i_exponent != exponent_r)) begin
        code_moved_r <= 1'b1;
      end
    end
  end

  assign shift = (int'(exponent_r) > PAUSE_EXPONENT_MAX ? PAUSE_EXPONENT_MAX : int'(exponent_r)) + 2;
  assign duration = AGE_W'(16 + int'(mantissa_r)) << shift;

  a_first_not_end : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_end |-> started_r);

  a_count_on_pause : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_count |-> i_on_pause);

  a_started_counts_on : assert property (@(posedge clk) disable iff (!i_rst_n)
    started_r && i_on_pause |-> i_count);

  a_started_counts : assert property (@(posedge clk) disable iff (!i_rst_n)
    started_r == (age_r != '0));

  a_pause_exact : assert property (@(posedge clk) disable iff (!i_rst_n)
    (i_count && started_r && !code_moved_r && (i_mantissa == mantissa_r) &&
     (i_exponent == exponent_r)) |-> (o_end == (age_r == duration - 1'b1)));

  a_pause_bounded : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_count |-> (age_r < LONGEST - 1'b1) || ((age_r == LONGEST - 1'b1) && o_end));

  a_pausing_follows : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> (o_pausing == $past(i_count)));

endmodule
