// Behavioural SRAM macro with spare rows, spare I/Os, injectable faults and an access log.
module shk_mem_model #(
    parameter int ROW_BITS = 4,
    parameter int COL_BITS = 2,
    parameter int WIDTH = 16
) (
    input logic clk,
    input logic ce,
    input logic we,
    input logic [13:0] addr,
    input logic [63:0] wdata,
    output logic [63:0] rdata,
    input logic [1:0] row_en,
    input logic [1:0][10:0] row,
    input logic [1:0] io_en,
    input logic [1:0][5:0] io
);

  localparam int ROWS = 1 << ROW_BITS;
  localparam int MUX = 1 << COL_BITS;
  localparam int IOS = WIDTH + 2;  // two spare I/Os above the data I/Os
  localparam int PHYSICAL_ROWS = ROWS + 2;  // two spare rows above the main rows
  localparam int ADDR_BITS = ROW_BITS + COL_BITS;
  localparam int IO_BITS = $clog2(WIDTH);

  // FAULT KINDS (same codes as the March simulator)
  localparam int FAULT_STUCK = 0;
  localparam int FAULT_NO_RISE = 1;
  localparam int FAULT_NO_FALL = 2;
  localparam int FAULT_COUPLE_RISE = 3;
  localparam int FAULT_COUPLE_FALL = 4;
  localparam int FAULT_IO = 5;
  localparam int FAULT_RETENTION = 6;
  localparam longint LONG_AGO = -(longint'(1) <<< 50);

  typedef struct {
    int kind;
    int row;
    int column;
    int value;
    int aggressor_row;
    int aggressor_column;
    longint limit;  // retention: cycles the cell holds value
    longint written;  // retention: cycle of the cell's last write
  } fault_t;

  typedef struct {
    longint cycle;
    bit write;
    logic [13:0] addr;
    logic [63:0] wdata;
  } access_t;

  bit [IOS-1:0] cells[PHYSICAL_ROWS][MUX];
  fault_t faults[$];
  access_t accesses[$];
  int latency = 1;
  bit fill_unused = 1'b0;  // drive ones on read data bits above WIDTH
  int error_count = 0;
  longint cycle = 0;

  // The macro cycle copies the repair ports here for the functions it calls. Verilator builds
  // them out of line and orders the process only by what the process itself reads.
  logic [1:0] spare_row_en = '0;
  logic [1:0][10:0] spare_row = '0;
  logic [1:0] spare_io_en = '0;
  logic [1:0][5:0] spare_io = '0;

  logic stage_valid = 1'b0;
  logic [63:0] stage_data = '0;

  initial rdata = '0;

  // CONTROL
  task automatic set_latency(input int value);  /*verilator no_inline_task*/
    latency = value;
  endtask

  task automatic set_fill_unused(input bit value);  /*verilator no_inline_task*/
    fill_unused = value;
  endtask

  task automatic clear();  /*verilator no_inline_task*/
    /*verilator unroll_disable*/
    foreach (cells[r, k]) cells[r][k] = '0;
    faults.delete();
    accesses.delete();
  endtask

  task automatic clear_log();  /*verilator no_inline_task*/
    accesses.delete();
  endtask

  task automatic add_fault(input int kind, input int fault_row, input int column, input int value,
                           input int aggressor_row, input int aggressor_column);
    /*verilator no_inline_task*/
    fault_t fault;
    fault.kind = kind;
    fault.row = fault_row;
    fault.column = column;
    fault.value = value;
    fault.aggressor_row = aggressor_row;
    fault.aggressor_column = aggressor_column;
    fault.limit = 0;
    fault.written = LONG_AGO;
    faults.push_back(fault);
  endtask

  // A cell that holds value for more than limit cycles after its last write
  // reads, and keeps, the opposite value.
  task automatic add_retention(input int fault_row, input int column, input int value,
                               input longint limit);  /*verilator no_inline_task*/
    fault_t fault;
    fault.kind = FAULT_RETENTION;
    fault.row = fault_row;
    fault.column = column;
    fault.value = value;
    fault.aggressor_row = 0;
    fault.aggressor_column = 0;
    fault.limit = limit;
    fault.written = LONG_AGO;
    faults.push_back(fault);
  endtask

  task automatic clear_faults();  /*verilator no_inline_task*/
    faults.delete();
  endtask

  task automatic get_log_size(output int size);  /*verilator no_inline_task*/
    size = accesses.size();
  endtask

  task automatic get_errors(output int errors);  /*verilator no_inline_task*/
    errors = error_count;
  endtask

  task automatic get_access(input int index, output longint access_cycle, output bit write,
                            output logic [13:0] access_addr, output logic [63:0] access_wdata);
    /*verilator no_inline_task*/
    access_cycle = accesses[index].cycle;
    write = accesses[index].write;
    access_addr = accesses[index].addr;
    access_wdata = accesses[index].wdata;
  endtask

  function automatic longint access_cycle(input int index);  /*verilator no_inline_task*/
    return accesses[index].cycle;
  endfunction

  function automatic int log_length();  /*verilator no_inline_task*/
    return accesses.size();
  endfunction

  // REPAIR MAPPING
  function automatic int physical_row(input int logical_row);  /*verilator no_inline_task*/
    if (spare_row_en[0] && int'(spare_row[0]) == logical_row) return ROWS;
    if (spare_row_en[1] && int'(spare_row[1]) == logical_row) return ROWS + 1;
    return logical_row;
  endfunction

  function automatic int physical_io(input int bit_index);  /*verilator no_inline_task*/
    if (spare_io_en[0] && int'(spare_io[0]) == bit_index) return WIDTH;
    if (spare_io_en[1] && int'(spare_io[1]) == bit_index) return WIDTH + 1;
    return bit_index;
  endfunction

  // RETENTION
  function automatic void retention_settle(input int cell_row, input int cell_io,
                                           input int column);  /*verilator no_inline_task*/
    int physical_column = cell_io * MUX + column;
    foreach (faults[f]) begin
      if (faults[f].kind == FAULT_RETENTION && faults[f].row == cell_row &&
          faults[f].column == physical_column &&
          cells[cell_row][column][cell_io] == faults[f].value[0] &&
          cycle - faults[f].written > faults[f].limit)
        cells[cell_row][column][cell_io] = !faults[f].value[0];
    end
  endfunction

  function automatic void retention_written(input int cell_row, input int cell_io,
                                            input int column);  /*verilator no_inline_task*/
    int physical_column = cell_io * MUX + column;
    foreach (faults[f]) begin
      if (faults[f].kind == FAULT_RETENTION && faults[f].row == cell_row &&
          faults[f].column == physical_column)
        faults[f].written = cycle;
    end
  endfunction

  // CELL ACCESS
  function automatic bit stored_bit(input int cell_row, input int physical_column);
    /*verilator no_inline_task*/
    return cells[cell_row][physical_column%MUX][physical_column/MUX];
  endfunction

  function automatic bit cell_read(input int cell_row, input int cell_io, input int column);
    /*verilator no_inline_task*/
    bit value;
    int physical_column = cell_io * MUX + column;
    retention_settle(cell_row, cell_io, column);
    value = cells[cell_row][column][cell_io];
    foreach (faults[f])
    if (faults[f].kind == FAULT_STUCK && faults[f].row == cell_row &&
          faults[f].column == physical_column)
      value = faults[f].value[0];
    foreach (faults[f])
    if (faults[f].kind == FAULT_IO && faults[f].column == cell_io) value = faults[f].value[0];
    return value;
  endfunction

  function automatic void cell_write(input int cell_row, input int cell_io, input int column,
                                     input bit value);  /*verilator no_inline_task*/
    bit old_value = cells[cell_row][column][cell_io];
    int physical_column = cell_io * MUX + column;
    foreach (faults[f]) begin
      if (faults[f].row == cell_row && faults[f].column == physical_column) begin
        if (faults[f].kind == FAULT_NO_RISE && !old_value && value) value = 1'b0;
        if (faults[f].kind == FAULT_NO_FALL && old_value && !value) value = 1'b1;
        if (faults[f].kind == FAULT_STUCK) value = faults[f].value[0];
      end
    end
    cells[cell_row][column][cell_io] = value;
    retention_written(cell_row, cell_io, column);
  endfunction

  // WORD ACCESS
  function automatic logic [63:0] read_word(input int address);  /*verilator no_inline_task*/
    int cell_row = physical_row(address >> COL_BITS);
    int column = address % MUX;
    logic [63:0] data = fill_unused ? '1 : '0;
    /*verilator unroll_disable*/
    for (int b = 0; b < WIDTH; b++) data[b] = cell_read(cell_row, physical_io(b), column);
    return data;
  endfunction

  function automatic void write_word(input int address, input logic [63:0] data);
    /*verilator no_inline_task*/
    int cell_row = physical_row(address >> COL_BITS);
    int column = address % MUX;
    bit aggressor_before[$];

    foreach (faults[f])
    aggressor_before.push_back(stored_bit(faults[f].aggressor_row, faults[f].aggressor_column));

    /*verilator unroll_disable*/
    for (int b = 0; b < WIDTH; b++) cell_write(cell_row, physical_io(b), column, data[b]);

    // Couplings act once the whole word is stored
    foreach (faults[f]) begin
      bit aggressor_after;
      bit triggered;
      int victim_column;
      if (faults[f].kind != FAULT_COUPLE_RISE && faults[f].kind != FAULT_COUPLE_FALL) continue;
      aggressor_after = stored_bit(faults[f].aggressor_row, faults[f].aggressor_column);
      triggered = faults[f].kind == FAULT_COUPLE_RISE ? (!aggressor_before[f] && aggressor_after)
                                                      : (aggressor_before[f] && !aggressor_after);
      if (!triggered) continue;
      victim_column = faults[f].column;
      if (faults[f].value == 2) cells[faults[f].row][victim_column%MUX][victim_column/MUX] ^= 1'b1;
      else cells[faults[f].row][victim_column%MUX][victim_column/MUX] = faults[f].value[0];
    end
  endfunction

  // UNUSED PORT BITS
  function automatic void check_unused(input bit write);
    if (ADDR_BITS < 14 && (addr >> ADDR_BITS) != 0) begin
      error_count++;
      $error("%m: address %h has bits set above bit %0d", addr, ADDR_BITS - 1);
    end
    if (write && WIDTH < 64 && (wdata >> WIDTH) != 0) begin
      error_count++;
      $error("%m: write data %h has bits set above bit %0d", wdata, WIDTH - 1);
    end
    for (int s = 0; s < 2; s++) begin
      if ((row[s] >> ROW_BITS) != 0 || (io[s] >> IO_BITS) != 0) begin
        error_count++;
        $error("%m: repair port %0d names row %0d, I/O %0d outside the macro", s, row[s], io[s]);
      end
    end
  endfunction

  // MACRO CYCLE
  always @(posedge clk) begin
    access_t access;
    cycle++;
    spare_row_en = row_en;
    spare_row = row;
    spare_io_en = io_en;
    spare_io = io;
    if (latency == 2 && stage_valid) rdata <= stage_data;
    stage_valid <= 1'b0;
    // The block's reset is synchronous, so its outputs are unknown until the first edge.
    if ($isunknown(ce)) begin
      if (cycle > 1) begin
        error_count++;
        $error("%m: access enable is unknown");
      end
    end else if (ce) begin
      if ($isunknown(we) || $isunknown(addr) || (we && $isunknown(wdata[WIDTH-1:0]))) begin
        error_count++;
        $error("%m: unknown write enable, address or data");
      end else begin
        check_unused(we);
        access.cycle = cycle;
        access.write = we;
        access.addr  = addr;
        access.wdata = we ? wdata : '0;
        accesses.push_back(access);
        if (we) begin
          write_word(int'(addr) % (1 << ADDR_BITS), wdata);
        end else if (latency == 2) begin
          stage_valid <= 1'b1;
          stage_data  <= read_word(int'(addr) % (1 << ADDR_BITS));
        end else begin
          rdata <= read_word(int'(addr) % (1 << ADDR_BITS));
        end
      end
    end
  end

endmodule
