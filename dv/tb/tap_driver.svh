// IEEE 1149.1 TAP driver with a model of the instruction and the pin-bus enable.

// INSTRUCTIONS
localparam logic [3:0] IR_IDCODE = 4'b0001;
localparam logic [3:0] IR_SETUP = 4'b1000;
localparam logic [3:0] IR_PINBUS = 4'b1001;
localparam logic [3:0] IR_BYPASS = 4'b1111;
localparam logic [3:0] IR_CAPTURE_VALUE = 4'b0101;
localparam int IR_BITS = 4;
localparam logic [31:0] IDCODE_VALUE = 32'h1535_0001;

typedef enum int {
  TAP_RESET_STATE,
  TAP_IDLE,
  TAP_SHIFT_DR_STATE
} tap_state_t;

int tck_half = 2;  // TCK half period in clk cycles
bit tap_sample_early = 1'b0;  // also sample TDO one clk before the rising edge
bit tap_check_tdo_en = 1'b1;
int tap_settle_cycles = 4;  // clk cycles after a scan, so its update has acted
int tap_pause_at = -1;  // the next IR or DR scan pauses after this many shifts, once
int tap_pause_cycles = 3;  // TCK cycles spent in Pause-DR or Pause-IR

tap_state_t tap_state = TAP_RESET_STATE;
logic [3:0] tap_ir_model = IR_IDCODE;
bit tap_pinbus_model = 1'b0;
logic [3:0] tap_ir_captured;

function automatic bit tap_owns(); /*verilator no_inline_task*/
  return tap_ir_model == IR_SETUP || tap_ir_model == IR_PINBUS || tap_pinbus_model;
endfunction

// Every SIB closes when the network changes master.
function automatic void tap_model_set(logic [3:0] ir, bit pinbus); /*verilator no_inline_task*/
  bit owned;
  owned = tap_owns();
  tap_ir_model = ir;
  tap_pinbus_model = pinbus;
  if (owned != tap_owns()) net_close_all();
endfunction

