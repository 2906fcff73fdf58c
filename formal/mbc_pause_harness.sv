// Pause counter of a March controller, for every code and index width, against a reference count.
module mbc_pause_harness
  import shk_pkg::*;
#(
  parameter int unsigned WIDTHS = 6
) (
  input logic clk,
  input logic i_rst_n,
  input logic [WIDTHS-1:0] i_on_pause,
  input logic [WIDTHS-1:0] i_count,
  input logic [WIDTHS-1:0][PAUSE_MANTISSA_W-1:0] i_mantissa,
  input logic [WIDTHS-1:0][PAUSE_EXPONENT_W-1:0] i_exponent,
  input logic [WIDTHS-1:0][17:0] i_index  // the index register's value outside pauses
);

  // SIZES
  // Index widths of the small and the default memory table, and the widest the table allows.
  localparam int unsigned LOW_WIDTHS[WIDTHS] = '{5, 7, 10, 12, 14, 18};
  localparam int unsigned PRESCALE_W = PAUSE_EXPONENT_MAX + 2;
  localparam int unsigned TICKS_W = PAUSE_MANTISSA_W + 1;
  localparam int unsigned AGE_W = TICKS_W + PRESCALE_W;
  localparam logic [AGE_W-1:0] LONGEST = AGE_W'(31) << PRESCALE_W;

  logic started_r;

  initial started_r = 1'b0;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  for (genvar k = 0; k < WIDTHS; k++) begin : g_width
    localparam int unsigned LOW_W = LOW_WIDTHS[k];

    // DESIGN
    // The index register loads the counter's next value in every counted cycle, as in the
    // controller, and takes any value outside a pause.
    logic [LOW_W-1:0] low_r;
    logic [LOW_W-1:0] low_next;
    logic pause_end;
    logic pausing;

    shk_mbc_pause #(
      .LOW_W(LOW_W)
    ) u_pause (
      .clk(clk),
      .i_rst_n(i_rst_n),
      .i_on_pause(i_on_pause[k]),
      .i_count(i_count[k]),
      .i_mantissa(i_mantissa[k]),
      .i_exponent(i_exponent[k]),
      .i_low(low_r),
      .i_low_up(low_r + 1'b1),
      .o_low_next(low_next),
      .o_end(pause_end),
      .o_pausing(pausing)
    );

    always_ff @(posedge clk) begin
      low_r <= i_count[k] ? low_next : LOW_W'(i_index[k]);
    end

    // REFERENCE
    // A pause begins at a counted cycle after one that was not counted or ended a pause.
    // age_r counts its cycles before this one, and the code is taken at its first cycle.
    logic in_pause_r;
    logic pausing_r;
    logic [AGE_W-1:0] age_r;
    logic [PAUSE_MANTISSA_W-1:0] mantissa_r;
    logic [PAUSE_EXPONENT_W-1:0] exponent_r;
    logic moved_r;  // the code changed since the first cycle
    logic [PAUSE_MANTISSA_W-1:0] mantissa;
    logic [PAUSE_EXPONENT_W-1:0] exponent;
    logic moved;
    logic [4:0] shift;
    logic [AGE_W-1:0] duration;
    logic [PRESCALE_W-1:0] prescaler;

    always_ff @(posedge clk) begin
      pausing_r <= i_rst_n && i_count[k];
      if (!i_rst_n || !i_count[k] || pause_end) begin
        in_pause_r <= 1'b0;
        age_r <= '0;
        moved_r <= 1'b0;
      end else begin
        in_pause_r <= 1'b1;
        age_r <= age_r + 1'b1;
        moved_r <= moved;
        mantissa_r <= mantissa;
        exponent_r <= exponent;
      end
    end

    assign mantissa = in_pause_r ? mantissa_r : i_mantissa[k];
    assign exponent = in_pause_r ? exponent_r : i_exponent[k];
    assign moved = moved_r || (i_mantissa[k] != mantissa) || (i_exponent[k] != exponent);
    assign shift = (exponent > 5'(PAUSE_EXPONENT_MAX) ? 5'(PAUSE_EXPONENT_MAX) : exponent) + 5'd2;
    assign duration = AGE_W'(5'd16 + 5'(mantissa)) << shift;
    assign prescaler = {u_pause.high_r, low_r};

    // ENVIRONMENT
    // The controller counts only on a pause element, and once the pause has begun it counts
    // in every cycle that it stays on the element, because no operation is left to issue.
    always_comb begin
      if (i_count[k]) assume (i_on_pause[k]);
      if (in_pause_r && i_on_pause[k]) assume (i_count[k]);
    end

    // PROPERTIES
    // With the code unchanged the pause ends exactly at its D-th cycle, and whatever the code
    // does it ends by the largest D. The invariants below make both inductive.
    always_comb begin
      if (started_r && i_rst_n) begin
        a_pause_exact : assert (!i_count[k] || moved || (pause_end == (age_r == duration - 1'b1)));
        a_pause_bounded : assert (!i_count[k] || (age_r < LONGEST - 1'b1) ||
            ((age_r == LONGEST - 1'b1) && pause_end));
        a_pausing : assert (pausing == pausing_r);
        a_started : assert (u_pause.started_r == in_pause_r);
        a_age_started : assert (in_pause_r == (age_r != '0));
        a_prescaler_age : assert (!in_pause_r || (prescaler == age_r[PRESCALE_W-1:0]));
        a_ticks_bounded : assert (!in_pause_r || ((u_pause.ticks_left_r != '0) &&
            (32'(age_r >> PRESCALE_W) + 32'(u_pause.ticks_left_r) <= 31)));
        a_ticks_exact : assert (!in_pause_r || moved_r ||
            ((age_r < duration) &&
             (32'(u_pause.ticks_left_r) == 16 + 32'(mantissa_r) - 32'(age_r >> shift))));
      end
    end
  end

endmodule
