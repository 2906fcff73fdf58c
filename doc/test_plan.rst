Test plan
=========

Every top-level test runs against the behavioural models of the testbench:
cores with scan chains and clock controllers, memories with spares and faults,
the OTP, an AXI4 memory, a TAP driver and an APB driver. Expected values come
from the C reference model over DPI-C, written from the specification alone:
the stream predictor, the March simulator, the analysis engine model, the
exhaustive spare allocator and the fuse record encoder and decoder. The
analysis engine also has a testbench of its own.

Tests run on fixed seeds with ``make test``. The lists under ``dv/tests`` name
every test, its seeds and its build options. Entries marked ``table=default``
run with ``make test-default-table``, and ``make repair-rate`` runs the
engine's testbench over 10,000 fault maps.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Area
     - Tests
   * - TAP and setup network
     - ``setup_idcode_bypass``, ``setup_readback``, ``setup_readback_loader``,
       ``setup_tdo_timing``, ``setup_sib_owner``, ``setup_trst``,
       ``setup_reset``, ``setup_chain``, ``setup_tap_pause``,
       ``setup_build_*``
   * - Packet network
     - ``net_node_fields``, ``net_one_node``, ``net_six_nodes``,
       ``net_eight_nodes``, ``net_last_word_field``, ``net_compare_masks``,
       ``net_compare_off``, ``net_capture_limit``, ``net_capture_late``,
       ``net_framing``, ``net_bypass_latency``, ``net_efficiency``,
       ``net_status_poll``, ``net_trst_midscan``, ``net_reset_midpattern``,
       ``net_idle_passthrough``, ``net_compare_split`` (a gap at every word of
       a compare-off field that crosses a word boundary)
   * - Memory test
     - ``mem_marchc_one``, ``mem_marchc_eight``, ``mem_marchc_groups``,
       ``mem_fault_types``, ``mem_programmed``, ``mem_hold_lat1``,
       ``mem_hold_lat2`` (a pause on a full FIFO spanning an address-direction
       change), ``mem_faillog_drain``, ``mem_status_poll``, ``mem_chain``,
       ``mem_chain_lock``, ``mem_system_port``, ``mem_reset_midmarch``,
       ``mem_reset_lat2``, ``mem_hold_lat2_all`` (every latency-2 collar of
       two controllers pausing on a full FIFO, two collars failing in one
       cycle, a pause across an address-direction change),
       ``mem_reset_lat2_faults`` (resets with latency-2 failing reads in
       flight and during a pause), ``mem_default_table``
   * - Analysis engine alone
     - ``engine_*`` against the C engine model, with single-cell, row, I/O and
       cluster faults, faults beyond the spares, replaced lines, back-to-back
       records of one slot, all slots interleaved, each order winning, reset
       in mid-stream, and ``engine_repair_rate`` on 400 maps
   * - Redundancy analysis
     - ``bira_repair_flow``, ``bira_orders``, ``bira_must_repair``,
       ``bira_unrepairable``, ``bira_replaced``, ``bira_reset_mid``,
       ``bira_fifo_fill``, ``bira_start_refused``, ``bira_build_off``,
       ``bira_chain_lock``, ``bira_lat2``
   * - Fuse manager
     - ``fuse_load_timing``, ``fuse_load_error``, ``fuse_skip_override``,
       ``fuse_load_resets``, ``fuse_program_reset``, ``fuse_verify_program``,
       ``fuse_two_rounds``, ``fuse_full``, ``fuse_mismatch``,
       ``fuse_mismatch_reload``, ``fuse_leftover_boundary``,
       ``fuse_refusals``, ``fuse_repair_flow``, ``fuse_analysis_busy``
   * - Sequencer and registers
     - ``ist_regs_header``, ``ist_regs``, ``ist_regs_misaligned``,
       ``ist_play_stream``, ``ist_result_outstanding``,
       ``ist_play_rate``, ``ist_march_wait``, ``ist_tap_preempt``,
       ``ist_pinbus_preempt``, ``ist_errors``, ``ist_resets``,
       ``ist_irq_contention``, ``ist_faillog_pop``, ``ist_unit_status``,
       ``ist_build_ist0``
   * - Reset from unknown state
     - ``gate_reset_x`` (every control output known after reset, also run
       on the netlist by ``make gate``)

Formal
------

``make formal`` runs SymbiYosys on small configurations, and every proof
states its depth.

- The analysis candidate update covers every record and never assigns a spare
  twice (unbounded), and the engine feeds each update with its slot's own
  state and a shadow value held while its record is in flight (unbounded).
- Every stimulus bit reaches its channel exactly once and in order, and the
  returned words and ``split`` match the specification, at two channels and
  slices of one or two words, with configuration writes between pattern sets
  (depth 24). Its cover run reaches a field crossing into the last word at
  step 6, a split slice at step 7, a second pattern of two two-word slices at
  step 12 and an offset change with a crossing field at step 17, so depth 24
  holds three whole patterns.
