// Packet-network tests.

// COMMON SETUP
task automatic net_geometry(int words, int mask_words, int slices); /*verilator no_inline_task*/
  geo_words = words;
  geo_mask_words = mask_words;
  geo_slices = slices;
endtask

function automatic void net_deselect_all(); /*verilator no_inline_task*/
  foreach (node_cfg[n]) node_cfg[n].enable = 1'b0;
endfunction

task automatic net_node(int n, bit compare, int channels, int offset, int mask_offset, int shifts,
                        int window); /*verilator no_inline_task*/
  node_cfg[n] = '{1'b1, compare, channels, offset, mask_offset, shifts, window};
endtask

// Puts the listed nodes at random, non-overlapping places in the slices.
// The geometry is chosen to fit, with some padding.
task automatic net_random_layout(int nodes[$], int max_channels, int compare_off_percent); /*verilator no_inline_task*/
  int channels[NUM_NODES];
  int order[$];
  int data_bits;
  int mask_bits;
  int words;
  int mask_words;
  int position;
  int mask_position;
  int spare;
  int mask_spare;
  int slices;

  data_bits = 0;
  mask_bits = 0;
  foreach (nodes[i]) begin
    channels[nodes[i]] = $urandom_range(max_channels, 1);
    data_bits += 2 * channels[nodes[i]];
    mask_bits += channels[nodes[i]];
  end
  words = (data_bits + 15) / 16 + $urandom_range(1, 0);
  if (words > 16) words = 16;
  mask_words = (mask_bits + 15) / 16 + $urandom_range(1, 0);
  if (mask_words > 16) mask_words = 16;
  // enough words per pattern that an acknowledge is back before the next CAPTURE
  slices = $urandom_range(8, 2);
  if (slices * words < 16) slices = (16 + words - 1) / words;

  order = nodes;
  order.shuffle();
  spare = 16 * words - data_bits;
  mask_spare = 16 * mask_words - mask_bits;
  position = 0;
  mask_position = 0;
  net_deselect_all();
  foreach (order[i]) begin
    int n;
    int pad;
    n   = order[i];
    pad = $urandom_range(spare, 0);
    if (position + pad > 255 - 2 * channels[n]) pad = 0;
    spare -= pad;
    position += pad;
    pad = $urandom_range(mask_spare, 0);
    if (mask_position + pad > 255 - channels[n]) pad = 0;
    mask_spare -= pad;
    mask_position += pad;
    net_node(n, $urandom_range(99) >= compare_off_percent, channels[n], position, mask_position,
             $urandom_range(slices + 2, 1), 40);
    position += 2 * channels[n];
    mask_position += channels[n];
  end
  net_geometry(words, mask_words, slices);
endtask

// Random chains of up to max_length bits and a quick clock controller
task automatic net_random_cores(int max_length); /*verilator no_inline_task*/
  int lengths[CHANNELS];
  for (int n = 0; n < NUM_NODES; n++) begin
    foreach (lengths[ch]) lengths[ch] = $urandom_range(max_length, 1);
    core_setup(n, lengths, $urandom(), $urandom_range(4, 1), $urandom_range(3, 1));
  end
endtask

function automatic void net_print_layout(); /*verilator no_inline_task*/
  $display("geometry W %0d Wm %0d P %0d", geo_words, geo_mask_words, geo_slices);
  for (int n = 0; n < NUM_NODES; n++) begin
    if (node_cfg[n].enable) begin
      $display("node %0d compare %0b C %0d O %0d M %0d S %0d window %0d", n, node_cfg[n].compare,
               node_cfg[n].channels, node_cfg[n].offset, node_cfg[n].mask_offset,
               node_cfg[n].shifts, node_cfg[n].window);
    end
  end
endfunction

