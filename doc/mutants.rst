Mutants
=======

Each row below is a deliberate bug, a one-line change to the RTL that a test
must catch. The mutant script applies a row only to a copy of the RTL under
``build/mutants/``, never to ``rtl/`` itself, and runs the row's catching test
on that copy. A failing test, a failed assertion or the testbench's cycle
watchdog kills the mutant. A build error or a wall-clock time-out is an error,
not a kill. A mutant's run stops at its first failing entry, and a mutant that
survives runs every entry of its test.

``make mutants`` runs every row and leaves this table as it is. Chosen rows
are run with ``make mutants ROWS=M055,M058``, which writes only their result
cells and stops on an id that is not in the table.

A row whose catching test is ``proof`` has no test that could tell it from
the design. It is closed by a proof that the copy is equivalent to the RTL,
run by ``scripts/mutant_proof.sh``. At most two rows are waived, each with its
reason in the result column.

Lines were drawn with ``shuf``, half from control logic and half from the
datapath, and the fault on each line was drawn from a fixed list of operators.
A unit's lines come from ``shk_UNIT.sv``, ``shk_UNIT_*.sv`` and any other file
named after the unit in ``dv/mutants/units.list``. Files that a longer unit
name takes belong to that unit, so ``bira`` does not draw from ``bira_engine``.
A feature that changes units drawn before draws again over its own new unit
and the lines it added to the others since a given revision (``make
mutants-draw UNIT=fbm,mbc SINCE=rev``), and its rows carry the first unit's
name.
Rows are only ever added. A row is removed only if it no longer builds or its
line is gone.

