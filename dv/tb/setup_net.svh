// Setup-network library with a model of every SIB and configuration segment.

// SLOTS
localparam int NUM_SLOTS = 88;
localparam int GLOBAL_SLOT = 0;
localparam int LOADER_CONFIG_SLOT = 77;
localparam int LOADER_STATUS_SLOT = 78;
localparam int CHAIN_SLOT = 79;
localparam int LBIST_CONFIG_SLOT = 80;
localparam int LBIST_STATUS_SLOT = 81;
localparam int LBIST_SIG_SLOT = 82;
localparam int FBM_CONFIG_SLOT = 83;
localparam int FBM_STATUS_SLOT = 84;
localparam int SCHED_CONFIG_SLOT = 85;
localparam int SCHED_STATUS_SLOT = 86;
localparam int BUS_CONFIG_SLOT = 87;
localparam int SEG_MAX_BITS = 1024;
localparam int NET_MARKER_BITS = 16;  // bits shifted past the path to check its length
localparam int NODE_LATENCY = 5;

// With the analysis engine built, log_only and select are writable unless
// BIRA_EN is 0.
localparam bit BIRA_ENGINE_BUILT = 1'b1;

typedef enum int {
  SEG_GLOBAL,
  SEG_NODE_CONFIG,
  SEG_NODE_STATUS,
  SEG_CTRL_CONFIG,
  SEG_CTRL_STATUS,
  SEG_FIFO_CONFIG,
  SEG_FIFO_STATUS,
  SEG_COLLAR_CONFIG,
  SEG_COLLAR_STATUS,
  SEG_LOADER_CONFIG,
  SEG_LOADER_STATUS,
  SEG_CHAIN,
  SEG_LBIST_CONFIG,
  SEG_LBIST_STATUS,
  SEG_LBIST_SIG,
  SEG_FBM_CONFIG,
  SEG_FBM_STATUS,
  SEG_SCHED_CONFIG,
  SEG_SCHED_STATUS,
  SEG_BUS_CONFIG
} seg_kind_t;

typedef logic [SEG_MAX_BITS-1:0] seg_value_t;
typedef seg_value_t seg_array_t[NUM_SLOTS];
typedef bit slot_flags_t[NUM_SLOTS];

// MEMORY TABLE
function automatic int spec_row_bits(int mem);
`ifdef DEFAULT_TABLE
  if (mem < 8) return 11;
  if (mem < 16) return 10;
  return 8;
`else
  if (mem < 4) return 4;
  if (mem < 6) return 3;
  if (mem < 8) return 5;
  if (mem < 16) return 4;
  return 3;
`endif
endfunction

function automatic int spec_io_bits(int mem); /*verilator no_inline_task*/
`ifdef DEFAULT_TABLE
  if (mem < 16) return 6;
  return 5;
`else
  if (mem < 6) return 4;
  if (mem < 16) return 3;
  return 5;
`endif
endfunction

function automatic int spec_read_latency(int mem); /*verilator no_inline_task*/
`ifdef DEFAULT_TABLE
  return 1;
`else
  if (mem < 4) return 1;
  if (mem < 8) return 2;
  if (mem < 12) return 1;
  if (mem < 16) return 2;
  return 1;
