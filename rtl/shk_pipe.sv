// Test-bus input, inter-node retiming and return registers with the latency report.
module shk_pipe
  import shk_pkg::*;
#(
  parameter int unsigned PIPE_STAGES = 0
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
  input  bus_word_t i_fbm_word
);

  localparam int unsigned MAX_PIPE_STAGES = 2;
  localparam int unsigned DESELECTED_LATENCY = 1;
  localparam int unsigned FIXED_LATENCY =
      2 + NUM_NODES * DESELECTED_LATENCY + (NUM_NODES - 1) * PIPE_STAGES;
  localparam int unsigned SELECT_EXTRA = NODE_LATENCY - DESELECTED_LATENCY;

  if (PIPE_STAGES > MAX_PIPE_STAGES) begin : g_bad_stages
    $error("PIPE_STAGES must be 0 to 2");
  end

  // INPUT REGISTER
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
  for (genvar n = 1; n < NUM_NODES; n++) begin : g_link
    if (PIPE_STAGES == 0) begin : g_wire
      assign o_node_bus[n] = i_node_bus[n-1];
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

      assign o_node_bus[n].valid = valid_r[PIPE_STAGES-1];
      assign o_node_bus[n].data = data_r[PIPE_STAGES-1];
    end
  end

  // RETURN REGISTER
  bus_word_t out_r;
  bus_word_t returned;

  assign returned = i_fbm_select ? i_fbm_word : i_node_bus[NUM_NODES-1];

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

  assign o_tbus = out_r;

  // LATENCY
  // Recomputed every cycle from the node enables, so it needs no reset.
  logic [LATENCY_W-1:0] latency;
  logic [LATENCY_W-1:0] latency_r;

  always_comb begin
    latency = LATENCY_W'(FIXED_LATENCY);
    for (int n = 0; n < NUM_NODES; n++) begin
      if (i_node_enable[n]) latency = latency + LATENCY_W'(SELECT_EXTRA);
    end
  end

  always_ff @(posedge clk) begin
    latency_r <= latency;
  end

  assign o_latency = latency_r;

  // ASSERTIONS
  a_latency_range : assert property (@(posedge clk) disable iff (!i_rst_n)
    (o_latency >= LATENCY_W'(FIXED_LATENCY))
    && (o_latency <= LATENCY_W'(FIXED_LATENCY + NUM_NODES * SELECT_EXTRA)));

  a_input_source : assert property (@(posedge clk) disable iff (!i_rst_n)
    o_node_bus[0].valid == $past(i_pinbus_en ? i_tbus.valid : i_ist_bus.valid));

endmodule