.. csv-table::
   :header: "Id", "Unit", "Location", "Old text", "New text", "Catching test", "Result"

   "M001", "tap", "rtl/shk_tap.sv:156", "assign in_reset_state = (state_r == TEST_LOGIC_RESET);", "assign in_reset_state = (state_r != TEST_LOGIC_RESET);", "setup_trst", "killed"
   "M002", "tap", "rtl/shk_tap.sv:81", ".RESET(1'b0)", ".RESET(1'b1)", "proof", "equivalent"
   "M003", "cfg", "rtl/shk_cfg_seg.sv:26", "shift_nxt = (shift_r & ~RO_MASK) | (i_ro_value & RO_MASK);", "shift_nxt = (shift_r & ~RO_MASK) | (i_ro_value | RO_MASK);", "setup_readback", "killed"
   "M004", "cfg", "rtl/shk_cfg_seg.sv:27", "end else if (i_sel && i_scan_ctl.shift) begin", "end else if (!(i_sel && i_scan_ctl.shift)) begin", "setup_readback", "killed"
   "M005", "cfg", "rtl/shk_cfg_sib.sv:31", "open_r <= 1'b0;", "open_r <= 1'b1;", "setup_readback", "killed"
   "M006", "pipe", "rtl/shk_pipe.sv:241", "if (i_node_enable[n]) latency = latency + LATENCY_W'(SELECT_EXTRA);", "if (!(i_node_enable[n])) latency = latency + LATENCY_W'(SELECT_EXTRA);", "net_bypass_latency", "killed"
   "M007", "pipe", "rtl/shk_pipe.sv:112", "in_r.valid <= 1'b0;", "in_r.valid <= 1'b1;", "net_bypass_latency", "killed"
   "M008", "node", "rtl/shk_node.sv:282", "end else if (request_r && (wait_r != cfg.window)) begin", "end else if (request_r || (wait_r != cfg.window)) begin", "net_capture_late", "killed"
   "M009", "node", "rtl/shk_node.sv:335", "shift_r <= 1'b0;", "shift_r <= 1'b1;", "net_six_nodes", "killed"
   "M010", "node", "rtl/shk_node.sv:151", "assign take = i_bus.valid && cfg.enable && !framing_r;", "assign take = i_bus.valid && cfg.enable || !framing_r;", "net_six_nodes", "killed"
   "M011", "node", "rtl/shk_node.sv:222", "assign field_base = (phase_r == PH_MASK) ? cfg.mask_offset[OFFSET_W-1:BIT_W]", "assign field_base = (phase_r != PH_MASK) ? cfg.mask_offset[OFFSET_W-1:BIT_W]", "net_six_nodes", "killed"
   "M012", "node", "rtl/shk_node.sv:337", "insert_r <= 1'b0;", "insert_r <= 1'b1;", "net_idle_passthrough", "killed"
   "M014", "mbc", "rtl/shk_mbc.sv:534", "if (!quiet) begin", "if (!(!quiet)) begin", "mem_programmed", "killed"
   "M015", "mbc", "rtl/shk_mbc.sv:349", "assign row_mask = ~(ALL_ONES << row_bits_r);", "assign row_mask = (ALL_ONES << row_bits_r);", "mem_programmed", "killed"
   "M016", "mbc", "rtl/shk_mbc.sv:343", "(MEM_TABLE[FIRST+j].row_bits > next_row_bits)) begin", "(MEM_TABLE[FIRST+j].row_bits >= next_row_bits)) begin", "proof", "equivalent"
   "M017", "col", "rtl/shk_col.sv:179", "assign participates = i_op.valid & under_test & (i_op.group == group) &", "assign participates = i_op.valid & under_test | (i_op.group == group) &", "mem_fault_types", "killed"
   "M018", "col", "rtl/shk_col.sv:292", "assign o_hold = compare_stuck | (inside_r & ((record_valid_r & ~i_rec_take) | record_load));", "assign o_hold = compare_stuck | (inside_r & ((record_valid_r & i_rec_take) | record_load));", "mem_hold_lat2", "killed"
   "M019", "col", "rtl/shk_col.sv:169", "assign latency2 = LATENCY2_EN & cfg_value[CFG_LATENCY2];", "assign latency2 = LATENCY2_EN | cfg_value[CFG_LATENCY2];", "mem_fault_types", "killed"
   "M020", "col", "rtl/shk_col.sv:275", "inside_r <= 1'b0;", "inside_r <= 1'b1;", "mem_reset_lat2", "killed"
   "M021", "bira", "rtl/shk_bira.sv:158", "captured_valid_r <= 1'b0;", "captured_valid_r <= 1'b1;", "proof", "equivalent"
   "M024", "bira", "rtl/shk_bira_fifo.sv:77", ".i_re(1'b1),", ".i_re(1'b0),", "mem_faillog_drain", "killed"
   "M025", "ist", "rtl/shk_ist.sv:539", "end else if (drain_r != '0) begin", "end else if (drain_r == '0) begin", "ist_play_stream", "killed"
   "M026", "ist", "rtl/shk_ist_fifo.sv:39", "assign o_head_valid = (count_r != '0) & ~fresh_r;", "assign o_head_valid = (count_r != '0) & fresh_r;", "ist_play_stream", "killed"
   "M027", "ist", "rtl/shk_ist_fetch.sv:94", "& (32'(window_r) + 32'(burst_words) <= WINDOW);", "| (32'(window_r) + 32'(burst_words) <= WINDOW);", "ist_play_stream", "killed"
   "M028", "regs", "rtl/shk_regs.sv:399", "start_r <= 1'b0;", "start_r <= 1'b1;", "ist_regs", "killed"
   "M030", "rep", "rtl/shk_rep_prog.sv:311", "if (ptr_r == FUSE_END) begin", "if (!(ptr_r == FUSE_END)) begin", "fuse_verify_program", "killed"
   "M031", "rep", "rtl/shk_rep_prog.sv:165", "assign is_start = (encode_r == ENC_HEAD) & (count_r == '0);", "assign is_start = (encode_r == ENC_HEAD) | (count_r == '0);", "fuse_verify_program", "killed"
   "M032", "rep", "rtl/shk_rep_prog.sv:168", "assign o_walk_step = go & (encode_r == ENC_BODY);", "assign o_walk_step = go | (encode_r == ENC_BODY);", "fuse_verify_program", "killed"
   "M033", "rep", "rtl/shk_rep_parse.sv:155", "failed = 1'b1;", "failed = 1'b0;", "fuse_load_error", "killed"
   "M034", "bira_engine", "rtl/shk_bira_candidate.sv:80", "assign io_shortage = ((first_open | last_open) & (&i_value.io_en))", "assign io_shortage = ((first_open | last_open) | (&i_value.io_en))", "engine_random", "killed"
   "M035", "lbist", "rtl/shk_top.sv:669", "assign start_block[c] = chain_busy | analysis_busy[c];", "assign start_block[c] = chain_busy & analysis_busy[c];", "mem_chain_lock", "killed"
   "M036", "lbist", "rtl/shk_lbist.sv:341", "end else if (compact) begin", "end else if (!(compact)) begin", "lbist_signatures", "killed"
   "M037", "lbist", "rtl/shk_lbist.sv:189", "assign overrun_end = timeout && !load_next;", "assign overrun_end = timeout && load_next;", "lbist_overrun", "killed"
   "M038", "lbist", "rtl/shk_lbist.sv:262", "last_load_r <= 1'b0;", "last_load_r <= 1'b1;", "proof", "equivalent"
   "M039", "auth", "rtl/shk_tap.sv:224", "assign o_pinbus_en = tap_open & pinbus_en_r;", "assign o_pinbus_en = tap_open | pinbus_en_r;", "ist_play_stream", "killed"
   "M040", "auth", "rtl/shk_auth_present.sv:59", "assign o_done = (round_r == ROUND_FINAL);", "assign o_done = (round_r != ROUND_FINAL);", "auth_unlock", "killed"
   "M041", "auth", "rtl/shk_auth_present.sv:128", "| ({AUTH_BLOCK_W{in_round}} & permuted)", "| ({AUTH_BLOCK_W{in_round}} | permuted)", "auth_unlock", "killed"
   "M042", "auth", "rtl/shk_tap.sv:63", ".RESET(1'b1)", ".RESET(1'b0)", "proof", "equivalent"
   "M043", "sched", "rtl/shk_top.sv:608", "assign sched_enable = 1'b0;", "assign sched_enable = 1'b1;", "lbist_timing", "killed"
   "M044", "sched", "rtl/shk_lbist.sv:223", "shift_en_nxt = go || load_next || (shift_en_r && !last_shift);", "shift_en_nxt = go && load_next || (shift_en_r && !last_shift);", "lbist_timing", "killed"
   "M045", "sched", "rtl/shk_sched.sv:44", "(members[2*p+1] ? (WEIGHT_W + 1)'(weights[2*p+1]) : '0);", "(members[2*p+1] ? (WEIGHT_W - 1)'(weights[2*p+1]) : '0);", "sched_bringup", "killed"
   "M046", "sched", "rtl/shk_mbc.sv:648", "check_r <= !check_last;", "check_r <= check_last;", "sched_bringup", "killed"
   "M047", "pipe", "rtl/shk_pipe.sv:212", "out1_r.valid <= 1'b0;", "out1_r.valid <= 1'b1;", "proof", "equivalent"
   "M048", "pipe", "rtl/shk_ist.sv:537", "if (play_word) begin", "if (!(play_word)) begin", "ist_play_stream", "killed"
   "M049", "pipe", "rtl/shk_pipe.sv:99", "assign o_cfg_so = 1'b0;", "assign o_cfg_so = 1'b1;", "proof", "equivalent"
   "M050", "pipe", "rtl/shk_ist.sv:362", "play_word = 1'b0;", "play_word = 1'b1;", "ist_play_stream", "killed"
   "M051", "fbm", "rtl/shk_fbm.sv:311", "end else if (cfg_written) begin", "end else if (!(cfg_written)) begin", "fbm_mem_boundary", "killed"
   "M052", "fbm", "rtl/shk_ist_diag.sv:192", "end else if (diag_aw_done) begin", "end else if (!(diag_aw_done)) begin", "fbm_keyon", "killed"
   "M053", "fbm", "rtl/shk_fbm.sv:271", "send_r <= 1'b1;", "send_r <= 1'b0;", "fbm_mem_boundary", "killed"
   "M054", "fbm", "rtl/shk_ist_diag.sv:172", "active_r <= 1'b0;", "active_r <= 1'b1;", "fbm_keyon", "killed"
   "M055", "rep", "rtl/shk_rep_otp.sv:176", "prog_r <= i_prog_valid & ~o_prog_done;", "prog_r <= i_prog_valid & o_prog_done;", "fuse_verify_program", "killed"
   "M056", "rep", "rtl/shk_rep_otp.sv:147", "if (cur_load) begin", "if (!(cur_load)) begin", "fuse_load_timing", "killed"
   "M057", "rep", "rtl/shk_rep_prog.sv:470", "o_need = scan_nxt < FUSE_END;", "o_need = scan_nxt <= FUSE_END;", "fuse_full", "killed"
   "M058", "rep", "rtl/shk_rep_otp.sv:110", "read_is_next = read_addr_r == following;", "read_is_next = read_addr_r != following;", "fuse_load_timing", "killed"
   "M059", "auth", "rtl/shk_auth.sv:55", "assign field_load = i_scan.capture || i_scan.shift;", "assign field_load = i_scan.capture && i_scan.shift;", "auth_unlock", "killed"
   "M060", "auth", "rtl/shk_auth.sv:60", "| ({AUTH_BLOCK_W{i_scan.shift}} & {i_scan.tdi, field_r[AUTH_BLOCK_W-1:1]});", "& ({AUTH_BLOCK_W{i_scan.shift}} & {i_scan.tdi, field_r[AUTH_BLOCK_W-1:1]});", "auth_unlock", "killed"
   "M061", "mbc", "rtl/shk_mbc_pause.sv:98", "if (!started_r) begin", "if (!(!started_r)) begin", "proof", "equivalent"
   "M062", "mbc", "rtl/shk_mbc.sv:362", "pause_element = (state_r == ST_RUN) && (element.count == '0);", "pause_element = (state_r == ST_RUN) && (element.count != '0);", "pause_boundaries", "killed"
   "M063", "mbc", "rtl/shk_mbc.sv:369", "index_step = count_down ? (index_r - 1'b1) : (index_r + 1'b1);", "index_step = count_down ? (index_r - 1'b1) : (index_r - 1'b1);", "pause_duration", "killed"
   "M064", "mbc", "rtl/shk_mbc.sv:377", "assign up_to_last = ELEMENTS_ALL >> (ELEMENT_INDEX_W'(NUM_ELEMENTS - 1) - cfg.last);", "assign up_to_last = ELEMENTS_ALL >> (ELEMENT_INDEX_W'(NUM_ELEMENTS + 1) - cfg.last);", "pause_refusal", "killed"
   "M065", "tap", "rtl/shk_tap.sv:254", "assign tdo_d = tdo_en_d & tdo_bit;", "assign tdo_d = tdo_en_d | tdo_bit;", "reset_trst", "killed"
   "M066", "rf", "rtl/shk_latch_word.sv:14", "if (i_gate) begin", "if (!(i_gate)) begin", "rf_directed", "killed"
   "M067", "rf", "rtl/shk_clock_gate.sv:26", "assign o_gclk = clk & enable_l;", "assign o_gclk = clk | enable_l;", "rf_directed", "killed"
   "M068", "rf", "rtl/shk_clock_gate.sv:20", "if (!clk) begin", "if (clk) begin", "rf_directed", "killed"
   "M069", "rf", "rtl/shk_ram_1r1w.sv:38", "if (i_re) begin", "if (!(i_re)) begin", "mem_faillog_drain", "killed"
   "M070", "rf", "rtl/shk_rf_1r1w.sv:51", "assign word_write[w] = i_we & (i_waddr == ADDR_W'(w));", "assign word_write[w] = i_we & (i_waddr != ADDR_W'(w));", "rf_directed", "killed"
   "M071", "node", "rtl/shk_node.sv:305", "if (framing_r || end_seen_r || armed_r) begin", "if (!(framing_r || end_seen_r || armed_r)) begin", "net_capture_ack_high", "killed"
   "M072", "col", "rtl/shk_col.sv:300", "assign compare_stuck = compare_valid_r & ~record_free;", "assign compare_stuck = compare_valid_r & record_free;", "fix_lat1_full_pause", "killed"
   "M073", "col", "rtl/shk_col.sv:244", "assign record_load = compare_fail & record_free;", "assign record_load = compare_fail | record_free;", "fix_lat1_pair_read", "killed"
   "M074", "mbc", "rtl/shk_mbc_tag.sv:62", "if (!i_rec_valid[j] || i_rec_take[j]) begin", "if (i_rec_valid[j] || i_rec_take[j]) begin", "fbm_pins_faults", "killed"

