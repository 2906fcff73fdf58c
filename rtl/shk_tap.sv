// IEEE 1149.1 TAP controller sampled in the system clock.
module shk_tap
  import shk_pkg::*;
#(
  parameter logic [31:0] IDCODE = IDCODE_DEFAULT,
  parameter bit AUTH_EN = 1'b1
) (
  input  logic clk,
  input  logic i_rst_n,
  input  logic i_trst_n,
  input  logic i_tck,
  input  logic i_tms,
  input  logic i_tdi,
  output logic o_tdo,
  output logic o_tdo_en,
  output scan_strobe_t o_scan,
  input  logic i_scan_tdo,
  output logic o_owner,
  output logic o_pinbus_en,
  input  logic i_auth_open,
  output scan_strobe_t o_auth_scan,
  input  logic i_auth_tdo
);

  localparam int unsigned DR_W = 32;

  typedef enum logic [3:0] {
    TEST_LOGIC_RESET = 4'hF,
    RUN_TEST_IDLE = 4'hC,
    SELECT_DR = 4'h7,
    CAPTURE_DR = 4'h6,
    SHIFT_DR = 4'h2,
    EXIT1_DR = 4'h1,
    PAUSE_DR = 4'h3,
    EXIT2_DR = 4'h0,
    UPDATE_DR = 4'h5,
    SELECT_IR = 4'h4,
    CAPTURE_IR = 4'hE,
    SHIFT_IR = 4'hA,
    EXIT1_IR = 4'h9,
    PAUSE_IR = 4'hB,
    EXIT2_IR = 4'h8,
    UPDATE_IR = 4'hD
  } tap_state_e;

  // PIN SYNCHRONIZERS
  logic tck_sync;
  logic tms_sync;
  logic tdi_sync;
  logic trst_sync_n;

  // TCK resets high so that a pin held high at reset release gives no rising edge.
  shk_sync2 #(
    .RESET(1'b1)
  ) u_sync_tck (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_d(i_tck),
    .o_q(tck_sync)
  );

  shk_sync2 #(
    .RESET(1'b1)
  ) u_sync_tms (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_d(i_tms),
    .o_q(tms_sync)
  );

  shk_sync2 #(
    .RESET(1'b0)
  ) u_sync_tdi (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_d(i_tdi),
    .o_q(tdi_sync)
  );

  shk_sync2 #(
    .RESET(1'b0)
  ) u_sync_trst (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_d(i_trst_n),
    .o_q(trst_sync_n)
  );

  // TCK EDGES
  logic tck_prev_r;
  logic tap_rst_n;
  logic tck_rise;
  logic tck_fall;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      tck_prev_r <= 1'b1;
    end else begin
      tck_prev_r <= tck_sync;
    end
  end

  assign tap_rst_n = i_rst_n & trst_sync_n;
  assign tck_rise = tap_rst_n & tck_sync & ~tck_prev_r;
  assign tck_fall = tap_rst_n & ~tck_sync & tck_prev_r;

  // CONTROLLER
  tap_state_e state_r;
  tap_state_e state_nxt;

  always_comb begin
    unique case (state_r)
      TEST_LOGIC_RESET: state_nxt = tms_sync ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE: state_nxt = tms_sync ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_DR: state_nxt = tms_sync ? SELECT_IR : CAPTURE_DR;
      CAPTURE_DR: state_nxt = tms_sync ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR: state_nxt = tms_sync ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR: state_nxt = tms_sync ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR: state_nxt = tms_sync ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR: state_nxt = tms_sync ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR: state_nxt = tms_sync ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_IR: state_nxt = tms_sync ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR: state_nxt = tms_sync ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR: state_nxt = tms_sync ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR: state_nxt = tms_sync ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR: state_nxt = tms_sync ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR: state_nxt = tms_sync ? UPDATE_IR : SHIFT_IR;
      UPDATE_IR: state_nxt = tms_sync ? SELECT_DR : RUN_TEST_IDLE;
      default: state_nxt = TEST_LOGIC_RESET;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!tap_rst_n) begin
      state_r <= TEST_LOGIC_RESET;
    end else if (tck_rise) begin
      state_r <= state_nxt;
    end
  end

  // Capture and shift act on the rising TCK edge, update on the falling edge.
  logic capture_dr;
  logic shift_dr;
  logic update_dr;
  logic capture_ir;
  logic shift_ir;
  logic update_ir;
  logic in_reset_state;

  assign capture_dr = tck_rise & (state_r == CAPTURE_DR);
  assign shift_dr = tck_rise & (state_r == SHIFT_DR);
  assign update_dr = tck_fall & (state_r == UPDATE_DR);
  assign capture_ir = tck_rise & (state_r == CAPTURE_IR);
  assign shift_ir = tck_rise & (state_r == SHIFT_IR);
  assign update_ir = tck_fall & (state_r == UPDATE_IR);
  assign in_reset_state = (state_r == TEST_LOGIC_RESET);

  // INSTRUCTION REGISTER
  logic [IR_W-1:0] ir_shift_r;
  logic [IR_W-1:0] ir_r;
  logic select_idcode;
  logic select_setup;
  logic select_pinbus;
  logic select_auth;
  logic tap_open;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      ir_shift_r <= IR_CAPTURE;
    end else if (capture_ir) begin
      ir_shift_r <= IR_CAPTURE;
    end else if (shift_ir) begin
      ir_shift_r <= {tdi_sync, ir_shift_r[IR_W-1:1]};
    end
  end

  always_ff @(posedge clk) begin
    if (!tap_rst_n || in_reset_state) begin
      ir_r <= IR_IDCODE;
    end else if (update_ir) begin
      ir_r <= ir_shift_r;
    end
  end

  // While locked, SETUP and PINBUS fall back to BYPASS.
  assign tap_open = !AUTH_EN || i_auth_open;
  assign select_idcode = (ir_r == IR_IDCODE);
  assign select_setup = tap_open && (ir_r == IR_SETUP);
  assign select_pinbus = tap_open && (ir_r == IR_PINBUS);
  assign select_auth = AUTH_EN && (ir_r == IR_AUTH);

  // DATA REGISTERS
  // IDCODE, BYPASS and PINBUS share one shift register. The one-bit registers use bit 0.
  logic [DR_W-1:0] dr_shift_r;
  logic pinbus_en_r;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      dr_shift_r <= '0;
    end else if (capture_dr) begin
      dr_shift_r <= select_idcode ? IDCODE : DR_W'(select_pinbus & pinbus_en_r);
    end else if (shift_dr) begin
      dr_shift_r[DR_W-1:1] <= {tdi_sync, dr_shift_r[DR_W-1:2]};
      dr_shift_r[0] <= select_idcode ? dr_shift_r[1] : tdi_sync;
    end
  end

  always_ff @(posedge clk) begin
    if (!tap_rst_n || in_reset_state || !tap_open) begin
      pinbus_en_r <= 1'b0;
    end else if (update_dr && select_pinbus) begin
      pinbus_en_r <= dr_shift_r[0];
    end
  end

  // SETUP NETWORK STROBES
  assign o_scan.capture = capture_dr & select_setup;
  assign o_scan.shift = shift_dr & select_setup;
  assign o_scan.update = update_dr & select_setup;
  assign o_scan.tdi = shift_dr & select_setup & tdi_sync;

  // The enable is gated as well, because it clears only at the end of the first locked cycle.
  assign o_owner = select_setup | select_pinbus | (tap_open & pinbus_en_r);
  assign o_pinbus_en = tap_open & pinbus_en_r;

  // AUTH STROBES
  assign o_auth_scan.capture = capture_dr & select_auth;
  assign o_auth_scan.shift = shift_dr & select_auth;
  assign o_auth_scan.update = update_dr & select_auth;
  assign o_auth_scan.tdi = shift_dr & select_auth & tdi_sync;

  // TDO
  // The mux reads the shift registers directly, so a shifted bit reaches the latch on the
  // same clock edge that shifts it. The latches open while the TCK pin is low, and also in
  // reset, so that both pins are 0 even when TCK is held high from power-up.
  logic tdo_bit;
  logic tdo_d;
  logic tdo_en_d;
  logic latch_open;

  always_comb begin
    if (state_r == SHIFT_IR) begin
      tdo_bit = ir_shift_r[0];
    end else if (select_setup) begin
      tdo_bit = i_scan_tdo;
    end else if (select_auth) begin
      tdo_bit = i_auth_tdo;
    end else begin
      tdo_bit = dr_shift_r[0];
    end
  end

  assign tdo_en_d = (state_r == SHIFT_DR) | (state_r == SHIFT_IR);
  assign tdo_d = tdo_en_d & tdo_bit;
  assign latch_open = ~i_tck | ~i_rst_n;

  shk_latch u_latch_tdo (
    .i_en(latch_open),
    .i_d(tdo_d),
    .o_q(o_tdo)
  );

  shk_latch u_latch_tdo_en (
    .i_en(latch_open),
    .i_d(tdo_en_d),
    .o_q(o_tdo_en)
  );

  // ASSERTIONS
  a_strobe_onehot : assert property (@(posedge clk) disable iff (!i_rst_n)
    $onehot0({o_scan.capture, o_scan.shift, o_scan.update}));

  a_strobe_setup_only : assert property (@(posedge clk) disable iff (!i_rst_n)
    (o_scan.capture || o_scan.shift || o_scan.update) |-> select_setup);

  a_tdi_with_shift : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_scan.tdi |-> o_scan.shift);

  a_strobe_single_cycle : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && (o_scan.capture || o_scan.shift || o_scan.update)
    |=> !(o_scan.capture || o_scan.shift || o_scan.update));

  a_trst_drops_owner : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && !trst_sync_n |=> !o_owner && !o_pinbus_en);

  a_reset_state_drops_owner : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && in_reset_state |=> !o_owner && !o_pinbus_en);

  a_tdo_quiet : assert property (@(posedge clk) disable iff (!i_rst_n)
    !o_tdo_en |-> !o_tdo);

  a_auth_strobe_onehot : assert property (@(posedge clk) disable iff (!i_rst_n)
    $onehot0({o_auth_scan.capture, o_auth_scan.shift, o_auth_scan.update}));

  a_auth_strobe_auth_only : assert property (@(posedge clk) disable iff (!i_rst_n)
    (o_auth_scan.capture || o_auth_scan.shift || o_auth_scan.update) |-> select_auth);

  a_auth_tdi_with_shift : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_auth_scan.tdi |-> o_auth_scan.shift);

  a_locked_no_owner : assert property (@(posedge clk) disable iff (!i_rst_n)
    !tap_open |-> !o_owner && !o_pinbus_en);

  a_locked_no_strobes : assert property (@(posedge clk) disable iff (!i_rst_n)
    !tap_open |-> !(o_scan.capture || o_scan.shift || o_scan.update || o_scan.tdi));

  a_lock_clears_pinbus : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && !tap_open |=> !pinbus_en_r);

  a_locked_captures_zero : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && capture_dr && !tap_open && !select_idcode |=> dr_shift_r[0] == 1'b0);

endmodule
