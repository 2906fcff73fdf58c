// Logic BIST tests.

// COMMON SETUP
// The node monitor expects idle nodes, so it is off while the logic BIST
// owns cores. The trace check covers the core ports instead.
task automatic lbist_prepare(); /*verilator no_inline_task*/
  node_check = 1'b0;
  lb_check_mask = '1;
  lb_apb_probe = -1;
  lb_by_tap = 1'b1;
  lb_irq_check = 1'b0;
endtask

task automatic lbist_use(int unsigned seed, int length, int patterns, int window,
                         logic [NUM_NODES-1:0] cores); /*verilator no_inline_task*/
  lb_setup = '{seed, length, patterns, window, cores};
  lbist_configure();
endtask

function automatic int unsigned nonzero_seed(); /*verilator no_inline_task*/
  int unsigned seed;
  seed = $urandom();
  return seed == 0 ? 32'h1 : seed;
endfunction

// SIGNATURES
// All eight cores, with the load length equal to, shorter and longer than
// the chains, each run from another seed.
task automatic test_lbist_signatures(); /*verilator no_inline_task*/
  lbist_prepare();
  for (int n = 0; n < NUM_NODES; n++) lbist_core_setup(n, 6, 10, $urandom_range(3, 1), 1);
  lbist_use(nonzero_seed(), 8, 4, 20, '1);
  lbist_run_checked();
  lbist_use(nonzero_seed(), 4, 5, 20, '1);
  lbist_run_checked();
  lbist_use(nonzero_seed(), 13, 3, 20, '1);
  lbist_run_checked();
  for (int n = 0; n < NUM_NODES; n++) lbist_core_setup(n, 7, 7, $urandom_range(3, 1), 2);
  lbist_use(nonzero_seed(), 7, 4, 20, '1);
  lbist_run_checked();
endtask

// INJECTED ERRORS
// The same run twice from the same cores, the second with one flipped
// captured bit in one core. Only that core's signature may change.
task automatic test_lbist_inject(); /*verilator no_inline_task*/
  int lengths[NUM_NODES][CHANNELS];
  int ack[NUM_NODES];
  logic [NUM_NODES-1:0][31:0] clean;
  int unsigned seed;
  int target;
  int capture;
  int channel;
  int position;

  lbist_prepare();
  seed = nonzero_seed();
  for (int n = 0; n < NUM_NODES; n++) begin
    for (int ch = 0; ch < CHANNELS; ch++) lengths[n][ch] = $urandom_range(9, 5);
    ack[n] = $urandom_range(3, 1);
  end
  for (int round = 0; round < 2; round++) begin
    for (int n = 0; n < NUM_NODES; n++) lbist_core_load(n, lengths[n], 32'h100 + n, ack[n], 1);
    lbist_use(seed, 6, 4, 20, '1);
    lbist_run_checked();
    clean = lb_signatures;

    for (int n = 0; n < NUM_NODES; n++) lbist_core_load(n, lengths[n], 32'h100 + n, ack[n], 1);
    target = $urandom_range(NUM_NODES - 1);
    capture = $urandom_range(3);
    channel = $urandom_range(CHANNELS - 1);
    position = $urandom_range(4);
    lbist_inject(target, capture, channel, position);
    $display("error in core %0d, capture %0d, channel %0d, position %0d", target, capture,
             channel, position);
    lbist_run_checked();
    for (int n = 0; n < NUM_NODES; n++) begin
      if ((n == target) == (lb_signatures[n] === clean[n])) begin
        tb_error($sformatf("core %0d signature %h, %h without the error", n, lb_signatures[n],
                           clean[n]));
      end
    end
  end
endtask

// RUN TIME
// Each run's time is measured at the core ports and must equal the formula.
// The acknowledge delays go up to the window, and the fall of one core's
// acknowledge makes the next capture wait.
task automatic test_lbist_timing(); /*verilator no_inline_task*/
  int slow;
  lbist_prepare();
  for (int n = 0; n < NUM_NODES; n++) lbist_core_setup(n, 3, 6, $urandom_range(3, 1), 1);

  lbist_irq_enable(1'b1);

  // L = 1 and N = 1, a single core, then every core
  for (int n = 0; n < NUM_NODES; n++) begin
    lbist_use(nonzero_seed(), 1, 1, 8, 8'(1 << n));
    lbist_run_checked();
  end
  lbist_use(nonzero_seed(), 1, 1, 8, '1);
  lbist_run_checked();

  // every core at the window: a + 1 = window
  for (int n = 0; n < NUM_NODES; n++) lbist_timing(n, $urandom_range(5, 1), 1);
  slow = $urandom_range(NUM_NODES - 1);
  lbist_timing(slow, 5, 1);
  lb_apb_probe = 0;
  lbist_use(nonzero_seed(), 2, 3, 6, '1);
  lbist_run_checked();

  // delays that change per capture, and a slow fall that delays the next request
  for (int n = 0; n < NUM_NODES; n++) begin
    lbist_timing(n, 1, 1);
    for (int k = 0; k < 4; k++) lbist_delay_at(n, lbist_core_captures(n) + k, $urandom_range(4, 1));
  end
  lbist_timing(slow, 1, 6);
  lb_apb_probe = 1;
  lbist_use(nonzero_seed(), 2, 4, 12, '1);
  lbist_run_checked();

  // One cycle past the window overruns, and so does a window of 1 when the
  // acknowledge takes a cycle. A clock controller that answers in the
  // request's own cycle meets a window of 1.
  for (int n = 0; n < NUM_NODES; n++) lbist_core_setup(n, 3, 6, 2, 1);
  lbist_timing(slow, 6, 1);
  lb_apb_probe = -1;
  lbist_use(nonzero_seed(), 2, 3, 6, '1);
  lbist_run_checked();
  lbist_timing(slow, 1, 1);
  for (int n = 0; n < NUM_NODES; n++) lbist_timing(n, 1, 1);
  lbist_use(nonzero_seed(), 2, 3, 1, '1);
  lbist_run_checked();
  lbist_use(nonzero_seed(), 2, 3, 2, '1);
  lbist_run_checked();
  for (int n = 0; n < NUM_NODES; n++) lbist_ack_mode(n, ACK_SAME_CYCLE);
  lbist_use(nonzero_seed(), 2, 3, 1, '1);
  lbist_run_checked();
  if (lbist_run_overrun() != 0) begin
    tb_error("the model overruns a window of 1 with same-cycle answers");
  end
  for (int n = 0; n < NUM_NODES; n++) lbist_ack_mode(n, ACK_NORMAL);
  lbist_irq_enable(1'b0);
endtask

// OVERRUN
// An acknowledge that falls too late, one stuck high and one that never
// rises each end the run with that core's overrun, and the next run passes.
// The model's run must be the case that the test sets up.
function automatic void lbist_expect_overrun(logic [NUM_NODES-1:0] overrun, int loads); /*verilator no_inline_task*/
  if (lbist_run_overrun() != int'(overrun) || lbist_run_loads() != loads) begin
    tb_error($sformatf("model run has overrun %b after %0d loads, the test wants %b after %0d",
                       8'(lbist_run_overrun()), lbist_run_loads(), overrun, loads));
  end
endfunction

task automatic test_lbist_overrun(); /*verilator no_inline_task*/
  int cores[$];
  logic [NUM_NODES-1:0] mask;
  int ack;
  int stuck;
  lbist_prepare();
  for (int n = 0; n < NUM_NODES; n++) lbist_core_setup(n, 4, 8, $urandom_range(3, 1), 1);
  cores = '{0, 1, 2, 3, 4, 5, 6, 7};
  cores.shuffle();

  lbist_timing(cores[0], 2, 40);
  lbist_use(nonzero_seed(), 4, 3, 12, '1);
  lbist_run_checked();
  wait_cycles(60);
  lbist_timing(cores[0], 2, 1);
  lbist_use(nonzero_seed(), 4, 3, 12, '1);
  lbist_run_checked();

  lbist_ack_mode(cores[1], ACK_STUCK_HIGH);
  lbist_use(nonzero_seed(), 4, 3, 12, '1);
  lbist_run_checked();
  lbist_ack_mode(cores[1], ACK_NORMAL);
  wait_cycles(4);
  lbist_use(nonzero_seed(), 4, 3, 12, '1);
  lbist_run_checked();

  lbist_ack_mode(cores[2], ACK_NEVER);
  lbist_use(nonzero_seed(), 4, 3, 12, '1);
  lbist_run_checked();
  lbist_ack_mode(cores[2], ACK_NORMAL);
  lbist_use(nonzero_seed(), 4, 3, 12, '1);
  lbist_run_checked();

  // Every acknowledge of the second capture is first seen low in cycle
  // e_k + window, so the requests never rise and every selected core
  // overruns. The drop delay of L + window gives that cycle when all cores
  // answer the first capture together.
  do mask = 8'($urandom()); while ($countones(mask) < 2);
  ack = $urandom_range(3, 1);
  for (int n = 0; n < NUM_NODES; n++) lbist_timing(n, ack, 4 + 10);
  lbist_use(nonzero_seed(), 4, 3, 10, mask);
  lbist_run_checked();
  lbist_expect_overrun(mask, 2);
  for (int n = 0; n < NUM_NODES; n++) lbist_timing(n, ack, 1);

  // window 0, with every acknowledge low and then with one stuck high
  lbist_use(nonzero_seed(), 4, 3, 0, mask);
  lbist_run_checked();
  lbist_expect_overrun(mask, 1);
  do stuck = $urandom_range(NUM_NODES - 1); while (!mask[stuck]);
  lbist_ack_mode(stuck, ACK_STUCK_HIGH);
  lbist_use(nonzero_seed(), 4, 3, 0, mask);
  lbist_run_checked();
  lbist_expect_overrun(8'(1 << stuck), 1);
  lbist_ack_mode(stuck, ACK_NORMAL);
  wait_cycles(4);
  lbist_use(nonzero_seed(), 4, 3, 10, '1);
  lbist_run_checked();
endtask

// REFUSALS
task automatic lbist_node_write(int n, bit enable); /*verilator no_inline_task*/
  int nodes[$];
  node_cfg[n].enable = enable;
  nodes = '{n};
  node_configure(nodes);
endtask

// Plays a pattern set on one node, ending with END unless open is set.
task automatic lbist_node_stream(int n, bit open); /*verilator no_inline_task*/
  net_deselect_all();
  net_geometry(1, 1, 4);
  node_cfg[n] = '{1'b1, 1'b1, 4, 0, 0, 4, 10};
  node_apply();
  if (!tap_pinbus_model) pinbus_set(1'b1);
  stream_reset_words();
  put_control(OP_START, 1'b0);
  put_data_slices();
  put_control(OP_CAPTURE, 1'b0);
  put_data_slices();
  if (!open) put_control(OP_END, 1'b0);
  stream_spread(0);
  stream_launch();
  stream_finish();
endtask

task automatic test_lbist_refuse(); /*verilator no_inline_task*/
  int n;
  int slots[$];
  seg_array_t wvalues;
  seg_array_t rvalues;
  slot_flags_t keep;

  lbist_prepare();
  count_check = 1'b0;
  for (int c = 0; c < NUM_NODES; c++) lbist_core_setup(c, 3, 6, 1, 1);

  lbist_use(0, 3, 2, 10, '0);
  lbist_start_refused("no core");
  lbist_use(0, 3, 2, 10, '1);
  lbist_start_refused("seed 0");

  // a good run, so that done and the counts are set before the next refusals
  lbist_use(nonzero_seed(), 3, 2, 10, '1);
  lbist_run_checked();

  n = $urandom_range(NUM_NODES - 1);
  lbist_node_write(n, 1'b1);
  lbist_use(nonzero_seed(), 3, 2, 10, 8'(1 << n));
  lbist_start_refused("the node enabled");
  lbist_node_write(n, 1'b0);

  // START and part of a pattern: the node is busy
  n = $urandom_range(NUM_NODES - 1);
  lbist_node_stream(n, 1'b1);
  lb_check_mask = ~(8'(1 << n));
  lbist_use(nonzero_seed(), 3, 2, 10, '1);
  lbist_start_refused("the node busy");
  lbist_node_write(n, 1'b0);
  lbist_core_setup(n, 3, 6, 1, 1);
  lb_check_mask = '1;

  // a refused start is cleared by the next accepted one
  lbist_use(nonzero_seed(), 3, 2, 10, '1);
  lbist_run_checked();

  // A start while busy is ignored, and the run keeps its timing. The
  // signature SIB stays closed while the run is busy, which the second scan
  // that asks for it checks.
  lbist_use(nonzero_seed(), 20, 120, 10, '1);
  lbist_start(1'b1);
  lbist_call(LB_OP_POKE);
  if (lb_state.busy !== 1'b1) tb_error($sformatf("second start found %s", lbist_state_text(lb_state)));
  slots = '{LBIST_STATUS_SLOT, LBIST_SIG_SLOT};
  net_open(slots);
  net_open(slots);
  lbist_read_status();
  if (lb_state.busy !== 1'b1) tb_error("the run ended before the signature SIB was tried");
  lbist_finish();

  // A start with the signature SIB open closes it in the start's Update-DR.
  // The bits that scan shifts into the signatures are cleared by the start,
  // and no later scan of the run may find the SIB open.
  lbist_use(nonzero_seed(), 20, 80, 10, '1);
  net_open(slots);
  lbist_predict();
  wvalues = net_shift_back_values();
  wvalues[LBIST_STATUS_SLOT] = 1024'(1) << LB_START;
  for (int w = 0; w < NUM_NODES; w++) wvalues[LBIST_SIG_SLOT][32*w+:32] = $urandom();
  foreach (keep[s]) keep[s] = net_sib_open[s];
  lb_trace.delete();
  lb_irq_trace.delete();
  lb_tracing = 1'b1;
  net_scan(wvalues, keep, rvalues);
  lb_start_edge = lb_update_edge;
  // The lock closes the SIB, where the setup model keeps a locked SIB as it was.
  net_lbist_busy = 1'b1;
  net_sib_open[LBIST_SIG_SLOT] = 1'b0;
  if (rvalues[LBIST_SIG_SLOT][255:0] !== '0) begin
    tb_error($sformatf("signatures %h before the start, after a read that shifted in zeros",
                       rvalues[LBIST_SIG_SLOT][255:0]));
  end
  net_open(slots);
  lbist_read_status();
  if (lb_state.busy !== 1'b1) tb_error("the run ended before the signature SIB was checked");
  lbist_finish();
endtask

// A pattern set that ends with an unacknowledged capture leaves the node's
// request high, which refuses a start even once the node is disabled.
task automatic test_lbist_refuse_open(); /*verilator no_inline_task*/
  int n;
  seg_array_t wvalues;
  seg_array_t rvalues;
  int slots[$];

  lbist_prepare();
  count_check = 1'b0;
  for (int c = 0; c < NUM_NODES; c++) lbist_core_setup(c, 3, 6, 1, 1);
  n = $urandom_range(NUM_NODES - 1);
  lbist_ack_mode(n, ACK_NEVER);
  lbist_node_stream(n, 1'b0);
  if (o_core_capture_req[n] !== 1'b1) tb_error($sformatf("node %0d request low after END", n));
  lb_check_mask = ~(8'(1 << n));
  lbist_use(nonzero_seed(), 3, 2, 10, '1);
  lbist_start_refused("an open handshake on an enabled node");

  // one scan disables the node and starts the run, so that in the start's
  // cycle the node is disabled and idle but still drives its request
  slots = '{1 + 2 * n, LBIST_STATUS_SLOT};
  net_open(slots);
  node_cfg[n].enable = 1'b0;
  wvalues = net_shift_back_values();
  wvalues[1+2*n] = node_value(n);
  wvalues[LBIST_STATUS_SLOT] = 1024'(1) << LB_START;
  lb_trace.delete();
  lb_tracing = 1'b1;
  net_rw_all(wvalues, rvalues);
  model_node_written(n);
  wait_cycles(40);
  lb_tracing = 1'b0;
  lbist_check_quiet();
  lbist_read_status();
  if (lb_state.refused !== 1'b1 || lb_state.busy !== 1'b0) begin
    tb_error($sformatf("start beside a request still high: %s", lbist_state_text(lb_state)));
  end
  if (o_core_capture_req[n] !== 1'b0) tb_error($sformatf("node %0d request high after its write", n));
  lbist_core_setup(n, 3, 6, 1, 1);
  lb_check_mask = '1;

  // a refused start is cleared by the next accepted one
  lbist_use(nonzero_seed(), 3, 2, 10, '1);
  lbist_run_checked();
endtask

// NODE ENABLED DURING A RUN
// A node enabled while the logic BIST owns its core reaches neither the core
// nor the run. It is disabled again before the run ends, because the core
// then returns to it.
task automatic test_lbist_node_on(); /*verilator no_inline_task*/
  int n;
  lbist_state_t state;
  lbist_prepare();
  count_check = 1'b0;
  for (int c = 0; c < NUM_NODES; c++) lbist_core_setup(c, 6, 12, $urandom_range(3, 1), 1);
  n = $urandom_range(NUM_NODES - 1);
  lbist_use(nonzero_seed(), 16, 400, 12, '1);
  lbist_start(1'b1);
  lbist_wait_first_shift();
  wait_cycles($urandom_range(100, 10));
  lbist_node_write(n, 1'b1);
  wait_cycles($urandom_range(300, 50));
  lbist_node_write(n, 1'b0);
  lbist_apb_status(state);
  if (state.busy !== 1'b1) tb_error($sformatf("the run ended before node %0d was disabled", n));
  lbist_finish();
endtask

// CONCURRENT UNITS
// Logic BIST on cores 0 to 3 while a scan stream tests cores 4 to 7 and a
// March runs on controller 0.
task automatic lbist_check_stream_nodes(logic [NUM_NODES-1:0] nodes); /*verilator no_inline_task*/
  longint expected;
  longint cycle;
  core_sample_t sample;
  int errors;
  errors = 0;
  foreach (lb_trace[i]) begin
    cycle  = lb_trace_first + i;
    sample = lb_trace[i];
    for (int n = 0; n < NUM_NODES; n++) begin
      if (!nodes[n]) continue;
      expected = stream_expect_node(n, cycle);
      if ((expected[1:0] != 2'd2 && sample.scan_en[n] !== expected[0]) ||
          (expected[3:2] != 2'd2 && sample.request[n] !== expected[2]) ||
          sample.shift_en[n] !== expected[4] ||
          (expected[4] && sample.scan_in[n] !== expected[20:5])) begin
        errors++;
        if (errors <= LB_PRINTS) begin
          tb_error($sformatf("cycle %0d: node %0d scan_en %b request %b shift %b scan_in %h, expected %0d %0d %b %h",
                             cycle, n, sample.scan_en[n], sample.request[n], sample.shift_en[n],
                             sample.scan_in[n], expected[1:0], expected[3:2], expected[4],
                             expected[20:5]));
        end
      end
    end
  end
  for (int n = 0; n < NUM_NODES; n++) begin
    if (!nodes[n]) continue;
    if (node_shifts[n] - shifts_before[n] != stream_shift_count(n)) begin
      tb_error($sformatf("node %0d shifted %0d times, expected %0d", n,
                         node_shifts[n] - shifts_before[n], stream_shift_count(n)));
    end
    if (core_captures(n) != stream_core_captures(n)) begin
      tb_error($sformatf("core %0d captured %0d times, expected %0d", n, core_captures(n),
                         stream_core_captures(n)));
    end
  end
endtask

task automatic test_lbist_concurrent(); /*verilator no_inline_task*/
  int stream_nodes[$];
  int status_slots[$];
  lbist_prepare();
  count_check = 1'b0;
  stream_nodes = '{4, 5, 6, 7};
  net_random_cores(40);
  for (int n = 0; n < 4; n++) lbist_core_setup(n, 8, 16, $urandom_range(3, 1), 1);

  // the stream on nodes 4 to 7
  net_random_layout(stream_nodes, 16, 30);
  net_print_layout();
  node_apply();
  pinbus_set(1'b1);
  stream_reset_words();
  put_pattern_set(30, 50, 1'b1);
  stream_spread(10);
  stream_fill_expected();
  repeat (3) flip_expected(4 + $urandom_range(3), $urandom_range(slice_word.size() - 1), 0);

  // the March
  mem_init();
  for (int m = 0; m < 8; m++) plan_enable[m] = 1'b1;
  mem_fault(1, FAULT_STUCK, 2, 1, 1);
  mem_configure(0);

  // The stream starts last, since the March's start scans close the logic
  // BIST's slots, and its own status slots must stay open for the drain.
  lb_check_mask = 8'h0F;
  lbist_use(nonzero_seed(), 16, 150, 20, 8'h0F);
  lbist_start(1'b1);
  mem_start(0);
  stream_launch();
  mem_drain(0);
  mem_check_run(0, 1'b1);
  stream_finish();
  lbist_finish();
  lbist_check_stream_nodes(8'hF0);
  foreach (stream_nodes[i]) status_slots.push_back(2 + 2 * stream_nodes[i]);
  net_open(status_slots);
  node_check_status();
endtask

// RESETS
// i_rst_n in mid-run ends it and clears the unit. i_trst_n in mid-run
// touches nothing. A TAP scan and an APB read start in the first cycle
// after each reset.
task automatic lbist_access_after_reset(bit running); /*verilator no_inline_task*/
  lbist_state_t state;
  int slots[$];
  slots = '{LBIST_CONFIG_SLOT, LBIST_STATUS_SLOT, LBIST_SIG_SLOT};
  fork
    begin
      if (running) slots = '{LBIST_STATUS_SLOT};
      net_open(slots);
    end
    begin
      lbist_apb_status(state);
      if (state.busy !== running || state.done !== 1'b0 || state.refused !== 1'b0 ||
          state.overrun !== '0) begin
        tb_error($sformatf("LBIST_STATUS after the reset: %s", lbist_state_text(state)));
      end
    end
  join
endtask

task automatic test_lbist_resets(); /*verilator no_inline_task*/
  logic [SEG_MAX_BITS-1:0] value;
  lbist_prepare();
  for (int n = 0; n < NUM_NODES; n++) lbist_core_setup(n, 6, 12, $urandom_range(3, 1), 1);
  lbist_use(nonzero_seed(), 10, 40, 20, '1);
  lbist_start(1'b1);
  lbist_wait_first_shift();
  wait_cycles($urandom_range(200, 20));
  lb_tracing = 1'b0;
  sys_reset($urandom_range(4, 1));
  lbist_access_after_reset(1'b0);

  // configuration, status and signatures read 0
  seg_read(LBIST_CONFIG_SLOT, value);
  seg_read(LBIST_STATUS_SLOT, value);
  if (value[LB_STATUS_BITS-1:0] !== '0) tb_error($sformatf("status %h after i_rst_n", value[28:0]));
  lbist_read_signatures();
  if (lb_signatures !== '0) tb_error($sformatf("signatures %h after i_rst_n", lb_signatures));

  // the next run passes
  for (int n = 0; n < NUM_NODES; n++) lbist_core_setup(n, 6, 12, $urandom_range(3, 1), 1);
  lbist_use(nonzero_seed(), 10, 6, 20, '1);
  lbist_run_checked();

  // i_trst_n in mid-run
  lbist_use(nonzero_seed(), 10, 40, 20, '1);
  lbist_start(1'b1);
  lbist_wait_first_shift();
  wait_cycles($urandom_range(200, 20));
  tap_trst($urandom_range(4, 1));
  lbist_access_after_reset(1'b1);
  lbist_finish();
endtask

// KEY-ON SELF-TEST
// The sequencer configures, starts and waits for the run, then records the
// signatures into the result block and raises the interrupt.
localparam int KEYON_WAIT_DONE_TIMEOUT = 2000;

task automatic test_lbist_keyon(); /*verilator no_inline_task*/
  seg_array_t wvalues;
  seg_array_t rvalues;
  int scan;
  int end_command;
  int none[$];
  logic [31:0] word;
  logic slverr;
  longint run_time;

  lbist_prepare();
  lb_by_tap = 1'b0;
  ist_prepare();
  apb_write(LB_IRQ_ENABLE_ADDR, 32'h1 | (32'h1 << LB_IRQ_BIT), slverr);
  for (int n = 0; n < NUM_NODES; n++) lbist_core_setup(n, 5, 9, $urandom_range(3, 1), 1);
  lb_setup = '{nonzero_seed(), 7, 6, 20, '1};
  lbist_predict();
  run_time = lbist_run_end();
  tap_ir(IR_BYPASS);

  void'(ist_put_open('{LBIST_CONFIG_SLOT, LBIST_STATUS_SLOT}, 1'b0));
  wvalues = net_shift_back_values();
  wvalues[LBIST_CONFIG_SLOT] = lbist_config_value(lb_setup);
  void'(ist_put_access(wvalues, 1'b0));
  wvalues = net_shift_back_values();
  wvalues[LBIST_STATUS_SLOT] = 1024'(1) << LB_START;
  void'(ist_put_scan(wvalues, ist_flags('{LBIST_STATUS_SLOT}), 1'b0));
  // A WAIT of half the run leaves it busy, so the WAIT_DONE ends on the logic BIST.
  if (run_time - run_time / 2 > KEYON_WAIT_DONE_TIMEOUT / 2) begin
    tb_error($sformatf("a run of %0d cycles outlasts the WAIT_DONE timeout", run_time));
  end
  void'(ist_put_wait(int'(run_time / 2)));
  void'(ist_put_word({CMD_WAIT_DONE, 1'b1, 3'd0, 24'(KEYON_WAIT_DONE_TIMEOUT)}));
  void'(ist_put_open('{LBIST_STATUS_SLOT, LBIST_SIG_SLOT}, 1'b0));
  scan = ist_put_scan(zero_values(), ist_flags(none), 1'b1);
  end_command = ist_put_end();

  lb_trace.delete();
  lb_tracing = 1'b1;
  ist_run(32'h0020_0000, 32'h0021_0000);
  lb_tracing = 1'b0;
  lbist_check_trace();
  lbist_check_chains(lb_setup.cores);

  ist_scan_values(scan, rvalues);
  lb_state = lbist_decode(rvalues[LBIST_STATUS_SLOT]);
  if (lb_state.busy !== 1'b0 || lb_state.done !== 1'b1 || lb_state.overrun !== '0 ||
      lb_state.loads != lb_setup.patterns + 1) begin
    tb_error($sformatf("status after WAIT_DONE: %s", lbist_state_text(lb_state)));
  end
  for (int n = 0; n < NUM_NODES; n++) begin
    if (rvalues[LBIST_SIG_SLOT][32*n+:32] !== 32'(lbist_signature(n))) begin
      tb_error($sformatf("recorded signature of core %0d is %h, expected %h", n,
                         rvalues[LBIST_SIG_SLOT][32*n+:32], 32'(lbist_signature(n))));
    end
  end

  apb_read(LB_IRQ_STATUS_ADDR, word, slverr);
  if (word[LB_IRQ_BIT] !== 1'b1 || word[0] !== 1'b1) tb_error($sformatf("IRQ_STATUS %h", word));
  if (o_irq !== 1'b1) tb_error("o_irq low with lbist_done and ist_done set");
  apb_write(LB_IRQ_STATUS_ADDR, 32'h1 << LB_IRQ_BIT, slverr);
  ist_check_end(0, end_command, ist_recorded_words);
  ist_finish_checks();
endtask

// PATH
// The closed path, then every slot open at once, which places every SIB and
// segment, then the closed path again. The logic BIST slots stay closed in
// a build without it.
task automatic test_lbist_path(); /*verilator no_inline_task*/
  int slots[$];
  logic [31:0] word;
  logic slverr;
  lbist_state_t state;

  mem_wait_ready();
  net_close();
  if (net_path_length() != NUM_SLOTS) tb_error($sformatf("closed path %0d", net_path_length()));
  for (int s = 0; s < NUM_SLOTS; s++) slots.push_back(s);
  net_open(slots);
  $display("open path %0d bits, slot 80 at %0d, 81 at %0d, 82 at %0d", net_path_length(),
           net_sib_position(LBIST_CONFIG_SLOT), net_sib_position(LBIST_STATUS_SLOT),
           net_sib_position(LBIST_SIG_SLOT));
  net_close();
  net_close();

  apb_read(LB_BUILD_ADDR, word, slverr);
  if (word[4:0] !== {AUTH_EN, LBIST_EN, COMPARE_EN, BIRA_EN, IST_EN} || slverr !== 1'b0) begin
    tb_error($sformatf("BUILD %h", word));
  end
  lbist_apb_status(state);
  if (state.busy || state.done || state.refused || state.overrun !== '0) begin
    tb_error($sformatf("LBIST_STATUS after reset: %s", lbist_state_text(state)));
  end
  if (!LBIST_EN && IST_EN) lbist_wait_done_absent();
endtask

// Without the logic BIST a WAIT_DONE that selects it never finds it done.
task automatic lbist_wait_done_absent(); /*verilator no_inline_task*/
  int wait_command;
  int timeout;
  ist_prepare();
  tap_ir(IR_BYPASS);
  timeout = 200;
  wait_command = ist_put_word({CMD_WAIT_DONE, 1'b1, 3'd0, 24'(timeout)});
  void'(ist_put_end());
  ist_run(32'h0030_0000, 32'h0031_0000);
  ist_check_end(4, wait_command, 0);
  if (ist_done_cycle - ist_start_cycle < timeout + 1) begin
    tb_error($sformatf("WAIT_DONE with a %0d-cycle timeout ended the run after %0d cycles",
                       timeout, ist_done_cycle - ist_start_cycle));
  end
  ist_finish_checks();
endtask

// APB
// LBIST_STATUS follows the status segment, and lbist_done is set at the end
// of a run and after a refused start.
task automatic lbist_irq_check(bit expected, string when); /*verilator no_inline_task*/
  logic [31:0] word;
  logic slverr;
  apb_read(LB_IRQ_STATUS_ADDR, word, slverr);
  if (word[LB_IRQ_BIT] !== expected) tb_error($sformatf("IRQ_STATUS %h %s", word, when));
  wait_cycles(2);
  if (o_irq !== expected) tb_error($sformatf("o_irq %b %s", o_irq, when));
  apb_write(LB_IRQ_STATUS_ADDR, 32'h1 << LB_IRQ_BIT, slverr);
  apb_read(LB_IRQ_STATUS_ADDR, word, slverr);
  if (word[LB_IRQ_BIT] !== 1'b0) tb_error($sformatf("IRQ_STATUS %h after the W1C", word));
  wait_cycles(2);
  if (o_irq !== 1'b0) tb_error("o_irq high after the W1C");
endtask

task automatic lbist_apb_compare(string when); /*verilator no_inline_task*/
  lbist_state_t state;
  lbist_apb_status(state);
  lbist_read_status();
  if (state.busy !== lb_state.busy || state.done !== lb_state.done ||
      state.refused !== lb_state.refused || state.overrun !== lb_state.overrun) begin
    tb_error($sformatf("%s: LBIST_STATUS %s, status segment %s", when, lbist_state_text(state),
                       lbist_state_text(lb_state)));
  end
endtask

task automatic test_lbist_apb(); /*verilator no_inline_task*/
  logic [31:0] word;
  logic slverr;
  lbist_state_t state;
  lbist_prepare();
  for (int n = 0; n < NUM_NODES; n++) lbist_core_setup(n, 4, 8, 2, 1);

  apb_read(LB_BUILD_ADDR, word, slverr);
  if (word[3] !== LBIST_EN || word[4] !== AUTH_EN) tb_error($sformatf("BUILD %h", word));
  apb_write(LB_IRQ_ENABLE_ADDR, 32'h1 << LB_IRQ_BIT, slverr);
  apb_read(LB_IRQ_ENABLE_ADDR, word, slverr);
  if (word[3:0] !== 4'b1000) tb_error($sformatf("IRQ_ENABLE %h", word));
  lbist_irq_check(1'b0, "after reset");

  // busy in a long run, then done
  lbist_use(nonzero_seed(), 20, 60, 20, '1);
  lbist_start(1'b1);
  lbist_wait_first_shift();
  lbist_apb_status(state);
  if (state.busy !== 1'b1 || state.done !== 1'b0) tb_error($sformatf("in the run: %s", lbist_state_text(state)));
  lbist_finish();
  lbist_apb_compare("after the run");
  lbist_irq_check(1'b1, "after the run");

  // a refused start
  lbist_use(0, 3, 2, 10, '1);
  lbist_start_refused("seed 0");
  lbist_apb_compare("after the refusal");
  lbist_irq_check(1'b1, "after a refused start");

  // overrun bits, and the enable gates the interrupt
  lbist_ack_mode(5, ACK_NEVER);
  lbist_ack_mode(2, ACK_NEVER);
  lbist_use(nonzero_seed(), 3, 2, 8, '1);
  lbist_run_checked();
  lbist_apb_compare("after an overrun");
  apb_write(LB_IRQ_ENABLE_ADDR, 32'h0, slverr);
  wait_cycles(2);
  if (o_irq !== 1'b0) tb_error("o_irq high with lbist_done not enabled");
  apb_read(LB_IRQ_STATUS_ADDR, word, slverr);
  if (word[LB_IRQ_BIT] !== 1'b1) tb_error($sformatf("IRQ_STATUS %h after an overrun", word));
  apb_write(LB_IRQ_STATUS_ADDR, 32'h1 << LB_IRQ_BIT, slverr);
endtask

// NETLIST
// A short run of every core that needs the ports only.
task automatic test_lbist_gate(); /*verilator no_inline_task*/
  lbist_prepare();
  for (int n = 0; n < NUM_NODES; n++) lbist_core_setup(n, 3, 5, $urandom_range(2, 1), 1);
  lbist_use(nonzero_seed(), 3, 2, 10, '1);
  lbist_run_checked();
endtask

// DISPATCH
task automatic run_lbist_test(input string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "lbist_signatures": test_lbist_signatures();
    "lbist_inject": test_lbist_inject();
    "lbist_timing": test_lbist_timing();
    "lbist_overrun": test_lbist_overrun();
    "lbist_refuse": test_lbist_refuse();
    "lbist_refuse_open": test_lbist_refuse_open();
    "lbist_node_on": test_lbist_node_on();
    "lbist_concurrent": test_lbist_concurrent();
    "lbist_resets": test_lbist_resets();
    "lbist_keyon": test_lbist_keyon();
    "lbist_path": test_lbist_path();
    "lbist_apb": test_lbist_apb();
    "lbist_gate": test_lbist_gate();
    default: found = 1'b0;
  endcase
endtask
