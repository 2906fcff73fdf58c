// Bus segment tests: pin pair 1, the two modes and the sequencer's lanes.

// COMMON SETUP
// Random layout of the listed nodes of one segment, with that segment's
// geometry. Nodes of the other segment keep their configuration.
task automatic seg_random_layout(int segment, int nodes[$], int max_channels,
                                 int compare_off_percent); /*verilator no_inline_task*/
  node_config_t kept[NUM_NODES];
  int words;
  int mask_words;
  int slices;
  kept = node_cfg;
  words = geo_words;
  mask_words = geo_mask_words;
  slices = geo_slices;
  net_random_layout(nodes, max_channels, compare_off_percent);
  for (int n = 0; n < NUM_NODES; n++) if (n / 4 != segment) node_cfg[n] = kept[n];
  if (segment == 1) begin
    seg_geometry(geo_words, geo_mask_words, geo_slices);
    net_geometry(words, mask_words, slices);
  end
endtask

function automatic void seg_print_layout(); /*verilator no_inline_task*/
  net_print_layout();
  if (seg_parallel)
    $display("segment 1: W %0d Wm %0d P %0d", seg1_words, seg1_mask_words, seg1_slices);
endfunction

// A few flipped expected bits on the compare-on nodes of the current segment
function automatic void seg_flip_some(int count); /*verilator no_inline_task*/
  int nodes[$];
  int n;
  for (int k = 0; k < NUM_NODES; k++)
  if (node_cfg[k].enable && node_cfg[k].compare && node_in_build(k)) nodes.push_back(k);
  if (nodes.size() == 0 || slice_word.size() == 0) return;
  repeat (count) begin
    n = nodes[$urandom_range(nodes.size()-1)];
    flip_expected(n, $urandom_range(slice_word.size() - 1), $urandom_range(node_cfg[n].channels - 1
                  ));
  end
endfunction

// Status segments of the enabled nodes, for the check at the end of each run
task automatic seg_open_status(); /*verilator no_inline_task*/
  int slots[$];
  for (int n = 0; n < NUM_NODES; n++) if (node_cfg[n].enable) slots.push_back(2 + 2 * n);
  net_open(slots);
endtask

// Words from index first to last of a queue
function automatic void seg_slice(input logic [BUS_WIDTH-1:0] words[$], input int first,
                                  input int last, output logic [BUS_WIDTH-1:0] part[$]); /*verilator no_inline_task*/
  part.delete();
  for (int i = first; i <= last && i < words.size(); i++) part.push_back(words[i]);
endfunction

// Statuses of every node against the model, each node's status segment open
task automatic seg_check_all_status(); /*verilator no_inline_task*/
  int slots[$];
  for (int n = 0; n < NUM_NODES; n++) slots.push_back(2 + 2 * n);
  net_open(slots);
  node_check_status();
endtask

