// Lane routing of the two bus segments, with free pins, lanes, node outputs and slot scans.
module seg_harness
  import shk_pkg::*;
(
  input logic clk,
  input logic i_pinbus_en,
  input bus_word_t i_tbus,
  input bus_word_t i_ist_bus,
  input bus_word_t i_tbus1,
  input bus_word_t i_ist_bus1,
  input bus_word_t [NUM_NODES-1:0] i_node_bus,
  input logic [NUM_NODES-1:0] i_node_enable,
  input logic i_fbm_select,
  input bus_word_t i_fbm_word,
  input scan_ctl_t i_scan_ctl,
  input logic i_cfg_sel,
  input logic i_cfg_si
);

  localparam int unsigned FIRST1 = SEGMENT_NODES;
  localparam int unsigned LAST0 = SEGMENT_NODES - 1;

  // RESET
  // The first cycle is a reset, and the slot scans are free from then on, so the mode can
  // change. Each check below holds for a mode that was stable over the cycles it looks at.
  logic started_r;
  logic checking_r;

  initial started_r = 1'b0;
  initial checking_r = 1'b0;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
    checking_r <= started_r;
  end

  // DESIGN
  bus_word_t [NUM_NODES-1:0] node_bus;
  bus_word_t tbus;
  bus_word_t tbus1;
  logic [LATENCY_W-1:0] latency;
  logic [LATENCY_W-1:0] latency1;
  geometry_t geometry1;
  logic parallel;
  logic cfg_so;

  shk_pipe #(
    .PIPE_STAGES(1),
    .BUS_SEGMENTS(2)
  ) u_pipe (
    .clk(clk),
    .i_rst_n(started_r),
    .i_pinbus_en(i_pinbus_en),
    .i_fbm_select(i_fbm_select),
    .i_fbm_word(i_fbm_word),
    .i_tbus(i_tbus),
    .i_ist_bus(i_ist_bus),
    .o_node_bus(node_bus),
    .i_node_bus(i_node_bus),
    .i_node_enable(i_node_enable),
    .o_tbus(tbus),
    .o_latency(latency),
    .i_tbus1(i_tbus1),
    .i_ist_bus1(i_ist_bus1),
    .o_tbus1(tbus1),
    .o_latency1(latency1),
    .i_scan_ctl(i_scan_ctl),
    .i_cfg_sel(i_cfg_sel),
    .i_cfg_si(i_cfg_si),
    .o_cfg_so(cfg_so),
    .i_geometry('0),
    .o_geometry1(geometry1),
    .o_parallel(parallel)
  );

  // SOURCES
  // The word each segment was offered in the previous cycle, from its pins or its lane.
  bus_word_t source0_r;
  bus_word_t source1_r;
  bus_word_t last0_r;
  bus_word_t last7_r;
  bus_word_t fbm_word_r;
  logic fbm_select_r;
  logic parallel_r;

  always_ff @(posedge clk) begin
    source0_r <= i_pinbus_en ? i_tbus : i_ist_bus;
    source1_r <= i_pinbus_en ? i_tbus1 : i_ist_bus1;
    last0_r <= i_node_bus[LAST0];
    last7_r <= i_node_bus[NUM_NODES-1];
    fbm_word_r <= i_fbm_word;
    fbm_select_r <= i_fbm_select;
    parallel_r <= parallel;
  end

  // PROPERTIES
  // Every valid word of pin pair 0 or lane 0 reaches node 0 in the next cycle, once and in
  // order, with its data, and no other word does. In parallel mode the same holds for pin
  // pair 1 or lane 1 and node 4, so no word crosses between the segments.
  always_comb begin
    if (checking_r) begin
      assert (node_bus[0].valid == source0_r.valid);
      assert (!node_bus[0].valid || node_bus[0].data == source0_r.data);
      assert (!parallel || node_bus[FIRST1].valid == source1_r.valid);
      assert (!parallel || !node_bus[FIRST1].valid || node_bus[FIRST1].data == source1_r.data);

      // Returns: pin pair 0 carries segment 0 in parallel mode, or the fail entries while
      // they replace it, pin pair 1 carries segment 1 whatever pin pair 0 returns, and pin
      // pair 1 is idle in serial mode.
      assert (!parallel_r || fbm_select_r || tbus.valid == last0_r.valid);
      assert (!parallel_r || fbm_select_r || !tbus.valid || tbus.data == last0_r.data);
      assert (!fbm_select_r || tbus.valid == fbm_word_r.valid);
      assert (!fbm_select_r || !tbus.valid || tbus.data == fbm_word_r.data);
      assert (!parallel || tbus1.valid == last7_r.valid);
      assert (!parallel || !tbus1.valid || tbus1.data == last7_r.data);
      assert (parallel || parallel_r || fbm_select_r || tbus.valid == last7_r.valid);
      assert (parallel || tbus1 == '0);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{latency, latency1, geometry1, cfg_so};

endmodule