// TAP reset by i_trst_n or by Test-Logic-Reset
function automatic void tap_model_trst(); /*verilator no_inline_task*/
  tap_model_set(IR_IDCODE, 1'b0);
  tap_state = TAP_RESET_STATE;
endfunction

// i_rst_n resets the TAP together with the setup network.
function automatic void tap_model_reset_all(); /*verilator no_inline_task*/
  tap_ir_model = IR_IDCODE;
  tap_pinbus_model = 1'b0;
  tap_state = TAP_RESET_STATE;
endfunction

// ONE TCK CYCLE
// TMS and TDI change with the falling edge, and TDO is sampled just before
// the rising edge. Every pin changes on a falling clk edge, half a cycle away
// from the DUT's sampling edge.
task automatic tap_clock(input bit tms, input bit tdi, input bit shifting, output logic tdo); /*verilator no_inline_task*/
  logic early;
  i_tms = tms;
  i_tdi = tdi;
  repeat (tck_half - 1) @(negedge clk);
  early = o_tdo;
  @(negedge clk);
  tdo = o_tdo;
  if (shifting && tap_sample_early && early !== tdo) begin
    tb_error($sformatf("TDO one clk before the rising TCK edge was %b, at the edge %b", early, tdo
             ));
  end
  if (tap_check_tdo_en && o_tdo_en !== shifting) begin
    tb_error($sformatf("o_tdo_en is %b at a rising TCK edge, expected %b", o_tdo_en, shifting));
  end
  i_tck = 1'b1;
  repeat (tck_half) @(negedge clk);
  i_tck = 1'b0;
endtask

task automatic tap_settle(); /*verilator no_inline_task*/
  repeat (tap_settle_cycles) @(negedge clk);
endtask

// From Exit1 through Pause and Exit2, then back to Shift or on to Update
task automatic tap_pause(input bit resume); /*verilator no_inline_task*/
  logic tdo;
  tap_clock(1'b0, 1'b0, 1'b0, tdo);
  repeat (tap_pause_cycles) tap_clock(1'b0, 1'b0, 1'b0, tdo);
  tap_clock(1'b1, 1'b0, 1'b0, tdo);
  tap_clock(!resume, 1'b0, 1'b0, tdo);
endtask

// SCAN ENGINE
// Every TCK cycle is driven by this one process. The scan tasks below only
// hand it a job, so that a simulator which inlines tasks does not copy the
// TCK loops and the wide vectors into every call site. Scans of up to 64 bits
// use the short data fields.
typedef enum int {
  TAP_JOB_RESET,
  TAP_JOB_IR,
  TAP_JOB_DR,
  TAP_JOB_DR_BEGIN
} tap_job_t;

bit tap_job_pending = 1'b0;
tap_job_t tap_job_kind;
int tap_job_bits;
bit tap_job_short;
logic [4095:0] tap_job_din;
logic [4095:0] tap_job_dout;
logic [63:0] tap_job_short_din;
logic [63:0] tap_job_short_dout;

task automatic tap_run_job(input tap_job_t kind, input int bits, input bit short_data); /*verilator no_inline_task*/
  tap_job_kind = kind;
  tap_job_bits = bits;
  tap_job_short = short_data;
  tap_job_pending = 1'b1;
  wait (!tap_job_pending);
endtask

initial begin : tap_engine
  logic tdo;
  logic din;
  bit   last;
  bit   pause;
  int   pause_at;
  forever begin
    wait (tap_job_pending);
    tap_job_dout = 'x;
    tap_job_short_dout = 'x;
    pause_at = tap_job_kind == TAP_JOB_DR_BEGIN ? -1 : tap_pause_at;
    if (tap_job_kind != TAP_JOB_RESET) tap_pause_at = -1;
    if (pause_at > tap_job_bits) tb_error("TAP driver: pause after the last shift");
    if (tap_job_kind == TAP_JOB_RESET) begin
      repeat (5) tap_clock(1'b1, 1'b0, 1'b0, tdo);
      tap_model_trst();
      tap_clock(1'b0, 1'b0, 1'b0, tdo);
      tap_state = TAP_IDLE;
    end else begin
      if (tap_state == TAP_SHIFT_DR_STATE) tb_error("TAP driver: a scan was left in Shift-DR");
      if (tap_state == TAP_RESET_STATE) tap_clock(1'b0, 1'b0, 1'b0, tdo);
      tap_state = TAP_IDLE;

      // Select-DR, Select-IR for an instruction, Capture
      tap_clock(1'b1, 1'b0, 1'b0, tdo);
      if (tap_job_kind == TAP_JOB_IR) tap_clock(1'b1, 1'b0, 1'b0, tdo);
      tap_clock(1'b0, 1'b0, 1'b0, tdo);

      // Shift, or Exit1 straight from Capture when no shift comes first
      tap_clock(tap_job_bits == 0 || pause_at == 0, 1'b0, 1'b0, tdo);
      if (pause_at == 0) tap_pause(tap_job_bits > 0);
      for (int i = 0; i < tap_job_bits; i++) begin
        pause = i == pause_at - 1;
        last  = (i == tap_job_bits - 1 && tap_job_kind != TAP_JOB_DR_BEGIN) || pause;
        din   = tap_job_short ? tap_job_short_din[i] : tap_job_din[i];
        tap_clock(last, din, 1'b1, tdo);
        if (tap_job_short) tap_job_short_dout[i] = tdo;
        else tap_job_dout[i] = tdo;
        if (pause) tap_pause(i < tap_job_bits - 1);
      end

      // Exit1, Update, Run-Test/Idle. A pause after the last shift leaves
      // Exit2 for Update.
      if (tap_job_kind == TAP_JOB_DR_BEGIN) begin
        tap_state = TAP_SHIFT_DR_STATE;
      end else begin
        if (pause_at != tap_job_bits) tap_clock(1'b1, 1'b0, 1'b0, tdo);
        tap_clock(1'b0, 1'b0, 1'b0, tdo);
      end
    end
    if (tap_job_kind != TAP_JOB_DR_BEGIN) tap_settle();
    tap_job_pending = 1'b0;
  end
end

// RESET BY TMS
task automatic tap_reset(); /*verilator no_inline_task*/
  tap_run_job(TAP_JOB_RESET, 0, 1'b1);
endtask

// INSTRUCTION SCAN
// din[i] is the i-th bit shifted in. The last four bits shifted in become
// the instruction.
task automatic tap_ir_scan(input int bits, input logic [63:0] din, output logic [63:0] dout); /*verilator no_inline_task*/
  logic [3:0] code;
  tap_job_short_din = din;
  tap_run_job(TAP_JOB_IR, bits, 1'b1);
  dout = tap_job_short_dout;
  for (int i = 0; i < IR_BITS; i++) code[i] = din[bits-IR_BITS+i];
  tap_model_set(code, tap_pinbus_model);
endtask

task automatic tap_ir(input logic [3:0] code); /*verilator no_inline_task*/
  logic [63:0] dout;
  tap_ir_scan(IR_BITS, 64'(code), dout);
  tap_ir_captured = dout[3:0];
  if (dout[3:0] !== IR_CAPTURE_VALUE) begin
    tb_error($sformatf("IR captured %b, expected %b", dout[3:0], IR_CAPTURE_VALUE));
  end
endtask

// DATA SCAN
// din[i] is the i-th bit shifted in and dout[i] the i-th bit out.
task automatic tap_dr(input int bits, input logic [4095:0] din, output logic [4095:0] dout); /*verilator no_inline_task*/
  tap_job_din = din;
  tap_run_job(TAP_JOB_DR, bits, 1'b0);
  dout = tap_job_dout;
endtask

task automatic tap_dr_short(input int bits, input logic [63:0] din, output logic [63:0] dout); /*verilator no_inline_task*/
  tap_job_short_din = din;
  tap_run_job(TAP_JOB_DR, bits, 1'b1);
  dout = tap_job_short_dout;
endtask

// Leaves the TAP in Shift-DR after the given shifts, for a reset in mid-scan.
task automatic tap_dr_begin(input int bits, input logic [4095:0] din, output logic [4095:0] dout); /*verilator no_inline_task*/
  tap_job_din = din;
  tap_run_job(TAP_JOB_DR_BEGIN, bits, 1'b0);
  dout = tap_job_dout;
endtask

// TAP RESET PIN
// Returns on the falling clk edge at which i_trst_n rises, with TCK low and
// TMS low, so a test can start the next access at once.
task automatic tap_trst(input int cycles); /*verilator no_inline_task*/
  @(negedge clk);
  i_tck = 1'b0;
  i_tms = 1'b0;
  i_trst_n = 1'b0;
  repeat (cycles) @(negedge clk);
  i_trst_n = 1'b1;
  tap_model_trst();
endtask

// One rising TCK edge at the next falling clk edge, with TMS already set.
// Only for the first edge after a reset, where TCK has been low long enough.
task automatic tap_rise_next(); /*verilator no_inline_task*/
  @(negedge clk);
  i_tck = 1'b1;
  repeat (tck_half) @(negedge clk);
  i_tck = 1'b0;
  if (tap_state == TAP_RESET_STATE && i_tms == 1'b0) tap_state = TAP_IDLE;
endtask

// PIN-BUS ENABLE
// The captured value is checked against the model.
task automatic pinbus_rw(input bit en, output logic captured); /*verilator no_inline_task*/
  logic [63:0] dout;
  if (tap_ir_model != IR_PINBUS) tap_ir(IR_PINBUS);
  tap_dr_short(1, 64'(en), dout);
  captured = dout[0];
  if (captured !== tap_pinbus_model) begin
    tb_error($sformatf("pin-bus enable captured %b, expected %b", captured, tap_pinbus_model));
  end
  tap_model_set(tap_ir_model, en);
endtask

task automatic pinbus_set(input bit en); /*verilator no_inline_task*/
  logic captured;
  pinbus_rw(en, captured);
endtask

// Writes the expected value back, so the enable is unchanged when it reads
// as expected.
task automatic pinbus_get(output logic en); /*verilator no_inline_task*/
  pinbus_rw(tap_pinbus_model, en);
endtask