// Slot 87 and the global segment read back, their latency fields included
task automatic seg_read_latencies(output int latency0, output int latency1); /*verilator no_inline_task*/
  logic [SEG_MAX_BITS-1:0] value;
  net_open('{GLOBAL_SLOT, BUS_CONFIG_SLOT});
  seg_read(GLOBAL_SLOT, value);
  latency0 = int'(value[31:24]);
  seg_read(BUS_CONFIG_SLOT, value);
  latency1 = int'(value[32:25]);
endtask

// TWO PATTERN SETS FROM THE PINS
// Each round gives the segments different geometry and layouts, with compare
// on and off, masks and fields that end in the last word of the slice. The
// offsets change between rounds while the nodes are idle. The last round has
// the same geometry and timing on both segments, so that both capture at once.
task automatic test_seg_pins_two_sets(); /*verilator no_inline_task*/
  localparam int ROUNDS = 3;
  int w0[ROUNDS] = '{3, 4, 4};
  int m0[ROUNDS] = '{2, 3, 2};
  int p0[ROUNDS] = '{6, 5, 6};
  int w1[ROUNDS] = '{5, 2, 4};
  int m1[ROUNDS] = '{2, 2, 2};
  int p1[ROUNDS] = '{4, 9, 6};
  int gaps0[ROUNDS] = '{10, 0, 0};
  int gaps1[ROUNDS] = '{0, 15, 0};
  net_random_cores(16);
  for (int round = 0; round < ROUNDS; round++) begin
    net_deselect_all();
    net_geometry(w0[round], m0[round], p0[round]);
    seg_geometry(w1[round], m1[round], p1[round]);
    case (round)
      0: begin
        net_node(1, 1'b1, 11, 26, 5, 6, 30);  // bits 26 to 47, the last word
        net_node(3, 1'b0, 4, 0, 20, 8, 30);
        net_node(5, 1'b0, 13, 54, 0, 4, 30);  // bits 54 to 79, the last word
        net_node(6, 1'b1, 8, 0, 16, 2, 30);
      end
      1: begin
        net_node(1, 1'b1, 16, 32, 0, 5, 30);
        net_node(2, 1'b1, 3, 20, 16, 3, 30);
        net_node(3, 1'b0, 6, 6, 19, 7, 30);  // expected bits span words 0 and 1
        net_node(4, 1'b1, 8, 16, 0, 9, 30);  // the last word
        net_node(7, 1'b0, 8, 0, 8, 12, 30);
      end
      default: begin
        net_node(0, 1'b1, 16, 32, 0, 6, 30);
        net_node(2, 1'b0, 8, 0, 16, 6, 30);
        net_node(4, 1'b1, 16, 32, 0, 6, 30);
        net_node(6, 1'b0, 8, 0, 16, 6, 30);
        for (int n = 0; n < NUM_NODES; n++) core_timing(n, 3, 2);
      end
    endcase
    seg_apply(1'b1);
    seg_print_layout();
    pinbus_set(1'b1);
    seg_clear_streams();
    seg_build(1);
    seg_pattern_set(4, round == 2 ? 100 : 50, 1'b1, gaps1[round]);
    seg_flip_some(3);
    seg_build(0);
    seg_pattern_set(round == 2 ? 4 : 5, round == 2 ? 100 : 50, 1'b1, gaps0[round]);
    seg_flip_some(3);
    stream_run();
  end
  seg_check_all_status();
  pinbus_set(1'b0);
endtask

// MODE CHANGE WHILE IDLE
// Serial mode with words on pin pair 1 and a segment 1 geometry that must
// have no effect, then parallel mode with each pin pair's latency measured
// against slot 87, the global segment and BUILD, then serial mode again.
task automatic test_seg_mode_change(); /*verilator no_inline_task*/
  int nodes0[$] = '{1, 2};
  int nodes1[$] = '{5, 7};
  int all[$] = '{1, 2, 5, 7};
  int measured;
  int latency0;
  int latency1;
  net_random_cores(20);
  for (int round = 0; round < 3; round++) begin
    bit parallel;
    parallel = round == 1;
    seg_geometry(3, 2, 7);
    if (parallel) begin
      net_deselect_all();
      seg_random_layout(0, nodes0, 8, 30);
      seg_random_layout(1, nodes1, 8, 30);
    end else begin
      net_random_layout(all, 6, 30);
    end
    seg_apply(parallel);
    seg_print_layout();
    seg_read_latencies(latency0, latency1);
    seg_check_build($sformatf("round %0d", round));
    // slot 87 shifts in place in every scan that has it open, so pin pair 1
    // carries words only once it is closed
    seg_open_status();
    if (parallel) begin
      // words on both pin pairs, START among them, while the pin-bus enable is 0
      pinbus_set(1'b0);
      seg_clear_streams();
      stream_append_ignored(60);
      seg_build(1);
      stream_append_ignored(60);
      seg_build(0);
      stream_launch();
      stream_finish();
      if (bus_returned.size() != 0 || bus1_returned.size() != 0) begin
        tb_error($sformatf(
                 "%0d and %0d words returned from pins that the block must ignore",
                 bus_returned.size(),
                 bus1_returned.size()
                 ));
      end
    end
    pinbus_set(1'b1);
    pair1_noise_percent = parallel ? 0 : 60;

    seg_measure_latency(0, measured);
    if (measured != spec_pair_latency(0) || latency0 != measured) begin
      tb_error($sformatf(
               "round %0d: pin pair 0 latency %0d, reported %0d, expected %0d",
               round,
               measured,
               latency0,
               spec_pair_latency(
                   0
               )
               ));
    end
    if (parallel) begin
      seg_measure_latency(1, measured);
      if (measured != spec_pair_latency(1) || latency1 != measured) begin
        tb_error($sformatf(
                 "pin pair 1 latency %0d, reported %0d, expected %0d",
                 measured,
                 latency1,
                 spec_pair_latency(
                     1
                 )
                 ));
      end
    end else if (latency1 != 0) begin
      tb_error($sformatf("round %0d: slot 87 reports latency %0d in serial mode", round, latency1));
    end

    seg_clear_streams();
    if (parallel) begin
      seg_build(1);
      seg_pattern_set(4, 50, 1'b1, 10);
      seg_flip_some(2);
    end else begin
      // a stream on pin pair 1 that must not reach segment 1
      seg_build(1);
      bus_stream.delete();
      put_pattern_set(3, 50, 1'b1);
      foreach (stream_words[i]) bus_stream.push_back({1'b1, 1'b0, stream_words[i]});
      stream_reset_words();
    end
    seg_build(0);
    seg_pattern_set(4, 50, 1'b1, 10);
    seg_flip_some(2);
    stream_run();
    pair1_noise_percent = 0;
  end
  seg_check_all_status();
  pinbus_set(1'b0);
endtask

// PATH AND SLOT 87
// The closed path, every slot open, slot 87 in this build and BUILD's
// segment fields. With one segment the SIB captures 0 and never opens, and pin
// pair 1 stays 0 under a stream with words on its inputs.
task automatic test_seg_path(); /*verilator no_inline_task*/
  int slots[$];
  int nodes[$] = '{0, 3, 4, 6};
  logic [SEG_MAX_BITS-1:0] value;
  mem_wait_ready();
  net_close();
  if (net_path_length() != NUM_SLOTS) tb_error($sformatf("closed path %0d", net_path_length()));
  for (int s = 0; s < NUM_SLOTS; s++) slots.push_back(s);
  net_open(slots);
  $display("open path %0d bits, slot 87 at %0d, %0d bits", net_path_length(), net_sib_position(
           BUS_CONFIG_SLOT), net_sib_open[BUS_CONFIG_SLOT] ? seg_width(BUS_CONFIG_SLOT) : 0);
  if (net_sib_open[BUS_CONFIG_SLOT] != (BUS_SEGMENTS == 2)) begin
    tb_error($sformatf(
             "slot 87 open %b with %0d segments", net_sib_open[BUS_CONFIG_SLOT], BUS_SEGMENTS));
  end
  net_close();
  seg_check_build("after reset");

  // every writable bit of slot 87 once, read back with its latency field
  if (BUS_SEGMENTS == 2) begin
    net_open('{BUS_CONFIG_SLOT});
    value = '0;
    value[24:1] = '1;
    seg_write(BUS_CONFIG_SLOT, value);
    value[24:1] = 24'($urandom());
    seg_write(BUS_CONFIG_SLOT, value);
    seg_read(BUS_CONFIG_SLOT, value);
    seg_write(BUS_CONFIG_SLOT, '0);
    seg_read(BUS_CONFIG_SLOT, value);
    net_close();
  end

  net_random_cores(16);
  net_random_layout(nodes, 6, 30);
  seg_apply(1'b0);
  seg_check_build("with four nodes selected");
  pinbus_set(1'b1);
  pair1_noise_percent = 70;
  seg_clear_streams();
  seg_pattern_set(4, 50, 1'b1, 10);
  stream_run();
  pair1_noise_percent = 0;
  pinbus_set(1'b0);
endtask

// SEQUENCER
// Configures through the TAP and hands the network over. The sequencer opens
// the status segments of the given nodes itself.
task automatic seg_ist_setup(bit parallel); /*verilator no_inline_task*/
  seg_apply(parallel);
  seg_print_layout();
  tap_ir(IR_BYPASS);
endtask

function automatic void seg_nodes_enabled(output int nodes[$], output int slots[$]); /*verilator no_inline_task*/
  nodes.delete();
  slots.delete();
  for (int n = 0; n < NUM_NODES; n++) begin
    if (node_cfg[n].enable) begin
      nodes.push_back(n);
      slots.push_back(2 + 2 * n);
    end
  end
endfunction

// Two-lane PLAY at read latency 16 with no gap on either lane, padding on the
// shorter lane, and a SCAN right after it. Segment 1 has every node selected
// and segment 0 one, so a SCAN that waited only for pin pair 0 would capture
// the last node of segment 1 before END.
task automatic test_seg_play_rate(); /*verilator no_inline_task*/
  logic [BUS_WIDTH-1:0] played0[$];
  logic [BUS_WIDTH-1:0] played1[$];
  int nodes[$];
  int status_slots[$];
  int status_scan;
  int end_command;
  int gaps0;
  int gaps1;
  real rate;
  longint span;

  ist_prepare();
  u_axi_mem.set_fixed(16);
  net_random_cores(16);
  net_deselect_all();
  net_geometry(2, 1, 8);
  net_node(0, 1'b1, 16, 0, 0, 8, 20);
  core_timing(0, 1, 1);
  seg_geometry(8, 4, 4);
  for (int k = 0; k < 4; k++) net_node(4 + k, k != 2, 16, 32 * k, 16 * k, 4, 20);
  seg_ist_setup(1'b1);

  seg_clear_streams();
  seg_build(1);
  seg_pattern_set(20, 100, 1'b1, 0);
  seg_flip_some(6);
  seg_played(played1);
  seg_build(0);
  seg_pattern_set(24, 100, 1'b1, 0);
  seg_flip_some(6);
  seg_played(played0);
  $display("lane 0: %0d words, lane 1: %0d words", played0.size(), played1.size());
  if (played0.size() >= played1.size()) tb_error("lane 1 must be the longer one");

  seg_nodes_enabled(nodes, status_slots);
  void'(ist_put_open(status_slots, 1'b0));
  void'(ist_put_play_both(played0, played1));
  status_scan = ist_put_access(zero_values(), 1'b1);
  end_command = ist_put_end();

  ist_trace_start();
  bus1_returned.delete();
  ist_run(32'h0040_0F80, 32'h0048_0000);
  seg_ist_check(played0, played1);
  ist_check_end(0, end_command, ist_recorded_words);
  seg_check_recorded_status(status_scan, nodes);

  gaps0 = seg_gaps(bus_returned);
  gaps1 = seg_gaps(bus1_returned);
  span  = bus1_returned.size() > 0 ? bus1_returned[$].cycle - bus1_returned[0].cycle + 1 : 1;
  rate  = real'(bus1_returned.size()) / real'(span);
  $display("METRIC seg_play_rate=%0.4f lane0_gaps=%0d lane1_gaps=%0d", rate, gaps0, gaps1);
  $display("%0d read bursts, at most %0d outstanding", u_axi_mem.read_log.size(),
           u_axi_mem.most_reads_open);
  if (gaps0 != 0 || gaps1 != 0) begin
    tb_error(
        $sformatf(
        "two-lane PLAY at read latency 16: %0d gap cycles on lane 0, %0d on lane 1", gaps0, gaps1));
  end
  ist_finish_checks();
endtask

// Single-lane PLAYs, a two-lane PLAY of lanes with unequal sets whose rest
// goes out on one lane, under random read latency and backpressure.
task automatic test_seg_play_mixed(); /*verilator no_inline_task*/
  logic [BUS_WIDTH-1:0] played0[$];
  logic [BUS_WIDTH-1:0] played1[$];
  logic [BUS_WIDTH-1:0] part0[$];
  logic [BUS_WIDTH-1:0] part1[$];
  int nodes0[$] = '{1, 3};
  int nodes1[$] = '{4, 6};
  int nodes[$];
  int status_slots[$];
  int status_scan;
  int end_command;
  int first0;
  int first1;
  int both;

  ist_prepare(24, 70);
  net_random_cores(16);
  net_deselect_all();
  seg_random_layout(0, nodes0, 10, 30);
  seg_random_layout(1, nodes1, 10, 30);
  seg_ist_setup(1'b1);

  seg_clear_streams();
  seg_build(1);
  seg_pattern_set(5, 50, 1'b1, 0);
  seg_flip_some(3);
  seg_played(played1);
  seg_build(0);
  seg_pattern_set(8, 50, 1'b1, 0);
  seg_flip_some(3);
  seg_played(played0);

  // lane 1 alone, lane 0 alone, both, then the rest of each alone
  first1 = played1.size() / 4;
  first0 = played0.size() / 5;
  both   = (played1.size() - first1) * 2 / 3;
  if (played0.size() - first0 < both) both = played0.size() - first0;
  seg_nodes_enabled(nodes, status_slots);
  void'(ist_put_open(status_slots, 1'b0));
  seg_slice(played1, 0, first1 - 1, part1);
  void'(ist_put_play_lane(1, part1));
  seg_slice(played0, 0, first0 - 1, part0);
  void'(ist_put_play_lane(0, part0));
  seg_slice(played0, first0, first0 + both - 1, part0);
  seg_slice(played1, first1, first1 + both - 1, part1);
  void'(ist_put_play_both(part0, part1));
  seg_slice(played0, first0 + both, played0.size() - 1, part0);
  void'(ist_put_play_lane(0, part0));
  seg_slice(played1, first1 + both, played1.size() - 1, part1);
  void'(ist_put_play_lane(1, part1));
  status_scan = ist_put_access(zero_values(), 1'b1);
  end_command = ist_put_end();

  ist_trace_start();
  bus1_returned.delete();
  ist_run(32'h0050_0FE4, 32'h0058_0000);
  seg_ist_check(played0, played1);
  ist_check_end(0, end_command, ist_recorded_words);
  seg_check_recorded_status(status_scan, nodes);
  ist_finish_checks();
endtask

// LANE FIELDS THE MODE DOES NOT ALLOW
// Each program plays some words on an allowed lane first. The PLAY with the
// lane field that the mode does not allow ends the run with error 3, and none
// of its words reaches either lane.
task automatic seg_lane_case(bit parallel, int field); /*verilator no_inline_task*/
  logic [BUS_WIDTH-1:0] good[$];
  logic [BUS_WIDTH-1:0] bad[$];
  int bad_command;
  longint settle;

  ist_prepare();
  if (BUS_SEGMENTS == 2) begin
    net_deselect_all();
    seg_ist_setup(parallel);
  end else begin
    tap_ir(IR_BYPASS);
  end
  idle_words(12, good);
  idle_words(40, bad);
  void'(ist_put_play_lane(0, good));
  if (parallel) void'(ist_put_play_lane(1, good));
  bad_command = ist_put_play_header(field, bad.size());
  for (int k = 0; k < bad.size() / 2; k++) void'(ist_put_word({bad[2*k+1], bad[2*k]}));
  void'(ist_put_end());
  bus_returned.delete();
  bus1_returned.delete();
  ist_run(32'h0060_0000, 32'h0061_0000);
  ist_check_end(3, bad_command, 0);
  settle = bus_cycle + 60;
  wait_until_cycle(settle);
  $display("lane field %0d in %s mode: %0d and %0d words returned", field,
           parallel ? "parallel" : "serial", bus_returned.size(), bus1_returned.size());
  if (bus_returned.size() != good.size() || bus1_returned.size() != (parallel ? good.size() : 0)) begin
    tb_error($sformatf(
             "lane field %0d: %0d words on pin pair 0 and %0d on pin pair 1, expected %0d and %0d",
             field,
             bus_returned.size(),
             bus1_returned.size(),
             good.size(),
             parallel ? good.size() : 0
             ));
  end
  ist_finish_checks();
endtask

task automatic test_seg_lane_unknown(); /*verilator no_inline_task*/
  seg_lane_case(1'b0, 1);
  seg_lane_case(1'b0, LANE_BOTH);
  seg_lane_case(1'b0, 3);
  if (BUS_SEGMENTS == 2) seg_lane_case(1'b1, 3);
endtask

// SPLIT SIX-CORE TARGET
// Cores 0 to 2 and 4 to 6 with 16 channels each, P = 24, a mask slice before
// every pattern and each clock controller at its response limit. The serial
// stream is that of the released six-core test on the same cores. The
// parallel one gives each segment W = 6 and Wm = 6 with its three nodes at
// O = 0, 32 and 64.
localparam int SEG_SPLIT_P = 24;
localparam int SEG_SPLIT_PATTERNS = 5;
int seg_split_cores[6] = '{0, 1, 2, 4, 5, 6};

task automatic seg_split_configure(bit parallel); /*verilator no_inline_task*/
  int lengths[CHANNELS];
  int unsigned seed;
  net_deselect_all();
  net_geometry(parallel ? 6 : 12, 6, SEG_SPLIT_P);
  seg_geometry(6, 6, SEG_SPLIT_P);
  foreach (seg_split_cores[i]) begin
    int n;
    int place;
    int limit;
    n = seg_split_cores[i];
    place = parallel ? i % 3 : i;
    limit = 7 + 2 * place;
    net_node(n, 1'b1, 16, 32 * place, 16 * place, SEG_SPLIT_P, limit);
    foreach (lengths[ch]) lengths[ch] = $urandom_range(SEG_SPLIT_P, 1);
    seed = $urandom();
    // every acknowledge at the released limit of nodes 0 to 2
    core_setup(n, lengths, seed, 7 + 2 * (i % 3), $urandom_range(4, 1));
  end
endtask

function automatic void seg_split_set(); /*verilator no_inline_task*/
  put_control(OP_START, 1'b1);
  for (int p = 0; p < SEG_SPLIT_PATTERNS; p++) begin
    put_mask_slice();
    put_data_slices();
    if (p == SEG_SPLIT_PATTERNS - 1) put_control(OP_END, 1'b0);
    else put_control(OP_CAPTURE, 1'b1);
  end
  stream_spread(0);
  stream_fill_expected();
  seg_flip_some(4);
endfunction

function automatic void seg_split_streams(bit parallel); /*verilator no_inline_task*/
  seg_clear_streams();
  if (parallel) begin
    seg_build(1);
    seg_split_set();
    seg_build(0);
  end
  seg_split_set();
endfunction

// Every node applied every slice without overrun, in the model
function automatic void seg_split_model_check(string what); /*verilator no_inline_task*/
  logic [STATUS_BITS-1:0] status;
  foreach (seg_split_cores[i]) begin
    status = STATUS_BITS'(stream_status(seg_split_cores[i]));
    if (status[1] || stream_shift_count(
            seg_split_cores[i]
        ) != SEG_SPLIT_PATTERNS * SEG_SPLIT_P) begin
      tb_error($sformatf(
               "%s: model node %0d has overrun %b and %0d of %0d shifts",
               what,
               seg_split_cores[i],
               status[1],
               stream_shift_count(
                   seg_split_cores[i]
               ),
               SEG_SPLIT_PATTERNS * SEG_SPLIT_P
               ));
    end
  end
endfunction

// Efficiency and overhead of one pin pair's returned stream. Data words are the
// slices, and every cycle of the span that is not a data word counts as
// overhead, gaps included.
function automatic void seg_split_figures(string source, int pair, bus_word_t returned[$],
                                          output real efficiency, output real overhead); /*verilator no_inline_task*/
  int data;
  longint span;
  data = SEG_SPLIT_PATTERNS * SEG_SPLIT_P * 6;
  span = returned.size() > 0 ? returned[$].cycle - returned[0].cycle + 1 : 1;
  overhead = real'(span - 1 - data) / SEG_SPLIT_PATTERNS;
  efficiency = real'(data) / real'(span - 1);
  $display("METRIC split_%s_segment%0d_efficiency=%0.4f split_%s_segment%0d_overhead_words=%0.2f",
           source, pair, efficiency, source, pair, overhead);
  if (returned.size() != SEG_SPLIT_PATTERNS * (SEG_SPLIT_P * 6 + 7) + 1) begin
    tb_error($sformatf(
             "%s: pin pair %0d returned %0d words, expected %0d",
             source,
             pair,
             returned.size(),
             SEG_SPLIT_PATTERNS * (SEG_SPLIT_P * 6 + 7) + 1
             ));
  end
  if (efficiency < 0.95)
    tb_error($sformatf("%s: segment %0d efficiency %0.4f below 0.95", source, pair, efficiency));
  if (overhead > 8.0)
    tb_error($sformatf("%s: segment %0d overhead %0.2f words per pattern", source, pair, overhead));
endfunction

function automatic void seg_split_ratio(string source, longint serial, longint parallel); /*verilator no_inline_task*/
  real ratio;
  ratio = real'(parallel) / real'(serial);
  $display("METRIC split_%s_cycles=%0d split_%s_serial_cycles=%0d split_%s_cycle_ratio=%0.4f",
           source, parallel, source, serial, source, ratio);
  if (ratio > 0.55)
    tb_error($sformatf("%s: the split set takes %0.4f of the serial cycles", source, ratio));
endfunction

// Cycles from the first word entering to the last word returned on either pin pair
function automatic longint seg_set_cycles(longint first_in); /*verilator no_inline_task*/
  longint last = 0;
  if (bus_returned.size() > 0) last = bus_returned[$].cycle;
  if (bus1_returned.size() > 0 && bus1_returned[$].cycle > last) last = bus1_returned[$].cycle;
  return last - first_in + 1;
endfunction

task automatic test_seg_split_pins(); /*verilator no_inline_task*/
  longint serial;
  longint parallel;
  real efficiency;
  real overhead;

  seg_split_configure(1'b0);
  seg_apply(1'b0);
  seg_print_layout();
  pinbus_set(1'b1);
  seg_split_streams(1'b0);
  stream_run();
  seg_split_model_check("serial");
  serial = seg_set_cycles(run_start);

  seg_split_configure(1'b1);
  seg_apply(1'b1);
  seg_print_layout();
  seg_split_streams(1'b1);
  stream_run();
  seg_split_model_check("parallel");
  parallel = seg_set_cycles(run_start);
  seg_split_figures("pins", 0, bus_returned, efficiency, overhead);
  seg_split_figures("pins", 1, bus1_returned, efficiency, overhead);
  seg_split_ratio("pins", serial, parallel);
  pinbus_set(1'b0);
endtask

// The same sets from the sequencer at read latency 16: one PLAY on lane 0 in
// serial mode, one on both lanes in parallel mode.
task automatic seg_split_ist_run(bit parallel, output longint cycles); /*verilator no_inline_task*/
  logic [BUS_WIDTH-1:0] played0[$];
  logic [BUS_WIDTH-1:0] played1[$];
  int nodes[$];
  int status_slots[$];
  int status_scan;
  int end_command;
  ist_prepare();
  u_axi_mem.set_fixed(16);
  seg_split_configure(parallel);
  seg_ist_setup(parallel);
  seg_split_streams(parallel);
  seg_played(played0);
  played1.delete();
  if (parallel) begin
    seg_build(1);
    seg_played(played1);
    seg_build(0);
  end
  seg_nodes_enabled(nodes, status_slots);
  void'(ist_put_open(status_slots, 1'b0));
  if (parallel) void'(ist_put_play_both(played0, played1));
  else void'(ist_put_play_lane(0, played0));
  status_scan = ist_put_access(zero_values(), 1'b1);
  end_command = ist_put_end();
  ist_trace_start();
  bus1_returned.delete();
  ist_run(parallel ? 32'h0070_0F00 : 32'h0078_0F00, 32'h007C_0000);
  seg_ist_check(played0, played1);
  ist_check_end(0, end_command, ist_recorded_words);
  seg_check_recorded_status(status_scan, nodes);
  seg_split_model_check(parallel ? "sequencer parallel" : "sequencer serial");
  cycles = bus_returned.size() > 0 ? seg_set_cycles(bus_returned[0].cycle - stream_latency_of(0)) :
      0;
  ist_finish_checks();
endtask

task automatic test_seg_split_ist(); /*verilator no_inline_task*/
  longint serial;
  longint parallel;
  real efficiency;
  real overhead;
  seg_split_ist_run(1'b0, serial);
  seg_split_ist_run(1'b1, parallel);
  seg_split_figures("sequencer", 0, bus_returned, efficiency, overhead);
  seg_split_figures("sequencer", 1, bus1_returned, efficiency, overhead);
  seg_split_ratio("sequencer", serial, parallel);
endtask

// RESETS IN MID-PLAY
// i_rst_n during a two-lane PLAY: serial mode and cleared return registers
// from the first cycle after it, with an APB read that completes in that
// cycle. Then i_trst_n during another two-lane PLAY, which goes on because the
// TAP owns nothing, with an IDCODE read from the first cycle after it. The
// mode and segment 1's geometry stay.
task automatic test_seg_resets(); /*verilator no_inline_task*/
  logic [BUS_WIDTH-1:0] played0[$];
  logic [BUS_WIDTH-1:0] played1[$];
  logic [31:0] word;
  logic [4095:0] dout;
  logic slverr;
  int nodes0[$] = '{2};
  int nodes1[$] = '{4, 7};
  int nodes[$];
  int status_slots[$];
  int status_scan;
  int end_command;
  int latency0;
  int latency1;
  bit done;

  // i_rst_n
  ist_prepare(16, 80);
  u_axi_mem.ready_in_reset = 1'b1;
  seg_geometry(2, 1, 3);
  seg_ist_setup(1'b1);
  idle_words(3000, played0);
  idle_words(3000, played1);
  void'(ist_put_play_both(played0, played1));
  void'(ist_put_end());
  ist_load(32'h0080_0000, 32'h0081_0000);
  bus_returned.delete();
  bus1_returned.delete();
  ist_start();
  wait (bus1_returned.size() >= 300);
  pair1_noise_percent = 60;
  fork
    sys_reset(8);
    begin
      wait_cycles(2);
      apb_read(reg_addr("BUILD"), word, slverr);
    end
  join
  $display("APB read done in cycle %0d, reset high from %0d", apb_done_cycle, rst_high_cycle);
  if (apb_done_cycle < rst_high_cycle) begin
    tb_error(
        $sformatf(
        "the APB read completed in cycle %0d, in reset until %0d", apb_done_cycle, rst_high_cycle));
  end
  if (slverr !== 1'b0 || reg_get(
          word, "BUILD.latency1"
      ) != 0 || reg_get(
          word, "BUILD.latency"
      ) != spec_latency(
          0
      )) begin
    tb_error($sformatf("BUILD %h in the first cycle after the reset", word));
  end
  wait_cycles(40);
  if (bus1_returned.size() > 0 && bus1_returned[$].cycle >= rst_high_cycle) begin
    tb_error($sformatf(
             "pin pair 1 returned a word in cycle %0d after the reset", bus1_returned[$].cycle));
  end
  pair1_noise_percent = 0;
  u_axi_mem.ready_in_reset = 1'b0;
  mem_wait_ready();
  // serial mode and segment 1's geometry cleared, read through slot 87
  seg_read_latencies(latency0, latency1);
  if (latency1 != 0) tb_error($sformatf("slot 87 reports latency %0d after the reset", latency1));
  net_close();

  // i_trst_n
  ist_prepare(16, 80);
  net_random_cores(16);
  net_deselect_all();
  seg_random_layout(0, nodes0, 8, 0);
  seg_random_layout(1, nodes1, 8, 30);
  seg_ist_setup(1'b1);
  seg_clear_streams();
  seg_build(1);
  seg_pattern_set(20, 50, 1'b1, 0);
  seg_played(played1);
  seg_build(0);
  seg_pattern_set(20, 50, 1'b1, 0);
  seg_played(played0);
  seg_nodes_enabled(nodes, status_slots);
  void'(ist_put_open(status_slots, 1'b0));
  void'(ist_put_play_both(played0, played1));
  status_scan = ist_put_access(zero_values(), 1'b1);
  end_command = ist_put_end();
  ist_load(32'h0090_0000, 32'h0091_0000);
  ist_trace_start();
  bus1_returned.delete();
  ist_start();
  wait (bus1_returned.size() >= played1.size() / 3);
  tap_trst(3);
  tap_reset();
  tap_dr(32, '0, dout);
  if (dout[31:0] !== IDCODE_VALUE) tb_error($sformatf("IDCODE %h after TRST", dout[31:0]));
  ist_wait(IST_WAIT_LIMIT, done);
  seg_ist_check(played0, played1);
  ist_check_end(0, end_command, ist_recorded_words);
  seg_check_recorded_status(status_scan, nodes);
  seg_read_latencies(latency0, latency1);
  if (latency1 != spec_pair_latency(1) || latency1 == 0) begin
    tb_error($sformatf(
             "slot 87 reports latency %0d after TRST, expected %0d", latency1, spec_pair_latency(1)
             ));
  end
  seg_check_build("after TRST");
  ist_finish_checks();
endtask

// PIN-BUS ENABLE SET DURING A TWO-LANE PLAY
// The run ends with error 5, and from then on both pin pairs feed their
// segments.
task automatic test_seg_pinbus_preempt(); /*verilator no_inline_task*/
  logic [BUS_WIDTH-1:0] played0[$];
  logic [BUS_WIDTH-1:0] played1[$];
  logic [BUS_WIDTH-1:0] pins0[$];
  logic [BUS_WIDTH-1:0] pins1[$];
  int play_command;
  bit done;

  ist_prepare(24, 80);
  net_deselect_all();
  seg_geometry(4, 2, 5);
  seg_ist_setup(1'b1);
  idle_words(3000, played0);
  idle_words(3000, played1);
  play_command = ist_put_play_both(played0, played1);
  void'(ist_put_end());
  ist_load(32'h00A0_0000, 32'h00A1_0000);
  bus_returned.delete();
  bus1_returned.delete();
  ist_start();
  wait (bus1_returned.size() >= 100);
  pinbus_set(1'b1);
  ist_wait(IST_WAIT_LIMIT, done);
  ist_check_end(5, play_command, 0);
  if (!returned_prefix(played0)) tb_error("pin pair 0 returned more than the start of lane 0");
  foreach (bus1_returned[i]) begin
    if (i >= played1.size() || bus1_returned[i].data !== played1[i]) begin
      tb_error($sformatf("pin pair 1 word %0d is %h, not lane 1's", i, bus1_returned[i].data));
      break;
    end
  end
  if (bus1_returned.size() == played1.size()) tb_error("the whole PLAY came out");
  wait_cycles(60);

  idle_words(30, pins0);
  idle_words(24, pins1);
  seg_clear_streams();
  foreach (pins0[i]) bus_stream.push_back({1'b1, 1'b1, pins0[i]});
  foreach (pins1[i]) bus1_stream.push_back({1'b1, 1'b1, pins1[i]});
  bus_check  = 1'b1;
  node_check = 1'b1;
  stream_launch();
  stream_finish();
  if (bus_returned.size() != pins0.size() || bus1_returned.size() != pins1.size()) begin
    tb_error($sformatf(
             "%0d and %0d pin words returned, %0d and %0d driven",
             bus_returned.size(),
             bus1_returned.size(),
             pins0.size(),
             pins1.size()
             ));
  end
  pinbus_set(1'b0);
  tap_ir(IR_BYPASS);
  ist_finish_checks();
endtask

// FAIL-BITMAP UPLOAD ON PIN PAIR 0
// Controller 0 diagnoses a March with stuck cells and uploads its entries to
// the pins while segment 1 streams in parallel mode. The entries replace the
// words of pin pair 0 only, and segment 1's stream returns on pin pair 1 as
// the model predicts. The sync field comes from the fail-bitmap environment.

task automatic test_seg_fbm_upload(); /*verilator no_inline_task*/
  int nodes1[$] = '{5, 6};
  logic [SEG_MAX_BITS-1:0] value;
  int expected[$];
  int entries;
  int record;
  logic [127:0] entry;
  int lowest;
  int highest;

  mem_init();
  plan_enable[0] = 1'b1;
  plan_enable[2] = 1'b1;
  mem_fault(0, FAULT_STUCK, 3, 5, 1);
  mem_fault(0, FAULT_STUCK, 9, 12, 0);
  mem_fault(2, FAULT_STUCK, 1, 2, 1);
  mem_configure(0);

  net_random_cores(16);
  net_deselect_all();
  seg_random_layout(1, nodes1, 10, 30);
  seg_apply(1'b1);
  seg_print_layout();

  // diagnose controller 0, entries to the pins, no limit
  net_open('{FBM_CONFIG_SLOT});
  value = '0;
  value[0] = 1'b1;
  seg_write(FBM_CONFIG_SLOT, value);
  net_close();
  pinbus_set(1'b1);

  seg_clear_streams();
  seg_build(1);
  seg_pattern_set(40, 50, 1'b1, 10);
  seg_flip_some(4);
  seg_build(0);
  bus_stream.delete();
  stream_append_gaps(bus1_stream.size());
  pair0_check = 1'b0;
  mem_start(0);
  stream_launch();
  mem_drain(0);
  mem_check_run(0, 1'b0);
  stream_finish();
  $display("stream from cycle %0d, the last entry word in cycle %0d", run_start,
           bus_returned.size() > 0 ? bus_returned[$].cycle : -1);
  pair0_check = 1'b1;
  seg_check_all_status();

  // the entries on pin pair 0, in groups of eight consecutive words
  for (int j = 0; j < 8; j++) begin
    for (int k = 0; k < march_record_count(j); k++) expected.push_back(k);
  end
  entries = bus_returned.size() / 8;
  $display("%0d entries on pin pair 0, %0d failing reads", entries, expected.size());
  if (bus_returned.size() % 8 != 0 || entries != expected.size()) begin
    tb_error($sformatf(
             "%0d words on pin pair 0 for %0d failing reads", bus_returned.size(), expected.size()
             ));
  end
  for (int e = 0; e < entries; e++) begin
    for (int k = 0; k < 8; k++) begin
      entry[16*k+:16] = bus_returned[8*e+k].data;
      if (k > 0 && bus_returned[8*e+k].cycle != bus_returned[8*e+k-1].cycle + 1)
        tb_error($sformatf("entry %0d has a gap before word %0d", e, k));
    end
    if (entry[11:0] !== FBM_SYNC || entry[13:12] !== 2'd0 || entry[63:38] !== '0) begin
      tb_error($sformatf("entry %0d is %h", e, entry));
      continue;
    end
    lowest  = -1;
    highest = -1;
    for (int b = 0; b < 64; b++) begin
      if (entry[64+b]) begin
        if (lowest < 0) lowest = b;
        highest = b;
      end
    end
    // the first entry of its memory not yet matched, by the records' order
    record = -1;
    for (int k = 0; k < march_record_count(int'(entry[16:14])); k++) begin
      int r;
      r = march_record(int'(entry[16:14]), k);
      if (r >= 0 && r[23:13] == int'(entry[34:24]) && r[12:7] == lowest && r[6:1] == highest) begin
        record = k;
        break;
      end
    end
    if (record < 0) tb_error($sformatf("entry %0d (%h) matches no fault record", e, entry));
  end
  net_open('{FBM_CONFIG_SLOT});
  seg_write(FBM_CONFIG_SLOT, '0);
  net_close();
  pinbus_set(1'b0);
endtask

// TEST LIST
task automatic run_seg_test(input string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "seg_pins_two_sets": test_seg_pins_two_sets();
    "seg_mode_change": test_seg_mode_change();
    "seg_path": test_seg_path();
    "seg_play_rate": test_seg_play_rate();
    "seg_play_mixed": test_seg_play_mixed();
    "seg_lane_unknown": test_seg_lane_unknown();
    "seg_split_pins": test_seg_split_pins();
    "seg_split_ist": test_seg_split_ist();
    "seg_resets": test_seg_resets();
    "seg_pinbus_preempt": test_seg_pinbus_preempt();
    "seg_fbm_upload": test_seg_fbm_upload();
    default: found = 1'b0;
  endcase
endtask
