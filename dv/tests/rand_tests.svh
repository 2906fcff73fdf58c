// Whole-block random test: one drawn scenario per seed, every unit at once.

bit rand_took = 1'b0;  // the TAP took the network from a running sequence

// RESET IN MID-RUN
// The APB lock keeps the poller and the FIFO popper out of the reset and the
// fuse load. The scenario's results are lost, so only the registers' reset
// values are checked before the second scenario.
task automatic rand_sys_reset(); /*verilator no_inline_task*/
  logic [31:0] word;
  $display("i_rst_n falls in cycle %0d", bus_cycle);
  rand_poll_stop = 1'b1;
  rand_apb_take();
  bus_playing = 1'b0;
  lb_tracing = 1'b0;
  rand_tracing = 1'b0;
  ist_tracing = 1'b0;
  sys_reset($urandom_range(4, 1));
  rand_mem_reset(1'b0);
  // After a one-cycle reset o_mem_ready still shows the value from before it
  // in the time step of the release edge.
  @(negedge clk);
  mem_wait_ready();
  rand_apb_give();
  rand_poll_end();
  rand_reg_read("NODE_STATUS", word);
  if (word !== '0) tb_error($sformatf("NODE_STATUS %h after i_rst_n", word));
  rand_reg_read("LBIST_STATUS", word);
  if (word !== '0) tb_error($sformatf("LBIST_STATUS %h after i_rst_n", word));
  rand_reg_read("IST_STATUS", word);
  if (word !== '0) tb_error($sformatf("IST_STATUS %h after i_rst_n", word));
endtask

task automatic rand_trst(); /*verilator no_inline_task*/
  $display("i_trst_n falls in cycle %0d", bus_cycle);
  tap_trst($urandom_range(4, 1));
  rand_mem_reset(1'b1);
endtask

// SETUP SCANS
// Configuration segments of the units that run must be closed from the start
// scan's Update-DR on, because they shift in place.
function automatic bit rand_runs_behind(int slot); /*verilator no_inline_task*/
  case (seg_kind(slot))
    SEG_CTRL_CONFIG, SEG_FIFO_CONFIG, SEG_COLLAR_CONFIG, SEG_LBIST_CONFIG, SEG_FBM_CONFIG,
        SEG_SCHED_CONFIG:
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

function automatic void rand_check_path(string scan, slot_flags_t open); /*verilator no_inline_task*/
  for (int s = 0; s < NUM_SLOTS; s++) begin
    if (open[s] && rand_runs_behind(s))
      tb_error($sformatf("%s passes through the %s segment", scan, seg_name(s)));
  end
endfunction

// Configuration values of the logic BIST and the memory side, and the starts
function automatic void rand_config_values(output seg_array_t w, output int slots[$]); /*verilator no_inline_task*/
  seg_array_t mem_w;
  int mem_slots[$];
  mem_w = net_shift_back_values();
  rand_mem_config(mem_w, mem_slots);
  w = net_shift_back_values();
  slots = mem_slots;
  foreach (mem_slots[i]) w[mem_slots[i]] = mem_w[mem_slots[i]];
  if (rand_lbist_on()) begin
    slots.push_back(LBIST_CONFIG_SLOT);
    w[LBIST_CONFIG_SLOT] = lbist_config_value(lb_setup);
  end
endfunction

function automatic void rand_start_values(output seg_array_t w, output int slots[$]); /*verilator no_inline_task*/
  seg_array_t mem_w;
  int mem_slots[$];
  mem_w = zero_values();
  rand_mem_start(mem_w, mem_slots);
  w = net_shift_back_values();
  slots = mem_slots;
  foreach (mem_slots[i]) w[mem_slots[i]] = mem_w[mem_slots[i]];
  if (rand_lbist_on()) begin
    slots.push_back(LBIST_STATUS_SLOT);
    w[LBIST_STATUS_SLOT] = 1024'(1) << LB_START;
  end
endfunction

function automatic void rand_lbist_arm(); /*verilator no_inline_task*/
  if (!rand_lbist_on()) return;
  lbist_predict();
  lb_trace.delete();
  lb_irq_trace.delete();
  lb_tracing = 1'b1;
endfunction

// The recorded or read logic BIST status and signatures against the model
function automatic void rand_lbist_recorded(seg_array_t r); /*verilator no_inline_task*/
  lbist_state_t state;
  state = lbist_decode(r[LBIST_STATUS_SLOT]);
  if (state.busy !== 1'b0 || state.done !== 1'b1 || state.refused !== 1'b0 ||
      state.overrun !== 8'(lbist_run_overrun()) || state.loads != lbist_run_loads()) begin
    tb_error($sformatf("recorded logic BIST status %s, expected done with overrun %b and %0d loads",
                       lbist_state_text(state), 8'(lbist_run_overrun()), lbist_run_loads()));
  end
  for (int n = 0; n < NUM_NODES; n++) begin
    if (r[LBIST_SIG_SLOT][32*n+:32] !== 32'(lb_setup.cores[n] ? lbist_signature(n) : 0)) begin
      tb_error($sformatf("recorded signature of core %0d is %h, expected %h", n,
                         r[LBIST_SIG_SLOT][32*n+:32], 32'(lbist_signature(n))));
    end
  end
endfunction

// Status slots of the memory side and of the scanned nodes through the TAP
task automatic rand_tap_status(); /*verilator no_inline_task*/
  seg_array_t r;
  int slots[$];
  rand_mem_status_slots(slots);
  if (slots.size() > 0) begin
    rand_check_path("the status scan", net_sib_open);
    net_open(slots);
    rand_check_path("the status scan", net_sib_open);
    net_rw_all(net_shift_back_values(), r);
  end else begin
    r = zero_values();
  end
  rand_mem_check(r);
  slots.delete();
  for (int n = 0; n < NUM_NODES; n++) if (rand_ctx.scan_nodes[n]) slots.push_back(2 + 2 * n);
  if (slots.size() > 0) begin
    net_open(slots);
    node_check_status();
  end
  net_close();
endtask

// TAP AS MASTER
task automatic rand_tap_scenario(output bit reset_done); /*verilator no_inline_task*/
  seg_array_t w;
  seg_array_t r;
  int slots[$];

  reset_done = 1'b0;
  seg_apply(rand_ctx.parallel);
  seg_print_layout();
  rand_build_streams();
  rand_core_events();

  rand_config_values(w, slots);
  if (slots.size() > 0) begin
    net_open(slots);
    net_rw_all(w, r);
  end
  if (rand_stream_on) pinbus_set(1'b1);

  // logic BIST and Marches in one Update-DR, then the pattern sets
  rand_trace_start();
  rand_start_values(w, slots);
  if (slots.size() > 0) begin
    net_open(slots);
    rand_lbist_arm();
    rand_check_path("the start scan", net_sib_open);
    net_rw_all(w, r);
    rand_ctx.start_cycle = lb_update_edge;
    rand_ctx.start_exact = 1'b0;
    if (rand_lbist_on()) begin
      lb_start_edge = lb_update_edge;
      lb_state_before = lbist_decode(r[LBIST_STATUS_SLOT]);
      net_lbist_busy = 1'b1;
    end
  end
  if (rand_stream_on) stream_launch();
  else rand_stream_idle();
  rand_poll_begin();

  if (rand_bus.reset == RAND_RESET_SYS) begin
    wait_cycles(rand_bus.reset_delay);
    rand_sys_reset();
    reset_done = 1'b1;
    return;
  end
  // The counts of every node are checked with the trace, the logic BIST cores left out.
  count_check = 1'b0;
  if (rand_stream_on) stream_finish();
  count_check = 1'b1;
  if (rand_bus.reset == RAND_RESET_TRST) begin
    wait_cycles($urandom_range(300));
    rand_trst();
  end
  if (rand_lbist_on()) lbist_finish();
  rand_wait_mem_done(rand_mem_done_mask());
  rand_poll_end();
  rand_tracing = 1'b0;

  rand_tap_status();
  rand_check_ports(~rand_ctx.lbist_cores);
  if (rand_stream_on) pinbus_set(1'b0);
endtask

// SEQUENCER AS MASTER
// The TAP writes the bus mode and the nodes and hands the network over. The
// program configures and starts the logic BIST and the controllers in one
// SCAN, plays the pattern sets, waits for the runs and records every status.
task automatic rand_ist_scenario(output bit reset_done); /*verilator no_inline_task*/
  seg_array_t w;
  seg_array_t r;
  seg_array_t start_w;
  int slots[$];
  int start_slots[$];
  int none[$];
  int candidates[$];
  int scan;
  int end_command;
  int mask;
  int error;
  int command;
  int recorded;
  int scan_list[$];
  logic [BUS_WIDTH-1:0] played0[$];
  logic [BUS_WIDTH-1:0] played1[$];
  logic [31:0] word;
  longint give_up;
  longint event_at;
  bit done;
  bit trst_done;

  reset_done = 1'b0;
  rand_took = 1'b0;
  seg_ist_setup(rand_ctx.parallel);
  rand_build_streams();
  rand_core_events();
  seg_build(1);
  seg_played(played1);
  seg_build(0);
  seg_played(played0);

  // program
  rand_config_values(w, slots);
  rand_start_values(start_w, start_slots);
  if (slots.size() > 0) begin
    void'(ist_put_open(slots, 1'b0));
    void'(ist_put_scan(w, ist_flags(start_slots), 1'b0));
  end else if (start_slots.size() > 0) begin
    void'(ist_put_open(start_slots, 1'b0));
  end
  if (start_slots.size() > 0) begin
    w = net_shift_back_values();
    foreach (start_slots[i]) w[start_slots[i]] = start_w[start_slots[i]];
    rand_check_path("the program's start scan", ist_open);
    void'(ist_put_scan(w, ist_flags(none), 1'b0));
  end
  if (!rand_ctx.parallel) begin
    if (played0.size() > 0) void'(ist_put_play(played0));
  end else if (played0.size() > 0 && played1.size() > 0 && !rand_bus.split_lanes) begin
    void'(ist_put_play_both(played0, played1));
  end else if (played0.size() > 0 && played1.size() > 0) begin
    void'(ist_put_play_lane(1, played1));
    void'(ist_put_play_lane(0, played0));
  end else if (played0.size() > 0) begin
    void'(ist_put_play_lane(0, played0));
  end else if (played1.size() > 0) begin
    void'(ist_put_play_lane(1, played1));
  end
  candidates.push_back(ist_put_wait(rand_bus.wait_cycles));
  mask = rand_mem_done_mask();
  if (mask != 0 || rand_lbist_on()) begin
    candidates.push_back(ist_put_word({CMD_WAIT_DONE, rand_lbist_on(), 3'(mask),
                                       24'(RAND_WAIT_DONE_TIMEOUT)}));
  end
  // The status scans must not pass through a configuration segment: a fault
  // FIFO's would hand fail-log records to the engine while it shifts in place.
  slots.delete();
  rand_mem_status_slots(slots);
  for (int n = 0; n < NUM_NODES; n++) begin
    if (rand_ctx.scan_nodes[n]) begin
      slots.push_back(2 + 2 * n);
      scan_list.push_back(n);
    end
  end
  if (rand_lbist_on()) begin
    slots.push_back(LBIST_STATUS_SLOT);
    slots.push_back(LBIST_SIG_SLOT);
  end
  if (slots.size() == 0) slots.push_back(GLOBAL_SLOT);
  candidates.push_back(ist_program.size());
  rand_check_path("the program's status scan", ist_open);
  void'(ist_put_open(slots, 1'b0));
  rand_check_path("the program's status scan", ist_open);
  candidates.push_back(ist_program.size());
  scan = ist_put_scan(net_shift_back_values(), ist_flags(none), 1'b1);
  end_command = ist_put_end();
  candidates.push_back(end_command);

  // run, with the TAP's events
  rand_lbist_arm();
  rand_trace_start();
  bus_returned.delete();
  bus1_returned.delete();
  ist_load(32'h0010_0000 + 32'(4 * $urandom_range(1000)), 32'h0020_0000);
  rand_apb_take();
  ist_start();
  rand_apb_give();
  rand_ctx.start_cycle = ist_start_cycle;
  rand_ctx.start_exact = 1'b0;
  rand_poll_begin();

  done = 1'b0;
  trst_done = 1'b0;
  give_up = bus_cycle + RAND_DONE_LIMIT;
  event_at = bus_cycle + (rand_bus.takeover ? 0 : rand_bus.reset_delay);
  while (!done && bus_cycle < give_up) begin
    if (rand_bus.reset == RAND_RESET_SYS && bus_cycle >= event_at) begin
      rand_sys_reset();
      reset_done = 1'b1;
      return;
    end
    if (rand_bus.reset == RAND_RESET_TRST && !trst_done && bus_cycle >= event_at) begin
      rand_trst();
      trst_done = 1'b1;
    end
    if (rand_bus.takeover && !rand_took && bus_cycle >= event_at &&
        bus_returned.size() >= played0.size() && bus1_returned.size() >= played1.size()) begin
      wait_cycles($urandom_range(100));
      $display("the TAP takes the network in cycle %0d", bus_cycle);
      tap_ir(IR_SETUP);
      rand_took = 1'b1;
    end
    rand_reg_read("IST_STATUS", word);
    done = reg_get(word, "IST_STATUS.busy") == 0 && reg_get(word, "IST_STATUS.done") == 1;
    if (!done) wait_cycles(16);
  end
  ist_done_cycle = bus_cycle;
  if (!done) tb_error("sequencer not done");
  rand_poll_end();
  rand_tracing = 1'b0;

  // result block: after a takeover the run ends with error 5 at a command
  // from the WAIT on, with the recorded words that were complete
  error = int'(reg_get(word, "IST_STATUS.error"));
  command = end_command;
  recorded = ist_recorded_words;
  if (rand_took && error == 5) begin
    word = ist_result_word(1);
    command = int'((word - ist_prog_addr) / 4);
    if (!(command inside {candidates})) begin
      tb_error($sformatf("after the takeover result word 1 is %h, not a command from the WAIT on",
                         word));
      command = end_command;
    end
    word = ist_result_word(0);
    recorded = int'(word[31:16]);
    if (recorded > ist_recorded_words) begin
      tb_error($sformatf("%0d recorded words after the takeover, the scan has %0d", recorded,
                         ist_recorded_words));
    end
    rand_apb_take();
    ist_check_end(5, command, recorded);
    rand_apb_give();
  end else begin
    rand_took = 1'b0;
    rand_apb_take();
    ist_check_end(0, end_command, ist_recorded_words);
    rand_apb_give();
  end

  rand_ist_stream_check(played0, played1, rand_ctx.diag == RAND_DIAG_PINS);
  rand_check_ports(~rand_ctx.lbist_cores);
  if (!rand_took) begin
    if (rand_lbist_on()) rand_lbist_ports();
    seg_check_recorded_status(scan, scan_list);
    ist_scan_values(scan, r);
    if (rand_lbist_on()) rand_lbist_recorded(r);
    rand_mem_check(r);
  end else begin
    // The takeover falls in the WAIT, so the signatures are still unread.
    if (command >= candidates[2]) tb_error("the takeover came after the status scans began");
    if (rand_lbist_on()) lbist_finish();
    rand_wait_mem_done(rand_mem_done_mask());
    rand_tap_status();
  end
  tap_ir(IR_BYPASS);
endtask

// ONE SEED
task automatic test_rand_block(); /*verilator no_inline_task*/
  bit reset_done;
  int scenario;
  scenario = 0;
  mem_wait_ready();
  forever begin
    rand_draw_bus(scenario);
    rand_mem_draw(rand_ctx);
    if (rand_ctx.pair0_busy && rand_ctx.diag == RAND_DIAG_PINS) begin
      tb_error("diagnosis to the pins drawn while pin pair 0 carries a pattern set");
      rand_ctx.diag = RAND_DIAG_MEMORY;
    end
    rand_fill_features();
    rand_print_scenario();

    rand_cores();
    rand_layout();
    ist_prepare(rand_bus.axi_latency, rand_bus.axi_ready);
    rand_axi_timing();
    lbist_prepare();
    lb_check_mask = rand_ctx.lbist_cores;
    lb_by_tap = rand_ctx.master == RAND_MASTER_TAP && !rand_features.sched_on;
    bus_check = rand_ctx.master == RAND_MASTER_TAP;
    pair0_check = rand_ctx.diag != RAND_DIAG_PINS;
    reg_write("IRQ_STATUS", 32'hF);
    reg_write("IRQ_ENABLE", 32'hF);
    rand_mem_prepare();

    if (rand_ctx.master == RAND_MASTER_TAP) rand_tap_scenario(reset_done);
    else rand_ist_scenario(reset_done);
    rand_fill_features();
    rand_features.takeover = rand_took;
    if (reset_done) begin
      rand_cover_sample(rand_features);
      scenario++;
      continue;
    end

    rand_check_node_register();
    rand_check_irq();
    ist_finish_checks();
    if (rand_ctx.repair_end) rand_mem_repair_end();
    rand_cover_sample(rand_features);
    break;
  end
  bus_check = 1'b1;
  pair0_check = 1'b1;
  $display("rand_block: %0d scenarios, ended in cycle %0d", scenario + 1, bus_cycle);
endtask

// +RAND_SEED reseeds this process, so that the draws no longer depend on the
// simulator's seeding of the processes before it.
task automatic run_rand_test(input string name, output bit found); /*verilator no_inline_task*/
  int seed;
  found = 1'b1;
  if ($value$plusargs("RAND_SEED=%d", seed)) begin
    process::self().srandom(seed);
    $display("random draws seeded with %0d", seed);
  end
  case (name)
    "rand_block": test_rand_block();
    "rand_mem_solo": test_rand_mem_solo();
    default: found = 1'b0;
  endcase
endtask
