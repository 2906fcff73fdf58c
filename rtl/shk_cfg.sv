// Setup network top with the slot chain, the global segment and the master select.
module shk_cfg
  import shk_pkg::*;
#(
  parameter bit IST_EN = 1'b1,
  parameter bit BIRA_EN = 1'b1,
  parameter bit COMPARE_EN = 1'b1
) (
  input  logic clk,
  input  logic i_rst_n,

  // masters
  input  scan_strobe_t i_tap_scan,
  input  logic i_tap_owner,
  output logic o_tap_tdo,
  input  scan_strobe_t i_ist_scan,
  input  logic i_ist_owner,
  output logic o_ist_tdo,

  // segments
  output scan_ctl_t o_scan_ctl,
  output logic [NUM_SEGS-1:0] o_seg_sel,
  output logic [NUM_SEGS-1:0] o_seg_si,
  input  logic [NUM_SEGS-1:0] i_seg_so,
  input  logic [NUM_SEGS-1:0] i_seg_lock,  // per slot, capture 0 and stay closed
  output logic o_chain_dropped,  // the chain SIB closes on a change of master

  // global segment
  input  logic [LATENCY_W-1:0] i_latency,
  output geometry_t o_geometry
);

  // GLOBAL SEGMENT FIELDS
  localparam int unsigned WORDS_LSB = 0;
  localparam int unsigned MASK_WORDS_LSB = 4;
  localparam int unsigned SLICES_LSB = 8;
  localparam int unsigned LATENCY_LSB = 24;
  localparam int unsigned BUILD_W = 3;
  localparam logic [GLOBAL_SEG_W-1:0] GLOBAL_RO_MASK = {
    {BUILD_W{1'b1}}, {LATENCY_W{1'b1}}, LATENCY_LSB'(0)
  };

  // Only these SIBs can be locked. The other lock bits are tied low outside, and leaving
  // them out saves two gates a slot, because the unit boundary is kept in synthesis.
  localparam logic [NUM_SEGS-1:0] LOCKABLE = (NUM_SEGS'(1) << SEG_CHAIN)
      | (NUM_SEGS'(1) << SEG_LBIST_CFG) | (NUM_SEGS'(1) << SEG_LBIST_STATUS)
      | (NUM_SEGS'(1) << SEG_LBIST_SIG) | (NUM_SEGS'(1) << SEG_FBM_CFG)
      | (NUM_SEGS'(1) << SEG_FBM_STATUS) | (NUM_SEGS'(1) << SEG_SCHED_CFG)
      | (NUM_SEGS'(1) << SEG_SCHED_STATUS) | (NUM_SEGS'(1) << SEG_BUS_CFG);

  typedef enum logic [1:0] {
    OWNER_NONE = 2'd0,
    OWNER_TAP = 2'd1,
    OWNER_IST = 2'd2
  } owner_e;

  // MASTER SELECT
  owner_e owner;
  owner_e owner_r;
  logic owner_change;
  scan_strobe_t scan;

  always_comb begin
    if (i_tap_owner) begin
      owner = OWNER_TAP;
      scan = i_tap_scan;
    end else if (i_ist_owner) begin
      owner = OWNER_IST;
      scan = i_ist_scan;
    end else begin
      owner = OWNER_NONE;
      scan = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      owner_r <= OWNER_NONE;
    end else begin
      owner_r <= owner;
    end
  end

  // Every SIB closes at the end of the cycle in which the owner changes.
  assign owner_change = (owner != owner_r);

  assign o_scan_ctl.capture = scan.capture;
  assign o_scan_ctl.shift = scan.shift;
  assign o_scan_ctl.update = scan.update;

  // SLOT CHAIN
  logic [NUM_SEGS-1:0] sib_so;
  logic [NUM_SEGS-1:0] sib_open;
  logic global_so;

  for (genvar k = 0; k < NUM_SEGS; k++) begin : g_slot
    logic slot_si;
    logic hosted_so;
    logic lock;

    if (k == NUM_SEGS - 1) begin : g_tdi
      assign slot_si = scan.tdi;
    end else begin : g_link
      assign slot_si = sib_so[k+1];
    end

    if (k == SEG_GLOBAL) begin : g_global
      assign hosted_so = global_so;
    end else begin : g_unit
      assign hosted_so = i_seg_so[k];
    end

    if (LOCKABLE[k]) begin : g_lock
      assign lock = i_seg_lock[k];
    end else begin : g_free
      assign lock = 1'b0;
    end

    shk_cfg_sib u_sib (
      .clk(clk),
      .i_rst_n(i_rst_n),
      .i_clear(owner_change),
      .i_lock(lock),
      .i_scan_ctl(o_scan_ctl),
      .i_si(slot_si),
      .i_seg_so(hosted_so),
      .o_so(sib_so[k]),
      .o_open(sib_open[k])
    );

    assign o_seg_si[k] = slot_si;
  end

  assign o_seg_sel = sib_open;
  assign o_tap_tdo = sib_so[SEG_GLOBAL];
  assign o_ist_tdo = sib_so[SEG_GLOBAL];

  // A scan cut off by a change of master can leave the shadow registers part-shifted, so
  // the fuse manager reloads them.
  assign o_chain_dropped = owner_change & sib_open[SEG_CHAIN];

  // GLOBAL SEGMENT
  logic [GLOBAL_SEG_W-1:0] global_value;
  logic [GLOBAL_SEG_W-1:0] global_ro_value;
  logic global_written;

  assign global_ro_value = {COMPARE_EN, BIRA_EN, IST_EN, i_latency, LATENCY_LSB'(0)};

  shk_cfg_seg #(
    .WIDTH(GLOBAL_SEG_W),
    .RESET('0),
    .RO_MASK(GLOBAL_RO_MASK)
  ) u_global (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_scan_ctl(o_scan_ctl),
    .i_sel(sib_open[SEG_GLOBAL]),
    .i_si(o_seg_si[SEG_GLOBAL]),
    .o_so(global_so),
    .i_ro_value(global_ro_value),
    .o_value(global_value),
    .o_written(global_written)
  );

  assign o_geometry.words = global_value[WORDS_LSB+:4];
  assign o_geometry.mask_words = global_value[MASK_WORDS_LSB+:4];
  assign o_geometry.slices = global_value[SLICES_LSB+:16];

  // ASSERTIONS
  a_strobe_onehot : assert property (@(posedge clk) disable iff (!i_rst_n)
    $onehot0({o_scan_ctl.capture, o_scan_ctl.shift, o_scan_ctl.update}));

  a_no_owner_no_strobe : assert property (@(posedge clk) disable iff (!i_rst_n)
    (owner == OWNER_NONE) |-> (o_scan_ctl == '0));

  a_owner_change_closes : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && owner_change |=> (o_seg_sel == '0));

  a_lock_in_lockable : assert property (@(posedge clk) disable iff (!i_rst_n)
    (i_seg_lock & ~LOCKABLE) == '0);

  a_locked_closed : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> ($past(i_seg_lock) & ~$past(o_seg_sel) & o_seg_sel) == '0);

  a_chain_dropped_closes : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_chain_dropped |=> !o_seg_sel[SEG_CHAIN]);

  a_chain_closed_by_update : assert property (@(posedge clk) disable iff (!i_rst_n)
    $fell(o_seg_sel[SEG_CHAIN])
    |-> $past(o_chain_dropped) || $past(o_scan_ctl.update) || $past(!i_rst_n));

  a_chain_dropped_pulse : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && o_chain_dropped |=> !o_chain_dropped);

  a_global_write_in_path : assert property (@(posedge clk) disable iff (!i_rst_n)
    global_written |-> o_seg_sel[SEG_GLOBAL]);

  a_global_capture : assert property (@(posedge clk) disable iff (!i_rst_n)
    i_rst_n && (o_seg_sel[SEG_GLOBAL] && o_scan_ctl.capture)
    |=> (global_value[GLOBAL_SEG_W-1:LATENCY_LSB]
         == {COMPARE_EN, BIRA_EN, IST_EN, $past(i_latency)}));

  a_global_so_tied : assert property (@(posedge clk) disable iff (!i_rst_n)
    !i_seg_so[SEG_GLOBAL]);

endmodule
