// Element, operation and column of the reads in flight in a controller's collars.
module shk_mbc_tag
  import shk_pkg::*;
#(
  parameter int unsigned CTRL = 0,
  parameter mem_table_t MEM_TABLE = MEM_TABLE_DEFAULT
) (
  input  logic clk,
  input  logic i_rst_n,
  input  logic i_issue_read,  // the read on the bus reaches the macros
  input  fbm_tag_t i_bus_tag,
  input  logic [MEMS_PER_CTRL-1:0] i_col_latency2,
  input  logic [MEMS_PER_CTRL-1:0] i_rec_valid,
  input  logic [MEMS_PER_CTRL-1:0] i_rec_take,
  output fbm_tag_t [MEMS_PER_CTRL-1:0] o_rec_tag
);

  localparam int unsigned FIRST = CTRL * MEMS_PER_CTRL;

  // The inside tag belongs to the last read issued, which a latency-1 compare sees, also while a
  // hold keeps it. The compare tag belongs to the read that a latency-2 compare sees.
  fbm_tag_t inside_tag_r;
  // verilator lint_off UNUSEDSIGNAL
  fbm_tag_t compare_tag_r;  // read only for collars built for latency 2
  // verilator lint_on UNUSEDSIGNAL
  logic inside_r;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      inside_r <= 1'b0;
    end else begin
      inside_r <= i_issue_read;
    end
  end

  always_ff @(posedge clk) begin
    if (i_issue_read) begin
      inside_tag_r <= i_bus_tag;
    end
    if (inside_r) begin
      compare_tag_r <= inside_tag_r;
    end
  end

  // RECORD REGISTERS
  // Every collar keeps its record in a register, so its tag is copied in every cycle in which
  // that register may load and holds while it waits for the take.
  for (genvar j = 0; j < MEMS_PER_CTRL; j++) begin : g_tag
    fbm_tag_t compare_tag;
    fbm_tag_t record_tag_r;

    if (int'(MEM_TABLE[FIRST+j].max_read_latency) >= 2) begin : g_latency2
      assign compare_tag = i_col_latency2[j] ? compare_tag_r : inside_tag_r;
    end else begin : g_latency1
      logic unused_latency2;

      assign unused_latency2 = i_col_latency2[j];
      assign compare_tag = inside_tag_r;
    end

    always_ff @(posedge clk) begin
      if (!i_rec_valid[j] || i_rec_take[j]) begin
        record_tag_r <= compare_tag;
      end
    end

    assign o_rec_tag[j] = record_tag_r;
  end

  // ASSERTIONS
  a_take_valid : assert property (@(posedge clk) disable iff (!i_rst_n)
    (i_rec_take & ~i_rec_valid) == '0);

  for (genvar j = 0; j < MEMS_PER_CTRL; j++) begin : g_check
    a_tag_stable : assert property (@(posedge clk) disable iff (!i_rst_n)
      i_rst_n && i_rec_valid[j] && !i_rec_take[j] |=> $stable(o_rec_tag[j]));
  end

endmodule
