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
