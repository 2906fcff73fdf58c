// Shared widths, types and memory tables of the Shikoku-PSN block.
package shk_pkg;

  // TOP-LEVEL SIZES
  localparam int unsigned NUM_NODES = 8;
  localparam int unsigned NUM_CTRLS = 3;
  localparam int unsigned MEMS_PER_CTRL = 8;
  localparam int unsigned NUM_MEMS = NUM_CTRLS * MEMS_PER_CTRL;
  localparam int unsigned CHANNELS = 16;
  localparam int unsigned BUS_WIDTH = 16;

  // MEMORY PORT WIDTHS (largest memory of any table)
  localparam int unsigned MEM_ADDR_W = 14;
  localparam int unsigned MEM_DATA_W = 64;
  localparam int unsigned ROW_W = 11;
  localparam int unsigned IO_W = 6;
  localparam int unsigned COL_W = 3;
  localparam int unsigned SLOT_W = 3;

  // OTP
  localparam int unsigned OTP_WORDS = 32;
  localparam int unsigned OTP_ADDR_W = 5;
  localparam int unsigned OTP_DATA_W = 32;
  localparam int unsigned FUSE_BITS = OTP_WORDS * OTP_DATA_W;

  // AXI AND APB
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 32;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // TAP
  localparam int unsigned IR_W = 4;
  localparam logic [IR_W-1:0] IR_IDCODE = 4'b0001;
  localparam logic [IR_W-1:0] IR_SETUP = 4'b1000;
  localparam logic [IR_W-1:0] IR_PINBUS = 4'b1001;
  localparam logic [IR_W-1:0] IR_AUTH = 4'b1010;
  localparam logic [IR_W-1:0] IR_BYPASS = 4'b1111;
  localparam logic [IR_W-1:0] IR_CAPTURE = 4'b0101;
  localparam logic [31:0] IDCODE_DEFAULT = 32'h1535_0001;

  // NODE
  localparam int unsigned NODE_LATENCY = 5;
  localparam int unsigned OFFSET_W = 8;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned WINDOW_W = 8;
  localparam int unsigned LATENCY_W = 8;

  // BUS SEGMENTS
  localparam int unsigned SEGMENT_NODES = NUM_NODES / 2;  // nodes of each segment

  // CONTROL WORDS
  localparam logic [11:0] CTRL_SYNC = 12'hA5C;
  localparam logic [1:0] OP_START = 2'b01;
  localparam logic [1:0] OP_CAPTURE = 2'b10;
  localparam logic [1:0] OP_END = 2'b11;

  // LOGIC BIST
  // PRPG and MISRs step as left-shifting Galois registers on x^32 + x^22 + x^2 + x + 1.
  localparam int unsigned PRPG_W = 32;
  localparam int unsigned MISR_W = 32;
  localparam logic [PRPG_W-1:0] PRPG_POLY = 32'h0040_0007;
  localparam logic [MISR_W-1:0] MISR_POLY = 32'h0040_0007;
  localparam int unsigned PHASE_TAP_1 = 7;  // channel i is p[i] ^ p[i + 7] ^ p[i + 16]
  localparam int unsigned PHASE_TAP_2 = 16;
  localparam int unsigned LBIST_LOADS_W = 17;  // loads 0 to N + 1, N up to 65,536

  typedef struct packed {
    logic [NUM_NODES-1:0] cores;
    logic [WINDOW_W-1:0] window;
    logic [15:0] patterns;  // N - 1
    logic [15:0] length;  // L - 1
    logic [PRPG_W-1:0] seed;
  } lbist_cfg_t;

  typedef struct packed {
    logic [LBIST_LOADS_W-1:0] loads;
    logic [NUM_NODES-1:0] overrun;
    logic refused;
    logic done;
    logic busy;
  } lbist_status_t;

  // TEST-ACCESS LOCK
  localparam int unsigned AUTH_KEY_W = 128;
  localparam int unsigned AUTH_BLOCK_W = 64;
  localparam int unsigned AUTH_ROUNDS = 31;
  localparam int unsigned AUTH_CMD_W = 3;
  localparam int unsigned AUTH_DR_W = AUTH_CMD_W + 1 + 2 + 2 + AUTH_BLOCK_W;

  typedef enum logic [AUTH_CMD_W-1:0] {
    AUTH_NONE = 3'd0,
    AUTH_CHALLENGE = 3'd1,
    AUTH_IDENTITY = 3'd2,
    AUTH_VERIFY = 3'd3,
    AUTH_RELOCK = 3'd4
  } auth_cmd_e;

  typedef enum logic [1:0] {
    LOCK_OPEN = 2'd0,
    LOCK_LOCKED = 2'd1,
    LOCK_OUT = 2'd2
  } lock_state_e;

  typedef struct packed {
    logic ready;
    logic [1:0] failures;
    lock_state_e state;
  } auth_status_t;

  // MARCH MICROCODE
  localparam int unsigned NUM_ELEMENTS = 16;
  localparam int unsigned OPS_PER_ELEMENT = 6;
  localparam int unsigned ELEMENT_W = 16;
  localparam int unsigned GROUP_W = 3;

  typedef enum logic [1:0] {
    BG_SOLID = 2'd0,
    BG_CHECKER = 2'd1,
    BG_ROW_STRIPE = 2'd2,
    BG_COL_STRIPE = 2'd3
  } background_e;

  typedef struct packed {
    logic [1:0] op5;  // {polarity, write}
    logic [1:0] op4;
    logic [1:0] op3;
    logic [1:0] op2;
    logic [1:0] op1;
    logic [1:0] op0;
    logic [2:0] count;  // operations, 1 to 6, or 0 for a pause
    logic down;
  } element_t;

  // An element with count 0 is a pause of (16 + mantissa) << (min(exponent, 18) + 2) cycles.
  localparam int unsigned PAUSE_MANTISSA_W = 4;
  localparam int unsigned PAUSE_EXPONENT_W = 5;
  localparam int unsigned PAUSE_EXPONENT_MAX = 18;

  typedef struct packed {
    logic [2:0] unused;
    logic [PAUSE_EXPONENT_W-1:0] exponent;
    logic [PAUSE_MANTISSA_W-1:0] mantissa;
    logic [2:0] count;  // 0
    logic down;  // ignored
  } pause_element_t;

  localparam logic [NUM_ELEMENTS*ELEMENT_W-1:0] MARCH_C_MINUS = {
    {10{ELEMENT_W'(0)}},
    ELEMENT_W'({10'b00_00_00_00_00_00, 3'd1, 1'b0}),  // e5 any(r0)
    ELEMENT_W'({8'b0, 2'b01, 2'b10, 3'd2, 1'b1}),  // e4 down(r1,w0)
    ELEMENT_W'({8'b0, 2'b11, 2'b00, 3'd2, 1'b1}),  // e3 down(r0,w1)
    ELEMENT_W'({8'b0, 2'b01, 2'b10, 3'd2, 1'b0}),  // e2 up(r1,w0)
    ELEMENT_W'({8'b0, 2'b11, 2'b00, 3'd2, 1'b0}),  // e1 up(r0,w1)
    ELEMENT_W'({10'b00_00_00_00_00_01, 3'd1, 1'b0})  // e0 any(w0)
  };
  localparam logic [3:0] MARCH_C_MINUS_LAST = 4'd5;

  // FAIL-BITMAP UPLOAD
  localparam int unsigned FBM_COUNT_W = 16;
  localparam int unsigned FBM_ENTRY_W = 128;
  localparam int unsigned FBM_PIN_WORDS = FBM_ENTRY_W / BUS_WIDTH;
  localparam int unsigned FBM_SYNC_W = 12;
  localparam logic [FBM_SYNC_W-1:0] FBM_SYNC = 12'h5A3;
  localparam int unsigned FBM_CTRL_W = 2;
  localparam int unsigned FBM_ELEMENT_W = $clog2(NUM_ELEMENTS);
  localparam int unsigned FBM_OP_W = $clog2(OPS_PER_ELEMENT);
  localparam int unsigned FBM_ZERO_W = FBM_ENTRY_W - MEM_DATA_W - COL_W - ROW_W - FBM_OP_W
      - FBM_ELEMENT_W - SLOT_W - FBM_CTRL_W - FBM_SYNC_W;

  // One entry per failing read of a diagnosed controller, the same on the pins and in memory.
  typedef struct packed {
    logic [MEM_DATA_W-1:0] bits;  // read data XOR expected data
    logic [FBM_ZERO_W-1:0] zero;
    logic [COL_W-1:0] column;
    logic [ROW_W-1:0] row;
    logic [FBM_OP_W-1:0] op_index;
    logic [FBM_ELEMENT_W-1:0] element;
    logic [SLOT_W-1:0] slot;
    logic [FBM_CTRL_W-1:0] ctrl;
    logic [FBM_SYNC_W-1:0] sync;
  } fbm_entry_t;

  // Where a read sits in the algorithm, kept by the controller while the read is in flight
  typedef struct packed {
    logic [COL_W-1:0] column;
    logic [FBM_OP_W-1:0] op_index;
    logic [FBM_ELEMENT_W-1:0] element;
  } fbm_tag_t;

  typedef struct packed {
    logic [FBM_COUNT_W-1:0] limit;  // 0 = no limit
    logic target;  // 1 = memory
    logic [NUM_CTRLS-1:0] diagnose;
  } fbm_cfg_t;

  typedef struct packed {
    logic [FBM_COUNT_W-1:0] dropped;
    logic [FBM_COUNT_W-1:0] uploaded;
    logic empty;
  } fbm_status_t;

  // POWER-BUDGETED SCHEDULER
  localparam int unsigned WEIGHT_W = 4;
  localparam int unsigned BUDGET_W = 9;
  localparam int unsigned NUM_REQUESTERS = 4;  // controllers 0 to 2, then the logic BIST
  localparam int unsigned REQ_LBIST = 3;
  localparam int unsigned SCHED_MEMBERS = 8;  // collars of a controller, or cores
  localparam int unsigned RUN_WEIGHT_W = 7;  // a group or a run weighs 0 to 120

  // A controller checks its eight group numbers in as many cycles before its first request, and
  // the logic BIST waits as long, so that starts made by one Update-DR request in one cycle.
  localparam int unsigned SCHED_CHECK_CYCLES = 1 << GROUP_W;

  typedef struct packed {
    logic enable;
    logic [BUDGET_W-1:0] budget;
    logic [NUM_NODES-1:0][WEIGHT_W-1:0] core_weight;
    logic [NUM_MEMS-1:0][WEIGHT_W-1:0] collar_weight;
  } sched_cfg_t;

  typedef struct packed {
    logic [NUM_REQUESTERS-1:0] refused;
    logic [NUM_REQUESTERS-1:0] running;
    logic [NUM_REQUESTERS-1:0] waiting;
    logic [BUDGET_W-1:0] total;
    logic cancel;  // command
  } sched_status_t;

  // SETUP NETWORK
  typedef struct packed {
    logic capture;
    logic shift;
    logic update;
    logic tdi;
  } scan_strobe_t;

  typedef struct packed {
    logic capture;
    logic shift;
    logic update;
  } scan_ctl_t;

  localparam int unsigned SEG_GLOBAL = 0;
  localparam int unsigned SEG_NODE_BASE = 1;
  localparam int unsigned SEG_CTRL_BASE = SEG_NODE_BASE + 2 * NUM_NODES;
  localparam int unsigned SEGS_PER_CTRL = 4 + 2 * MEMS_PER_CTRL;
  localparam int unsigned SEG_LOADER_CFG = SEG_CTRL_BASE + NUM_CTRLS * SEGS_PER_CTRL;
  localparam int unsigned SEG_LOADER_STATUS = SEG_LOADER_CFG + 1;
  localparam int unsigned SEG_CHAIN = SEG_LOADER_CFG + 2;
  localparam int unsigned SEG_LBIST_CFG = SEG_CHAIN + 1;
  localparam int unsigned SEG_LBIST_STATUS = SEG_CHAIN + 2;
  localparam int unsigned SEG_LBIST_SIG = SEG_CHAIN + 3;
  localparam int unsigned SEG_FBM_CFG = SEG_LBIST_SIG + 1;
  localparam int unsigned SEG_FBM_STATUS = SEG_LBIST_SIG + 2;
  localparam int unsigned SEG_SCHED_CFG = SEG_LBIST_SIG + 3;
  localparam int unsigned SEG_SCHED_STATUS = SEG_LBIST_SIG + 4;
  localparam int unsigned SEG_BUS_CFG = SEG_LBIST_SIG + 5;
  localparam int unsigned NUM_SEGS = SEG_BUS_CFG + 1;

  function automatic int unsigned seg_node_cfg(input int unsigned node);
    return SEG_NODE_BASE + 2 * node;
  endfunction

  function automatic int unsigned seg_node_status(input int unsigned node);
    return SEG_NODE_BASE + 2 * node + 1;
  endfunction

  function automatic int unsigned seg_ctrl(input int unsigned ctrl, input int unsigned offset);
    return SEG_CTRL_BASE + SEGS_PER_CTRL * ctrl + offset;
  endfunction

  // offsets within a controller's group of segments
  localparam int unsigned CTRL_CFG = 0;
  localparam int unsigned CTRL_STATUS = 1;
  localparam int unsigned BIRA_CFG = 2;
  localparam int unsigned BIRA_STATUS = 3;
  localparam int unsigned COL_CFG = 4;  // collar j at COL_CFG + 2j
  localparam int unsigned COL_STATUS = 5;  // collar j at COL_STATUS + 2j

  // segment lengths
  localparam int unsigned GLOBAL_SEG_W = 4 + 4 + 16 + LATENCY_W + 3;
  localparam int unsigned NODE_CFG_W = 1 + 1 + 4 + OFFSET_W + OFFSET_W + 16 + WINDOW_W;
  localparam int unsigned NODE_STATUS_W = 1 + 1 + 1 + 1 + COUNT_W + COUNT_W + 1;
  localparam int unsigned CTRL_CFG_W = NUM_ELEMENTS * ELEMENT_W + 4 + 2 + 1 + MEM_ADDR_W;
  localparam int unsigned CTRL_STATUS_W = 1 + 1 + 1 + MEMS_PER_CTRL + GROUP_W + 1 + 1;
  localparam int unsigned BIRA_CFG_W = 1 + SLOT_W;
  localparam int unsigned RECORD_W = SLOT_W + ROW_W + IO_W + IO_W + 1;
  localparam int unsigned REPAIR_W = 4 + 2 * ROW_W + 2 * IO_W;
  localparam int unsigned BIRA_STATUS_W = 1 + 1 + 4 + RECORD_W + 3 * MEMS_PER_CTRL + 1 + REPAIR_W;
  localparam int unsigned COL_CFG_W = 1 + GROUP_W + 1;
  localparam int unsigned COL_STATUS_W = 2;
  localparam int unsigned LOADER_CFG_W = 1;
  localparam int unsigned LOADER_STATUS_W = 11 + 11 + NUM_MEMS;
  localparam int unsigned LBIST_CFG_W = PRPG_W + 16 + 16 + WINDOW_W + NUM_NODES;
  localparam int unsigned LBIST_STATUS_W = 1 + 1 + 1 + 1 + NUM_NODES + LBIST_LOADS_W;
  localparam int unsigned LBIST_SIG_W = NUM_NODES * MISR_W;
  localparam int unsigned FBM_CFG_W = NUM_CTRLS + 1 + FBM_COUNT_W;
  localparam int unsigned FBM_STATUS_W = 1 + 2 * FBM_COUNT_W;
  localparam int unsigned SCHED_CFG_W = (NUM_MEMS + NUM_NODES) * WEIGHT_W + BUDGET_W + 1;
  localparam int unsigned SCHED_STATUS_W = 1 + BUDGET_W + 3 * NUM_REQUESTERS;
  localparam int unsigned BUS_CFG_W = 1 + 4 + 4 + 16 + LATENCY_W;

  // TEST BUS
  typedef struct packed {
    logic valid;
    logic [BUS_WIDTH-1:0] data;
  } bus_word_t;

  typedef struct packed {
    logic [3:0] words;  // W - 1
    logic [3:0] mask_words;  // Wm - 1
    logic [15:0] slices;  // P - 1
  } geometry_t;

  // MEMORY TEST
  typedef struct packed {
    logic busy;  // controller running, enabled collars are under test
    logic valid;  // an operation this cycle
    logic write;
    logic polarity;  // 1 = inverted background
    logic [GROUP_W-1:0] group;
    logic [1:0] background;
    logic [MEM_ADDR_W-1:0] addr;  // {row, column}, column in the low bits
  } mem_op_t;

  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [IO_W-1:0] first_io;
    logic [IO_W-1:0] last_io;
    logic more;  // more than two failing I/Os
  } fault_t;

  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [MEM_DATA_W-1:0] bits;  // failing I/Os, 0 above the memory's width
  } fail_read_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    fault_t fault;
  } record_t;

  // REDUNDANCY ANALYSIS
  localparam int unsigned NUM_CANDIDATES = 6;

  typedef enum logic [1:0] {
    REPAIR_CLEAN = 2'd0,
    REPAIR_REPAIRED = 2'd1,
    REPAIR_UNREPAIRABLE = 2'd2,
    REPAIR_UNTESTED = 2'd3
  } repair_status_e;

  // repair value format, the shadow register at the largest widths
  typedef struct packed {
    logic [1:0][IO_W-1:0] io;
    logic [1:0][ROW_W-1:0] row;
    logic [1:0] io_en;
    logic [1:0] row_en;
  } repair_t;

  // FUSE MANAGER
  localparam int unsigned FUSE_POS_W = 11;
  localparam int unsigned PROGRAM_ERROR_W = 3;

  typedef enum logic [PROGRAM_ERROR_W-1:0] {
    PROG_OK = 3'd0,
    PROG_LOAD_ERROR = 3'd1,
    PROG_FUSE_FULL = 3'd2,
    PROG_MISMATCH = 3'd3,
    PROG_DISABLED = 3'd4,
    PROG_BUSY = 3'd5
  } program_error_e;

  typedef struct packed {
    logic [FUSE_POS_W-1:0] fuse_used;
    logic [PROGRAM_ERROR_W-1:0] program_error;
    logic program_done;
    logic program_busy;
    logic apply_busy;
    logic load_error;
    logic load_done;
    logic load_busy;
  } fuse_status_t;

  // IN-SYSTEM SEQUENCER
  localparam int unsigned IST_ERROR_W = 8;

  typedef enum logic [IST_ERROR_W-1:0] {
    IST_OK = 8'd0,
    IST_READ_ERROR = 8'd1,
    IST_WRITE_ERROR = 8'd2,
    IST_UNKNOWN_COMMAND = 8'd3,
    IST_TIMEOUT = 8'd4,
    IST_PREEMPTED = 8'd5,
    IST_REFUSED = 8'd6
  } ist_error_e;

  localparam int unsigned FBM_BASE_LSB = 4;  // diagnosis buffer entries are 16-byte aligned

  // MEMORY TABLE
  typedef struct packed {
    logic [3:0] row_bits;
    logic [1:0] col_bits;
    logic [6:0] width;
    logic [1:0] max_read_latency;
  } mem_cfg_t;

  typedef mem_cfg_t [NUM_MEMS-1:0] mem_table_t;

  function automatic mem_table_t default_mem_table();
    mem_table_t table_out;
    for (int m = 0; m < NUM_MEMS; m++) begin
      case (m / MEMS_PER_CTRL)
        0: table_out[m] = '{row_bits: 4'd11, col_bits: 2'd3, width: 7'd64, max_read_latency: 2'd1};
        1: table_out[m] = '{row_bits: 4'd10, col_bits: 2'd2, width: 7'd64, max_read_latency: 2'd1};
        default: table_out[m] = '{row_bits: 4'd8, col_bits: 2'd2, width: 7'd32, max_read_latency: 2'd1};
      endcase
    end
    return table_out;
  endfunction

  // Small memories for fast tests, with mixed depths and latency-2 collars.
  function automatic mem_table_t small_mem_table();
    mem_table_t table_out;
    for (int m = 0; m < NUM_MEMS; m++) begin
      case (m)
        0, 1, 2, 3: table_out[m] = '{row_bits: 4'd4, col_bits: 2'd2, width: 7'd16, max_read_latency: 2'd1};
        4, 5: table_out[m] = '{row_bits: 4'd3, col_bits: 2'd2, width: 7'd16, max_read_latency: 2'd2};
        6, 7: table_out[m] = '{row_bits: 4'd5, col_bits: 2'd2, width: 7'd8, max_read_latency: 2'd2};
        8, 9, 10, 11: table_out[m] = '{row_bits: 4'd4, col_bits: 2'd1, width: 7'd8, max_read_latency: 2'd1};
        12, 13, 14, 15: table_out[m] = '{row_bits: 4'd4, col_bits: 2'd1, width: 7'd8, max_read_latency: 2'd2};
        default: table_out[m] = '{row_bits: 4'd3, col_bits: 2'd2, width: 7'd32, max_read_latency: 2'd1};
      endcase
    end
    return table_out;
  endfunction

  localparam mem_table_t MEM_TABLE_DEFAULT = default_mem_table();
  localparam mem_table_t MEM_TABLE_SMALL = small_mem_table();

  function automatic int unsigned io_bits(input mem_cfg_t cfg);
    return $clog2(int'(cfg.width));
  endfunction

  function automatic int unsigned shadow_width(input mem_cfg_t cfg);
    return 4 + 2 * int'(cfg.row_bits) + 2 * io_bits(cfg);
  endfunction

  // Fuse bits of the enabled row and I/O fields of a record for memory index
  localparam int unsigned FIELD_BITS_W = 6;

  function automatic logic [FIELD_BITS_W-1:0] field_bits(input mem_table_t table_in,
                                                         input logic [4:0] index,
                                                         input logic [3:0] enables);
    logic [FIELD_BITS_W-1:0] rows;
    logic [FIELD_BITS_W-1:0] ios;
    rows = '0;
    ios = '0;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (index == 5'(m)) begin
        rows = FIELD_BITS_W'(table_in[m].row_bits);
        ios = FIELD_BITS_W'(io_bits(table_in[m]));
      end
    end
    return (enables[0] ? rows : '0) + (enables[1] ? rows : '0) + (enables[2] ? ios : '0) +
        (enables[3] ? ios : '0);
  endfunction

  function automatic int unsigned chain_length(input mem_table_t table_in);
    int unsigned total = 0;
    for (int m = 0; m < NUM_MEMS; m++) total += shadow_width(table_in[m]);
    return total;
  endfunction

endpackage
