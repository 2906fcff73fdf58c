// Bus segments: slot 87, pin pair 1 and the sequencer's two lanes.

localparam int LANE_BOTH = 2;

// SLOT 87
function automatic logic [SEG_MAX_BITS-1:0] bus_config_value(bit parallel); /*verilator no_inline_task*/
  logic [SEG_MAX_BITS-1:0] value;
  value = '0;
  value[0] = parallel;
  value[4:1] = 4'(seg1_words - 1);
  value[8:5] = 4'(seg1_mask_words - 1);
  value[24:9] = 16'(seg1_slices - 1);
  return value;
endfunction

task automatic seg_geometry(int words, int mask_words, int slices); /*verilator no_inline_task*/
  seg1_words = words;
  seg1_mask_words = mask_words;
  seg1_slices = slices;
endtask

// The model takes the new mode once the write is done. Every node must be idle
// and the bus empty.
function automatic void seg_model_mode(bit parallel); /*verilator no_inline_task*/
  seg_parallel   = parallel;
  seg_mode_cycle = bus_cycle;
  stream_set_segments(parallel, seg1_words, seg1_mask_words, seg1_slices);
  stream_forget();
endfunction

// Writes slot 87 through the TAP. The segment stays open, and the library
// checks the latency field at every scan.
task automatic seg_set_mode(bit parallel); /*verilator no_inline_task*/
  net_open('{BUS_CONFIG_SLOT});
  seg_write(BUS_CONFIG_SLOT, bus_config_value(parallel));
  seg_model_mode(parallel);
endtask

// Slot 87 when it changes, then the nodes as node_apply writes them. The
// status segments of the enabled nodes are left open.
task automatic seg_apply(bit parallel); /*verilator no_inline_task*/
  if (BUS_SEGMENTS == 2 && (seg_parallel != parallel || bus_config_value(
          parallel
      ) !== net_config[BUS_CONFIG_SLOT])) begin
    seg_set_mode(parallel);
  end
  node_apply();
endtask

// Makes the given segment's stream the one the net helpers build.
function automatic void seg_build(int segment); /*verilator no_inline_task*/
  if (seg_building != segment) stream_swap_segment();
endfunction

function automatic void seg_clear_streams(); /*verilator no_inline_task*/
  seg_build(0);
  bus_stream.delete();
  bus1_stream.delete();
  other_words.delete();
  stream_reset_words();
endfunction

// One random pattern set on the current segment
function automatic void seg_pattern_set(int patterns, int mask_percent, bit mask_first,
                                        int gap_percent); /*verilator no_inline_task*/
  stream_reset_words();
  put_pattern_set(patterns, mask_percent, mask_first);
  stream_spread(gap_percent);
  stream_fill_expected();
endfunction

// Latency of one valid word on a pin pair, or -1 if none returns
task automatic seg_measure_latency(input int pair, output int cycles); /*verilator no_inline_task*/
  bus_word_t returned[$];
  seg_clear_streams();
  seg_build(pair);
  bus_stream.push_back({1'b1, 1'b1, 16'h1234});
  stream_append_gaps(4);
  seg_build(0);
  stream_launch();
  stream_finish();
  if (pair == 0) returned = bus_returned;
  else returned = bus1_returned;
  cycles = -1;
  foreach (returned[i]) begin
    if (cycles < 0 && returned[i].data == 16'h1234) cycles = int'(returned[i].cycle - run_start);
  end
endtask

// A register value against BUILD's segment fields
task automatic seg_check_build(string when); /*verilator no_inline_task*/
  logic [31:0] word;
  reg_read("BUILD", word);
  if (reg_get(
          word, "BUILD.segments"
      ) != (BUS_SEGMENTS == 2) || reg_get(
          word, "BUILD.latency"
      ) != spec_pair_latency(
          0
      ) || reg_get(
          word, "BUILD.latency1"
      ) != spec_pair_latency(
          1
      )) begin
    tb_error($sformatf(
             "%s: BUILD %h, expected segments %0d latency %0d latency1 %0d",
             when,
             word,
             BUS_SEGMENTS == 2,
             spec_pair_latency(
                 0
             ),
             spec_pair_latency(
                 1
             )
             ));
  end
endtask

// SEQUENCER LANES
function automatic int ist_put_play_header(int field, int count); /*verilator no_inline_task*/
  return ist_put_word({CMD_PLAY, 2'b00, 2'(field), 24'(count)});
endfunction

// One lane: word 2k is the low half of payload word k.
function automatic int ist_put_play_lane(int lane, logic [BUS_WIDTH-1:0] words[$]); /*verilator no_inline_task*/
  int header;
  logic [31:0] payload;
  header = ist_put_play_header(lane, words.size());
  for (int k = 0; k < (words.size() + 1) / 2; k++) begin
    payload[15:0]  = words[2*k];
    payload[31:16] = 2 * k + 1 < words.size() ? words[2*k+1] : 16'($urandom());
    void'(ist_put_word(payload));
  end
  return header;
endfunction

// Both lanes: payload word k carries word k of each lane. The shorter lane is
// padded with words that an idle node ignores.
function automatic int ist_put_play_both(ref logic [BUS_WIDTH-1:0] words0[$],
                                         ref logic [BUS_WIDTH-1:0] words1[$]); /*verilator no_inline_task*/
  int header;
  logic [BUS_WIDTH-1:0] pad[$];
  while (words0.size() < words1.size()) begin
    idle_words(1, pad);
    words0.push_back(pad[0]);
  end
  while (words1.size() < words0.size()) begin
    idle_words(1, pad);
    words1.push_back(pad[0]);
  end
  header = ist_put_play_header(LANE_BOTH, words0.size());
  foreach (words0[k]) void'(ist_put_word({words1[k], words0[k]}));
  return header;
endfunction

// Words of the current stream as the sequencer plays them
function automatic void seg_played(output logic [BUS_WIDTH-1:0] played[$]); /*verilator no_inline_task*/
  played.delete();
  foreach (bus_stream[i]) if (bus_stream[i].taken) played.push_back(bus_stream[i].data);
endfunction

// Gaps between the returned words of one pin pair
function automatic int seg_gaps(bus_word_t returned[$]); /*verilator no_inline_task*/
  int gaps = 0;
  for (int i = 1; i < returned.size(); i++)
  gaps += int'(returned[i].cycle - returned[i-1].cycle - 1);
  return gaps;
endfunction

// The played words go to the stream model at the cycles in which the words
// came back on each pin pair, less that pair's latency. The model's returned
// streams, with the responses of compare-off nodes, are then compared with
// what came back, and the core trace and the shift and capture counts with
// the model's.
task automatic seg_ist_check(input logic [BUS_WIDTH-1:0] played0[$],
                             input logic [BUS_WIDTH-1:0] played1[$]); /*verilator no_inline_task*/
  bus_word_t returned[$];
  logic [BUS_WIDTH-1:0] played[$];
  longint first;
  longint last;
  int next;
  int warnings;
  int errors;
  int latency;
  longint expected;
  core_sample_t sample;
  longint cycle;

  ist_tracing = 1'b0;
  stream_clear();
  for (int pair = 0; pair < 2; pair++) begin
    if (pair == 0) begin
      returned = bus_returned;
      played   = played0;
    end else begin
      returned = bus1_returned;
      played   = played1;
    end
    latency = stream_latency_of(pair);
    if (returned.size() != played.size()) begin
      tb_error($sformatf(
               "pin pair %0d: %0d words returned, %0d played", pair, returned.size(), played.size()
               ));
    end
    if (returned.size() == 0) continue;
    first = returned[0].cycle - latency;
    last  = returned[$].cycle - latency;
    next  = 0;
    for (longint c = first; c <= last; c++) begin
      if (next < returned.size() && returned[next].cycle - latency == c) begin
        stream_add_lane(pair, c, 1, next < played.size() ? int'(played[next]) : 0);
        next++;
      end else begin
        stream_add_lane(pair, c, 0, 0);
      end
    end
  end
  if (bus_returned.size() == 0 && bus1_returned.size() == 0) return;
  warnings = stream_predict(0);
  if (warnings != 0) tb_error($sformatf("stream model: %0d warnings", warnings));

  errors = 0;
  for (int pair = 0; pair < 2; pair++) begin
    if (pair == 0) returned = bus_returned;
    else returned = bus1_returned;
    foreach (returned[i]) begin
      expected = stream_expect_pins(pair, returned[i].cycle);
      if (!expected[32] || ((returned[i].data ^ expected[15:0]) & expected[31:16]) !== '0) begin
        errors++;
        if (errors <= BUS_ERROR_PRINTS) begin
          tb_error($sformatf(
                   "pin pair %0d: word %0d in cycle %0d is %h, expected %h (valid %b)",
                   pair,
                   i,
                   returned[i].cycle,
                   returned[i].data,
                   expected[15:0],
                   expected[32]
                   ));
        end
      end
    end
  end

  errors = 0;
  foreach (ist_trace[i]) begin
    cycle  = ist_trace_first + i;
    sample = ist_trace[i];
    for (int n = 0; n < NUM_NODES && errors < BUS_ERROR_PRINTS; n++) begin
      expected = stream_expect_node(n, cycle);
      if ((expected[1:0] != 2'd2 && sample.scan_en[n] !== expected[0]) ||
          (expected[3:2] != 2'd2 && sample.request[n] !== expected[2]) ||
          sample.shift_en[n] !== expected[4] ||
          (expected[4] && sample.scan_in[n] !== expected[20:5])) begin
        errors++;
        tb_error($sformatf(
                 "cycle %0d: node %0d scan_en %b request %b shift %b scan_in %h, expected %0d %0d %b %h",
                 cycle,
                 n,
                 sample.scan_en[n],
                 sample.request[n],
                 sample.shift_en[n],
                 sample.scan_in[n],
                 expected[1:0],
                 expected[3:2],
                 expected[4],
                 expected[20:5]
                 ));
      end
    end
  end
  for (int n = 0; n < NUM_NODES; n++) begin
    if (node_shifts[n] - shifts_before[n] != stream_shift_count(n)) begin
      tb_error($sformatf(
               "node %0d shifted %0d times, expected %0d",
               n,
               node_shifts[n] - shifts_before[n],
               stream_shift_count(
                   n
               )
               ));
    end
    if (core_collision(n)) tb_error($sformatf("node %0d shifted in a capture cycle", n));
    if (core_captures(n) != stream_core_captures(n)) begin
      tb_error(
          $sformatf(
          "core %0d captured %0d times, expected %0d", n, core_captures(n), stream_core_captures(n)
          ));
    end
  end
endtask

// Status of the listed nodes in a recorded scan against the model
function automatic void seg_check_recorded_status(int scan, int nodes[$]); /*verilator no_inline_task*/
  seg_array_t rvalues;
  logic [STATUS_BITS-1:0] status;
  logic [STATUS_BITS-1:0] expected;
  ist_scan_values(scan, rvalues);
  foreach (nodes[i]) begin
    status   = rvalues[2+2*nodes[i]][STATUS_BITS-1:0];
    expected = STATUS_BITS'(stream_status(nodes[i]));
    if (!status_matches(status, expected)) begin
      tb_error($sformatf(
               "recorded status of node %0d %s, expected %s",
               nodes[i],
               status_text(
                   status
               ),
               status_text(
                   expected
               )
               ));
    end
  end
endfunction
