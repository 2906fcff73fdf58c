// Test-bus side of the whole-block random test: drawing, port trace, poller and checks.

// SCENARIO
typedef struct {
  int patterns[2];  // pattern sets per segment
  int flips;  // flipped expected bits per set
  bit polling;  // random reads of the status registers
  int poll_gap;  // longest gap between two reads
  bit takeover;
  rand_reset_t reset;
  int reset_delay;  // cycles from the start to the reset or takeover
  int axi_latency;
  int axi_ready;
  int axi_write_latency;
  int axi_data_ready;  // W ready and R valid
  bit split_lanes;  // single-lane PLAYs in parallel mode
  int wait_cycles;  // WAIT before WAIT_DONE
} rand_bus_plan_t;

localparam int RAND_WAIT_DONE_TIMEOUT = 1_000_000;
localparam int RAND_DONE_LIMIT = 400_000;
localparam int RAND_MAX_CHAIN = 16;

rand_bus_plan_t rand_bus;
rand_features_t rand_features;
int rand_lengths[NUM_NODES][CHANNELS];
bit rand_stream_on;
logic [NUM_NODES-1:0] rand_late;  // scanned nodes with one late acknowledge

function automatic bit rand_lbist_on(); /*verilator no_inline_task*/
  return rand_ctx.lbist_cores != '0;
endfunction

// Nodes in the order of their numbers
function automatic void rand_node_list(logic [NUM_NODES-1:0] mask, output int nodes[$]); /*verilator no_inline_task*/
  nodes.delete();
  for (int n = 0; n < NUM_NODES; n++) if (mask[n]) nodes.push_back(n);
endfunction

