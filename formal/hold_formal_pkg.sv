// Collar set and expected read data shared by the hold and tag proof harnesses.
package hold_formal_pkg;
  import shk_pkg::*;

  // SIZES
  localparam int unsigned COLLARS = 3;
  localparam int unsigned QUEUE_DEPTH = 4;  // failing reads queued per collar
  localparam int unsigned QUEUE_W = 3;
  localparam int unsigned QUIET_CYCLES = 4;
  localparam int unsigned ROW_MAX_W = 2;
  localparam int unsigned DATA_MAX_W = 8;

  // COLLAR SET
  // Collar 0 is built for latency 1 and has no column mux. Collars 1 and 2 are built for
  // latency 2 and run at latency 1 or 2 as their configuration says.
  localparam mem_cfg_t [COLLARS-1:0] CFGS = '{
    '{row_bits: 4'd1, col_bits: 2'd0, width: 7'd8, max_read_latency: 2'd2},
    '{row_bits: 4'd1, col_bits: 2'd1, width: 7'd4, max_read_latency: 2'd2},
    '{row_bits: 4'd2, col_bits: 2'd0, width: 7'd4, max_read_latency: 2'd1}
  };
  localparam logic [COLLARS-1:0][SLOT_W-1:0] SLOTS = '{3'd7, 3'd1, 3'd0};

  // EXPECTED DATA
  // Bit b at row r and column k sits in physical column p = b * mux + k. Checkerboard is
  // (r + p) % 2, row stripe r % 2 and column stripe p % 2, inverted by the polarity.
  function automatic logic [DATA_MAX_W-1:0] expected_word(input mem_cfg_t cfg, input mem_op_t op);
    int unsigned mux;
    int unsigned column;
    int unsigned row;
    int unsigned physical;
    logic value;
    logic [DATA_MAX_W-1:0] word;

    mux = 1 << int'(cfg.col_bits);
    column = int'(op.addr) % mux;
    row = (int'(op.addr) / mux) % (1 << int'(cfg.row_bits));
    word = '0;
    for (int unsigned b = 0; b < DATA_MAX_W; b++) begin
      physical = b * mux + column;
      unique case (op.background)
        BG_CHECKER: value = 1'((row + physical) % 2);
        BG_ROW_STRIPE: value = 1'(row % 2);
        BG_COL_STRIPE: value = 1'(physical % 2);
        default: value = 1'b0;
      endcase
      if (b < int'(cfg.width)) word[b] = value ^ op.polarity;
    end
    return word;
  endfunction

  function automatic logic [DATA_MAX_W-1:0] width_mask(input mem_cfg_t cfg);
    logic [DATA_MAX_W-1:0] mask;
    for (int unsigned b = 0; b < DATA_MAX_W; b++) mask[b] = b < int'(cfg.width);
    return mask;
  endfunction

endpackage
