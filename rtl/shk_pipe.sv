// Test-bus input, inter-node retiming and return registers of both bus segments.
module shk_pipe
  import shk_pkg::*;
#(
  parameter int unsigned PIPE_STAGES = 0,
  parameter int unsigned BUS_SEGMENTS = 2
) (
  input  logic clk,
  input  logic i_rst_n,
  input  logic i_pinbus_en,
  input  bus_word_t i_tbus,
  input  bus_word_t i_ist_bus,
  output bus_word_t [NUM_NODES-1:0] o_node_bus,
  input  bus_word_t [NUM_NODES-1:0] i_node_bus,
  input  logic [NUM_NODES-1:0] i_node_enable,
  output bus_word_t o_tbus,
  output logic [LATENCY_W-1:0] o_latency,
  input  logic i_fbm_select,  // fail entries replace the returned stream
  input  bus_word_t i_fbm_word,

  // pin pair 1 and sequencer lane 1
  input  bus_word_t i_tbus1,
  input  bus_word_t i_ist_bus1,
  output bus_word_t o_tbus1,
  output logic [LATENCY_W-1:0] o_latency1,  // 0 in serial mode

  // bus segment slot
  input  scan_ctl_t i_scan_ctl,
  input  logic i_cfg_sel,
  input  logic i_cfg_si,
  output logic o_cfg_so,
  input  geometry_t i_geometry,
  output geometry_t o_geometry1,  // geometry of segment 1's nodes
  output logic o_parallel
);

  localparam int unsigned MAX_PIPE_STAGES = 2;
  localparam int unsigned DESELECTED_LATENCY = 1;
  localparam int unsigned FIXED_LATENCY =
      2 + NUM_NODES * DESELECTED_LATENCY + (NUM_NODES - 1) * PIPE_STAGES;
  localparam int unsigned SEGMENT_FIXED_LATENCY =
      2 + SEGMENT_NODES * DESELECTED_LATENCY + (SEGMENT_NODES - 1) * PIPE_STAGES;
  localparam int unsigned SELECT_EXTRA = NODE_LATENCY - DESELECTED_LATENCY;
  localparam int unsigned LAST0 = SEGMENT_NODES - 1;  // last node of segment 0
  localparam int unsigned FIRST1 = SEGMENT_NODES;  // first node of segment 1

  // SLOT FIELDS
  localparam int unsigned PARALLEL_BIT = 0;
  localparam int unsigned WORDS_LSB = 1;
  localparam int unsigned MASK_WORDS_LSB = 5;
  localparam int unsigned SLICES_LSB = 9;
  localparam int unsigned LATENCY_LSB = 25;
  localparam logic [BUS_CFG_W-1:0] SLOT_RO_MASK = {{LATENCY_W{1'b1}}, LATENCY_LSB'(0)};

  if (PIPE_STAGES > MAX_PIPE_STAGES) begin : g_bad_stages
    $error("PIPE_STAGES must be 0 to 2");
  end

  if (BUS_SEGMENTS < 1 || BUS_SEGMENTS > 2) begin : g_bad_segments
    $error("BUS_SEGMENTS must be 1 or 2");
  end

  // BUS SEGMENT SLOT
  logic parallel;
  geometry_t slot_geometry;
  logic [LATENCY_W-1:0] latency1_r;

  if (BUS_SEGMENTS == 2) begin : g_slot
    logic [BUS_CFG_W-1:0] slot_value;
    logic slot_written;

    shk_cfg_seg #(
      .WIDTH(BUS_CFG_W),
      .RESET('0),
      .RO_MASK(SLOT_RO_MASK)
    ) u_slot (
      .clk(clk),
      .i_rst_n(i_rst_n),
      .i_scan_ctl(i_scan_ctl),
      .i_sel(i_cfg_sel),
      .i_si(i_cfg_si),
      .o_so(o_cfg_so),
      .i_ro_value({latency1_r, LATENCY_LSB'(0)}),
      .o_value(slot_value),
      .o_written(slot_written)
    );

    assign parallel = slot_value[PARALLEL_BIT];
    assign slot_geometry.words = slot_value[WORDS_LSB+:4];
    assign slot_geometry.mask_words = slot_value[MASK_WORDS_LSB+:4];
    assign slot_geometry.slices = slot_value[SLICES_LSB+:16];

    logic unused_slot;
    assign unused_slot = ^{slot_written, slot_value[BUS_CFG_W-1:LATENCY_LSB]};
  end else begin : g_no_slot
    logic unused_slot;

    assign unused_slot = ^{i_scan_ctl, i_cfg_sel, i_cfg_si};
    assign o_cfg_so = 1'b0;
    assign parallel = 1'b0;
    assign slot_geometry = i_geometry;
  end

  assign o_parallel = parallel;
  assign o_geometry1 = parallel ? slot_geometry : i_geometry;

  // INPUT REGISTER OF SEGMENT 0
  bus_word_t in_r;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      in_r.valid <= 1'b0;
    end else begin
      in_r.valid <= i_pinbus_en ? i_tbus.valid : i_ist_bus.valid;
    end
  end

  always_ff @(posedge clk) begin
    in_r.data <= i_pinbus_en ? i_tbus.data : i_ist_bus.data;
  end

  assign o_node_bus[0] = in_r;

  // RETIMING BETWEEN NODES
  bus_word_t [NUM_NODES-1:1] link;

  for (genvar n = 1; n < NUM_NODES; n++) begin : g_link
    if (PIPE_STAGES == 0) begin : g_wire
      assign link[n] = i_node_bus[n-1];
    end else begin : g_stages
      logic [PIPE_STAGES-1:0] valid_r;
      logic [PIPE_STAGES-1:0][BUS_WIDTH-1:0] data_r;

      always_ff @(posedge clk) begin
        if (!i_rst_n) begin
          valid_r <= '0;
        end else begin
          valid_r <= PIPE_STAGES'({valid_r, i_node_bus[n-1].valid});
        end
      end

      always_ff @(posedge clk) begin
        data_r <= (PIPE_STAGES * BUS_WIDTH)'({data_r, i_node_bus[n-1].data});
      end

      assign link[n].valid = valid_r[PIPE_STAGES-1];
      assign link[n].data = data_r[PIPE_STAGES-1];
    end

    if (n != FIRST1) begin : g_follow
      assign o_node_bus[n] = link[n];
    end
  end

  // SEGMENT 1 INPUT
  // In serial mode node 4 follows node 3 through the released link.
  bus_word_t return0;  // word for pin pair 0's return register

  if (BUS_SEGMENTS == 2) begin : g_segment1_in
    bus_word_t in1_r;

    always_ff @(posedge clk) begin
      if (!i_rst_n) begin
        in1_r.valid <= 1'b0;
      end else begin
        in1_r.valid <= i_pinbus_en ? i_tbus1.valid : i_ist_bus1.valid;
      end
    end

    always_ff @(posedge clk) begin
      in1_r.data <= i_pinbus_en ? i_tbus1.data : i_ist_bus1.data;
    end

    assign o_node_bus[FIRST1] = parallel ? in1_r : link[FIRST1];
    assign return0 = parallel ? i_node_bus[LAST0] : i_node_bus[NUM_NODES-1];
  end else begin : g_single_in
    logic unused_pair1;

    assign unused_pair1 = ^{i_tbus1, i_ist_bus1};
    assign o_node_bus[FIRST1] = link[FIRST1];
    assign return0 = i_node_bus[NUM_NODES-1];
  end

  // RETURN REGISTER OF PIN PAIR 0
  bus_word_t out_r;
  bus_word_t returned;

  assign returned = i_fbm_select ? i_fbm_word : return0;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      out_r.valid <= 1'b0;
    end else begin
      out_r.valid <= returned.valid;
    end
  end

  always_ff @(posedge clk) begin
    out_r.data <= returned.data;
  end

  // The data flops have no reset, so the pins show 0 whenever the valid is low.
  assign o_tbus.valid = out_r.valid;
  assign o_tbus.data = out_r.valid ? out_r.data : '0;

  // RETURN REGISTER OF PIN PAIR 1
  if (BUS_SEGMENTS == 2) begin : g_segment1_out
    bus_word_t out1_r;

    always_ff @(posedge clk) begin
      if (!i_rst_n) begin
        out1_r.valid <= 1'b0;
      end else begin
        out1_r.valid <= i_node_bus[NUM_NODES-1].valid;
      end
    end

    always_ff @(posedge clk) begin
      out1_r.data <= i_node_bus[NUM_NODES-1].data;
    end

    bus_word_t returned1;

    assign returned1.valid = out1_r.valid;
    assign returned1.data = out1_r.valid ? out1_r.data : '0;
    assign o_tbus1 = parallel ? returned1 : '0;
  end else begin : g_single_out
    assign o_tbus1 = '0;
  end

  // LATENCY
  // Recomputed every cycle from the node enables and the mode, so it needs no reset.
  logic [LATENCY_W-1:0] latency;
  logic [LATENCY_W-1:0] segment0_latency;
  logic [LATENCY_W-1:0] segment1_latency;
  logic [LATENCY_W-1:0] latency_r;

  always_comb begin
    latency = LATENCY_W'(FIXED_LATENCY);
    for (int n = 0; n < NUM_NODES; n++) begin
      if (i_node_enable[n]) latency = latency + LATENCY_W'(SELECT_EXTRA);
    end
  end

  always_comb begin
    segment0_latency = LATENCY_W'(SEGMENT_FIXED_LATENCY);
    segment1_latency = LATENCY_W'(SEGMENT_FIXED_LATENCY);
    for (int n = 0; n < SEGMENT_NODES; n++) begin
      if (i_node_enable[n]) segment0_latency = segment0_latency + LATENCY_W'(SELECT_EXTRA);
      if (i_node_enable[FIRST1+n]) segment1_latency = segment1_latency + LATENCY_W'(SELECT_EXTRA);
    end
  end

  always_ff @(posedge clk) begin
    latency_r <= parallel ? segment0_latency : latency;
    latency1_r <= parallel ? segment1_latency : '0;
  end

  assign o_latency = latency_r;
  assign o_latency1 = latency1_r;

  // ASSERTIONS
  // The latency registers take the reset configuration one edge after the reset, so the
  // checks skip the cycle after a reset of one cycle, which still shows the old latency.
  a_latency_range : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> (o_latency >= LATENCY_W'(SEGMENT_FIXED_LATENCY))
    && (o_latency <= LATENCY_W'(FIXED_LATENCY + NUM_NODES * SELECT_EXTRA)));

  a_latency1_range : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> (o_latency1 == '0) || ((o_latency1 >= LATENCY_W'(SEGMENT_FIXED_LATENCY))
    && (o_latency1 <= LATENCY_W'(SEGMENT_FIXED_LATENCY + SEGMENT_NODES * SELECT_EXTRA))));

  a_input_source : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> o_node_bus[0].valid == $past(i_pinbus_en ? i_tbus.valid : i_ist_bus.valid));

  // Each valid word of pin pair 0 or lane 0 reaches node 0 once, in the next cycle, and nothing
  // else does.
  bus_word_t source0;

  assign source0 = i_pinbus_en ? i_tbus : i_ist_bus;

  a_segment0_route : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> o_node_bus[0].valid == $past(source0.valid)
    && (!o_node_bus[0].valid || o_node_bus[0].data == $past(source0.data)));

  a_single_mode : assert property (@(posedge clk) disable iff (!i_rst_n)
    BUS_SEGMENTS == 2 || (!o_parallel && o_tbus1 == '0 && o_latency1 == '0));

  a_serial_pair1_idle : assert property (@(posedge clk) disable iff (!i_rst_n)
    !o_parallel |-> o_tbus1 == '0);

  a_return0 : assert property (@(posedge clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> o_tbus.valid == $past(returned.valid));

  a_idle_data_zero : assert property (@(posedge clk) disable iff (!i_rst_n)
    (o_tbus.valid || o_tbus.data == '0) && (o_tbus1.valid || o_tbus1.data == '0));

  if (BUS_SEGMENTS == 2) begin : g_route_checks
    bus_word_t source1;

    assign source1 = i_pinbus_en ? i_tbus1 : i_ist_bus1;

    // In parallel mode each valid word of pin pair 1 or lane 1 reaches node 4 once, in the next
    // cycle, and no word of segment 0 does.
    a_segment1_route : assert property (@(posedge clk) disable iff (!i_rst_n)
      $past(i_rst_n) && o_parallel |-> o_node_bus[FIRST1].valid == $past(source1.valid)
      && (!o_node_bus[FIRST1].valid || o_node_bus[FIRST1].data == $past(source1.data)));

    a_serial_link : assert property (@(posedge clk) disable iff (!i_rst_n)
      !o_parallel |-> o_node_bus[FIRST1].valid == link[FIRST1].valid);

    a_segment1_return : assert property (@(posedge clk) disable iff (!i_rst_n)
      $past(i_rst_n) && o_parallel |-> o_tbus1.valid == $past(i_node_bus[NUM_NODES-1].valid));

    a_segment0_return : assert property (@(posedge clk) disable iff (!i_rst_n)
      $past(i_rst_n) && $past(o_parallel) && !$past(i_fbm_select)
      |-> o_tbus.valid == $past(i_node_bus[LAST0].valid));
  end

endmodule
