// Scenario context, features record and memory-side hooks of the whole-block random test.

// KINDS
typedef enum int {
  RAND_MASTER_TAP,
  RAND_MASTER_IST
} rand_master_t;

typedef enum int {
  RAND_RESET_NONE,
  RAND_RESET_SYS,  // i_rst_n in mid-run, then a second scenario after the fuse load
  RAND_RESET_TRST  // i_trst_n in mid-run, and the runs go on
} rand_reset_t;

typedef enum int {
  RAND_DIAG_NONE,
  RAND_DIAG_PINS,
  RAND_DIAG_MEMORY
} rand_diag_t;

// SCENARIO CONTEXT
// The test-bus side fills the first group before rand_mem_draw. The memory
// side fills the second group in rand_mem_draw. The third group is kept up to
// date by the test-bus side while the scenario runs, and the memory side may
// read it from rand_ctx at any time.
typedef struct {
  // test-bus side, before the draw
  int scenario;  // 0 for the first scenario of a seed, 1 after an i_rst_n
  rand_master_t master;
  bit parallel;  // bus mode
  logic [NUM_NODES-1:0] scan_nodes;  // nodes that carry a pattern set
  bit pair0_busy;  // pin pair 0 returns a pattern set, so diagnosis must go to memory
  logic [NUM_NODES-1:0] lbist_cores;  // cores of the logic BIST run, none of them scanned
  int cycle_budget;  // cycles the memory side's runs may take from their start
  logic [31:0] axi_free_base;  // AXI space the memory side may use, up to axi_free_limit
  logic [31:0] axi_free_limit;

  // memory side, from the draw
  rand_diag_t diag;  // RAND_DIAG_PINS only without pair0_busy
  bit repair_end;  // the seed ends with Apply, Program and a power-on load
  int mem_cycles;  // expected length of the memory runs from the start, for timeouts

  // while running
  longint start_cycle;  // no later than the start scan's Update-DR acts, -1 until known
  bit start_exact;  // always 0: the Update-DR acts a few cycles after the sampled TCK edge
} rand_ctx_t;

rand_ctx_t rand_ctx;

// FEATURES RECORD
// One per scenario, sampled by the cover points after the final checks.
typedef struct {
  bit parallel;
  rand_master_t master;
  bit takeover;  // the TAP took the network from a running sequence
  bit scan_on;
  bit compare_on;  // some scanned node compares
  bit compare_off;  // some scanned node does not
  bit lbist_on;
  bit ctrl_running[3];
  bit pause_used;
  rand_diag_t diag;
  bit sched_on;
  rand_reset_t reset;
  bit repair_end;
  bit apb_polling;
  bit second_scenario;
} rand_features_t;

// APB LOCK
// The test-bus side's poller and the memory side's FIFO popper share the APB
// driver while the runs go on, so each takes the lock around every transfer.
bit rand_apb_busy = 1'b0;

task automatic rand_apb_take(); /*verilator no_inline_task*/
  while (rand_apb_busy) @(negedge clk);
  rand_apb_busy = 1'b1;
endtask

task automatic rand_apb_give(); /*verilator no_inline_task*/
  rand_apb_busy = 1'b0;
endtask

// MEMORY-SIDE HOOKS
// The memory side defines these in rand_mem_env.svh, which shk_tb.sv includes
// before the test. The test-bus side calls them in this order for every
// scenario:
//
//   function automatic void rand_mem_draw(inout rand_ctx_t ctx);
//     Draws the memory side from $urandom. Must give RAND_DIAG_MEMORY or
//     RAND_DIAG_NONE when ctx.pair0_busy is set.
//   task automatic rand_mem_prepare();
//     Memory models, faults, latencies, retention cells, the OTP image, and APB
//     writes before the start. Called after the AXI model was cleared and its
//     timing set, so set_buffer_window may be used here.
//   function automatic void rand_mem_config(inout seg_array_t w, inout int slots[$]);
//     Adds the configuration values of the memory side's slots (controllers,
//     FIFOs, collars, fail-bitmap unit, scheduler with the logic BIST weights)
//     to w and their slot numbers to slots. The test-bus side writes them in its
//     setup scans together with its own slots.
//   function automatic void rand_mem_start(inout seg_array_t w, inout int slots[$]);
//     The status segment values whose Update-DR starts the Marches. They are
//     written in the same scan as the logic BIST start, or in the scan right
//     after it.
//   function automatic int rand_mem_done_mask();
//     Controller mask (bits 2:0) that WAIT_DONE, or a poll, waits for.
//   function automatic void rand_mem_status_slots(inout int slots[$]);
//   task automatic rand_mem_check(input seg_array_t r);
//     r holds the status slots as read after the runs. The memory side checks
//     them and everything else of its own against the C model, including its
//     IRQ_STATUS bits (bist_done, fuse_done), which it clears.
//   task automatic rand_mem_repair_end();
//     Called only when ctx.repair_end was drawn, after rand_mem_check.
//   function automatic void rand_mem_reset(bit trst);
//     Called right after a reset in mid-run. After i_rst_n the scenario ends
//     and a second one is drawn. After i_trst_n the runs go on and are checked.
//   function automatic void rand_mem_features(inout rand_features_t f);
//     Fills ctrl_running, pause_used, diag, sched_on and repair_end.
//
// Slot ownership: the test-bus side owns the global segment, the node
// segments, the logic BIST slots and slot 87. The memory side owns every other
// slot. Every APB transfer between rand_mem_start and rand_mem_check takes the
// lock above. The logic BIST starts in the same Update-DR as the controllers.