`endif
endfunction

function automatic int spec_shadow_bits(int mem); /*verilator no_inline_task*/
  return 4 + 2 * spec_row_bits(mem) + 2 * spec_io_bits(mem);
endfunction

function automatic int spec_shadow_offset(int mem); /*verilator no_inline_task*/
  int offset = 0;
  for (int m = 0; m < mem; m++) offset += spec_shadow_bits(m);
  return offset;
endfunction

// SEGMENTS
function automatic seg_kind_t seg_kind(int slot); /*verilator no_inline_task*/
  int index;
  if (slot == GLOBAL_SLOT) return SEG_GLOBAL;
  if (slot <= 16) return (slot % 2 == 1) ? SEG_NODE_CONFIG : SEG_NODE_STATUS;
  if (slot == LOADER_CONFIG_SLOT) return SEG_LOADER_CONFIG;
  if (slot == LOADER_STATUS_SLOT) return SEG_LOADER_STATUS;
  if (slot == CHAIN_SLOT) return SEG_CHAIN;
  if (slot == LBIST_CONFIG_SLOT) return SEG_LBIST_CONFIG;
  if (slot == LBIST_STATUS_SLOT) return SEG_LBIST_STATUS;
  if (slot == LBIST_SIG_SLOT) return SEG_LBIST_SIG;
  if (slot == FBM_CONFIG_SLOT) return SEG_FBM_CONFIG;
  if (slot == FBM_STATUS_SLOT) return SEG_FBM_STATUS;
  if (slot == SCHED_CONFIG_SLOT) return SEG_SCHED_CONFIG;
  if (slot == SCHED_STATUS_SLOT) return SEG_SCHED_STATUS;
  if (slot == BUS_CONFIG_SLOT) return SEG_BUS_CONFIG;
  index = (slot - 17) % 20;
  case (index)
    0: return SEG_CTRL_CONFIG;
    1: return SEG_CTRL_STATUS;
    2: return SEG_FIFO_CONFIG;
    3: return SEG_FIFO_STATUS;
    default: return (index % 2 == 0) ? SEG_COLLAR_CONFIG : SEG_COLLAR_STATUS;
  endcase
endfunction

// Node, controller or memory number of a slot
function automatic int seg_unit(int slot); /*verilator no_inline_task*/
  seg_kind_t kind;
  int index;
  kind = seg_kind(slot);
  case (kind)
    SEG_NODE_CONFIG, SEG_NODE_STATUS: return (slot - 1) / 2;
    SEG_CTRL_CONFIG, SEG_CTRL_STATUS, SEG_FIFO_CONFIG, SEG_FIFO_STATUS: return (slot - 17) / 20;
    SEG_COLLAR_CONFIG, SEG_COLLAR_STATUS: begin
      index = (slot - 17) % 20;
      return 8 * ((slot - 17) / 20) + (index - 4) / 2;
    end
    default: return 0;
  endcase
endfunction

function automatic int seg_width(input int slot); /*verilator no_inline_task*/
  seg_kind_t kind;
  kind = seg_kind(slot);
  case (kind)
    SEG_GLOBAL: return 35;
    SEG_NODE_CONFIG: return 46;
    SEG_NODE_STATUS: return 37;
    SEG_CTRL_CONFIG: return 277;
    SEG_CTRL_STATUS: return 16;
    SEG_FIFO_CONFIG: return 4;
    SEG_FIFO_STATUS: return 96;
    SEG_COLLAR_CONFIG: return 5;
    SEG_COLLAR_STATUS: return 2;
    SEG_LOADER_CONFIG: return 1;
    SEG_LOADER_STATUS: return 46;
    SEG_LBIST_CONFIG: return 80;
    SEG_LBIST_STATUS: return 29;
    SEG_LBIST_SIG: return 256;
    SEG_FBM_CONFIG: return 20;
    SEG_FBM_STATUS: return 33;
    SEG_SCHED_CONFIG: return 138;
    SEG_SCHED_STATUS: return 22;
    SEG_BUS_CONFIG: return 33;
    default: return spec_shadow_offset(NUM_MEMS);
  endcase
endfunction

// Slots of a unit that is not built stay closed.
function automatic bit seg_built(int slot); /*verilator no_inline_task*/
  case (seg_kind(slot))
    SEG_LBIST_CONFIG, SEG_LBIST_STATUS, SEG_LBIST_SIG: return LBIST_EN;
    SEG_FBM_CONFIG, SEG_FBM_STATUS: return FBM_EN;
    SEG_SCHED_CONFIG, SEG_SCHED_STATUS: return SCHED_EN;
    SEG_BUS_CONFIG: return BUS_SEGMENTS == 2;
    default: return 1'b1;
  endcase
endfunction

function automatic bit seg_is_config(int slot); /*verilator no_inline_task*/
  seg_kind_t kind;
  kind = seg_kind(slot);
  case (kind)
    SEG_GLOBAL, SEG_NODE_CONFIG, SEG_CTRL_CONFIG, SEG_FIFO_CONFIG, SEG_COLLAR_CONFIG,
        SEG_LOADER_CONFIG, SEG_CHAIN, SEG_LBIST_CONFIG, SEG_FBM_CONFIG, SEG_SCHED_CONFIG,
        SEG_BUS_CONFIG:
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

function automatic string seg_name(int slot); /*verilator no_inline_task*/
  seg_kind_t kind;
  kind = seg_kind(slot);
  case (kind)
    SEG_GLOBAL: return "global";
    SEG_NODE_CONFIG: return $sformatf("node %0d configuration", seg_unit(slot));
    SEG_NODE_STATUS: return $sformatf("node %0d status", seg_unit(slot));
    SEG_CTRL_CONFIG: return $sformatf("controller %0d configuration", seg_unit(slot));
    SEG_CTRL_STATUS: return $sformatf("controller %0d status", seg_unit(slot));
    SEG_FIFO_CONFIG: return $sformatf("fault FIFO %0d configuration", seg_unit(slot));
    SEG_FIFO_STATUS: return $sformatf("fault FIFO %0d status", seg_unit(slot));
    SEG_COLLAR_CONFIG: return $sformatf("collar %0d configuration", seg_unit(slot));
    SEG_COLLAR_STATUS: return $sformatf("collar %0d status", seg_unit(slot));
    SEG_LOADER_CONFIG: return "loader configuration";
    SEG_LOADER_STATUS: return "loader status";
    SEG_LBIST_CONFIG: return "logic BIST configuration";
    SEG_LBIST_STATUS: return "logic BIST status";
    SEG_LBIST_SIG: return "logic BIST signatures";
    SEG_FBM_CONFIG: return "fail-bitmap configuration";
    SEG_FBM_STATUS: return "fail-bitmap status";
    SEG_SCHED_CONFIG: return "scheduler configuration";
    SEG_SCHED_STATUS: return "scheduler status";
    SEG_BUS_CONFIG: return "bus segment configuration";
    default: return "repair chain";
  endcase
endfunction

function automatic seg_value_t seg_mask(int slot); /*verilator no_inline_task*/
  seg_value_t mask = '0;
  for (int b = 0; b < seg_width(slot); b++) mask[b] = 1'b1;
  return mask;
endfunction

// March C- in the controller's element format
function automatic seg_value_t march_c_minus(); /*verilator no_inline_task*/
  seg_value_t value = '0;
  value[0*16+:16] = 16'h0012;
  value[1*16+:16] = 16'h00C4;
  value[2*16+:16] = 16'h0064;
  value[3*16+:16] = 16'h00C5;
  value[4*16+:16] = 16'h0065;
  value[5*16+:16] = 16'h0002;
  value[259:256]  = 4'd5;
  return value;
endfunction

function automatic seg_value_t seg_reset_value(int slot); /*verilator no_inline_task*/
  if (seg_kind(slot) == SEG_CTRL_CONFIG) return march_c_minus();
  return '0;
endfunction

// MODEL
bit net_sib_open[NUM_SLOTS];
seg_value_t net_config[NUM_SLOTS];  // last value shifted into each configuration segment
bit net_check_scans = 1'b1;  // check SIBs, path length and configuration in every scan
bit net_chain_locked = 1'b0;  // set while the loader or a March owns the chain
bit net_lbist_busy = 1'b0;  // set while a logic BIST run is busy

function automatic void net_close_all(); /*verilator no_inline_task*/
  foreach (net_sib_open[s]) net_sib_open[s] = 1'b0;
endfunction

function automatic void net_model_reset(); /*verilator no_inline_task*/
  net_close_all();
  foreach (net_config[s]) net_config[s] = seg_reset_value(s);
  net_chain_locked = 1'b0;
  net_lbist_busy = 1'b0;
endfunction

function automatic void net_model_set(int slot, seg_value_t value); /*verilator no_inline_task*/
  net_config[slot] = value & seg_mask(slot);
endfunction

function automatic int net_selected_nodes(); /*verilator no_inline_task*/
  int count = 0;
  for (int n = 0; n < NUM_NODES; n++) count += int'(net_config[1+2*n][0]);
  return count;
endfunction

function automatic int spec_latency(int selected); /*verilator no_inline_task*/
  return 2 + NODE_LATENCY * selected + (NUM_NODES - selected) + 7 * PIPE_STAGES;
endfunction

function automatic bit net_parallel(); /*verilator no_inline_task*/
  return BUS_SEGMENTS == 2 && net_config[BUS_CONFIG_SLOT][0];
endfunction

// Latency of a pin pair for the configuration in the model, 0 for pin pair 1
// in serial mode
function automatic int spec_pair_latency(int pair); /*verilator no_inline_task*/
  int selected = 0;
  if (!net_parallel()) return pair == 0 ? spec_latency(net_selected_nodes()) : 0;
  for (int n = 4 * pair; n < 4 * pair + 4; n++) selected += int'(net_config[1+2*n][0]);
  return 2 + NODE_LATENCY * selected + (4 - selected) + 3 * PIPE_STAGES;
endfunction

function automatic bit log_only_fixed(); /*verilator no_inline_task*/
  return !BIRA_EN || !BIRA_ENGINE_BUILT;
endfunction

// The value a configuration segment reads, with its read-only fields
function automatic seg_value_t seg_expected(int slot); /*verilator no_inline_task*/
  seg_kind_t  kind;
  seg_value_t value;
  value = net_config[slot] & seg_mask(slot);
  kind  = seg_kind(slot);
  case (kind)
    SEG_GLOBAL: begin
      value[31:24] = 8'(spec_pair_latency(0));
      value[32] = IST_EN;
      value[33] = BIRA_EN;
      value[34] = COMPARE_EN;
    end
    SEG_NODE_CONFIG: if (!COMPARE_EN) value[1] = 1'b0;
    SEG_BUS_CONFIG: value[32:25] = 8'(spec_pair_latency(1));
    SEG_FIFO_CONFIG: if (log_only_fixed()) value[3:0] = 4'b0001;
    SEG_COLLAR_CONFIG: if (spec_read_latency(seg_unit(slot)) == 1) value[4] = 1'b0;
    default: ;
  endcase
  return value;
endfunction

function automatic int net_path_length(); /*verilator no_inline_task*/
  int length = 0;
  for (int s = 0; s < NUM_SLOTS; s++) length += 1 + (net_sib_open[s] ? seg_width(s) : 0);
  return length;
endfunction

// Each SIB sits on the TDO side of its own segment.
function automatic int net_sib_position(int slot); /*verilator no_inline_task*/
  int position = 0;
  for (int s = 0; s < slot; s++) position += 1 + (net_sib_open[s] ? seg_width(s) : 0);
  return position;
endfunction

function automatic int net_seg_position(int slot); /*verilator no_inline_task*/
  return net_sib_position(slot) + 1;
endfunction

// Configuration segments get their model value back, status segments zeros.
function automatic seg_array_t net_shift_back_values(); /*verilator no_inline_task*/
  seg_array_t values;
  for (int s = 0; s < NUM_SLOTS; s++) values[s] = seg_is_config(s) ? net_config[s] : '0;
  return values;
endfunction

// SCAN
// One SETUP DR scan. Open segments take wvalues (command bits for status
// segments) and every SIB takes new_open. rvalues holds what each open
// segment captured, and X for closed ones.
task automatic net_scan_body(input seg_array_t wvalues, input slot_flags_t new_open,
                             output seg_array_t rvalues); /*verilator no_inline_task*/
  string name;
  logic [4095:0] image;
  logic [4095:0] din;
  logic [4095:0] dout;
  logic [NET_MARKER_BITS-1:0] marker;
  seg_value_t expected;
  int position;
  int length;
  int width;
  bit sig_locked;

  if (tap_ir_model != IR_SETUP) tap_ir(IR_SETUP);

  image = '0;
  position = 0;
  for (int s = 0; s < NUM_SLOTS; s++) begin
    image[position] = new_open[s];
    position++;
    if (net_sib_open[s]) begin
      width = seg_width(s);
      for (int b = 0; b < width; b++) image[position+b] = wvalues[s][b];
      position += width;
    end
  end
  length = position;
  marker = NET_MARKER_BITS'($urandom());
  din = (image << NET_MARKER_BITS) | 4096'(marker);
  tap_dr(length + NET_MARKER_BITS, din, dout);

  // captured values
  position = 0;
  for (int s = 0; s < NUM_SLOTS; s++) begin
    rvalues[s] = 'x;
    if (net_check_scans && dout[position] !== net_sib_open[s]) begin
      tb_error($sformatf(
               "SIB of slot %0d captured %b, expected %b", s, dout[position], net_sib_open[s]));
    end
    position++;
    if (net_sib_open[s]) begin
      width = seg_width(s);
      rvalues[s] = '0;
      for (int b = 0; b < width; b++) rvalues[s][b] = dout[position+b];
      position += width;
      if (net_check_scans && seg_is_config(s)) begin
        expected = seg_expected(s);
        if (rvalues[s] !== expected) begin
          name = seg_name(s);
          tb_error($sformatf(
                   "%s read %h, expected %h (differs in %h)",
                   name,
                   rvalues[s],
                   expected,
                   rvalues[s] ^ expected
                   ));
        end
      end
    end
  end
  if (net_check_scans) begin
    for (int k = 0; k < NET_MARKER_BITS; k++) begin
      if (dout[length+k] !== marker[k]) begin
        tb_error($sformatf(
                 "path is not %0d bits long: bit %0d shifted in left at %0d as %b",
                 length,
                 k,
                 length + k,
                 dout[length+k]
                 ));
        break;
      end
    end
  end

  // model update
  // The signature SIB is locked while a run is busy and in the Update-DR of a
  // start command, so it closes.
  sig_locked = net_lbist_busy || (net_sib_open[LBIST_STATUS_SLOT] && wvalues[LBIST_STATUS_SLOT][0]);
  for (int s = 0; s < NUM_SLOTS; s++) begin
    if (net_sib_open[s] && seg_is_config(s)) net_config[s] = wvalues[s] & seg_mask(s);
  end
  for (int s = 0; s < NUM_SLOTS; s++) begin
    if (s == LBIST_SIG_SLOT && sig_locked) begin
      net_sib_open[s] = 1'b0;
      continue;
    end
    net_sib_open[s] = new_open[s] && !(s == CHAIN_SLOT && net_chain_locked) && seg_built(s);
  end
endtask

// Captures and shifts part of the path, then stops in Shift-DR for a reset in
// mid-scan. Configuration segments are shifted in place, so the model takes
// the partly shifted values.
task automatic net_scan_abort_body(input int shifts, input logic [4095:0] din,
                                   output logic [4095:0] dout); /*verilator no_inline_task*/
  logic [4095:0] image;
  logic [4095:0] shifted;
  seg_value_t expected;
  int position;
  int length;
  int width;

  if (tap_ir_model != IR_SETUP) tap_ir(IR_SETUP);

  image = 'x;
  position = 0;
  for (int s = 0; s < NUM_SLOTS; s++) begin
    image[position] = net_sib_open[s];
    position++;
    if (net_sib_open[s]) begin
      width = seg_width(s);
      if (seg_is_config(s)) begin
        expected = seg_expected(s);
        for (int b = 0; b < width; b++) image[position+b] = expected[b];
      end
      position += width;
    end
  end
  length = position;

  tap_dr_begin(shifts, din, dout);

  for (int p = 0; p < length; p++) begin
    shifted[p] = (p + shifts < length) ? image[p+shifts] : din[p+shifts-length];
  end
  position = 0;
  for (int s = 0; s < NUM_SLOTS; s++) begin
    position++;
    if (net_sib_open[s]) begin
      width = seg_width(s);
      if (seg_is_config(s)) begin
        for (int b = 0; b < width; b++) net_config[s][b] = shifted[position+b];
      end
      position += width;
    end
  end
endtask

// SCAN PROCESS
// Scans run in this one process, and the access tasks below only hand it a
// job, for the same reason as the TAP driver's engine.
typedef enum int {
  NET_JOB_SCAN,
  NET_JOB_OPEN,
  NET_JOB_SEGMENT,
  NET_JOB_ABORT
} net_job_t;

bit net_job_pending = 1'b0;
net_job_t net_job_kind;
seg_array_t net_job_wvalues;
slot_flags_t net_job_open;
seg_array_t net_job_rvalues;
int net_job_slot;
bit net_job_shift_back;  // write the model value back instead of net_job_value
logic [1023:0] net_job_value;
logic [1023:0] net_job_result;
int net_job_shifts;
logic [4095:0] net_job_din;
logic [4095:0] net_job_dout;

task automatic net_run_job(input net_job_t kind); /*verilator no_inline_task*/
  net_job_kind = kind;
  net_job_pending = 1'b1;
  wait (!net_job_pending);
endtask

initial begin : net_engine
  seg_array_t wvalues;
  forever begin
    wait (net_job_pending);
    case (net_job_kind)
      NET_JOB_SCAN: net_scan_body(net_job_wvalues, net_job_open, net_job_rvalues);
      NET_JOB_OPEN: net_scan_body(net_shift_back_values(), net_job_open, net_job_rvalues);
      NET_JOB_SEGMENT: begin
        if (tap_ir_model != IR_SETUP) tap_ir(IR_SETUP);
        if (!net_sib_open[net_job_slot]) begin
          tb_error($sformatf("setup access to slot %0d, which is closed", net_job_slot));
        end
        wvalues = net_shift_back_values();
        if (!net_job_shift_back) wvalues[net_job_slot] = net_job_value;
        net_scan_body(wvalues, net_sib_open, net_job_rvalues);
        net_job_result = net_job_rvalues[net_job_slot];
      end
      default: net_scan_abort_body(net_job_shifts, net_job_din, net_job_dout);
    endcase
    net_job_pending = 1'b0;
  end
end

// One SETUP DR scan of the whole path, see net_scan_body.
task automatic net_scan(input seg_array_t wvalues, input slot_flags_t new_open,
                        output seg_array_t rvalues); /*verilator no_inline_task*/
  net_job_wvalues = wvalues;
  net_job_open = new_open;
  net_run_job(NET_JOB_SCAN);
  rvalues = net_job_rvalues;
endtask

task automatic net_scan_abort(input int shifts, input logic [4095:0] din,
                              output logic [4095:0] dout); /*verilator no_inline_task*/
  net_job_shifts = shifts;
  net_job_din = din;
  net_run_job(NET_JOB_ABORT);
  dout = net_job_dout;
endtask

// SEGMENT ACCESS
// Makes exactly the listed slots open.
task automatic net_open(input int slots[$]); /*verilator no_inline_task*/
  foreach (net_job_open[s]) net_job_open[s] = 1'b0;
  foreach (slots[i]) net_job_open[slots[i]] = 1'b1;
  net_run_job(NET_JOB_OPEN);
endtask

task automatic net_close(); /*verilator no_inline_task*/
  foreach (net_job_open[s]) net_job_open[s] = 1'b0;
  net_run_job(NET_JOB_OPEN);
endtask

task automatic seg_rw(input int slot, input logic [1023:0] wvalue, output logic [1023:0] rvalue); /*verilator no_inline_task*/
  net_job_slot = slot;
  net_job_shift_back = 1'b0;
  net_job_value = wvalue;
  net_run_job(NET_JOB_SEGMENT);
  rvalue = net_job_result;
endtask

task automatic seg_write(input int slot, input logic [1023:0] value); /*verilator no_inline_task*/
  net_job_slot = slot;
  net_job_shift_back = 1'b0;
  net_job_value = value;
  net_run_job(NET_JOB_SEGMENT);
endtask

task automatic seg_read(input int slot, output logic [1023:0] value); /*verilator no_inline_task*/
  net_job_slot = slot;
  net_job_shift_back = 1'b1;
  net_run_job(NET_JOB_SEGMENT);
  value = net_job_result;
endtask

// Writes every open segment at once and returns what each captured.
task automatic net_rw_all(input seg_array_t wvalues, output seg_array_t rvalues); /*verilator no_inline_task*/
  net_job_wvalues = wvalues;
  net_job_open = net_sib_open;
  net_run_job(NET_JOB_SCAN);
  rvalues = net_job_rvalues;
endtask

// REPAIR PORTS
// Checks every memory's repair ports against a repair-chain value.
function automatic void chain_check_ports(logic [1023:0] chain); /*verilator no_inline_task*/
  int offset;
  int rows;
  int ios;
  logic [1:0] row_en;
  logic [1:0] io_en;
  logic [1:0][ROW_W-1:0] row;
  logic [1:0][IO_W-1:0] io;
  for (int m = 0; m < NUM_MEMS; m++) begin
    offset = spec_shadow_offset(m);
    rows = spec_row_bits(m);
    ios = spec_io_bits(m);
    row = '0;
    io = '0;
    row_en = {chain[offset+1], chain[offset]};
    io_en = {chain[offset+3], chain[offset+2]};
    for (int s = 0; s < 2; s++) begin
      for (int b = 0; b < rows; b++) row[s][b] = chain[offset+4+s*rows+b];
      for (int b = 0; b < ios; b++) io[s][b] = chain[offset+4+2*rows+s*ios+b];
    end
    if (o_mem_row_en[m] !== row_en || o_mem_row[m] !== row || o_mem_io_en[m] !== io_en ||
        o_mem_io[m] !== io) begin
      tb_error($sformatf(
               "memory %0d repair ports row_en %b row %h io_en %b io %h, expected %b %h %b %h",
               m,
               o_mem_row_en[m],
               o_mem_row[m],
               o_mem_io_en[m],
               o_mem_io[m],
               row_en,
               row,
               io_en,
               io
               ));
    end
  end
endfunction