- The fuse record parser agrees with a decoder written from the
  specification (unbounded, the product's fuse on the small table).
- After a power-on load, with resets at any cycle and read latencies of 1 to
  8, every shadow register, ``load_error`` and ``fuse_used`` equal what a
  decoder written from the specification gives for any content of a 64-bit
  fuse with three memories (unbounded). It proves that a load that ends is
  right. That every load ends is shown by the fuse tests, not proved.
- The hold loses and duplicates no record, at read latency 1 and 2
  (unbounded).

Each of these properties also runs in the simulator in ``make test``, as
concurrent assertions in the RTL or in checker modules under ``dv/checkers``
that are bound into the top testbench: the node's stimulus order
(``node_order_check``), the parser against a decoder of its own
(``rep_parse_check``), the shadow registers after each load against a decode
of the fuse words read (``rep_chain_check``), and every failing read reaching
the fault FIFO once and in order through the hold (``hold_check``). The gate
netlist runs leave the checkers out.

Coverage
--------

``make coverage`` runs the test lists on a Verilator build with line, branch
and user coverage, under the top testbench and the engine's own testbench.
Each build option of the lists gets a build of its own, so code that exists
only in another shipped build is measured there. Entries that differ only in
their simulator or start state run once. The long runs and the entries on the
default table are left out to keep the target near a quarter of an hour on
eight cores. The data of the passing tests is merged. The target fails when
the lines or the branches of the RTL are below 90 %, when a cover point below
was never hit, or when the RTL changed during the run.

Code that no shipped build can reach may be excluded, and each exclusion in
``dv/coverage/exclusions.txt`` gives its reason. Assertion-only code, the
defensive default arm of a full case and the arm of a parameter that no
shipped build takes are the usual cases. Exclusions name the file and the text
of the line, so they follow the code when lines move, and one that no longer
matches fails the target. The report lists the uncovered lines with their
source text.

Cover points
------------

The points below must each be hit at least once in a coverage run, or the
target fails. They are ``cover property`` statements in
``dv/coverage/shk_cover.sv``, bound into the block's units, and most of them
watch the block's pins. The sequencer's error codes count when the testbench
reads them from ``IST_STATUS``.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Seen when
   * - ``cover_tap_idcode``
     - a Capture-DR under IDCODE
   * - ``cover_tap_setup``
     - an Update-DR under SETUP
   * - ``cover_tap_pinbus``
     - an Update-DR under PINBUS
   * - ``cover_tap_bypass``
     - a Shift-DR under BYPASS (``1111``)
   * - ``cover_tap_unlisted``
     - a Shift-DR under a code that the instruction table does not list
   * - ``cover_tap_reset_by_tms``
     - Test-Logic-Reset entered by TMS
   * - ``cover_tap_trst``
     - ``i_trst_n`` low while ``i_rst_n`` is high
   * - ``cover_capture_handshake``
     - a capture request acknowledged by a core
   * - ``cover_node_fail``
     - a node's ``fail`` sets
   * - ``cover_node_overrun``
     - a node's ``overrun`` sets
   * - ``cover_node_framing``
     - a node's ``framing`` sets
   * - ``cover_dropped_system_access``
     - a system request in a cycle with ``o_mem_ready`` low
   * - ``cover_background_solid``
     - a March access with the solid background
   * - ``cover_background_checkerboard``
     - a March access with the checkerboard background
   * - ``cover_background_row_stripe``
     - a March access with the row-stripe background
   * - ``cover_background_column_stripe``
     - a March access with the column-stripe background
   * - ``cover_march_refused``
     - a March start is refused
   * - ``cover_two_collars_fail``
     - records of two collars of one controller wait in the same cycle
   * - ``cover_fifo_full_pause``
     - a fault FIFO is full during a run, so the March pauses
   * - ``cover_fifo_pop_when_full``
     - a record is removed from a full fault FIFO
   * - ``cover_order_rrcc_wins``
     - the solution of a repaired slot is candidate 0 (RRCC)
   * - ``cover_order_rcrc_wins``
     - the solution of a repaired slot is candidate 1 (RCRC)
   * - ``cover_order_rccr_wins``
     - the solution of a repaired slot is candidate 2 (RCCR)
   * - ``cover_order_crrc_wins``
     - the solution of a repaired slot is candidate 3 (CRRC)
   * - ``cover_order_crcr_wins``
     - the solution of a repaired slot is candidate 4 (CRCR)
   * - ``cover_order_ccrr_wins``
     - the solution of a repaired slot is candidate 5 (CCRR)
   * - ``cover_unrepairable``
     - a slot's status is unrepairable
   * - ``cover_load_error``
     - the fuse load ends with ``load_error``
   * - ``cover_apply``
     - an Apply ends
   * - ``cover_otp_program``
     - the OTP takes a program request
   * - ``cover_program_ok``
     - a Program ends with error code 0
   * - ``cover_program_load_error``
     - a Program ends with error code 1 (last load had an error)
   * - ``cover_program_fuse_full``
     - a Program ends with error code 2 (fuse-full)
   * - ``cover_program_mismatch``
     - a Program ends with error code 3 (read-back mismatch)
   * - ``cover_program_disabled``
     - a Program ends with error code 4 (``program_enable`` is 0)
   * - ``cover_program_busy``
     - a Program ends with error code 5 (another operation in progress)
   * - ``cover_ist_end``
     - a run ends at END with error 0
   * - ``cover_ist_read_error``
     - a run ends with error 1 (AXI read error)
   * - ``cover_ist_write_error``
     - a run ends with error 2 (AXI write error)
   * - ``cover_ist_unknown_command``
     - a run ends with error 3 (unknown command)
   * - ``cover_ist_timeout``
     - a run ends with error 4 (WAIT_DONE timeout)
   * - ``cover_ist_preempted``
     - a run ends with error 5 (preempted by the TAP)
   * - ``cover_ist_refused``
     - a run ends with error 6 (start refused)
   * - ``cover_axi_two_reads_open``
     - two read bursts are outstanding
   * - ``cover_axi_read_held``
     - read data waits with ``o_axi_rready`` low
   * - ``cover_axi_read_error``
     - a read beat has an error response
   * - ``cover_axi_write_error``
     - a write response is an error
   * - ``cover_apb_unmapped``
     - an access to an unmapped word address completes with ``pslverr``
   * - ``cover_apb_misaligned``
     - an access to an address that is not a multiple of 4 completes with
       ``pslverr``
   * - ``cover_irq_clear_and_set``
     - a W1C write of ``ist_done`` completes in the cycle in which a write
       response arrives
