// Fail entries of every controller against the reads it hands to the fail-bitmap unit.
`timescale 1ns / 1ps

module fbm_check
  import shk_pkg::*;
(
  input logic clk,
  input logic i_rst_n,
  input fbm_cfg_t cfg,
  input logic cfg_written,
  input fbm_entry_t [NUM_CTRLS-1:0] i_entry,
  input logic [NUM_CTRLS-1:0] i_entry_valid,
  input logic [NUM_CTRLS-1:0] i_take,
  input logic [NUM_CTRLS-1:0] o_room,
  input logic [NUM_CTRLS-1:0] o_busy,
  input bus_word_t o_pin_word,
  input fbm_entry_t o_mem_entry,
  input logic o_mem_valid,
  input logic i_mem_ready,
  input logic o_empty
);

  localparam int unsigned ROOM_BOUND = 23;

  // LIMIT
  // The reads of diagnosed controllers below the limit become entries, the lower controller
  // numbers first within a cycle. The count restarts at each configuration write.
  int unsigned counted;
  logic [NUM_CTRLS-1:0] accepted;

  always_comb begin
    int unsigned given;
    given = 0;
    for (int c = 0; c < NUM_CTRLS; c++) begin
      accepted[c] = i_entry_valid[c] && cfg.diagnose[c] &&
          (cfg.limit == '0 || counted + given < int'(cfg.limit));
      given += int'(accepted[c]);
    end
  end

  // EXPECTED ENTRIES
  fbm_entry_t expect_q[NUM_CTRLS][$];
  int unsigned pin_index;
  int unsigned pin_owner;
  fbm_entry_t pin_entry;
  int unsigned room_low[NUM_CTRLS];

  function automatic fbm_entry_t with_header(input fbm_entry_t value, input int unsigned ctrl);
    /*verilator no_inline_task*/
    value.sync = FBM_SYNC;
    value.ctrl = FBM_CTRL_W'(ctrl);
    value.zero = '0;
    return value;
  endfunction

  always @(posedge clk) begin
    if (!i_rst_n) begin
      counted = 0;
      pin_index = 0;
      foreach (expect_q[c]) expect_q[c].delete();
      foreach (room_low[c]) room_low[c] = 0;
    end else begin
      // entries leaving in this cycle, checked against the oldest of their controller
      if (o_pin_word.valid) begin
        if (pin_index == 0) pin_owner = int'(o_pin_word.data[13:12]);
        pin_entry[BUS_WIDTH*pin_index+:BUS_WIDTH] = o_pin_word.data;
        if (pin_index == FBM_PIN_WORDS - 1) begin
          a_pin_entry_expected : assert (pin_owner < NUM_CTRLS && expect_q[pin_owner].size() != 0)
          else $error("fail entry %h on the pins with none expected", pin_entry);
          if (pin_owner < NUM_CTRLS && expect_q[pin_owner].size() != 0) begin
            a_pin_entry : assert (pin_entry == expect_q[pin_owner][0])
            else $error("fail entry %h on the pins, expected %h", pin_entry,
                        expect_q[pin_owner][0]);
            void'(expect_q[pin_owner].pop_front());
          end
          pin_index = 0;
        end else begin
          pin_index++;
        end
      end
      if (o_mem_valid && i_mem_ready) begin
        a_memory_entry_expected : assert (o_mem_entry.ctrl < NUM_CTRLS &&
                                          expect_q[o_mem_entry.ctrl].size() != 0)
        else $error("fail entry %h to the writer with none expected", o_mem_entry);
        if (o_mem_entry.ctrl < NUM_CTRLS && expect_q[o_mem_entry.ctrl].size() != 0) begin
          a_memory_entry : assert (o_mem_entry == expect_q[o_mem_entry.ctrl][0])
          else $error("fail entry %h to the writer, expected %h", o_mem_entry,
                      expect_q[o_mem_entry.ctrl][0]);
          void'(expect_q[o_mem_entry.ctrl].pop_front());
        end
      end

      // reads arriving in this cycle
      for (int c = 0; c < NUM_CTRLS; c++) begin
        if (accepted[c]) expect_q[c].push_back(with_header(i_entry[c], c));
      end
      if (cfg_written) begin
        counted = 0;
      end else begin
        counted += $countones(accepted);
      end

      // On the pins a room bit stays low at most the bound.
      for (int c = 0; c < NUM_CTRLS; c++) begin
        room_low[c] = o_room[c] ? 0 : room_low[c] + 1;
        if (!cfg.target && !o_mem_valid) begin
          a_room_bound : assert (room_low[c] <= ROOM_BOUND)
          else $error("controller %0d's room bit low for %0d cycles", c, room_low[c]);
        end
      end
    end
  end

  // A controller with an entry still to leave is busy, and the unit is empty only when no
  // entry waits.
  always @(negedge clk) begin
    if (i_rst_n) begin
      for (int c = 0; c < NUM_CTRLS; c++) begin
        if (expect_q[c].size() != 0) begin
          a_busy_with_entry : assert (o_busy[c])
          else $error("controller %0d not busy with %0d entries to leave", c, expect_q[c].size());
          a_not_empty : assert (!o_empty)
          else $error("empty with an entry of controller %0d to leave", c);
        end
      end
    end
  end

endmodule

bind shk_fbm fbm_check u_fbm_check (
  .clk(clk),
  .i_rst_n(i_rst_n),
  .cfg(cfg),
  .cfg_written(cfg_written),
  .i_entry(i_entry),
  .i_entry_valid(i_entry_valid),
  .i_take(i_take),
  .o_room(o_room),
  .o_busy(o_busy),
  .o_pin_word(o_pin_word),
  .o_mem_entry(o_mem_entry),
  .o_mem_valid(o_mem_valid),
  .i_mem_ready(i_mem_ready),
  .o_empty(o_empty)
);