// DRAWING
// A list entry may fix the master, the bus mode, the reset or the takeover of
// the first scenario with +RAND_MASTER=tap|ist, +RAND_BUS=serial|parallel,
// +RAND_RESET=none|sys|trst and +RAND_TAKEOVER=0|1, so that its scenario does
// not move with every change of the drawing code.
function automatic void rand_draw_overrides(int scenario); /*verilator no_inline_task*/
  string text;
  int value;
  if (scenario != 0) return;
  if ($value$plusargs("RAND_MASTER=%s", text)) begin
    rand_ctx.master = (IST_EN && text == "ist") ? RAND_MASTER_IST : RAND_MASTER_TAP;
  end
  if ($value$plusargs("RAND_BUS=%s", text)) rand_ctx.parallel = BUS_SEGMENTS == 2 && text == "parallel";
  if ($value$plusargs("RAND_RESET=%s", text)) begin
    rand_bus.reset = text == "sys" ? RAND_RESET_SYS : text == "trst" ? RAND_RESET_TRST :
        RAND_RESET_NONE;
  end
  if ($value$plusargs("RAND_TAKEOVER=%d", value)) begin
    rand_bus.takeover = value != 0 && rand_ctx.master == RAND_MASTER_IST &&
        rand_bus.reset == RAND_RESET_NONE;
    if (rand_bus.takeover && rand_ctx.scan_nodes == '0) begin
      rand_ctx.scan_nodes[$urandom_range(NUM_NODES - 1)] = 1'b1;
      rand_ctx.lbist_cores &= ~rand_ctx.scan_nodes;
    end
    if (rand_bus.takeover) rand_bus.wait_cycles = $urandom_range(3000, 500);
  end
  if (rand_ctx.master != RAND_MASTER_IST || rand_bus.reset != RAND_RESET_NONE) begin
    rand_bus.takeover = 1'b0;
  end
  rand_ctx.pair0_busy = rand_ctx.parallel ? rand_ctx.scan_nodes[3:0] != '0 :
      rand_ctx.scan_nodes != '0;
endfunction

function automatic void rand_draw_bus(int scenario); /*verilator no_inline_task*/
  int order[$];
  int count;
  rand_ctx.scenario = scenario;
  rand_ctx.repair_end = 1'b0;
  rand_ctx.mem_cycles = 0;
  rand_ctx.master = (IST_EN && $urandom_range(1)) ? RAND_MASTER_IST : RAND_MASTER_TAP;
  rand_ctx.parallel = BUS_SEGMENTS == 2 && $urandom_range(1);

  // In parallel mode a third of the seeds scan segment 1 only, which leaves pin
  // pair 0 free for diagnosis entries.
  for (int n = 0; n < NUM_NODES; n++) order.push_back(n);
  order.shuffle();
  count = $urandom_range(9) == 0 ? 0 : $urandom_range(4, 1);
  if (rand_ctx.parallel && $urandom_range(2) == 0) begin
    order.delete();
    for (int n = 4; n < NUM_NODES; n++) order.push_back(n);
    order.shuffle();
    for (int n = 0; n < 4; n++) order.push_back(n);
  end
  rand_ctx.scan_nodes = '0;
  for (int i = 0; i < count; i++) rand_ctx.scan_nodes[order[i]] = 1'b1;
  rand_ctx.lbist_cores = '0;
  if (LBIST_EN && $urandom_range(3) != 0) begin
    for (int i = count; i < NUM_NODES; i++) rand_ctx.lbist_cores[order[i]] = $urandom_range(1);
  end
  rand_ctx.pair0_busy = rand_ctx.parallel ? rand_ctx.scan_nodes[3:0] != '0 :
      rand_ctx.scan_nodes != '0;
  rand_ctx.cycle_budget = 60_000;
  rand_ctx.axi_free_base = 32'h0080_0000;
  rand_ctx.axi_free_limit = 32'h0100_0000;
  rand_ctx.diag = RAND_DIAG_NONE;
  rand_ctx.start_cycle = -1;
  rand_ctx.start_exact = 1'b0;

  rand_bus.patterns[0] = $urandom_range(5, 2);
  rand_bus.patterns[1] = $urandom_range(5, 2);
  rand_bus.flips = $urandom_range(3);
  rand_bus.polling = $urandom_range(3) != 0;
  rand_bus.poll_gap = $urandom_range(300, 20);
  rand_bus.reset = RAND_RESET_NONE;
  if (scenario == 0) begin
    case ($urandom_range(5))
      0: rand_bus.reset = RAND_RESET_SYS;
      1: rand_bus.reset = RAND_RESET_TRST;
      default: ;
    endcase
  end
  // The takeover waits for the played words to come back, so it needs a stream.
  rand_bus.takeover = rand_ctx.master == RAND_MASTER_IST && rand_bus.reset == RAND_RESET_NONE &&
      rand_ctx.scan_nodes != '0 && $urandom_range(3) == 0;
  rand_bus.reset_delay = $urandom_range(3000, 50);
  rand_bus.axi_latency = $urandom_range(24, 1);
  rand_bus.axi_ready = $urandom_range(100, 40);
  rand_bus.axi_write_latency = $urandom_range(40, 1);
  rand_bus.axi_data_ready = $urandom_range(100, 40);
  rand_bus.split_lanes = $urandom_range(2) == 0;
  rand_bus.wait_cycles = rand_bus.takeover ? $urandom_range(3000, 500) : $urandom_range(60);

  rand_draw_overrides(scenario);

  // logic BIST run
  lb_setup = '{nonzero_seed(), $urandom_range(12, 4), $urandom_range(10, 3),
               $urandom_range(40, 12), rand_ctx.lbist_cores};
endfunction

// Chains, contents and handshake timing of every core, with late
// acknowledges and flipped captures on some scanned cores
task automatic rand_cores(); /*verilator no_inline_task*/
  for (int n = 0; n < NUM_NODES; n++) begin
    foreach (rand_lengths[n][ch]) rand_lengths[n][ch] = $urandom_range(RAND_MAX_CHAIN, 1);
    if (rand_ctx.lbist_cores[n]) begin
      lbist_core_load(n, rand_lengths[n], $urandom(), $urandom_range(3, 1), $urandom_range(2, 1));
      continue;
    end
    core_setup(n, rand_lengths[n], $urandom(), $urandom_range(4, 1), $urandom_range(3, 1));
  end
endtask

task automatic rand_core_events(); /*verilator no_inline_task*/
  int patterns;
  int channel;
  for (int n = 0; n < NUM_NODES; n++) begin
    if (!rand_ctx.scan_nodes[n]) continue;
    patterns = rand_bus.patterns[rand_ctx.parallel ? n / 4 : 0];
    // A late acknowledge at the last capture would still be open at END, which
    // the stream model does not predict.
    if (rand_late[n] && patterns >= 3) begin
      core_delay_at(n, $urandom_range(patterns - 3), node_cfg[n].window + $urandom_range(3, 1));
    end
    if ($urandom_range(2) == 0) begin
      channel = $urandom_range(node_cfg[n].channels - 1);
      core_inject(n, $urandom_range(patterns - 2), channel,
                  $urandom_range(rand_lengths[n][channel] - 1));
    end
  end