// Random sets on the listed nodes, with the layout changed between sets
task automatic net_random_sets(int nodes[$], int sets, int max_channels, int compare_off_percent,
                               int gap_percent); /*verilator no_inline_task*/
  for (int set = 0; set < sets; set++) begin
    net_random_layout(nodes, max_channels, compare_off_percent);
    net_print_layout();
    node_apply();
    if (!tap_pinbus_model) pinbus_set(1'b1);
    stream_reset_words();
    put_pattern_set($urandom_range(6, 3), 50, $urandom_range(1, 0));
    stream_spread(gap_percent);
    stream_fill_expected();
    // a few failing shifts on compare-on nodes
    repeat (4) begin
      int n;
      int slice;
      int channel;
      n = nodes[$urandom_range(nodes.size()-1)];
      slice = $urandom_range(slice_word.size() - 1);
      channel = $urandom_range(node_cfg[n].channels - 1);
      flip_expected(n, slice, channel);
    end
    stream_run();
  end
endtask

// TESTS
task automatic test_net_one_node(); /*verilator no_inline_task*/
  int nodes[$];
  net_random_cores(40);
  nodes = '{$urandom_range(NUM_NODES - 1)};
  net_random_sets(nodes, 3, CHANNELS, 0, 15);
endtask

task automatic test_net_six_nodes(); /*verilator no_inline_task*/
  int nodes[$];
  int all  [$];
  net_random_cores(24);
  for (int n = 0; n < NUM_NODES; n++) all.push_back(n);
  all.shuffle();
  for (int i = 0; i < 6; i++) nodes.push_back(all[i]);
  net_random_sets(nodes, 2, 10, 0, 10);
endtask

task automatic test_net_eight_nodes(); /*verilator no_inline_task*/
  int nodes[$];
  net_random_cores(24);
  for (int n = 0; n < NUM_NODES; n++) nodes.push_back(n);
  net_random_sets(nodes, 2, 8, 25, 10);
endtask

// Fields that end in the last word of the slice, with the offsets moved
// between pattern sets while the nodes are idle.
task automatic test_net_last_word_field(); /*verilator no_inline_task*/
  localparam int SETS = 6;
  int words[SETS] = '{3, 3, 1, 5, 5, 2};
  int channels[SETS] = '{11, 8, 8, 16, 13, 9};
  int offsets[SETS] = '{26, 28, 0, 48, 54, 14};
  net_random_cores(16);
  for (int set = 0; set < SETS; set++) begin
    int slices;
    slices = (16 + words[set] - 1) / words[set];
    if (slices < 6) slices = 6;
    net_deselect_all();
    net_geometry(words[set], 2, slices);
    net_node(2, 1'b1, channels[set], offsets[set], 0, 6, 20);
    // a second node in the first word, compare off on odd sets
    if (words[set] > 1) net_node(5, set % 2 == 0, 4, 0, 16, 4, 20);
    net_print_layout();
    node_apply();
    if (!tap_pinbus_model) pinbus_set(1'b1);
    stream_reset_words();
    put_pattern_set(4, 50, 1'b1);
    stream_spread(set == 0 ? 0 : 10);
    stream_fill_expected();
    flip_expected(2, 7, channels[set] - 1);
    stream_run();
  end
endtask

// Masks changed per pattern, errors by expected bits and injected into the
// captures, sticky fail, and the fail count driven into saturation.
task automatic test_net_compare_masks(); /*verilator no_inline_task*/
  localparam int PATTERNS = 6;
  localparam int NODE = 3;
  localparam int C = 6;
  localparam int P = 10;
  localparam int S = 8;
  localparam int LENGTH = 8;
  logic [C-1:0] mask[PATTERNS];
  bit failing[PATTERNS][S];
  int expected_fails;
  logic [STATUS_BITS-1:0] status;
  int lengths[CHANNELS];

  foreach (lengths[ch]) lengths[ch] = LENGTH;
  core_setup(NODE, lengths, $urandom(), 3, 2);
  net_deselect_all();
  net_geometry(2, 1, P);
  net_node(NODE, 1'b1, C, 9, 5, S, 10);
  node_apply();
  pinbus_set(1'b1);

  // a mask slice before every pattern
  stream_reset_words();
  put_control(OP_START, 1'b1);
  for (int p = 0; p < PATTERNS; p++) begin
    put_mask_slice();
    put_data_slices();
    if (p == PATTERNS - 1) put_control(OP_END, 1'b0);
    else put_control(OP_CAPTURE, 1'b1);
  end
  stream_spread(10);
  stream_fill_expected();
  foreach (mask[p]) begin
    mask[p] = C'($urandom());
    if (p == 0) mask[p] = '1;
    for (int i = 0; i < C; i++) set_mask_bit(NODE, p, i, mask[p][i]);
  end

  // errors: a flipped expected bit or an injected capture error per shift
  foreach (failing[p, j]) failing[p][j] = 1'b0;
  for (int p = 1; p < PATTERNS; p++) begin
    for (int j = 0; j < S; j++) begin
      int channel;
      int kind;
      channel = $urandom_range(C - 1);
      kind = $urandom_range(3);
      case (kind)
        0: begin
          flip_expected(NODE, p * P + (P - S) + j, channel);
          failing[p][j] = !mask[p][channel];
        end
        1: begin
          // capture p - 1 feeds pattern p, its bit j leaves at shift j
          core_inject(NODE, p - 1, channel, j);
          failing[p][j] = !mask[p][channel];
        end
        default: ;
      endcase
    end
  end
  expected_fails = 0;
  foreach (failing[p, j]) expected_fails += failing[p][j];
  stream_run();
  status = STATUS_BITS'(stream_status(NODE));
  if (status[19:4] != expected_fails || status[0] != (expected_fails > 0)) begin
    tb_error($sformatf(
             "model counts %0d failing shifts, the test placed %0d", status[19:4], expected_fails
             ));
  end

  // saturation: every shift of one long pattern fails
  net_geometry(1, 1, 65536);
  net_node(NODE, 1'b1, 1, 4, 0, 65536, 10);
  node_apply();
  stream_reset_words();
  put_control(OP_START, 1'b0);
  put_data_slices();
  put_control(OP_END, 1'b0);
  stream_spread(0);
  stream_fill_expected();
  for (int s = 0; s < 65536; s++) flip_expected(NODE, s, 0);
  stream_run();
  status = STATUS_BITS'(stream_status(NODE));
  if (status[19:4] != 16'hFFFF) tb_error($sformatf("model fail count %0d", status[19:4]));

  // the count stays saturated over a further set
  net_geometry(1, 1, 20);
  stream_set_global(1, 1, 20);
  stream_reset_words();
  put_control(OP_START, 1'b0);
  put_data_slices();
  put_control(OP_END, 1'b0);
  stream_spread(0);
  stream_fill_expected();
  for (int s = 0; s < 20; s++) flip_expected(NODE, s, 0);
  net_open('{GLOBAL_SLOT});
  seg_write(GLOBAL_SLOT, global_value());
  net_open('{2 + 2 * NODE});
  stream_run();
  status = STATUS_BITS'(stream_status(NODE));
  if (status[19:4] != 16'hFFFF || status[35:20] != 2) begin
    tb_error($sformatf("model status after saturation: %s", status_text(status)));
  end
endtask

// Responses written into the returned stream
task automatic test_net_compare_off(); /*verilator no_inline_task*/
  int lengths[CHANNELS];
  // W = 1, one shift every cycle
  foreach (lengths[ch]) lengths[ch] = $urandom_range(20, 1);
  core_setup(6, lengths, $urandom(), 2, 1);
  net_deselect_all();
  net_geometry(1, 1, 24);
  net_node(6, 1'b0, 8, 0, 0, 20, 10);
  net_print_layout();
  node_apply();
  pinbus_set(1'b1);
  stream_reset_words();
  put_pattern_set(5, 30, 1'b0);
  stream_spread(0);
  stream_run();

  // W = 7, three compare-off nodes beside a compare-on one
  net_random_cores(30);
  net_deselect_all();
  net_geometry(7, 3, 5);
  net_node(0, 1'b0, 16, 3, 0, 5, 20);
  net_node(4, 1'b0, 5, 40, 16, 4, 20);
  net_node(7, 1'b1, 7, 60, 21, 5, 20);
  net_node(3, 1'b0, 11, 90, 28, 3, 20);
  net_print_layout();
  node_apply();
  stream_reset_words();
  put_pattern_set(6, 50, 1'b1);
  stream_spread(0);
  stream_fill_expected();
  stream_run();

  // the same with gaps, which split some slices' expected positions
  stream_reset_words();
  put_pattern_set(4, 50, 1'b1);
  stream_spread(20);
  node_apply();
  stream_run();
endtask

// SPLIT EXPECTED POSITIONS
// A compare-off layout, where gap_at places a gap before field word gap_at of
// every data slice, counted from the first word that holds field bits, or
// after the last field word when gap_at is the number of field words.
typedef struct {
  int words;
  int slices;
  int channels;
  int offset;
  int shifts;
  bit compare;
} split_case_t;

localparam int SPLIT_NODE = 5;
localparam int SPLIT_PATTERNS = 4;
localparam int GAP_NONE = -1;
localparam int GAP_RANDOM = -2;
localparam int NODE_STATUS_SPLIT_LSB = 24;  // NODE_STATUS bits 31:24

function automatic int split_field_words(split_case_t layout); /*verilator no_inline_task*/
  return (layout.offset + 2 * layout.channels - 1) / 16 - layout.offset / 16 + 1;
endfunction

// The field word whose arrival after the one before it decides split, or -1
// when the expected positions lie in one word
function automatic int split_word(split_case_t layout); /*verilator no_inline_task*/
  int first = (layout.offset + layout.channels) / 16 - layout.offset / 16;
  int last = (layout.offset + 2 * layout.channels - 1) / 16 - layout.offset / 16;
  return last != first ? last : -1;
endfunction

// Spreads the words with gaps at the given field word of each data slice. With
// GAP_RANDOM each slice takes its own place. Only the first gapped slices of
// each pattern get gaps. Returns whether a shifted slice had its expected
// positions split.
function automatic bit split_spread(split_case_t layout, int gap_at, int gapped); /*verilator no_inline_task*/
  int field_words = split_field_words(layout);
  int base = layout.offset / 16;
  int first_shift = layout.shifts >= layout.slices ? 0 : layout.slices - layout.shifts;
  int place[$];
  bit split = 1'b0;
  foreach (slice_word[s]) begin
    int at = gap_at;
    if (gap_at == GAP_RANDOM) at = $urandom_range(field_words + 1) - 1;
    if (s % layout.slices >= gapped) at = GAP_NONE;
    place.push_back(at);
    if (at >= 0 && at == split_word(layout) && s % layout.slices >= first_shift) split = 1'b1;
  end
  bus_stream.delete();
  word_entry.delete();
  foreach (stream_words[i]) begin
    int gap_before = 0;
    foreach (slice_word[s]) begin
      int w = i - slice_word[s];
      if (w < 0 || w >= layout.words || place[s] < 0) continue;
      if (w == base + place[s]) gap_before = $urandom_range(3, 1);
      if (place[s] == field_words && w == base + field_words - 1) begin
        // after the last field word, before the next word
        word_entry.push_back(bus_stream.size());
        bus_stream.push_back({1'b1, 1'b1, stream_words[i]});
        repeat ($urandom_range(3, 1)) bus_stream.push_back({1'b0, 1'b0, BUS_WIDTH'($urandom())});
        gap_before = -1;
      end
    end
    if (gap_before < 0) continue;
    repeat (gap_before) bus_stream.push_back({1'b0, 1'b0, BUS_WIDTH'($urandom())});
    word_entry.push_back(bus_stream.size());
    bus_stream.push_back({1'b1, 1'b1, stream_words[i]});
  end
  return split;
endfunction

// Reads split through the status segments of the enabled nodes and through
// NODE_STATUS, and compares both with one expected bit per node.
task automatic split_check(logic [NUM_NODES-1:0] expected, string step); /*verilator no_inline_task*/
  logic [STATUS_BITS-1:0] status[NUM_NODES];
  logic [31:0] word;
  node_read_status(status);
  for (int n = 0; n < NUM_NODES; n++) begin
    if (!node_cfg[n].enable) continue;
    if (status[n][STATUS_SPLIT] !== expected[n]) begin
      tb_error($sformatf(
               "%s: node %0d status %s, expected split %b",
               step,
               n,
               status_text(
                   status[n]
               ),
               expected[n]
               ));
    end
  end
  reg_read("NODE_STATUS", word);
  if (word[NODE_STATUS_SPLIT_LSB+:NUM_NODES] !== expected) begin
    tb_error($sformatf(
             "%s: NODE_STATUS %h, split field %b, expected %b",
             step,
             word,
             word[NODE_STATUS_SPLIT_LSB+:NUM_NODES],
             expected
             ));
  end
endtask

// One pattern set per gap place on one layout, each after a configuration
// write, which must clear the split of the set before.
task automatic split_layout(split_case_t layout, int gapped = 65536); /*verilator no_inline_task*/
  bit compare_off = !layout.compare || !COMPARE_EN;
  int field_words = split_field_words(layout);
  bit split;
  bit model_split;
  bit last_split = 1'b0;
  int lengths[CHANNELS];

  foreach (lengths[ch]) lengths[ch] = $urandom_range(3 * layout.slices, 1);
  // A quick acknowledge and a mask slice before every pattern keep overrun
  // out, so that every slice of the shift range is applied.
  core_setup(SPLIT_NODE, lengths, $urandom(), $urandom_range(2, 1), $urandom_range(2, 1));
  net_deselect_all();
  net_geometry(layout.words, 2, layout.slices);
  net_node(SPLIT_NODE, layout.compare, layout.channels, layout.offset, 7, layout.shifts, 40);
  net_print_layout();
  $display("field words %0d, split at field word %0d", field_words, split_word(layout));
  for (int gap_at = GAP_RANDOM; gap_at <= field_words; gap_at++) begin
    node_apply();
    if (!tap_pinbus_model) pinbus_set(1'b1);
    if (last_split) split_check('0, "after a configuration write");
    stream_reset_words();
    put_pattern_set(SPLIT_PATTERNS, 100, 1'b1);
    split = split_spread(layout, gap_at, gapped) && compare_off;
    stream_fill_expected();
    // Every expected bit of a compare-off node is the inverse of its response,
    // so each one written or left in place shows.
    foreach (slice_word[s]) begin
      for (int i = 0; i < layout.channels; i++) begin
        if (compare_off || $urandom_range(9) == 0) flip_expected(SPLIT_NODE, s, i);
      end
    end
    $display("gap at field word %0d: split expected %b", gap_at, split);
    stream_run();
    if (stream_status(SPLIT_NODE) & 2) tb_error("stream model: overrun, so a slice was not applied");
    model_split = stream_status(SPLIT_NODE) >> STATUS_SPLIT;
    if (model_split != split) begin
      tb_error($sformatf("stream model split %b, the test placed %b", model_split, split));
    end
    split_check(NUM_NODES'(split) << SPLIT_NODE, $sformatf("gap at field word %0d", gap_at));
    last_split = split;
  end
endtask

// Two compare-off nodes in one slice, the first with its expected positions
// across words 1 and 2, the second with them in word 3. A gap before each word
// of the slice in turn splits only the first node's.
task automatic split_two_nodes(); /*verilator no_inline_task*/
  localparam int OTHER_NODE = 2;
  split_case_t layout = '{words: 4, slices: 6, channels: 12, offset: 10, shifts: 6, compare: 1'b0};
  logic [NUM_NODES-1:0] expected;
  logic [NUM_NODES-1:0] last_expected = '0;
  int lengths[CHANNELS];

  foreach (lengths[ch]) lengths[ch] = $urandom_range(18, 1);
  core_setup(SPLIT_NODE, lengths, $urandom(), 1, 1);
  core_setup(OTHER_NODE, lengths, $urandom(), 2, 1);
  net_deselect_all();
  net_geometry(layout.words, 2, layout.slices);
  net_node(SPLIT_NODE, 1'b0, 12, 10, 7, 6, 40);
  net_node(OTHER_NODE, 1'b0, 8, 40, 20, 6, 40);
  net_print_layout();
  for (int gap_at = GAP_NONE; gap_at <= layout.words; gap_at++) begin
    // the gap places count from word 0 of the slice for both nodes
    split_case_t whole = layout;
    whole.offset = 0;
    whole.channels = 8 * layout.words;
    node_apply();
    if (!tap_pinbus_model) pinbus_set(1'b1);
    if (last_expected != 0) split_check('0, "after a configuration write");
    stream_reset_words();
    put_pattern_set(SPLIT_PATTERNS, 100, 1'b1);
    void'(split_spread(whole, gap_at, 65536));
    stream_fill_expected();
    foreach (slice_word[s]) begin
      for (int i = 0; i < 12; i++) flip_expected(SPLIT_NODE, s, i);
      for (int i = 0; i < 8; i++) flip_expected(OTHER_NODE, s, i);
    end
    expected = '0;
    expected[SPLIT_NODE] = gap_at == 2;
    $display("gap before slice word %0d: split expected %b", gap_at, expected);
    stream_run();
    split_check(expected, $sformatf("gap before slice word %0d", gap_at));
    last_expected = expected;
  end
endtask

// Compare-off fields with gaps at every field word in turn, at none and at
// random places, against the model's returned stream and the split bit
task automatic test_net_compare_split(); /*verilator no_inline_task*/
  // expected positions across two words, the field over three
  split_layout('{words: 3, slices: 6, channels: 12, offset: 10, shifts: 6, compare: 1'b0});
  // two field words, both holding expected positions
  split_layout('{words: 2, slices: 8, channels: 6, offset: 7, shifts: 8, compare: 1'b0});
  // the field ends in the last word of the slice
  split_layout('{words: 5, slices: 4, channels: 16, offset: 40, shifts: 4, compare: 1'b0});
  // expected positions in one word
  split_layout('{words: 2, slices: 8, channels: 8, offset: 8, shifts: 8, compare: 1'b0});
  split_layout('{words: 3, slices: 6, channels: 16, offset: 16, shifts: 6, compare: 1'b0});
  split_layout('{words: 1, slices: 16, channels: 5, offset: 3, shifts: 16, compare: 1'b0});
  // compare on never splits
  split_layout('{words: 3, slices: 6, channels: 12, offset: 10, shifts: 6, compare: 1'b1});
  // a shift range shorter than the pattern, with gaps in every slice, then
  // only in the slices outside the range
  split_layout('{words: 3, slices: 6, channels: 12, offset: 10, shifts: 4, compare: 1'b0});
  split_layout('{words: 2, slices: 8, channels: 6, offset: 7, shifts: 3, compare: 1'b0}, 5);
  split_two_nodes();
endtask

// The six-core stream of the response limit. Node 0 acknowledges after the
// given delay, the others at their own limits.
task automatic net_six_core_stream(int delay, int patterns, int slices, int gap_percent); /*verilator no_inline_task*/
  int lengths[CHANNELS];
  net_deselect_all();
  net_geometry(12, 6, slices);
  for (int k = 0; k < 6; k++) begin
    net_node(k, 1'b1, 16, 32 * k, 16 * k, slices, 7 + 2 * k);
    foreach (lengths[ch]) lengths[ch] = $urandom_range(slices, 1);
    core_setup(k, lengths, $urandom(), k == 0 ? delay : 7 + 2 * k, $urandom_range(4, 1));
  end
  node_apply();
  pinbus_set(1'b1);
  stream_reset_words();
  put_control(OP_START, 1'b1);
  for (int p = 0; p < patterns; p++) begin
    put_mask_slice();
    put_data_slices();
    if (p == patterns - 1) put_control(OP_END, 1'b0);
    else put_control(OP_CAPTURE, 1'b1);
  end
  stream_spread(gap_percent);
  stream_fill_expected();
endtask

task automatic test_net_capture_limit(); /*verilator no_inline_task*/
  localparam int PATTERNS = 5;
  localparam int P = 12;
  logic [STATUS_BITS-1:0] status;
  net_six_core_stream(7, PATTERNS, P, 0);
  // node 0 answers each capture at a different delay up to the limit
  for (int k = 0; k < PATTERNS - 1; k++) core_delay_at(0, k, k == 1 ? 7 : $urandom_range(7, 1));
  stream_run();
  for (int k = 0; k < 6; k++) begin
    status = STATUS_BITS'(stream_status(k));
    if (status[1] || stream_shift_count(k) != PATTERNS * P) begin
      tb_error($sformatf(
               "model: node %0d at its limit has overrun %b and %0d shifts, %s",
               k,
               status[1],
               stream_shift_count(
                   k
               ),
               "expected 0 and all slices"
               ));
    end
  end
endtask

task automatic test_net_capture_late(); /*verilator no_inline_task*/
  localparam int PATTERNS = 5;
  localparam int P = 12;
  logic [STATUS_BITS-1:0] status;
  // node 0 one cycle late, node 3 in time for its shifts but outside a
  // shorter window
  net_six_core_stream(8, PATTERNS, P, 0);
  node_cfg[3].window = 5;
  node_apply();
  stream_run();
  status = STATUS_BITS'(stream_status(0));
  // the first slice after every capture is lost
  if (!status[1] || stream_shift_count(0) != PATTERNS * P - (PATTERNS - 1)) begin
    tb_error($sformatf(
             "model: node 0 at d = 8 has overrun %b and %0d shifts, expected 1 and %0d",
             status[1],
             stream_shift_count(
                 0
             ),
             PATTERNS * P - (PATTERNS - 1)
             ));
  end
  status = STATUS_BITS'(stream_status(3));
  if (!status[1] || stream_shift_count(3) != PATTERNS * P) begin
    tb_error($sformatf(
             "model: node 3 past its window has overrun %b and %0d shifts",
             status[1],
             stream_shift_count(
                 3
             )
             ));
  end
  for (int k = 1; k < 6; k++) begin
    status = STATUS_BITS'(stream_status(k));
    if (k != 3 && status[1]) tb_error($sformatf("model: node %0d overruns at its limit", k));
  end

  // node 0 answers quickly but holds the acknowledge past the next CAPTURE
  net_six_core_stream(5, PATTERNS, P, 0);
  core_timing(0, 5, 160);
  stream_fill_expected();
  stream_run();
  status = STATUS_BITS'(stream_status(0));
  if (!status[1] || stream_shift_count(0) >= PATTERNS * P) begin
    tb_error($sformatf(
             "model: node 0 with a slow acknowledge has overrun %b and %0d shifts",
             status[1],
             stream_shift_count(
                 0
             )
             ));
  end
endtask

// CAPTURE UNDER A HIGH ACKNOWLEDGE
// Arrival at a node in serial mode of the word in the given entry of the stream
function automatic longint net_arrival(int node, int word); /*verilator no_inline_task*/
  longint cycle;
  cycle = run_start + word_entry[word] + 1;
  for (int k = 0; k < node; k++) cycle += (node_cfg[k].enable ? NODE_LATENCY : 1) + PIPE_STAGES;
  return cycle;
endfunction

// One pattern set on node 1 whose second CAPTURE, in cycle c, meets the first
// acknowledge still high. That acknowledge comes in c - 1, or in c itself
// when same_cycle is set, and falls drop cycles after the request does. A gap
// after that CAPTURE puts the third pattern's first shift just after the late
// acknowledge, or in its cycle when same_cycle is set.
task automatic net_ack_high_set(bit same_cycle, int drop); /*verilator no_inline_task*/
  localparam int NODE = 1;
  localparam int P = 3;
  localparam int S = 2;
  localparam int WAIT_LIMIT = 40;
  int lengths[CHANNELS];
  int shifts_expected;
  int gap;
  int entry;
  longint capture1;
  longint capture2;
  longint shift_cycle[$];
  longint first_ack;
  longint ack_low;
  longint rise;
  longint cycle;
  logic ack;
  logic scan_en;
  logic shift_en;
  logic request;
  bit scan_en_expected;
  bit shift_expected;
  bit request_expected;
  logic [STATUS_BITS-1:0] status[NUM_NODES];
  logic [STATUS_BITS-1:0] expected;

  net_deselect_all();
  net_geometry(1, 1, P);
  net_node(NODE, 1'b1, $urandom_range(8, 1), 0, 0, S, 40);
  foreach (lengths[ch]) lengths[ch] = $urandom_range(6, 1);
  core_setup(NODE, lengths, $urandom(), 1, drop);
  core_delay_at(NODE, 0, same_cycle ? 2 : 1);
  net_print_layout();
  $display("first acknowledge %s the second CAPTURE, fall %0d cycles after the request",
           same_cycle ? "in the cycle of" : "one cycle before", drop);
  node_apply();

  // START, three patterns without mask slices, END
  stream_reset_words();
  put_control(OP_START, 1'b0);
  for (int p = 0; p < 3; p++) begin
    put_data_slices();
    if (p < 2) put_control(OP_CAPTURE, 1'b0);
    else put_control(OP_END, 1'b0);
  end
  stream_spread(0);

  // The second acknowledge comes in c + drop + 2, one cycle later when
  // same_cycle is set, and the third pattern's first shift in c + gap + 4.
  gap = drop - 1;
  entry = word_entry[control_word[2]] + 1;
  repeat (gap) bus_stream.insert(entry, {1'b0, 1'b0, BUS_WIDTH'($urandom())});
  for (int i = control_word[2] + 1; i < word_entry.size(); i++) word_entry[i] += gap;
  stream_fill_expected();
  // the last slice of the second and third patterns is shifted in both cases
  flip_expected(NODE, 2 * P - 1, $urandom_range(node_cfg[NODE].channels - 1));
  flip_expected(NODE, 3 * P - 1, $urandom_range(node_cfg[NODE].channels - 1));

  stream_launch();
  capture1 = net_arrival(NODE, control_word[1]);
  capture2 = net_arrival(NODE, control_word[2]);
  // shifts of the second pattern
  for (int k = 2 * P - S; k < 2 * P; k++) begin
    shift_cycle.push_back(net_arrival(NODE, slice_word[k]) + 2);
  end

  // Every cycle from the first request to the second. The outputs and the
  // acknowledge are stable in mid-cycle.
  first_ack = -1;
  ack_low = -1;
  rise = -1;
  wait_until_cycle(capture1 + 2);
  forever begin
    cycle = bus_cycle;
    ack = i_core_capture_ack[NODE];
    scan_en = o_core_scan_en[NODE];
    shift_en = o_core_shift_en[NODE];
    request = o_core_capture_req[NODE];
    if (cycle <= capture2 && first_ack < 0 && ack === 1'b1) first_ack = cycle;
    if (cycle == capture2) begin
      if (first_ack != (same_cycle ? capture2 : capture2 - 1) || ack !== 1'b1) begin
        tb_error($sformatf("case not built: first acknowledge in cycle %0d, %s %b in cycle %0d",
                           first_ack, "acknowledge at CAPTURE", ack, capture2));
      end
    end
    if (cycle > capture2 && ack_low < 0 && ack === 1'b0) begin
      ack_low = cycle;
      rise = ack_low + 1 < capture2 + 2 ? capture2 + 2 : ack_low + 1;
      $display("second CAPTURE in cycle c = %0d, acknowledge low from c + %0d, %s c + %0d",
               capture2, ack_low - capture2, "request due in", rise - capture2);
    end
    if (cycle >= capture2) begin
      request_expected = cycle <= first_ack || cycle == rise;
      scan_en_expected = cycle > first_ack && cycle < capture2 + 2;
      shift_expected = cycle > first_ack && cycle inside {shift_cycle};
      if (scan_en !== scan_en_expected) begin
        tb_error($sformatf("cycle c + %0d (%0d): node %0d o_core_scan_en %b, expected %b",
                           cycle - capture2, cycle, NODE, scan_en, scan_en_expected));
      end
      if (shift_en !== shift_expected) begin
        tb_error($sformatf("cycle c + %0d (%0d): node %0d o_core_shift_en %b, expected %b",
                           cycle - capture2, cycle, NODE, shift_en, shift_expected));
      end
      if (request !== request_expected) begin
        tb_error($sformatf("cycle c + %0d (%0d): node %0d o_core_capture_req %b, expected %b",
                           cycle - capture2, cycle, NODE, request, request_expected));
      end
    end
    if (cycle == rise) break;
    if (cycle > capture2 + WAIT_LIMIT) begin
      tb_error($sformatf("acknowledge not seen low within %0d cycles of CAPTURE", WAIT_LIMIT));
      break;
    end
    @(negedge clk);
  end
  stream_finish();

  // With same_cycle each later pattern loses its first shift, which falls in
  // the cycle of an acknowledge. Otherwise every slice is shifted, and only
  // the high acknowledge at CAPTURE sets overrun.
  shifts_expected = same_cycle ? 3 * S - 2 : 3 * S;
  if (stream_shift_count(NODE) != shifts_expected) begin
    tb_error($sformatf("model: node %0d has %0d shifts, expected %0d", NODE,
                       stream_shift_count(NODE), shifts_expected));
  end
  node_read_status(status);
  expected = STATUS_BITS'(stream_status(NODE));
  if (!expected[1]) tb_error("model: overrun not set");
  if (status[NODE][1] !== 1'b1) tb_error($sformatf("node %0d overrun not set", NODE));
  if (!status_matches(status[NODE], expected)) begin
    net_error($sformatf("node %0d status %s, expected %s", NODE, status_text(status[NODE]),
                        status_text(expected)));
  end
endtask

task automatic test_net_capture_ack_high(); /*verilator no_inline_task*/
  pinbus_set(1'b1);
  net_ack_high_set(1'b0, $urandom_range(12, 6));
  net_ack_high_set(1'b1, $urandom_range(12, 6));

  // acknowledge first seen low in c + 1 and in c + 2
  net_ack_high_set(1'b0, 1);
  net_ack_high_set(1'b0, 2);
  net_ack_high_set(1'b1, 1);
endtask

// END WITH AN OPEN HANDSHAKE
// One pattern set of two patterns on node 2, whose capture is acknowledged in
// cycle e + offset after the arrival e of END. The request stays high up to
// the acknowledge, and scan enable stays low from the capture on, rising only
// in e + 1 when the acknowledge comes in e.
task automatic net_end_open_set(int offset); /*verilator no_inline_task*/
  localparam int NODE = 2;
  localparam int P = 3;
  localparam int S = 2;
  int lengths[CHANNELS];
  int drop;
  int shifts_expected;
  longint capture;
  longint end_cycle;
  longint ack_cycle;
  longint first_shifts[$];
  longint second_shifts[$];
  longint cycle;
  logic scan_en;
  logic shift_en;
  logic request;
  bit scan_en_expected;
  bit shift_expected;
  bit request_expected;
  logic [STATUS_BITS-1:0] status[NUM_NODES];
  logic [STATUS_BITS-1:0] expected;

  // without gaps END comes P + 1 cycles after CAPTURE and the request 2 after it
  net_deselect_all();
  net_geometry(1, 1, P);
  net_node(NODE, 1'b1, $urandom_range(8, 1), 0, 0, S, 60);
  drop = $urandom_range(3, 1);
  foreach (lengths[ch]) lengths[ch] = $urandom_range(6, 1);
  core_setup(NODE, lengths, $urandom(), P - 1 + offset, drop);
  net_print_layout();
  $display("acknowledge in e + %0d, falling %0d cycles after the request does", offset, drop);
  node_apply();

  stream_reset_words();
  put_control(OP_START, 1'b0);
  put_data_slices();
  put_control(OP_CAPTURE, 1'b0);
  put_data_slices();
  put_control(OP_END, 1'b0);
  stream_spread(0);
  stream_fill_expected();

  stream_launch();
  capture = net_arrival(NODE, control_word[1]);
  end_cycle = net_arrival(NODE, control_word[2]);
  ack_cycle = end_cycle + offset;
  for (int k = P - S; k < P; k++) first_shifts.push_back(net_arrival(NODE, slice_word[k]) + 2);
  for (int k = 2 * P - S; k < 2 * P; k++) begin
    second_shifts.push_back(net_arrival(NODE, slice_word[k]) + 2);
  end

  // every cycle from CAPTURE to the fall of the acknowledge
  wait_until_cycle(capture);
  while (bus_cycle <= ack_cycle + drop + 2) begin
    cycle = bus_cycle;
    scan_en = o_core_scan_en[NODE];
    shift_en = o_core_shift_en[NODE];
    request = o_core_capture_req[NODE];
    if (cycle == ack_cycle && i_core_capture_ack[NODE] !== 1'b1) begin
      tb_error($sformatf("case not built: acknowledge low in cycle e + %0d (%0d)", offset, cycle));
    end
    request_expected = cycle >= capture + 2 && cycle <= ack_cycle;
    scan_en_expected = cycle < capture + 2 || (cycle > ack_cycle && cycle < end_cycle + 2);
    shift_expected = cycle inside {first_shifts} ||
        (cycle > ack_cycle && cycle inside {second_shifts});
    if (scan_en !== scan_en_expected) begin
      tb_error($sformatf("cycle e + %0d (%0d): node %0d o_core_scan_en %b, expected %b",
                         cycle - end_cycle, cycle, NODE, scan_en, scan_en_expected));
    end
    if (shift_en !== shift_expected) begin
      tb_error($sformatf("cycle e + %0d (%0d): node %0d o_core_shift_en %b, expected %b",
                         cycle - end_cycle, cycle, NODE, shift_en, shift_expected));
    end
    if (request !== request_expected) begin
      tb_error($sformatf("cycle e + %0d (%0d): node %0d o_core_capture_req %b, expected %b",
                         cycle - end_cycle, cycle, NODE, request, request_expected));
    end
    @(negedge clk);
  end
  stream_finish();

  // The second pattern's shifts fall in e and e + 1, so only the one in e + 1
  // is applied, and only when the acknowledge comes in e.
  shifts_expected = offset == 0 ? S + 1 : S;
  if (stream_shift_count(NODE) != shifts_expected) begin
    tb_error($sformatf("model: node %0d has %0d shifts, expected %0d", NODE,
                       stream_shift_count(NODE), shifts_expected));
  end
  if (core_captures(NODE) != 1) begin
    tb_error($sformatf("core %0d captured %0d times, expected 1", NODE, core_captures(NODE)));
  end
  node_read_status(status);
  expected = STATUS_BITS'(stream_status(NODE));
  if (!expected[1]) tb_error("model: overrun not set");
  if (status[NODE][1] !== 1'b1) tb_error($sformatf("node %0d overrun not set", NODE));
  if (!status_matches(status[NODE], expected)) begin
    net_error($sformatf("node %0d status %s, expected %s", NODE, status_text(status[NODE]),
                        status_text(expected)));
  end
endtask

task automatic test_net_capture_end_open(); /*verilator no_inline_task*/
  pinbus_set(1'b1);
  net_end_open_set(0);
  net_end_open_set(1);
  net_end_open_set(2);
  net_end_open_set($urandom_range(10, 3));
endtask

// A bad control word stops the selected nodes until they are written again.
task automatic test_net_framing(); /*verilator no_inline_task*/
  logic [BUS_WIDTH-1:0] bad[4] = '{16'hA5CA, 16'hA5D2, 16'hA5C1, 16'hA5C0};
  logic [STATUS_BITS-1:0] status;
  int nodes[$];
  net_random_cores(12);
  foreach (bad[b]) begin
    nodes = '{1, 6};
    net_random_layout(nodes, 6, 0);
    net_print_layout();
    node_apply();
    if (!tap_pinbus_model) pinbus_set(1'b1);
    stream_reset_words();
    put_pattern_set(4, 50, 1'b0);
    // the second control word turns bad, and a whole further set follows
    stream_words[control_word[2]] = bad[b];
    put_pattern_set(2, 0, 1'b0);
    stream_spread(10);
    stream_fill_expected();
    $display("bad control word %h", bad[b]);
    stream_run();
    foreach (nodes[i]) begin
      status = STATUS_BITS'(stream_status(nodes[i]));
      if (!status[2] || status[35:20] != 1) begin
        tb_error($sformatf("model: node %0d after the bad word %s", nodes[i], status_text(status)
                 ));
      end
    end

    // a write of the configuration restarts the node
    node_apply();
    stream_reset_words();
    put_pattern_set(3, 50, 1'b1);
    stream_spread(10);
    stream_fill_expected();
    stream_run();
  end
endtask

// Reported latency against the measured one for several selections
task automatic test_net_bypass_latency(); /*verilator no_inline_task*/
  logic [SEG_MAX_BITS-1:0] value;
  logic [7:0] selections[$] = '{8'h00, 8'hFF, 8'h01, 8'h80, 8'hA5, 8'h3C};
  int measured;
  int selected;
  repeat (3) selections.push_back(8'($urandom()));
  foreach (selections[i]) begin
    net_deselect_all();
    net_geometry(2, 1, 4);
    selected = 0;
    for (int n = 0; n < NUM_NODES; n++) begin
      if (selections[i][n]) begin
        net_node(n, 1'b1, 4, 0, 0, 4, 10);
        selected++;
      end
    end
    node_apply();
    if (!tap_pinbus_model) pinbus_set(1'b1);
    net_open('{GLOBAL_SLOT});
    seg_read(GLOBAL_SLOT, value);
    measure_latency(measured);
    $display("selection %b: reported %0d measured %0d", selections[i], value[31:24], measured);
    if (measured != 2 + 5 * selected + (NUM_NODES - selected) + 7 * PIPE_STAGES) begin
      tb_error($sformatf(
               "selection %b: measured latency %0d, expected %0d",
               selections[i],
               measured,
               2 + 5 * selected + (NUM_NODES - selected) + 7 * PIPE_STAGES
               ));
    end
    if (value[31:24] != measured) begin
      tb_error($sformatf(
               "selection %b: reported latency %0d, measured %0d",
               selections[i],
               value[31:24],
               measured
               ));
    end
  end
endtask

// Every field of every node written and read back
task automatic test_net_node_fields(); /*verilator no_inline_task*/
  logic [SEG_MAX_BITS-1:0] value;
  logic [SEG_MAX_BITS-1:0] written[NUM_NODES];
  logic [STATUS_BITS-1:0] status[NUM_NODES];
  int slots[$];
  int measured;
  int selected;
  slots = '{GLOBAL_SLOT};
  for (int n = 0; n < NUM_NODES; n++) slots.push_back(1 + 2 * n);
  net_open(slots);
  for (int round = 0; round < 4; round++) begin
    for (int n = 0; n < NUM_NODES; n++) begin
      value = '0;
      case (round)
        0: value[45:0] = '1;
        1: value[45:0] = {14'($urandom()), $urandom()};
        2: value[45:0] = (n % 2 == 0) ? {23{2'b01}} : {23{2'b10}};
        default: begin
          // a layout that fits, for the latency measurement below
          value[45:0] = {14'($urandom()), $urandom()};
          value[21:6] = '0;
        end
      endcase
      written[n] = value;
      seg_write(1 + 2 * n, value);
    end
    value = '0;
    value[23:0] = 24'($urandom());
    if (round == 0 || round == 3) value[7:0] = '1;
    seg_write(GLOBAL_SLOT, value);
    // the library compares every configuration segment it reads
    for (int n = 0; n < NUM_NODES; n++) begin
      seg_read(1 + 2 * n, value);
      if (!COMPARE_EN) written[n][1] = 1'b0;
      if (value[45:0] !== written[n][45:0]) begin
        tb_error($sformatf(
                 "node %0d configuration read %h, written %h", n, value[45:0], written[n][45:0]));
      end
    end
    seg_read(GLOBAL_SLOT, value);
  end

  // status cleared by the writes, latency of the last selection
  slots.delete();
  selected = 0;
  for (int n = 0; n < NUM_NODES; n++) begin
    slots.push_back(2 + 2 * n);
    selected += written[n][0];
  end
  slots.push_back(GLOBAL_SLOT);
  net_open(slots);
  node_read_status(status);
  foreach (status[n]) begin
    if (status[n] !== '0)
      tb_error($sformatf("node %0d status %s after a write", n, status_text(status[n])));
  end
  seg_read(GLOBAL_SLOT, value);
  for (int n = 0; n < NUM_NODES; n++) begin
    node_cfg[n] = '{
        written[n][0],
        written[n][1],
        int'(written[n][5:2]) + 1,
        int'(written[n][13:6]),
        int'(written[n][21:14]),
        int'(written[n][37:22]) + 1,
        int'(written[n][45:38])
    };
    model_node_written(n);
  end
  stream_set_global(int'(value[3:0]) + 1, int'(value[7:4]) + 1, int'(value[23:8]) + 1);
  stream_forget();
  pinbus_set(1'b1);
  measure_latency(measured);
  if (measured != value[31:24]) begin
    tb_error($sformatf(
             "reported latency %0d with %0d nodes selected, measured %0d",
             value[31:24],
             selected,
             measured
             ));
  end
endtask

// Six cores at 16 channels: efficiency and overhead from the returned stream
task automatic test_net_efficiency(); /*verilator no_inline_task*/
  localparam int PATTERNS = 8;
  localparam int P = 12;
  int  total;
  int  data;
  real efficiency;
  real overhead;
  bit  consecutive;
  net_six_core_stream(7, PATTERNS, P, 0);
  stream_run();
  total = bus_returned.size();
  consecutive = 1'b1;
  for (int i = 1; i < total; i++) begin
    if (bus_returned[i].cycle != bus_returned[i-1].cycle + 1) consecutive = 1'b0;
  end
  // data words are the slices, counted by position in the returned stream
  data = 0;
  foreach (slice_word[s]) data += geo_words;
  overhead   = real'(total - 1 - data) / PATTERNS;
  efficiency = real'(data) / (data + overhead * PATTERNS);
  $display("METRIC bus_efficiency=%0.4f overhead_words=%0d", efficiency, $rtoi(overhead + 0.5));
  if (total != stream_words.size())
    tb_error($sformatf("%0d words returned, %0d sent", total, stream_words.size()));
  if (!consecutive) tb_error("the returned stream has gaps");
  if (efficiency < 0.95) tb_error($sformatf("bus efficiency %0.4f below 0.95", efficiency));
  if (overhead > 8.0) tb_error($sformatf("overhead %0.2f words per pattern", overhead));
  for (int k = 0; k < 6; k++) begin
    if (stream_shift_count(k) != PATTERNS * P) begin
      tb_error($sformatf(
               "model: node %0d applies %0d of %0d slices", k, stream_shift_count(k), PATTERNS * P
               ));
    end
  end
endtask

// Status read through the TAP while the stream runs
task automatic test_net_status_poll(); /*verilator no_inline_task*/
  int nodes[$] = '{0, 2, 5};
  logic [STATUS_BITS-1:0] status[NUM_NODES];
  longint poll_start;
  longint poll_end;
  int polls;
  net_random_cores(20);
  net_random_layout(nodes, 8, 0);
  net_geometry(geo_words, geo_mask_words, 48);
  foreach (nodes[i]) node_cfg[nodes[i]].shifts = $urandom_range(48, 4);
  net_print_layout();
  node_apply();
  pinbus_set(1'b1);
  stream_reset_words();
  put_pattern_set(24, 50, 1'b1);
  stream_spread(20);
  stream_fill_expected();
  repeat (12) flip_expected(nodes[$urandom_range(2)], $urandom_range(slice_word.size() - 1), 0);
  stream_launch();
  polls = 0;
  while (bus_cycle < run_end - 600) begin
    poll_start = bus_cycle;
    node_read_status(status);
    poll_end = bus_cycle;
    polls++;
    foreach (nodes[i]) begin
      bit matched;
      int n;
      n = nodes[i];
      matched = 1'b0;
      for (longint c = poll_start - 10; c <= poll_end + 10 && !matched; c++) begin
        if (status_matches(status[n], STATUS_BITS'(stream_status_at(n, c)))) matched = 1'b1;
      end
      if (!matched) begin
        net_error($sformatf(
                  "node %0d polled %s, not a model status of cycles %0d to %0d",
                  n,
                  status_text(
                      status[n]
                  ),
                  poll_start,
                  poll_end
                  ));
      end
    end
  end
  $display("%0d polls", polls);
  stream_finish();
  node_check_status();
endtask

// TRST in the middle of a status scan and of a running stream, then a word and
// a TAP access in the first cycle after it. The nodes keep their place in the
// set, and finish it when the rest of the stream comes with the pins enabled
// again.
task automatic test_net_trst_midscan(); /*verilator no_inline_task*/
  int nodes[$] = '{3, 4};
  int cut;
  int slice;
  longint trst_cycle;
  logic [4095:0] dout;
  logic pinbus;
  bus_entry_t rest[$];
  net_random_cores(20);
  net_random_layout(nodes, 8, 0);
  net_print_layout();
  node_apply();
  pinbus_set(1'b1);
  stream_reset_words();
  put_pattern_set(24, 50, 1'b1);
  stream_spread(0);
  stream_fill_expected();
  // cut inside a data slice some 400 cycles on, gaps around the reset, and
  // ignored words from the first cycle after it
  slice = 0;
  while (slice < slice_word.size() - 1 && word_entry[slice_word[slice]] < 400) slice++;
  cut = word_entry[slice_word[slice]+geo_words/2];
  for (int i = cut; i < bus_stream.size(); i++) rest.push_back(bus_stream[i]);
  for (int i = cut; i < bus_stream.size(); i++) bus_stream[i] = {1'b0, 1'b0, bus_stream[i].data};
  for (int i = cut + 9; i < bus_stream.size(); i++) bus_stream[i].pin_valid = 1'b1;
  stream_append_ignored(400);
  stream_launch();
  trst_cycle = run_start + cut + 5;
  // a status scan left in Shift-DR
  net_scan_abort(40, '0, dout);
  if (bus_cycle >= trst_cycle) tb_error("the status scan ends after the planned TRST");
  wait_until_cycle(trst_cycle);
  tap_trst(3);

  // first cycle after the reset: the TAP runs again and the pins are ignored
  tap_reset();
  tap_dr(32, '0, dout);
  if (dout[31:0] !== IDCODE_VALUE) tb_error($sformatf("IDCODE %h after TRST", dout[31:0]));
  pinbus_get(pinbus);
  stream_finish();

  // the nodes wait in mid-slice for words that do not come
  net_open('{2 + 2 * nodes[0], 2 + 2 * nodes[1]});
  node_check_status();

  // the rest of the set
  pinbus_set(1'b1);
  bus_stream = rest;
  stream_run();

  // and a whole set without a new configuration
  stream_reset_words();
  put_pattern_set(3, 50, 1'b1);
  stream_spread(10);
  stream_fill_expected();
  stream_run();
endtask

// i_rst_n in the middle of a pattern
task automatic test_net_reset_midpattern(); /*verilator no_inline_task*/
  int nodes[$] = '{0, 7, 2};
  int cut;
  logic [4095:0] dout;
  logic [STATUS_BITS-1:0] status[NUM_NODES];
  logic pinbus;
  net_random_cores(20);
  net_random_layout(nodes, 6, 0);
  net_print_layout();
  node_apply();
  pinbus_set(1'b1);
  stream_reset_words();
  put_pattern_set(6, 50, 1'b1);
  stream_spread(0);
  stream_fill_expected();
  cut = word_entry[slice_word[3*geo_slices+1]];
  for (int i = cut; i < bus_stream.size(); i++) bus_stream[i].taken = 1'b0;
  stream_append_ignored(400);
  stream_launch();
  wait_until_cycle(run_start + cut - 1);
  sys_reset(6);
  count_check = 1'b0;

  // first cycle after the reset
  tap_reset();
  tap_dr(32, '0, dout);
  if (dout[31:0] !== IDCODE_VALUE) tb_error($sformatf("IDCODE %h after reset", dout[31:0]));
  pinbus_get(pinbus);
  stream_finish();
  count_check = 1'b1;

  // everything at reset values
  net_open('{GLOBAL_SLOT, 2, 4, 6, 8, 10, 12, 14, 16});
  node_read_status(status);
  foreach (status[n]) begin
    if (status[n] !== '0)
      tb_error($sformatf("node %0d status %s after reset", n, status_text(status[n])));
  end

  // a whole set after new configuration
  net_random_cores(20);
  net_random_layout(nodes, 6, 0);
  node_apply();
  pinbus_set(1'b1);
  stream_reset_words();
  put_pattern_set(3, 50, 1'b1);
  stream_spread(10);
  stream_fill_expected();
  stream_run();
endtask

// IDLE NODES
// Core outputs must stay low while idle_watch is set.
bit idle_watch = 1'b0;
int idle_violations = 0;

always @(posedge clk) begin : idle_monitor
  if (idle_watch && i_rst_n === 1'b1 && !reset_before) begin
    if (o_core_scan_en !== '0 || o_core_shift_en !== '0 || o_core_capture_req !== '0) begin
      idle_violations++;
      if (idle_violations <= 10) begin
        tb_error($sformatf(
                 "cycle %0d: idle nodes drive scan_en %b shift_en %b capture_req %b",
                 bus_cycle,
                 o_core_scan_en,
                 o_core_shift_en,
                 o_core_capture_req
                 ));
      end
    end
  end
end

// A bus word that is never START. Control words other than START come at the
// given chance, and all other words avoid the sync field.
function automatic logic [BUS_WIDTH-1:0] idle_word(int control_percent); /*verilator no_inline_task*/
  logic [BUS_WIDTH-1:0] word;
  if ($urandom_range(99) < control_percent) begin
    do word = {CONTROL_SYNC, 4'($urandom())}; while (word[1:0] == OP_START);
    return word;
  end
  do word = BUS_WIDTH'($urandom()); while (word[15:4] == CONTROL_SYNC);
  return word;
endfunction

// Capture-DR, Exit1-DR and Update-DR with no shift. Every configuration
// segment in the path counts as written with its own value, and no bit of it
// moves on the way. A shifting scan would move other bits through the enable
// bit and change the bus latency while it shifts.
task automatic net_update_in_place(); /*verilator no_inline_task*/
  logic tdo;
  if (tap_ir_model != IR_SETUP) tap_ir(IR_SETUP);
  if (tap_state == TAP_RESET_STATE) tap_clock(1'b0, 1'b0, 1'b0, tdo);
  tap_state = TAP_IDLE;
  tap_clock(1'b1, 1'b0, 1'b0, tdo);
  tap_clock(1'b0, 1'b0, 1'b0, tdo);
  tap_clock(1'b1, 1'b0, 1'b0, tdo);
  tap_clock(1'b1, 1'b0, 1'b0, tdo);
  tap_clock(1'b0, 1'b0, 1'b0, tdo);
  tap_settle();
endtask

// One back-to-back run of words that are never START, with node configuration
// writes through the TAP while the words flow. The returned stream must be
// the sent one at the reported latency.
task automatic idle_passthrough_run(int written[$], int words, int control_percent, int writes); /*verilator no_inline_task*/
  logic [SEG_MAX_BITS-1:0] value;
  int latency;
  int returned;
  int mismatches;
  int spacing;
  longint sent_cycle;

  net_open('{GLOBAL_SLOT});
  seg_read(GLOBAL_SLOT, value);
  latency = int'(value[31:24]);
  if (latency != spec_latency(net_selected_nodes()) || latency != stream_latency()) begin
    tb_error($sformatf(
             "reported latency %0d, expected %0d", latency, spec_latency(net_selected_nodes())));
  end

  // the written nodes' configuration segments stay in the path
  begin
    int slots[$];
    foreach (written[i]) slots.push_back(1 + 2 * written[i]);
    net_open(slots);
  end

  stream_reset_words();
  for (int i = 0; i < words; i++) stream_words.push_back(idle_word(control_percent));
  stream_spread(0);
  idle_watch = 1'b1;
  stream_launch();

  spacing = (words - 200) / writes;
  for (int k = 0; k < writes; k++) begin
    wait_until_cycle(run_start + latency + 100 + k * spacing + $urandom_range(spacing / 2));
    net_update_in_place();
    $display("configuration write ends in cycle %0d", bus_cycle);
  end
  stream_finish();
  idle_watch = 1'b0;

  // word for word, independently of the stream model
  returned   = bus_returned.size();
  if (returned != words) tb_error($sformatf("%0d words returned, %0d sent", returned, words));
  mismatches = 0;
  for (int i = 0; i < returned && i < words && mismatches < 10; i++) begin
    sent_cycle = run_start + word_entry[i];
    if (bus_returned[i].cycle != sent_cycle + latency ||
        bus_returned[i].data !== stream_words[i]) begin
      mismatches++;
      tb_error($sformatf(
               "word %0d %h sent in cycle %0d returned as %h in cycle %0d, expected cycle %0d",
               i,
               stream_words[i],
               sent_cycle,
               bus_returned[i].data,
               bus_returned[i].cycle,
               sent_cycle + latency
               ));
    end
  end
endtask

// Status of every enabled node is zero after the run.
task automatic idle_check_status(); /*verilator no_inline_task*/
  logic [STATUS_BITS-1:0] status[NUM_NODES];
  int slots[$];
  int enabled[$];
  void'(enabled_nodes(enabled));
  foreach (enabled[i]) slots.push_back(2 + 2 * enabled[i]);
  net_open(slots);
  node_check_status();
  node_read_status(status);
  foreach (enabled[i]) begin
    if (status[enabled[i]] !== '0) begin
      tb_error($sformatf(
               "node %0d status %s after a run without START",
               enabled[i],
               status_text(
                   status[enabled[i]]
               )
               ));
    end
  end
endtask

// Idle compare-off nodes with their fields on data, a long run of words that
// are never START, and configuration writes of node 0 while the words flow
task automatic test_net_idle_passthrough(); /*verilator no_inline_task*/
  net_random_cores(20);

  // node 0 alone in the path, random data only
  net_deselect_all();
  net_geometry(4, 2, 6);
  net_node(0, 1'b0, 16, 8, 0, 6, 20);
  net_node(5, 1'b0, 7, 44, 16, 4, 20);
  net_print_layout();
  node_apply();
  pinbus_set(1'b1);
  idle_passthrough_run('{0}, 2500, 0, 6);
  idle_check_status();

  // fields moved, both nodes in the path, control words other than START
  net_deselect_all();
  net_geometry(3, 2, 9);
  net_node(0, 1'b0, 12, 20, 2, 9, 20);
  net_node(5, 1'b0, 5, 1, 14, 3, 20);
  net_print_layout();
  node_apply();
  idle_passthrough_run('{0, 5}, 2500, 3, 6);
  idle_check_status();

  // node 0 alone selected, its field across a word boundary
  net_deselect_all();
  net_geometry(2, 1, 3);
  net_node(0, 1'b0, 9, 7, 0, 3, 20);
  net_print_layout();
  node_apply();
  idle_passthrough_run('{0}, 1500, 3, 4);
  idle_check_status();

  // the write without a shift counts as a write: it clears a framing error
  begin
    seg_array_t rvalues;
    slot_flags_t new_open;
    logic [STATUS_BITS-1:0] status;
    // The patterns below are seven or eight words apart. Keep the acknowledge
    // and its fall short, so that it is low again before the next CAPTURE.
    core_timing(0, $urandom_range(2, 1), $urandom_range(2, 1));
    $display("core 0 acknowledge delay %0d, drop delay %0d", g_core[0].u_core.ack_delay,
             g_core[0].u_core.drop_delay);
    node_cfg[0].compare = 1'b1;
    node_apply();
    stream_reset_words();
    put_control(OP_START, 1'b0);
    put_data_slices();
    stream_words.push_back(control(2'b00, 1'b0));
    stream_spread(0);
    stream_fill_expected();
    stream_run();

    // The scan that opens the configuration SIB does not write the segment,
    // which joins the path only at its Update-DR.
    foreach (new_open[s]) new_open[s] = 1'b0;
    new_open[1] = 1'b1;
    new_open[2] = 1'b1;
    net_scan(net_shift_back_values(), new_open, rvalues);
    status = rvalues[2][STATUS_BITS-1:0];
    if (status[2] !== 1'b1) begin
      tb_error($sformatf("node 0 status %s before the write, expected framing", status_text(status)
               ));
    end
    net_update_in_place();
    model_node_written(0);
    stream_forget();
    net_rw_all(net_shift_back_values(), rvalues);
    status = rvalues[2][STATUS_BITS-1:0];
    if (status !== '0) begin
      tb_error($sformatf("node 0 status %s after a write without shift", status_text(status)));
    end

    // and the node takes the next set
    net_open('{2});
    stream_reset_words();
    put_pattern_set(3, 50, 1'b1);
    stream_spread(0);
    stream_fill_expected();
    stream_run();
  end
endtask

task automatic run_net_test(input string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "net_node_fields": test_net_node_fields();
    "net_one_node": test_net_one_node();
    "net_six_nodes": test_net_six_nodes();
    "net_eight_nodes": test_net_eight_nodes();
    "net_last_word_field": test_net_last_word_field();
    "net_compare_masks": test_net_compare_masks();
    "net_compare_off": test_net_compare_off();
    "net_compare_split": test_net_compare_split();
    "net_capture_limit": test_net_capture_limit();
    "net_capture_late": test_net_capture_late();
    "net_capture_ack_high": test_net_capture_ack_high();
    "net_capture_end_open": test_net_capture_end_open();
    "net_framing": test_net_framing();
    "net_bypass_latency": test_net_bypass_latency();
    "net_efficiency": test_net_efficiency();
    "net_status_poll": test_net_status_poll();
    "net_trst_midscan": test_net_trst_midscan();
    "net_reset_midpattern": test_net_reset_midpattern();
    "net_idle_passthrough": test_net_idle_passthrough();
    default: found = 1'b0;
  endcase
  if (found) begin
    wait_cycles(10);
    if (net_errors > BUS_ERROR_PRINTS) begin
      $display("%0d network errors in all", net_errors);
    end
  end
endtask
