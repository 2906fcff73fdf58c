// Core models, test-bus driver and bus monitor of the packet network.

// STREAM MODEL
import "DPI-C" function void stream_model_reset();
import "DPI-C" function void stream_forget();
import "DPI-C" function void stream_set_build(
  input int pipe_stages,
  input int compare_en
);
import "DPI-C" function void stream_set_global(
  input int words,
  input int mask_words,
  input int slices
);
import "DPI-C" function void stream_set_node(
  input int node,
  input int enable,
  input int compare,
  input int channels,
  input int offset,
  input int mask_offset,
  input int shifts,
  input int window
);
import "DPI-C" function void stream_set_segments(
  input int parallel,
  input int words,
  input int mask_words,
  input int slices
);
import "DPI-C" function int stream_latency();
import "DPI-C" function int stream_latency_of(input int segment);
import "DPI-C" function void stream_core_clear(input int node);
import "DPI-C" function void stream_core_length(
  input int node,
  input int channel,
  input int length
);
import "DPI-C" function void stream_core_fill(
  input int node,
  input int seed
);
import "DPI-C" function void stream_core_timing(
  input int node,
  input int ack_delay,
  input int drop_delay
);
import "DPI-C" function void stream_core_delay_at(
  input int node,
  input int capture,
  input int delay
);
import "DPI-C" function void stream_core_inject(
  input int node,
  input int capture,
  input int channel,
  input int position
);
import "DPI-C" function int stream_core_bit(
  input int node,
  input int channel,
  input int position
);
import "DPI-C" function int stream_core_captures(input int node);
import "DPI-C" function void stream_clear();
import "DPI-C" function void stream_add(
  input longint cycle,
  input int valid,
  input int data
);
import "DPI-C" function void stream_add_lane(
  input int lane,
  input longint cycle,
  input int valid,
  input int data
);
import "DPI-C" function int stream_predict(input int fill);
import "DPI-C" function int stream_filled(input int index);
import "DPI-C" function longint stream_expect_bus(input longint cycle);
import "DPI-C" function longint stream_expect_pins(
  input int pair,
  input longint cycle
);
import "DPI-C" function longint stream_expect_node(
  input int node,
  input longint cycle
);
import "DPI-C" function int stream_shift_count(input int node);
import "DPI-C" function longint stream_shift_cycle(
  input int node,
  input int index
);
import "DPI-C" function longint stream_status(input int node);
import "DPI-C" function longint stream_status_at(
  input int node,
  input longint cycle
);
import "DPI-C" function int stream_warnings();

localparam int BUS_ERROR_PRINTS = 40;
localparam int CHAIN_MAX = 1024;
localparam logic [11:0] CONTROL_SYNC = 12'hA5C;
localparam logic [1:0] OP_START = 2'b01;
localparam logic [1:0] OP_CAPTURE = 2'b10;
localparam logic [1:0] OP_END = 2'b11;
localparam int STATUS_BITS = 37;
localparam int STATUS_SPLIT = 36;

// CORE MODELS
logic [CHANNELS-1:0] core_scan_out[NUM_NODES];
logic core_ack[NUM_NODES];

for (genvar n = 0; n < NUM_NODES; n++) begin : g_core
  shk_core_model #(
      .INDEX(n),
      .CHANNELS(CHANNELS),
      .MAX_LENGTH(CHAIN_MAX)
  ) u_core (
      .clk(clk),
      .rst_n(i_rst_n),
      .scan_in(o_core_scan_in[n]),
      .scan_en(o_core_scan_en[n]),
      .shift_en(o_core_shift_en[n]),
      .capture_req(o_core_capture_req[n]),
      .scan_out(core_scan_out[n]),
      .capture_ack(core_ack[n])
  );
end

always_comb begin
  for (int n = 0; n < NUM_NODES; n++) begin
    i_core_scan_out[n] = core_scan_out[n];
    i_core_capture_ack[n] = core_ack[n];
  end
end

