// Equivalence miter of the bus pipe, each copy behind its own bus segment SIB, against its copy with a mutant applied.
module mutant_pipe_miter
  import shk_pkg::*;
#(
  parameter int unsigned BUS_SEGMENTS = 2
) (
  input logic clk,
  input logic i_rst_n,
  input logic i_pinbus_en,
  input bus_word_t i_tbus,
  input bus_word_t i_ist_bus,
  input bus_word_t [NUM_NODES-1:0] i_node_bus,
  input logic [NUM_NODES-1:0] i_node_enable,
  input logic i_fbm_select,
  input bus_word_t i_fbm_word,
  input bus_word_t i_tbus1,
  input bus_word_t i_ist_bus1,
  input scan_ctl_t i_scan_ctl,
  input logic i_clear,
  input logic i_sib_si,
  input geometry_t i_geometry
);

  // The top locks the slot's SIB in the build with one segment.
  localparam bit SIB_LOCK = (BUS_SEGMENTS == 1);

  typedef struct packed {
    bus_word_t [NUM_NODES-1:0] node_bus;
    bus_word_t tbus;
    logic [LATENCY_W-1:0] latency;
    bus_word_t tbus1;
    logic [LATENCY_W-1:0] latency1;
    geometry_t geometry1;
    logic parallel;
    logic sib_so;
    logic sib_open;
  } outputs_t;

  outputs_t golden;
  outputs_t mutant;
  logic golden_cfg_so;
  logic mutant_cfg_so;

  // DESIGN
  shk_pipe #(
    .PIPE_STAGES(1),
    .BUS_SEGMENTS(BUS_SEGMENTS)
  ) u_golden (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_pinbus_en(i_pinbus_en),
    .i_fbm_select(i_fbm_select),
    .i_fbm_word(i_fbm_word),
    .i_tbus(i_tbus),
    .i_ist_bus(i_ist_bus),
    .o_node_bus(golden.node_bus),
    .i_node_bus(i_node_bus),
    .i_node_enable(i_node_enable),
    .o_tbus(golden.tbus),
    .o_latency(golden.latency),
    .i_tbus1(i_tbus1),
    .i_ist_bus1(i_ist_bus1),
    .o_tbus1(golden.tbus1),
    .o_latency1(golden.latency1),
    .i_scan_ctl(i_scan_ctl),
    .i_cfg_sel(golden.sib_open),
    .i_cfg_si(i_sib_si),
    .o_cfg_so(golden_cfg_so),
    .i_geometry(i_geometry),
    .o_geometry1(golden.geometry1),
    .o_parallel(golden.parallel)
  );

  shk_cfg_sib u_golden_sib (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_clear),
    .i_lock(SIB_LOCK),
    .i_scan_ctl(i_scan_ctl),
    .i_si(i_sib_si),
    .i_seg_so(golden_cfg_so),
    .o_so(golden.sib_so),
    .o_open(golden.sib_open)
  );

  // MUTANT
  shk_pipe_mutant #(
    .PIPE_STAGES(1),
    .BUS_SEGMENTS(BUS_SEGMENTS)
  ) u_mutant (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_pinbus_en(i_pinbus_en),
    .i_fbm_select(i_fbm_select),
    .i_fbm_word(i_fbm_word),
    .i_tbus(i_tbus),
    .i_ist_bus(i_ist_bus),
    .o_node_bus(mutant.node_bus),
    .i_node_bus(i_node_bus),
    .i_node_enable(i_node_enable),
    .o_tbus(mutant.tbus),
    .o_latency(mutant.latency),
    .i_tbus1(i_tbus1),
    .i_ist_bus1(i_ist_bus1),
    .o_tbus1(mutant.tbus1),
    .o_latency1(mutant.latency1),
    .i_scan_ctl(i_scan_ctl),
    .i_cfg_sel(mutant.sib_open),
    .i_cfg_si(i_sib_si),
    .o_cfg_so(mutant_cfg_so),
    .i_geometry(i_geometry),
    .o_geometry1(mutant.geometry1),
    .o_parallel(mutant.parallel)
  );

  shk_cfg_sib u_mutant_sib (
    .clk(clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_clear),
    .i_lock(SIB_LOCK),
    .i_scan_ctl(i_scan_ctl),
    .i_si(i_sib_si),
    .i_seg_so(mutant_cfg_so),
    .o_so(mutant.sib_so),
    .o_open(mutant.sib_open)
  );

  // RESET AT START
  // The first cycle is a reset, from the same arbitrary state in both copies, and the outputs
  // are compared from the next cycle on.
  `define SAME(path) (u_golden.path == u_mutant.path)

  logic started_r;
  logic same_start;

  initial started_r = 1'b0;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
  end

  assign same_start = `SAME(in_r) && `SAME(out_r) && `SAME(latency_r) && `SAME(latency1_r);

  for (genvar n = 1; n < NUM_NODES; n++) begin : g_same_link
    always_comb begin
      if (!started_r) begin
        assume (`SAME(g_link[n].g_stages.valid_r) && `SAME(g_link[n].g_stages.data_r));
      end
    end
  end

  if (BUS_SEGMENTS == 2) begin : g_same_segment1
    always_comb begin
      if (!started_r) begin
        assume (`SAME(g_slot.u_slot.shift_r) && `SAME(g_segment1_in.in1_r)
                && `SAME(g_segment1_out.out1_r));
      end
    end
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
      assume (same_start);
      assume ((u_golden_sib.shift_r == u_mutant_sib.shift_r) && (u_golden_sib.open_r == u_mutant_sib.open_r));
    end
  end

  // OUTPUTS EQUAL
  // The pipe's own scan output reaches the network only through its SIB, so the SIB's
  // outputs stand for it.
  always_comb begin
    if (started_r) begin
      a_outputs : assert (golden == mutant);
    end
  end

endmodule