endtask

// Offsets, channels, shifts and windows of the scanned nodes, per segment
task automatic rand_layout(); /*verilator no_inline_task*/
  int nodes[2][$];
  for (int n = 0; n < NUM_NODES; n++) begin
    if (rand_ctx.scan_nodes[n]) nodes[rand_ctx.parallel ? n / 4 : 0].push_back(n);
  end
  net_deselect_all();
  if (!rand_ctx.parallel) begin
    if (nodes[0].size() > 0) net_random_layout(nodes[0], CHANNELS, 30);
  end else begin
    for (int s = 0; s < 2; s++) if (nodes[s].size() > 0) seg_random_layout(s, nodes[s], CHANNELS, 30);
  end
  // A late acknowledge comes only a few cycles past a short window, so that it
  // is back well before the next capture.
  rand_late = '0;
  for (int n = 0; n < NUM_NODES; n++) begin
    if (!rand_ctx.scan_nodes[n]) continue;
    rand_late[n] = $urandom_range(3) == 0;
    node_cfg[n].window = rand_late[n] ? $urandom_range(8, 2) : $urandom_range(40, 6);
  end
endtask

// Pattern sets of both segments, built against the configuration in the model
function automatic void rand_build_streams(); /*verilator no_inline_task*/
  logic [NUM_NODES-1:0] segment_nodes;
  seg_clear_streams();
  rand_stream_on = 1'b0;
  for (int s = 0; s < 2; s++) begin
    segment_nodes = rand_ctx.parallel ? (rand_ctx.scan_nodes & (8'h0F << (4 * s))) :
        (s == 0 ? rand_ctx.scan_nodes : '0);
    if (segment_nodes == '0) continue;
    seg_build(s);
    seg_pattern_set(rand_bus.patterns[s], 50, 1'($urandom()), $urandom_range(20));
    seg_flip_some(rand_bus.flips);
    rand_stream_on = 1'b1;
  end
  seg_build(0);
endfunction

// PORT TRACE
// The core ports of every node but the logic BIST cores are compared with the
// stream model after the run, since the node monitor cannot leave cores out.
core_sample_t rand_trace[$];
longint rand_trace_first;
bit rand_tracing = 1'b0;

always @(posedge clk) begin : rand_port_trace
  if (rand_tracing) begin
    if (rand_trace.size() == 0) rand_trace_first = bus_cycle;
    rand_trace.push_back({o_core_scan_en, o_core_shift_en, o_core_capture_req, o_core_scan_in});
  end
end

task automatic rand_trace_start(); /*verilator no_inline_task*/
  rand_trace.delete();
  foreach (shifts_before[n]) shifts_before[n] = node_shifts[n];
  rand_tracing = 1'b1;
endtask

function automatic void rand_check_ports(logic [NUM_NODES-1:0] nodes); /*verilator no_inline_task*/
  longint expected;
  longint cycle;
  core_sample_t sample;
  int errors;
  errors = 0;
  foreach (rand_trace[i]) begin
    cycle  = rand_trace_first + i;
    sample = rand_trace[i];
    for (int n = 0; n < NUM_NODES && errors < BUS_ERROR_PRINTS; n++) begin
      if (!nodes[n]) continue;
      expected = stream_expect_node(n, cycle);
      if ((expected[1:0] != 2'd2 && sample.scan_en[n] !== expected[0]) ||
          (expected[3:2] != 2'd2 && sample.request[n] !== expected[2]) ||
          sample.shift_en[n] !== expected[4] ||
          (expected[4] && sample.scan_in[n] !== expected[20:5])) begin
        errors++;
        tb_error($sformatf(
                 "cycle %0d: node %0d scan_en %b request %b shift %b scan_in %h, expected %0d %0d %b %h",
                 cycle, n, sample.scan_en[n], sample.request[n], sample.shift_en[n],
                 sample.scan_in[n], expected[1:0], expected[3:2], expected[4], expected[20:5]));
      end
    end
  end
  for (int n = 0; n < NUM_NODES; n++) begin
    if (!nodes[n]) continue;
    if (node_shifts[n] - shifts_before[n] != stream_shift_count(n)) begin
      tb_error($sformatf("node %0d shifted %0d times, expected %0d", n,
                         node_shifts[n] - shifts_before[n], stream_shift_count(n)));
    end
    if (core_collision(n)) tb_error($sformatf("node %0d shifted in a capture cycle", n));
    if (core_captures(n) != stream_core_captures(n)) begin
      tb_error($sformatf("core %0d captured %0d times, expected %0d", n, core_captures(n),
                         stream_core_captures(n)));
    end
  end
endfunction

// SEQUENCER STREAM
// The played words go to the stream model at the cycles in which they came
// back, less each pin pair's latency, and the returned words are compared
// with the model. Pin pair 0 is left out while it carries diagnosis entries.
task automatic rand_ist_stream_check(input logic [BUS_WIDTH-1:0] played0[$],
                                     input logic [BUS_WIDTH-1:0] played1[$],
                                     input bit skip_pair0); /*verilator no_inline_task*/
  bus_word_t returned[$];
  logic [BUS_WIDTH-1:0] played[$];
  longint first;
  longint last;
  longint expected;
  int next;
  int warnings;
  int errors;
  int latency;
  bit any;

  stream_clear();
  any = 1'b0;
  for (int pair = 0; pair < 2; pair++) begin
    if (pair == 0 && skip_pair0) continue;
    returned = pair == 0 ? bus_returned : bus1_returned;
    played = pair == 0 ? played0 : played1;
    latency = stream_latency_of(pair);
    if (returned.size() != played.size()) begin
      tb_error($sformatf("pin pair %0d: %0d words returned, %0d played", pair, returned.size(),
                         played.size()));
    end
    if (returned.size() == 0) continue;
    any = 1'b1;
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
  if (!any) stream_add_lane(0, bus_cycle, 0, 0);
  warnings = stream_predict(0);
  if (warnings != 0) tb_error($sformatf("stream model: %0d warnings", warnings));

  errors = 0;
  for (int pair = 0; pair < 2; pair++) begin
    if (pair == 0 && skip_pair0) continue;
    returned = pair == 0 ? bus_returned : bus1_returned;
    foreach (returned[i]) begin
      expected = stream_expect_pins(pair, returned[i].cycle);
      if (!expected[32] || ((returned[i].data ^ expected[15:0]) & expected[31:16]) !== '0) begin
        errors++;
        if (errors <= BUS_ERROR_PRINTS) begin
          tb_error($sformatf("pin pair %0d: word %0d in cycle %0d is %h, expected %h (valid %b)",
                             pair, i, returned[i].cycle, returned[i].data, expected[15:0],
                             expected[32]));
        end
      end
    end
  end
endtask

// An empty stream for the model, so that no earlier prediction is left
function automatic void rand_stream_idle(); /*verilator no_inline_task*/
  int warnings;
  stream_clear();
  stream_add_lane(0, bus_cycle, 0, 0);
  warnings = stream_predict(0);
  if (warnings != 0) tb_error($sformatf("stream model: %0d warnings", warnings));
endfunction

// LOGIC BIST AFTER A SEQUENCE
// The sequence read the signatures, which replaced them, so only the ports,
// the run time and the chains are checked here.
task automatic rand_lbist_ports(); /*verilator no_inline_task*/
  longint first;
  int waited;
  waited = 0;
  while (lbist_first_shift() < 0 && waited < lb_wait_limit) begin
    @(negedge clk);
    waited++;
  end
  first = lbist_first_shift();
  if (first < 0) begin
    lb_tracing = 1'b0;
    tb_error("no shift of the logic BIST run was seen");
    return;
  end
  wait_until_cycle(first - 2 + lbist_run_end() + 8);
  lb_tracing = 1'b0;
  net_lbist_busy = 1'b0;
  lbist_check_trace();
  lbist_check_chains(lb_setup.cores);
endtask

// APB
task automatic rand_reg_read(input string name, output logic [31:0] data, input int index = 0); /*verilator no_inline_task*/
  rand_apb_take();
  reg_read(name, data, index);
  rand_apb_give();
endtask

task automatic rand_reg_write(input string name, input logic [31:0] data, input int index = 0); /*verilator no_inline_task*/
  rand_apb_take();
  reg_write(name, data, index);
  rand_apb_give();
endtask

// POLLER
// Reads status registers at random times while the runs go on. Reserved bits
// read 0, the sticky node bits never fall, and a finished sequence or logic
// BIST run stays finished.
bit rand_poll_stop = 1'b0;
bit rand_poll_running = 1'b0;
int rand_poll_reads = 0;

function automatic void rand_poll_reserved(string name, logic [31:0] word, logic [31:0] used); /*verilator no_inline_task*/
  if ((word & ~used) !== '0) tb_error($sformatf("%s reads %h, reserved bits set", name, word));
endfunction

task automatic rand_poll(); /*verilator no_inline_task*/
  logic [31:0] word;
  logic [23:0] sticky;
  bit ist_finished;
  bit lbist_finished;
  int pick;
  rand_poll_running = 1'b1;
  sticky = '0;
  ist_finished = 1'b0;
  lbist_finished = 1'b0;
  while (!rand_poll_stop) begin
    repeat ($urandom_range(rand_bus.poll_gap, 1)) begin
      @(negedge clk);
      if (rand_poll_stop) break;
    end
    if (rand_poll_stop) break;
    // A reset may have come while the lock was awaited.
    rand_apb_take();
    if (rand_poll_stop) begin
      rand_apb_give();
      break;
    end
    pick = $urandom_range(4);
    rand_poll_reads++;
    case (pick)
      0: begin
        reg_read("IST_STATUS", word);
        rand_poll_reserved("IST_STATUS", word, 32'h0000_FF03);
        if (ist_finished && (word[0] !== 1'b0 || word[1] !== 1'b1)) begin
          tb_error($sformatf("IST_STATUS %h after the sequence had ended", word));
        end
        if (word[1:0] == 2'b10) ist_finished = 1'b1;
      end
      1: begin
        reg_read("NODE_STATUS", word);
        if ((sticky & ~word[23:0]) != '0) begin
          tb_error($sformatf("NODE_STATUS %h lost sticky bits %h", word, sticky & ~word[23:0]));
        end
        sticky |= word[23:0];
      end
      2: begin
        reg_read("LBIST_STATUS", word);
        rand_poll_reserved("LBIST_STATUS", word, 32'h0000_FF07);
        if (lbist_finished && (word[0] !== 1'b0 || word[1] !== 1'b1)) begin
          tb_error($sformatf("LBIST_STATUS %h after the run had ended", word));
        end
        if (rand_lbist_on() && word[1:0] == 2'b10) lbist_finished = 1'b1;
      end
      3: begin
        pick = $urandom_range(2);
        reg_read("BIST_STATUS", word, pick);
        rand_poll_reserved($sformatf("BIST_STATUS[%0d]", pick), word, 32'h0000_1FFF);
      end
      default: begin
        reg_read("SCHED_STATUS", word);
        rand_poll_reserved("SCHED_STATUS", word, 32'h0FFF_01FF);
      end
    endcase
    rand_apb_give();
  end
  rand_poll_running = 1'b0;
endtask

task automatic rand_poll_begin(); /*verilator no_inline_task*/
  rand_poll_stop = 1'b0;
  if (!rand_bus.polling) return;
  fork
    rand_poll();
  join_none
  wait (rand_poll_running);
endtask

task automatic rand_poll_end(); /*verilator no_inline_task*/
  rand_poll_stop = 1'b1;
  wait (!rand_poll_running);
endtask

// WAITING FOR THE CONTROLLERS
task automatic rand_wait_mem_done(int mask); /*verilator no_inline_task*/
  logic [31:0] word;
  longint give_up;
  bit done;
  give_up = bus_cycle + RAND_DONE_LIMIT;
  for (int c = 0; c < 3; c++) begin
    if (!mask[c]) continue;
    done = 1'b0;
    while (!done && bus_cycle < give_up) begin
      rand_reg_read("BIST_STATUS", word, c);
      done = reg_get(word, "BIST_STATUS.busy") == 0 && reg_get(word, "BIST_STATUS.done") == 1 &&
          reg_get(word, "BIST_STATUS.analysis_busy") == 0;
      if (!done) wait_cycles(20);
    end
    if (!done) tb_error($sformatf("controller %0d not done, BIST_STATUS %h", c, word));
  end
endtask

// FINAL CHECKS
// NODE_STATUS against the model's status of every node
task automatic rand_check_node_register(); /*verilator no_inline_task*/
  logic [31:0] word;
  logic [31:0] expected;
  longint status;
  rand_reg_read("NODE_STATUS", word);
  expected = '0;
  for (int n = 0; n < NUM_NODES; n++) begin
    status = stream_status(n);
    expected[n] = status[0];
    expected[8+n] = status[1];
    expected[16+n] = status[2];
    expected[24+n] = status[STATUS_SPLIT];
  end
  if (word !== expected) tb_error($sformatf("NODE_STATUS %h, expected %h", word, expected));
endtask

// lbist_done as the run left it, then o_irq against the enabled bits
task automatic rand_check_irq(); /*verilator no_inline_task*/
  logic [31:0] word;
  logic [31:0] enable;
  reg_read("IRQ_STATUS", word);
  reg_read("IRQ_ENABLE", enable);
  if (reg_get(word, "IRQ_STATUS.lbist_done") != rand_lbist_on()) begin
    tb_error($sformatf("IRQ_STATUS %h, lbist_done expected %b", word, rand_lbist_on()));
  end
  if (o_irq !== ((word & enable & 32'hF) != 0)) begin
    tb_error($sformatf("o_irq %b with IRQ_STATUS %h and IRQ_ENABLE %h", o_irq, word, enable));
  end
  reg_write("IRQ_STATUS", 32'hF);
  wait_cycles(2);
  reg_read("IRQ_STATUS", word);
  if (o_irq !== ((word & enable & 32'hF) != 0)) begin
    tb_error($sformatf("o_irq %b after the W1C, IRQ_STATUS %h", o_irq, word));
  end
endtask

function automatic void rand_fill_features(); /*verilator no_inline_task*/
  rand_features.takeover = 1'b0;
  rand_features.compare_on = 1'b0;
  rand_features.compare_off = 1'b0;
  foreach (rand_features.ctrl_running[c]) rand_features.ctrl_running[c] = 1'b0;
  rand_features.pause_used = 1'b0;
  rand_features.sched_on = 1'b0;
  rand_features.parallel = rand_ctx.parallel;
  rand_features.master = rand_ctx.master;
  rand_features.scan_on = rand_stream_on;
  for (int n = 0; n < NUM_NODES; n++) begin
    if (!rand_ctx.scan_nodes[n]) continue;
    if (node_cfg[n].compare && COMPARE_EN) rand_features.compare_on = 1'b1;
    else rand_features.compare_off = 1'b1;
  end
  rand_features.lbist_on = rand_lbist_on();
  rand_features.reset = rand_bus.reset;
  rand_features.apb_polling = rand_bus.polling;
  rand_features.second_scenario = rand_ctx.scenario > 0;
  rand_features.diag = rand_ctx.diag;
  rand_features.repair_end = rand_ctx.repair_end;
  rand_mem_features(rand_features);
endfunction

// Random latency and backpressure, each data channel with its own ready rate
function automatic void rand_axi_timing(); /*verilator no_inline_task*/
  u_axi_mem.set_random(rand_bus.axi_latency, rand_bus.axi_ready);
  u_axi_mem.write_latency_max = rand_bus.axi_write_latency;
  u_axi_mem.r_valid_percent = rand_bus.axi_data_ready;
  u_axi_mem.w_ready_percent = rand_bus.axi_data_ready;
endfunction

function automatic void rand_print_scenario(); /*verilator no_inline_task*/
  $display("scenario %0d: master %s, %s mode, scan nodes %b, logic BIST cores %b",
           rand_ctx.scenario, rand_ctx.master == RAND_MASTER_IST ? "sequencer" : "TAP",
           rand_ctx.parallel ? "parallel" : "serial", rand_ctx.scan_nodes, rand_ctx.lbist_cores);
  $display("  reset %s, takeover %b, polling %b, diagnosis %0d", rand_bus.reset.name(),
           rand_bus.takeover, rand_bus.polling, rand_ctx.diag);
  $display("  AXI read latency %0d, write latency %0d, ready %0d%%, data ready %0d%%",
           rand_bus.axi_latency, rand_bus.axi_write_latency, rand_bus.axi_ready,
           rand_bus.axi_data_ready);
  if (rand_lbist_on()) begin
    $display("  logic BIST L %0d N %0d window %0d", lb_setup.length, lb_setup.patterns,
             lb_setup.window);
  end
endfunction