Checkers on planted bugs
------------------------

The properties that ``make formal`` proves also run in simulation, in the
checker modules under ``dv/checkers``. We showed each checker firing on
deliberate test bugs planted by hand in copies of the RTL under ``build/``,
one at a time, with the named test. These runs are not repeated by
``make mutants``, and they are not rows of the table above.

.. list-table::
   :header-rows: 1

   * - Checker
     - Planted bug
     - Test
     - First message
   * - ``node_order_check``
     - Channels 0 and 1 swapped in the node's scan-in register
     - ``net_one_node`` (seeds 11 to 13, and 11 on Verilator)
     - ``a_stimulus_in_order``: scan-in 1be1, expected 1be2
   * - ``node_order_check``
     - A slice at the end of the shift range not shifted (``<=`` made
       ``<``)
     - ``net_one_node``
     - ``a_due_slice_shifted``: due slice not shifted
   * - ``rep_parse_check``, ``rep_chain_check``
     - CRC start value ``0xFE`` instead of ``0xFF``
     - ``fuse_load_error`` (seed 3)
     - fuse parser: record end 0 where the decoder has 1
   * - ``rep_parse_check``, ``rep_chain_check``
     - Parsing goes on after a record with a bad CRC
     - ``fuse_load_error`` (seed 3)
     - fuse parser: error 0 where the decoder has 1, and fuse load:
       ``load_error`` 0 where the decoded fuse gives 1
   * - ``rep_chain_check``
     - Row fields one bit too long in the load's chain walk
     - ``fuse_skip_override`` (seed 4)
     - fuse load: shadow registers of some memories differ from the decoded
       fuse (the parser checker stays silent)
   * - ``hold_check``
     - M018's change, the hold term of the collar
     - ``mem_hold_lat2`` (seeds 7 and 107)
     - ``a_record_fields``: a record enters the FIFO that is not the oldest
       failing read of its memory
   * - ``hold_check``
     - The FIFO's room ignores the record in flight
     - ``mem_hold_lat1``
     - ``a_fifo_room``: a record enters while 8 are held
   * - ``hold_check``
     - A latency-1 collar compares a failing read twice
     - ``mem_hold_lat1``
     - ``a_record_has_read``: a record enters the FIFO without a failing read
   * - ``hold_check``
     - M020's change, ``inside_r`` reset to 1
     - ``mem_reset_lat2`` (seeds 14 and 114)
     - ``a_idle_no_record``: record in flight after the run ended

The hold checker fired on all four of its bugs also with the RTL's own
assertions removed from the copy.
