Test plan
=========

Every test runs at the top level against the behavioural models of the
testbench: cores with scan chains and clock controllers, memories with spares
and faults, the OTP, an AXI4 memory, a TAP driver and an APB driver. Expected
values come from the C reference model over DPI-C, written from the
specification alone: the stream predictor, the March simulator, the exhaustive
spare allocator and the fuse record encoder and decoder.

Tests run on fixed seeds with ``make test``. Names in the lists under
``dv/tests`` are the tests that exist. The rest of this plan is work for the
units that are not built yet.

Existing tests
--------------

.. list-table::
   :header-rows: 1

   * - Area
     - Tests
   * - TAP and setup network
     - ``setup_idcode_bypass``, ``setup_readback``, ``setup_readback_loader``,
       ``setup_tdo_timing``, ``setup_sib_owner``, ``setup_trst``,
       ``setup_reset``, ``setup_chain``, ``setup_build_*``
   * - Packet network
     - ``net_node_fields``, ``net_one_node``, ``net_six_nodes``,
       ``net_eight_nodes``, ``net_last_word_field``, ``net_compare_masks``,
       ``net_compare_off``, ``net_capture_limit``, ``net_capture_late``,
       ``net_framing``, ``net_bypass_latency``, ``net_efficiency``,
       ``net_status_poll``, ``net_trst_midscan``, ``net_reset_midpattern``,
       ``net_idle_passthrough``
   * - Memory test
     - ``mem_marchc_one``, ``mem_marchc_eight``, ``mem_marchc_groups``,
       ``mem_fault_types``, ``mem_programmed``, ``mem_hold_lat1``,
       ``mem_hold_lat2``, ``mem_faillog_drain``, ``mem_status_poll``,
       ``mem_chain``, ``mem_chain_lock``, ``mem_system_port``,
       ``mem_reset_midmarch``, ``mem_reset_lat2``, and ``mem_default_table``
       outside CI

Planned tests
-------------

Redundancy analysis:

- must-repair rows and I/Os, allocation in each of the six orders, faults
  beyond the spares, and results against the exhaustive allocator;
- a stuck I/O after a fused row repair, and a row fault after a fused I/O
  repair: the memory is repaired with the free spare, and only a fault in a
  replaced row and a replaced I/O at once is unrepairable;
- 10,000 seeded maps of single-cell, row, I/O and cluster faults, with the
  repair rate against the allocator (target 98 %), outside CI.

Fuse manager:

- a full fuse loads within 2,000 cycles of reset release;
- good records followed by a bad CRC or an invalid index: the good records
  load, the error is flagged, Program is refused;
- skip records are passed over, and a later record for a memory overrides an
  earlier one;
- reset in mid-Program at every word, then load and Program again: skip
  records cover the partial record and the list stays readable;
- TRST and reset during the load;
- repair, Apply, verify run, Program, reset, load: the repair is present;
- two rounds of test, Apply and Program on two controllers, each using every
  spare: the second Program writes only the second controller's records;
- Apply and Program refused during a March, during the load and with the
  chain SIB open; every memory blocked while the loader owns the chain;
- fuse-full writes nothing.

Sequencer and registers:

- PLAY then SCAN: the read-back fail counts equal the model's final counts;
- the TAP preempts a running sequence after its SCANs opened SIBs, and its
  first scan reads the closed-network length;
- AXI read and write errors, unknown command, WAIT_DONE timeout and lock,
  each with its error code, result block and interrupt;
- PLAY at one word per cycle with AXI read latency up to 16 cycles;
- an APB W1C write and a hardware set of the same interrupt bit in one cycle;
- unmapped addresses answer with ``pslverr``, and no access completes during
  reset.

Formal, at small sizes, each property also as SVA in simulation:

- every stimulus bit reaches its channel exactly once and in order;
- no spare is assigned twice, and no uncovered fault is reported repaired;
- the repair chain receives exactly the decoded fuse content;
- the hold loses and duplicates no record, at read latency 1 and 2.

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