`define SHK_CORE_CALL(NODE, CALL) \
case (NODE) \
  0: g_core[0].u_core.CALL; \
  1: g_core[1].u_core.CALL; \
  2: g_core[2].u_core.CALL; \
  3: g_core[3].u_core.CALL; \
  4: g_core[4].u_core.CALL; \
  5: g_core[5].u_core.CALL; \
  6: g_core[6].u_core.CALL; \
  7: g_core[7].u_core.CALL; \
  default: tb_error($sformatf("no core %0d", NODE)); \
endcase

// Chain lengths, contents and handshake timing, on the core and in the model
task automatic core_setup(int node, int lengths[CHANNELS], int unsigned seed, int ack_delay,
                          int drop_delay); /*verilator no_inline_task*/
  `SHK_CORE_CALL(node, clear())
  stream_core_clear(node);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    `SHK_CORE_CALL(node, set_length(ch, lengths[ch]))
    stream_core_length(node, ch, lengths[ch]);
  end
  `SHK_CORE_CALL(node, fill(seed))
  stream_core_fill(node, int'(seed));
  core_timing(node, ack_delay, drop_delay);
endtask

task automatic core_timing(int node, int ack_delay, int drop_delay); /*verilator no_inline_task*/
  `SHK_CORE_CALL(node, set_timing(ack_delay, drop_delay))
  stream_core_timing(node, ack_delay, drop_delay);
endtask

task automatic core_delay_at(int node, int capture, int delay); /*verilator no_inline_task*/
  `SHK_CORE_CALL(node, set_delay_at(capture, delay))
  stream_core_delay_at(node, capture, delay);
endtask

task automatic core_inject(int node, int capture, int channel, int position); /*verilator no_inline_task*/
  `SHK_CORE_CALL(node, inject(capture, channel, position))
  stream_core_inject(node, capture, channel, position);
endtask

`undef SHK_CORE_CALL

function automatic int core_captures(int node); /*verilator no_inline_task*/
  case (node)
    0: return g_core[0].u_core.captures;
    1: return g_core[1].u_core.captures;
    2: return g_core[2].u_core.captures;
    3: return g_core[3].u_core.captures;
    4: return g_core[4].u_core.captures;
    5: return g_core[5].u_core.captures;
    6: return g_core[6].u_core.captures;
    default: return g_core[7].u_core.captures;
  endcase
endfunction

function automatic bit core_collision(int node); /*verilator no_inline_task*/
  case (node)
    0: return g_core[0].u_core.shift_in_capture;
    1: return g_core[1].u_core.shift_in_capture;
    2: return g_core[2].u_core.shift_in_capture;
    3: return g_core[3].u_core.shift_in_capture;
    4: return g_core[4].u_core.shift_in_capture;
    5: return g_core[5].u_core.shift_in_capture;
    6: return g_core[6].u_core.shift_in_capture;
    default: return g_core[7].u_core.shift_in_capture;
  endcase
endfunction

// Same chain length on every channel, random contents
task automatic core_setup_simple(int node, int length, int ack_delay, int drop_delay); /*verilator no_inline_task*/
  int lengths[CHANNELS];
  foreach (lengths[ch]) lengths[ch] = length;
  core_setup(node, lengths, $urandom(), ack_delay, drop_delay);
endtask

// CYCLE COUNT
// Cycle k lies between the k-th and the (k+1)-th rising edge. A process woken
// by a rising edge reads the number of the cycle that edge ends.
longint bus_cycle = 0;

always @(posedge clk) bus_cycle <= bus_cycle + 1;

// Returns in mid-cycle of the given cycle, or at once if it has passed.
task automatic wait_until_cycle(longint cycle); /*verilator no_inline_task*/
  @(negedge clk);
  while (bus_cycle < cycle) @(negedge clk);
endtask

// BUS DRIVER
// Each entry is one pin cycle. A word with taken = 0 is driven on the pins but
// must be ignored by the block (pin-bus enable 0 or reset).
typedef struct packed {
  logic pin_valid;
  logic taken;
  logic [BUS_WIDTH-1:0] data;
} bus_entry_t;

bus_entry_t bus_stream[$];
bus_entry_t bus1_stream[$];  // pin pair 1, from the same cycle
longint bus_start = 0;  // pin cycle of the first entry
bit bus_playing = 1'b0;
int pair1_noise_percent = 0;  // chance of a valid word on idle pin pair 1

always @(posedge clk) begin : bus_driver
  longint next;
  logic valid;
  logic [BUS_WIDTH-1:0] data;
  next  = bus_cycle + 1;
  valid = 1'b0;
  data  = BUS_WIDTH'($urandom());
  if (bus_playing && next >= bus_start && next < bus_start + bus_stream.size()) begin
    valid = bus_stream[next-bus_start].pin_valid;
    data  = bus_stream[next-bus_start].data;
  end
  i_tbus_valid <= valid;
  i_tbus_data  <= data;
end

always @(posedge clk) begin : bus1_driver
  longint next;
  logic valid;
  logic [BUS_WIDTH-1:0] data;
  next  = bus_cycle + 1;
  valid = $urandom_range(99) < pair1_noise_percent;
  data  = BUS_WIDTH'($urandom());
  if (bus_playing && next >= bus_start && next < bus_start + bus1_stream.size()) begin
    valid = bus1_stream[next-bus_start].pin_valid;
    data  = bus1_stream[next-bus_start].data;
  end
  i_tbus1_valid <= valid;
  i_tbus1_data  <= data;
end

// MONITORS
typedef struct {
  longint cycle;
  logic [BUS_WIDTH-1:0] data;
} bus_word_t;

bus_word_t bus_returned[$];
bit bus_check = 1'b1;  // returned stream against the model
bit pair0_check = 1'b1;  // pin pair 0 against the model, under bus_check
bit node_check = 1'b1;  // core outputs against the model
int net_errors = 0;
longint node_shifts[NUM_NODES];
bit reset_before = 1'b1;  // i_rst_n was low in the previous cycle

function automatic void net_error(string msg); /*verilator no_inline_task*/
  net_errors++;
  if (net_errors <= BUS_ERROR_PRINTS) tb_error(msg);
  else if (net_errors == BUS_ERROR_PRINTS + 1) tb_error("further network errors not printed");
endfunction

initial begin
  foreach (node_shifts[n]) node_shifts[n] = 0;
end

always @(posedge clk) begin : bus_monitor
  longint expected;
  logic [BUS_WIDTH-1:0] care;
  if (i_rst_n === 1'b1 && !reset_before) begin
    if (o_tbus_valid === 1'b1) bus_returned.push_back('{bus_cycle, o_tbus_data});
    if (bus_check && pair0_check) begin
      expected = stream_expect_bus(bus_cycle);
      care = expected[31:16];
      if (o_tbus_valid !== expected[32]) begin
        net_error($sformatf(
                  "cycle %0d: o_tbus_valid %b, expected %b", bus_cycle, o_tbus_valid, expected[32]
                  ));
      end else if (expected[32] && ((o_tbus_data ^ expected[15:0]) & care) !== '0) begin
        net_error($sformatf(
                  "cycle %0d: o_tbus_data %h, expected %h (compared bits %h)",
                  bus_cycle,
                  o_tbus_data,
                  expected[15:0],
                  care
                  ));
      end
    end
  end
end

// Pin pair 1 returns segment 1's stream in parallel mode and stays 0 in serial
// mode. After a mode change, and while slot 87 shifts in place, its return
// register may still hold the old mode's last word for a few cycles.
bus_word_t bus1_returned[$];
bit seg_parallel = 1'b0;  // parallel mode, as last written into slot 87
longint seg_mode_cycle = 0;  // cycle of the last mode change
localparam int MODE_SETTLE_CYCLES = 40;

always @(posedge clk) begin : bus1_monitor
  longint expected;
  logic [BUS_WIDTH-1:0] care;
  if (net_sib_open[BUS_CONFIG_SLOT]) seg_mode_cycle = bus_cycle;
  if (i_rst_n === 1'b1 && !reset_before) begin
    if (o_tbus1_valid === 1'b1) bus1_returned.push_back('{bus_cycle, o_tbus1_data});
    if (!seg_parallel && bus_cycle > seg_mode_cycle + MODE_SETTLE_CYCLES) begin
      if (o_tbus1_valid !== 1'b0 || o_tbus1_data !== '0) begin
        net_error($sformatf(
                  "cycle %0d: pin pair 1 returns valid %b data %h in serial mode",
                  bus_cycle,
                  o_tbus1_valid,
                  o_tbus1_data
                  ));
      end
    end else if (seg_parallel && bus_check) begin
      expected = stream_expect_pins(1, bus_cycle);
      care = expected[31:16];
      if (o_tbus1_valid !== expected[32]) begin
        net_error($sformatf(
                  "cycle %0d: o_tbus1_valid %b, expected %b", bus_cycle, o_tbus1_valid, expected[32]
                  ));
      end else if (expected[32] && ((o_tbus1_data ^ expected[15:0]) & care) !== '0) begin
        net_error($sformatf(
                  "cycle %0d: o_tbus1_data %h, expected %h (compared bits %h)",
                  bus_cycle,
                  o_tbus1_data,
                  expected[15:0],
                  care
                  ));
      end
    end
  end
end

always @(posedge clk) begin : node_monitor
  longint expected;
  logic [1:0] scan_en;
  logic [1:0] request;
  if (reset_before) begin
    if (o_core_scan_en !== '0 || o_core_shift_en !== '0 || o_core_capture_req !== '0 ||
      o_core_scan_in !== '0) begin
      if (bus_cycle > 2) begin
        net_error($sformatf(
                  "cycle %0d: core outputs not low in reset (scan_en %b shift_en %b %s",
                  bus_cycle,
                  o_core_scan_en,
                  o_core_shift_en,
                  $sformatf(
                      "capture_req %b)", o_core_capture_req
                  )
                  ));
      end
    end
  end else if (i_rst_n === 1'b1) begin
    for (int n = 0; n < NUM_NODES; n++) begin
      if (o_core_shift_en[n] === 1'b1) node_shifts[n]++;
      if (node_check) begin
        expected = stream_expect_node(n, bus_cycle);
        scan_en  = expected[1:0];
        request  = expected[3:2];
        if (scan_en != 2'd2 && o_core_scan_en[n] !== scan_en[0]) begin
          net_error($sformatf(
                    "cycle %0d: node %0d o_core_scan_en %b, expected %b",
                    bus_cycle,
                    n,
                    o_core_scan_en[n],
                    scan_en[0]
                    ));
        end
        if (request != 2'd2 && o_core_capture_req[n] !== request[0]) begin
          net_error($sformatf(
                    "cycle %0d: node %0d o_core_capture_req %b, expected %b",
                    bus_cycle,
                    n,
                    o_core_capture_req[n],
                    request[0]
                    ));
        end
        if (o_core_shift_en[n] !== expected[4]) begin
          net_error($sformatf(
                    "cycle %0d: node %0d o_core_shift_en %b, expected %b",
                    bus_cycle,
                    n,
                    o_core_shift_en[n],
                    expected[4]
                    ));
        end else if (expected[4] && o_core_scan_in[n] !== expected[20:5]) begin
          net_error($sformatf(
                    "cycle %0d: node %0d o_core_scan_in %h, expected %h",
                    bus_cycle,
                    n,
                    o_core_scan_in[n],
                    expected[20:5]
                    ));
        end
      end
    end
  end
end

// NODE CONFIGURATION
typedef struct {
  bit enable;
  bit compare;
  int channels;  // C
  int offset;  // O
  int mask_offset;  // M
  int shifts;  // S
  int window;
} node_config_t;

node_config_t node_cfg[NUM_NODES];
int geo_words = 1;  // W
int geo_mask_words = 1;  // Wm
int geo_slices = 1;  // P

// segment 1's geometry from slot 87
int seg1_words = 1;
int seg1_mask_words = 1;
int seg1_slices = 1;

function automatic void node_cfg_reset(); /*verilator no_inline_task*/
  geo_words = 1;
  geo_mask_words = 1;
  geo_slices = 1;
  seg1_words = 1;
  seg1_mask_words = 1;
  seg1_slices = 1;
  seg_parallel = 1'b0;
  seg_mode_cycle = -1000;
  foreach (node_cfg[n]) node_cfg[n] = '{1'b0, 1'b0, 1, 0, 0, 1, 0};
endfunction

initial begin
  node_cfg_reset();
  stream_set_build(PIPE_STAGES, COMPARE_EN);
  stream_model_reset();
end

// A reset returns the nodes and the model to their reset state. This samples
// on the falling edge, because a test goes on at the rising edge that
// releases the reset.
always @(negedge clk) begin : reset_follow
  if (i_rst_n !== 1'b1) begin
    node_cfg_reset();
    stream_model_reset();
  end
end

always @(posedge clk) reset_before <= (i_rst_n !== 1'b1);

function automatic logic [SEG_MAX_BITS-1:0] node_value(int n); /*verilator no_inline_task*/
  logic [SEG_MAX_BITS-1:0] value;
  value = '0;
  value[0] = node_cfg[n].enable;
  value[1] = node_cfg[n].compare;
  value[5:2] = 4'(node_cfg[n].channels - 1);
  value[13:6] = 8'(node_cfg[n].offset);
  value[21:14] = 8'(node_cfg[n].mask_offset);
  value[37:22] = 16'(node_cfg[n].shifts - 1);
  value[45:38] = 8'(node_cfg[n].window);
  return value;
endfunction

function automatic logic [SEG_MAX_BITS-1:0] global_value(); /*verilator no_inline_task*/
  logic [SEG_MAX_BITS-1:0] value;
  value = '0;
  value[3:0] = 4'(geo_words - 1);
  value[7:4] = 4'(geo_mask_words - 1);
  value[23:8] = 16'(geo_slices - 1);
  return value;
endfunction

function automatic void model_node_written(int n); /*verilator no_inline_task*/
  stream_set_node(n, node_cfg[n].enable, node_cfg[n].compare, node_cfg[n].channels,
                  node_cfg[n].offset, node_cfg[n].mask_offset, node_cfg[n].shifts,
                  node_cfg[n].window);
endfunction

function automatic int enabled_nodes(output int nodes[$]); /*verilator no_inline_task*/
  nodes.delete();
  for (int n = 0; n < NUM_NODES; n++) if (node_cfg[n].enable) nodes.push_back(n);
  return nodes.size();
endfunction

// Writes the geometry and the listed nodes' configuration, then leaves the
// status segments of the enabled nodes open. Every node whose segment is in
// the path of a scan counts as written, and the model follows.
task automatic node_configure(int nodes[$]); /*verilator no_inline_task*/
  int slots[$];
  int status_slots[$];
  int enabled[$];
  bit was_check;
  bit geometry;
  was_check  = node_check;
  node_check = 1'b0;
  // the geometry only when it changes, since it must not move under a busy node
  geometry   = global_value() !== (net_config[GLOBAL_SLOT] & 1024'(24'hFFFFFF));
  if (geometry) slots.push_back(GLOBAL_SLOT);
  foreach (nodes[i]) slots.push_back(1 + 2 * nodes[i]);
  net_open(slots);
  if (geometry) seg_write(GLOBAL_SLOT, global_value());
  foreach (nodes[i]) seg_write(1 + 2 * nodes[i], node_value(nodes[i]));
  void'(enabled_nodes(enabled));
  foreach (enabled[i]) status_slots.push_back(2 + 2 * enabled[i]);
  net_open(status_slots);
  stream_set_global(geo_words, geo_mask_words, geo_slices);
  foreach (nodes[i]) model_node_written(nodes[i]);
  stream_forget();
  wait_cycles(2);
  node_check = was_check;
endtask

// Writes every node whose configuration differs from the last write, and
// every enabled node, so that each run starts from idle with cleared status.
task automatic node_apply(); /*verilator no_inline_task*/
  int nodes[$];
  for (int n = 0; n < NUM_NODES; n++) begin
    if (node_cfg[n].enable || node_value(n) !== net_config[1+2*n]) nodes.push_back(n);
  end
  node_configure(nodes);
endtask

// STATUS
function automatic string status_text(logic [STATUS_BITS-1:0] status); /*verilator no_inline_task*/
  return $sformatf(
      "fail %b overrun %b framing %b busy %b fail_count %0d pattern_count %0d split %b",
      status[0],
      status[1],
      status[2],
      status[3],
      status[19:4],
      status[35:20],
      status[STATUS_SPLIT]
  );
endfunction

// Reads every open node status segment in one scan.
task automatic node_read_status(output logic [STATUS_BITS-1:0] status[NUM_NODES]); /*verilator no_inline_task*/
  seg_array_t wvalues;
  seg_array_t rvalues;
  wvalues = net_shift_back_values();
  for (int n = 0; n < NUM_NODES; n++) begin
    if (net_sib_open[1+2*n])
      tb_error($sformatf("node %0d configuration open in a status read", n));
  end
  net_rw_all(wvalues, rvalues);
  for (int n = 0; n < NUM_NODES; n++) status[n] = rvalues[2+2*n][STATUS_BITS-1:0];
endtask

// busy is not compared after a framing error, whose effect on it is not defined.
function automatic bit status_matches(logic [STATUS_BITS-1:0] status,
                                      logic [STATUS_BITS-1:0] expected); /*verilator no_inline_task*/
  logic [STATUS_BITS-1:0] care;
  care = '1;
  if (expected[2]) care[3] = 1'b0;
  return ((status ^ expected) & care) === '0;
endfunction

// Compares the status of every node whose status segment is open with the model.
task automatic node_check_status(); /*verilator no_inline_task*/
  logic [STATUS_BITS-1:0] status[NUM_NODES];
  logic [STATUS_BITS-1:0] expected;
  node_read_status(status);
  for (int n = 0; n < NUM_NODES; n++) begin
    if (net_sib_open[2+2*n]) begin
      expected = STATUS_BITS'(stream_status(n));
      if (!status_matches(status[n], expected)) begin
        net_error(
            $sformatf(
            "node %0d status %s, expected %s", n, status_text(status[n]), status_text(expected)));
      end
    end
  end
endtask

// STREAM BUILDING
// Valid words are collected first, then spread over pin cycles with gaps.
logic [BUS_WIDTH-1:0] stream_words[$];
int slice_word[$];  // first word of every data slice
int mask_word[$];  // first word of every mask slice
int control_word[$];  // every control word, START first
int word_entry[$];  // entry of bus_stream that carries each word
int mask_bit_percent = 30;  // chance that a channel is masked in a mask slice

function automatic logic [BUS_WIDTH-1:0] control(logic [1:0] op, bit mask_follows); /*verilator no_inline_task*/
  return {CONTROL_SYNC, 1'b0, mask_follows, op};
endfunction

function automatic void stream_reset_words(); /*verilator no_inline_task*/
  stream_words.delete();
  slice_word.delete();
  mask_word.delete();
  control_word.delete();
endfunction

function automatic void put_control(logic [1:0] op, bit mask_follows); /*verilator no_inline_task*/
  control_word.push_back(stream_words.size());
  stream_words.push_back(control(op, mask_follows));
endfunction

// SEGMENT 1'S STREAM
// In parallel mode segment 1's stream is built with the same helpers: its
// geometry and buffers are swapped in for those of segment 0 around the build.
logic [BUS_WIDTH-1:0] other_words[$];
int other_slice_word[$];
int other_mask_word[$];
int other_control_word[$];
int other_word_entry[$];
int seg_building = 0;  // segment whose stream the helpers now build

function automatic void stream_swap_segment(); /*verilator no_inline_task*/
  logic [BUS_WIDTH-1:0] words[$];
  int indices[$];
  bus_entry_t entries[$];
  int value;
  words = stream_words;
  stream_words = other_words;
  other_words = words;
  indices = slice_word;
  slice_word = other_slice_word;
  other_slice_word = indices;
  indices = mask_word;
  mask_word = other_mask_word;
  other_mask_word = indices;
  indices = control_word;
  control_word = other_control_word;
  other_control_word = indices;
  indices = word_entry;
  word_entry = other_word_entry;
  other_word_entry = indices;
  entries = bus_stream;
  bus_stream = bus1_stream;
  bus1_stream = entries;
  value = geo_words;
  geo_words = seg1_words;
  seg1_words = value;
  value = geo_mask_words;
  geo_mask_words = seg1_mask_words;
  seg1_mask_words = value;
  value = geo_slices;
  geo_slices = seg1_slices;
  seg1_slices = value;
  seg_building = 1 - seg_building;
endfunction

// Nodes that take the stream being built
function automatic bit node_in_build(int n); /*verilator no_inline_task*/
  return !seg_parallel || n / 4 == seg_building;
endfunction

function automatic void put_mask_slice(); /*verilator no_inline_task*/
  logic [16*16-1:0] bits;
  mask_word.push_back(stream_words.size());
  for (int b = 0; b < 16 * geo_mask_words; b++) bits[b] = 1'($urandom());
  for (int n = 0; n < NUM_NODES; n++) begin
    if (node_cfg[n].enable && node_in_build(n)) begin
      for (int i = 0; i < node_cfg[n].channels; i++) begin
        bits[node_cfg[n].mask_offset+i] = ($urandom_range(99) < mask_bit_percent);
      end
    end
  end
  for (int w = 0; w < geo_mask_words; w++) stream_words.push_back(bits[16*w+:16]);
endfunction

function automatic void put_data_slices(); /*verilator no_inline_task*/
  for (int s = 0; s < geo_slices; s++) begin
    slice_word.push_back(stream_words.size());
    for (int w = 0; w < geo_words; w++) stream_words.push_back(BUS_WIDTH'($urandom()));
  end
endfunction

// One pattern set. A pattern gets a mask slice with the given chance, the
// first one always when mask_first is set.
function automatic void put_pattern_set(int patterns, int mask_percent, bit mask_first); /*verilator no_inline_task*/
  bit mask_next;
  mask_next = mask_first;
  put_control(OP_START, mask_next);
  for (int p = 0; p < patterns; p++) begin
    if (mask_next) put_mask_slice();
    put_data_slices();
    mask_next = ($urandom_range(99) < mask_percent);
    if (p == patterns - 1) put_control(OP_END, 1'($urandom()));
    else put_control(OP_CAPTURE, mask_next);
  end
endfunction

// Spreads the words over pin cycles, with 1 to max_gap gap cycles before a
// word at the given chance.
function automatic void stream_spread(int gap_percent, int max_gap = 3); /*verilator no_inline_task*/
  bus_stream.delete();
  word_entry.delete();
  foreach (stream_words[i]) begin
    if (gap_percent > 0 && $urandom_range(99) < gap_percent) begin
      repeat ($urandom_range(max_gap, 1))
          bus_stream.push_back({1'b0, 1'b0, BUS_WIDTH'($urandom())});
    end
    word_entry.push_back(bus_stream.size());
    bus_stream.push_back({1'b1, 1'b1, stream_words[i]});
  end
endfunction

function automatic void stream_append_gaps(int count); /*verilator no_inline_task*/
  repeat (count) bus_stream.push_back({1'b0, 1'b0, BUS_WIDTH'($urandom())});
endfunction

// Words driven on the pins that the block must not take
function automatic void stream_append_ignored(int count); /*verilator no_inline_task*/
  repeat (count) begin
    if ($urandom_range(3) == 0) bus_stream.push_back({1'b1, 1'b0, control(OP_START, 1'b0)});
    else bus_stream.push_back({1'b1, 1'b0, BUS_WIDTH'($urandom())});
  end
endfunction

// The stream being built goes first, so that the fill's indices are those of
// bus_stream.
function automatic void model_load_stream(longint start); /*verilator no_inline_task*/
  stream_clear();
  foreach (bus_stream[i])
  stream_add_lane(seg_building, start + i, int'(bus_stream[i].taken), int'(bus_stream[i].data));
  foreach (bus1_stream[i])
  stream_add_lane(1 - seg_building, start + i, int'(bus1_stream[i].taken),
                  int'(bus1_stream[i].data));
endfunction

// Writes the responses of a clean run into every expected field, so that only
// injected errors and flipped expected bits fail.
function automatic void stream_fill_expected(); /*verilator no_inline_task*/
  int warnings;
  stream_clear();
  foreach (bus_stream[i])
  stream_add_lane(seg_building, bus_cycle + 1000 + i, int'(bus_stream[i].taken),
                  int'(bus_stream[i].data));
  warnings = stream_predict(1);
  if (warnings != 0) tb_error($sformatf("stream model: %0d warnings in the fill", warnings));
  foreach (bus_stream[i])
  if (bus_stream[i].taken) bus_stream[i].data = BUS_WIDTH'(stream_filled(i));
endfunction

// Inverts the expected bit of a channel in a data slice, counted over the set.
function automatic void flip_expected(int node, int slice, int channel); /*verilator no_inline_task*/
  int position;
  int word;
  position = node_cfg[node].offset + node_cfg[node].channels + channel;
  word = slice_word[slice] + position / 16;
  bus_stream[word_entry[word]].data[position%16] ^= 1'b1;
endfunction

// Sets the mask bit of a channel in a mask slice, counted over the set.
function automatic void set_mask_bit(int node, int mask_slice, int channel, bit value); /*verilator no_inline_task*/
  int position;
  int word;
  position = node_cfg[node].mask_offset + channel;
  word = mask_word[mask_slice] + position / 16;
  bus_stream[word_entry[word]].data[position%16] = value;
endfunction

// PLAYING
longint run_start;
longint run_end;
longint shifts_before[NUM_NODES];
int drain_cycles = 40;
bit count_check = 1'b1;  // shift and capture counts, off after a reset in mid-stream

// Predicts the stream and starts it. Returns at once.
task automatic stream_launch(); /*verilator no_inline_task*/
  int warnings;
  run_start = bus_cycle + 8;
  model_load_stream(run_start);
  warnings = stream_predict(0);
  if (warnings != 0) tb_error($sformatf("stream model: %0d warnings", warnings));
  foreach (shifts_before[n]) shifts_before[n] = node_shifts[n];
  bus_returned.delete();
  bus1_returned.delete();
  run_end = run_start + bus_stream.size() + stream_latency() + drain_cycles;
  if (seg_parallel && bus1_stream.size() + stream_latency_of(1) > bus_stream.size() + stream_latency())
    run_end = run_start + bus1_stream.size() + stream_latency_of(1) + drain_cycles;
  bus_start = run_start;
  bus_playing = 1'b1;
endtask

// Waits until the stream has drained and compares the shift counts.
task automatic stream_finish(); /*verilator no_inline_task*/
  wait_until_cycle(run_end);
  bus_playing = 1'b0;
  for (int n = 0; n < NUM_NODES; n++) begin
    if (!count_check) continue;
    if (node_check && node_shifts[n] - shifts_before[n] != stream_shift_count(n)) begin
      net_error($sformatf(
                "node %0d shifted %0d times, expected %0d",
                n,
                node_shifts[n] - shifts_before[n],
                stream_shift_count(
                    n
                )
                ));
    end
    if (core_collision(n)) net_error($sformatf("node %0d shifted in a capture cycle", n));
    if (core_captures(n) != stream_core_captures(n)) begin
      net_error($sformatf(
                "core %0d captured %0d times, expected %0d",
                n,
                core_captures(
                    n
                ),
                stream_core_captures(
                    n
                )
                ));
    end
  end
  $display("run of %0d cycles from %0d: %0d words returned", bus_stream.size(), run_start,
           bus_returned.size());
  if (seg_parallel) begin
    $display("pin pair 1: run of %0d cycles, %0d words returned", bus1_stream.size(),
             bus1_returned.size());
  end
  for (int n = 0; n < NUM_NODES; n++) begin
    if (node_shifts[n] != shifts_before[n] || stream_shift_count(n) != 0) begin
      $display("  node %0d: %0d shifts, model %s", n, node_shifts[n] - shifts_before[n],
               status_text(STATUS_BITS'(stream_status(n))));
    end
  end
endtask

// A whole run with the status check
task automatic stream_run(); /*verilator no_inline_task*/
  stream_launch();
  stream_finish();
  node_check_status();
endtask

// Pin-to-pin latency of one valid word, in cycles, or -1 if none returns
task automatic measure_latency(output int cycles); /*verilator no_inline_task*/
  longint sent;
  bus_stream.delete();
  bus_stream.push_back({1'b1, 1'b1, 16'h1234});
  stream_append_gaps(4);
  stream_launch();
  sent = run_start;
  stream_finish();
  cycles = -1;
  foreach (bus_returned[i]) begin
    if (cycles < 0 && bus_returned[i].data == 16'h1234)
      cycles = int'(bus_returned[i].cycle - sent);
  end
endtask
