Test plan
=========

Every top-level test runs against the behavioural models of the testbench:
cores with scan chains and clock controllers, memories with spares and faults,
the OTP, an AXI4 memory, a TAP driver and an APB driver. Expected values come
from the C reference model over DPI-C, written from the specification alone:
the stream predictor, the March simulator, the analysis engine model, the
exhaustive spare allocator, the fuse record encoder and decoder, the logic
BIST's PRPG, phase shifter and MISRs over a copy of the cores with the same
capture function, PRESENT-128, and the scheduler's grants, running total
and refusals. The analysis engine also has a testbench of its own.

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
   * - Capture under a high acknowledge
     - ``net_capture_ack_high`` (a CAPTURE that meets the previous acknowledge
       still high, first seen one cycle before it and in its cycle, with the
       scan enable, shift enable and request checked in every cycle up to the
       late request. The acknowledge falls long after the CAPTURE, and also
       in the two cycles after it, where the request rises in ``c + 2`` and
       ``c + 3``. The next pattern's first shift falls just after the late
       acknowledge, so that only the high acknowledge sets ``overrun``, or in
       its cycle, where the slice is dropped), ``net_capture_end_open`` (the
       last capture acknowledged in the cycle of END and 1, 2 and 3 to 10
       cycles after it. The request stays high up to the acknowledge, and
       scan enable stays low after END, with every cycle checked)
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
   * - Compare of each read
     - ``mem_compare_neighbours`` (controller 0 with memories of 8, 16 and 32
       rows in one group, ``latency2`` set on two of them and the
       checkerboard in fast-row order. Cells are stuck in the first and last
       rows of each memory, next to the rows that the smaller memories
       ignore and across each change of column, two collars of each latency
       fail in the same read, and failing reads come back to back. Then
       controller 1 runs the column stripe in fast-column order in groups 1
       and 4, with memories filled with the background over the system port
       so that each group begins with a read. The last read of group 1 and
       the first of group 4 fail in other rows and with other expected bits.
       Both runs fill the fail log.) and ``mem_compare_reset`` (a run whose
       first two reads fail, in fast-row order from an XOR-masked address,
       after power-up, after an ``i_rst_n`` that cut a streaming run with
       failing reads in flight, and after one that cut a run waiting on a
       full fail log, also from a random start state). Every record is checked against the March simulator, and so
       is each collar's ``fail`` in its status segment, in the controller
       status and in ``BIST_STATUS``. Neither memory table has a memory
       without a column mux, so no test reaches expected bits that alternate
       between the I/Os of a word.
   * - March pause
     - ``pause_duration`` (pauses of mantissa 0 and 15 at exponents 0, 3, 6
       and 8, every access time against the March simulator, ``pausing``
       polled, and a run whose trailing pause moves its end by exactly the
       pause), ``pause_boundaries`` (two groups, each with two leading
       pauses, one of them with its ignored bits set, two pauses in a row and
       a trailing pause, then with the scheduler on, where the weight goes
       back at the last access and stays free through the trailing pause),
       ``pause_retention`` (cells that lose their value after 1,024 cycles,
       missed by March C- and by pauses of 768 cycles, found by pauses of
       1,024, then repaired, programmed and found good after a reset),
       ``pause_refusal`` (a microcode of pauses only and one whose access
       elements lie past ``last``, each refused with nothing else changed),
       ``pause_hold_lat1`` and ``pause_hold_lat2`` (a full fault FIFO at
       both ends of each pause, with the first access after it placed by the
       hold rule), ``sched_pause_mid`` (a group keeps its weight through a
       mid pause and two pauses in a row, and a leading pause holds it),
       ``sched_pause_trail`` (a waiting group granted at the release inside
       another group's trailing pause), ``fbm_pause_pins`` and
       ``fbm_pause_mem`` (fail entries across every kind of pause on the
       pins and into memory, one leaving during a pause and a retention cell
       failing only after the pauses in a row, each entry's element index
       counting the pauses), ``mem_pause_reset`` (``i_rst_n`` in a pause
       ends the run, with APB reads and status scans from the first cycle
       after it and no access at the pause's end), ``mem_pause_reset_trst``
       (``i_trst_n`` in a pause, which still ends at its stated cycle) and
       ``ist_pause_retention`` (a retention March configured and awaited by
       the sequencer, and a WAIT_DONE that times out in a pause with the
       controller busy and pausing)
   * - Analysis engine alone
     - ``engine_*`` against the C engine model, with single-cell, row, I/O and
       cluster faults, faults beyond the spares, replaced lines, back-to-back
       records of one slot, all slots interleaved, each order winning, reset
       in mid-stream, and ``engine_repair_rate`` on 400 maps
   * - Register-file wrapper alone
     - ``rf_directed`` and ``rf_random`` in both simulators, each at the
       engines' size (234 x 8) and at 8 x 16 and 5 x 3, against a flop
       reference: every word written and read in the next cycle, reads of
       the word being written (the old word), one word written and read in
       every cycle, address and data moving with the write enable low, and
       random writes and reads. The read data is taken by a flop at the
       rising edge that ends its cycle, the edge at which a written word
       opens in a latch array, and is also compared just before that edge.
       Each kind of read must be checked at least once at each size.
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
       ``fuse_refusals``, ``fuse_repair_flow``, ``fuse_analysis_busy``,
       ``fuse_request_boundary`` (``i_rst_n``, ``i_trst_n`` and a sequence
       start in the cycle in which an OTP request is decided but not yet
       raised), ``fuse_program_time_worst`` (the specification's worst case
       of 98 skip records and a record for every memory, against the Program
       time bound at read latency 8 with ready low for 4 cycles after each
       program, and with ready kept high), ``fuse_program_time_small`` (one
       record at read latency 1 and 8) and ``fuse_program_time_ready_high``
       (an OTP that keeps ``i_otp_ready`` high after each program). The OTP
       model checks the request timing in every test: word 0 in cycle 2 of a
       load, word 1 two cycles after word 0 returns, and no read or program
       request before the second cycle after what it waits for.
   * - Sequencer and registers
     - ``ist_regs_header``, ``ist_regs``, ``ist_regs_misaligned``,
       ``ist_play_stream``, ``ist_result_outstanding``,
       ``ist_play_rate``, ``ist_march_wait``, ``ist_tap_preempt``,
       ``ist_pinbus_preempt``, ``ist_errors``, ``ist_resets``,
       ``ist_irq_contention``, ``ist_faillog_pop``, ``ist_unit_status``,
       ``ist_build_ist0``
   * - Logic BIST
     - ``lbist_signatures`` (all cores, L equal to, shorter and longer than
       the chains), ``lbist_inject``, ``lbist_timing`` (L = 1, N = 1, every
       core alone and all eight, acknowledges at the window, slow falls, run
       time against the formula), ``lbist_overrun`` (slow fall, stuck high,
       never rising, all seen low with the requests still to rise, window 0),
       ``lbist_refuse``, ``lbist_refuse_open`` (a pattern set ending with an
       unacknowledged capture), ``lbist_node_on``, ``lbist_concurrent``
       (cores 0 to 3 under test while a stream tests cores 4 to 7 and a March
       runs), ``lbist_resets``, ``lbist_keyon`` (a sequencer program with
       WAIT_DONE bit 27 and the signatures in the result block), ``lbist_apb``,
       ``lbist_path`` (the closed path and every slot in each build),
       ``lbist_gate``
   * - Test-access lock
     - ``auth_present_vectors`` (the model against the published vectors),
       ``auth_locked``, ``auth_unlock`` (identity, derived key and unlock at
       clk/4 with the status read at once), ``auth_failures``,
       ``auth_nonce_slow``, ``auth_nonce_none``, ``auth_relock`` (AUTH, APB
       and lock-out with the pins streaming and other instructions current),
       ``auth_relock_verify``, ``auth_relock_sequence``, ``auth_open_pins``,
       ``auth_chain_reload`` (relock and TRST part-way through a chain scan),
       ``auth_resets``, ``auth_secrecy`` (one session under two keys),
       ``auth_build_off``, ``auth_gate``
   * - Fail-bitmap upload
     - ``fbm_pins_faults`` (stuck-at, transition and coupling faults, a stuck
       row and a stuck I/O at read latency 1 and 2 on all three controllers,
       one of them not diagnosed, with full FIFOs), ``fbm_pins_bira`` (the
       same repairs with and without diagnosis), ``fbm_pins_rate`` (three
       controllers uploading at once, run time and rate against the plan),
       ``fbm_pins_stream`` (a pattern set through two nodes during an upload,
       then the returned stream again), ``fbm_random`` (random collars,
       faults, algorithms, diagnosed controllers, target and limit),
       ``fbm_mem_boundary`` (more than 256 entries into a buffer across a 4 KB
       boundary), ``fbm_mem_limits`` (a buffer filled exactly, overflow, an
       error response, a disabled writer, size 0, the writer disabled in
       mid-run, a clear while busy), ``fbm_mem_lock`` (the
       sequencer lock, and the build without the sequencer),
       ``fbm_mem_preempt`` (a WAIT_DONE timeout, a TAP preemption and a
       result write error while the writer works), ``fbm_keyon``, ``fbm_limit`` (the limit reached in
       the cycle of a take, the count across Marches, limit 0),
       ``fbm_resets`` (``i_trst_n`` in mid-upload, ``i_rst_n`` on the pins
       and while the writer works, then the next two Marches counted from 0
       by a disabled and an enabled writer), ``fbm_path`` (the closed path
       and every slot against the slot table, with ``lbist_path`` in the
       other builds), ``fbm_off``, ``fbm_default_table`` (rows above 255 and
       failing bits above 31), ``fbm_count_dropped``, ``fbm_count_uploaded``,
       ``fbm_count_reset`` and ``fbm_count_written`` (the counts at 65,535,
       below), ``fbm_mem_channel`` (entries written among the result bursts
       of a sequence, with no wait, a slow address channel, a slow data
       channel and slow responses, and ``FBM_WRITTEN`` polled throughout)
   * - Bus segments
     - ``seg_pins_two_sets`` (parallel mode from both pin pairs: pattern sets
       of different geometry, compare on and off, masks, fields ending in the
       last word, offsets moved between sets, captures on both segments in
       the same cycles), ``seg_mode_change`` (serial, parallel and serial
       again while idle, words on pin pair 1 in serial mode and on both pin
       pairs with the pin-bus enable 0, both latencies
       measured against slot 87, the global segment and ``BUILD``),
       ``seg_path``, ``seg_play_rate`` (a two-lane PLAY at read latency 16
       with no gap on either lane, a padded lane, and a SCAN right after it
       that must wait for the longer segment), ``seg_play_mixed`` (single-lane
       PLAYs, unequal sets finished on one lane, random read latency and
       backpressure), ``seg_lane_unknown``, ``seg_split_pins`` and
       ``seg_split_ist`` (the split six-core target, below),
       ``seg_resets`` (``i_rst_n`` and ``i_trst_n`` during a two-lane PLAY,
       with an access in the first cycle after each),
       ``seg_pinbus_preempt`` (the pin-bus enable set during a two-lane PLAY,
       then words on both pin pairs), ``seg_fbm_upload``
       (fail entries on pin pair 0 while segment 1 streams), and the released
       ``net_*``, ``ist_play_stream`` and ``seg_path`` with
       ``BUS_SEGMENTS`` = 1
   * - Power-budgeted scheduler
     - ``sched_build`` (build bit, slots 85 and 86, idle status and an
       ignored cancel, a March and a logic BIST from one Update-DR, also with
       ``SCHED_EN`` = 0), ``sched_enable_off`` (weights over a budget of 1
       with ``enable`` 0: no check, grants at once, the release 1.1 cycle
       counts and run-time formula, ``running`` and ``total`` polled),
       ``sched_binding`` (three controllers with several groups and a logic
       BIST under a budget that binds, light requests held behind a heavy
       one, status polled), ``sched_four`` (four requests in one cycle under
       a budget that never binds), ``sched_oversize`` (a controller whose
       second group is over the budget and a logic BIST run over it, refused
       with nothing else changed, then weights of 0 under a budget of 0),
       ``sched_cancel`` (a waiting logic BIST cancelled behind a held
       log-only group by APB and from the status segment, an oversize start
       beside the waiting request, WAIT_DONE after the cancel, a node test of
       the returned cores), ``sched_keyon`` (a sequencer program that starts
       every controller and the logic BIST, two at a time, with WAIT_DONE,
       then a WAIT_DONE right after a start, which must not pass during the
       start check),
       ``sched_resets`` (``i_trst_n`` and ``i_rst_n`` while a request waits
       and in the cycle of its grant, with a scan and an APB read in the
       first cycle after each, and a cancel acting in the cycle of the grant
       and in the cycle before), ``sched_cancel_twice`` (a cancel from the
       status segment and one from ``SCHED_CTRL`` in the same cycle, which
       withdraw only the waiting logic BIST request, so the controller
       behind it is granted in the next cycle, then a cancel with only a
       controller waiting and two cancels in one cycle while a run shifts,
       which change nothing), ``sched_start_twice`` (a sequencer program
       whose one-bit scan gives a controller a second start during
       its start check, which is ignored, and cancels the waiting logic BIST
       with the same Update-DR, then logic BIST starts refused for their seed
       with the mask bit set by weight alone, and a start refused for weight
       with analysis on that starts no analysis test), ``sched_paused`` (a
       group that follows a full fail log and starts late) and
       ``sched_release`` (a logic BIST run that overruns at its first
       capture, with a waiting controller granted in the cycle its ``busy``
       falls)
   * - Whole-block random test
     - ``rand_block`` (one scenario a seed, drawn from the seed, with every
       unit running at once: the bus mode and geometry, pattern sets on some
       nodes, logic BIST on cores that no node scans, March runs with random
       microcode and faults on all three controllers, analysis or fail log,
       diagnosis to the pins or to memory, the scheduler, the sequencer or
       the TAP as master with a TAP takeover on some seeds, APB polling,
       random AXI timing, a reset in mid-run on some seeds and Apply, Program
       and a power-on load at the end of some). Every result is checked
       against the C model, and a watchdog in cycles fails a hung seed. CI
       runs the seeds of ``dv/tests/rand.list``, and ``make rand-sweep``
       runs any number of them (below). ``rand_mem_solo`` draws the memory
       side alone, with the TAP as master and no scan. In both tests a
       controller with no failing read, or with one failing memory,
       analysis on and no diagnosis, has every access time checked against
       the March model, which leaves out the cycle after a failing read of a
       latency-2 collar that a read follows.
   * - Resets at the ports
     - ``reset_sys`` (``i_rst_n`` in a fuse load, in a March with a PLAY, a
       read burst outstanding, an APB write in its access phase and a TAP
       scan, and with write responses held, every output checked in each
       cycle of the reset and up to cycle 26 against the reset tables
       (Shikoku-PSN interface specification, Resets), with an access on
       every port from cycle 0, a TCK edge in cycle 0 that must be lost and a
       run started by a write held through the reset) and ``reset_trst``
       (``i_trst_n`` in a setup scan with the chain SIB open, which restarts
       the load, and in a status scan during a March, with pin words up to
       the cut taken and later ones ignored, TCK edges ignored while it is
       low and an APB read that completes at once)
   * - One-cycle reset
     - ``fix_reset_one_cycle`` (``i_rst_n`` sampled low at a single edge:
       with a node enabled, ``BUILD`` read through ``o_apb_prdata`` in
       cycles 0 and 1, in a sequencer WAIT with the next command held in the
       fetch FIFO, then a run right after it, and while the logic BIST waits
       for its grant behind a March group, with the scheduler and logic BIST
       status, the core controls and a scan checked after it, then in a
       March held on a full fail log and in four analysed Marches at
       consecutive offsets, with the controller status and no macro access
       until the load ends. No design assertion may fire.) and
       ``fix_power_up_one_cycle`` (a single reset edge at power-up, from the
       unknown and from a random state, with ``+POWER_UP_HOLD=1``: the reset
       table's control outputs known in cycles 0 and 1, ``BUILD``'s latency
       fields at their reset values from cycle 1)
   * - Pause after a failing read at read latency 2
     - ``fix_lat2_fail_pause`` (memories 8 and 12 of controller 1 in one
       group, a cell stuck at 1 failing one ``r0``: every access one cycle
       after the one before it, except one cycle left out after the next
       read when the failing collar has ``latency2`` set and a read follows,
       and none when a write follows or the collar has ``latency2`` clear)
   * - Pause behind a record register at read latency 1
     - ``fix_lat1_pair_read`` and ``fix_lat1_pair_write`` (memories 8 and 9
       of controller 1 with ``latency2`` clear failing the same ``r0``: one
       cycle left out in the cycle after the compare when a read follows, and
       none when a write follows), ``fix_lat1_one_read`` (memory 8 failing
       alone with room in the FIFO, no cycle left out) and
       ``fix_lat1_full_pause`` (a record waiting behind a full fail log, with
       a read and with a write and a read after the failing one: the pause
       starts when the next read reaches compare and ends in the cycle in
       which the record is taken after an APB pop). Every access time is
       checked against the rule and the March simulator, and the records
       against the simulator's.
   * - Reset from unknown state
     - ``gate_reset_x`` (every control output known after reset and every
       output against the reset tables in the cycle before the first edge,
       in each cycle of the reset and up to cycle 26, also run on the
       netlist by ``make gate``)
   * - Shifts through gated clocks
     - ``gate_gated_shift`` (configuration segments of the global slot, two
       nodes, a controller, a fault FIFO, three collars and the loader written
       with a random value and its complement, read back, and read again after
       they sat closed, then a fuse image from the C encoder with records for
       three memories of each controller, a skip record and an overridden
       record, loaded by a reset, every memory's shadow value read over the
       TAP against the C decoder, a new chain shifted in and read back with
       short configuration segments in the same path, and a close at
       Update-DR that starts no load)
   * - Reset in mid-traffic
     - ``gate_reset_traffic`` (``i_rst_n`` while the sequencer fetches and
       plays a pattern set on lane 0, controller 0 runs a March and an IDCODE
       scan waits in Shift-DR, with every control output known and every
       output against the reset tables from the reset up to cycle 26, an APB
       read and a TCK edge in the first cycle after it, system reads on every
       memory that are dropped until the load ends and taken in the first
       ready cycle, the load ending with the C decoder's content, and a
       pattern set from the pins)

The gate tests reach the design through its ports only, so that ``make
gate`` can run them on the netlist.

``make rand-sweep SEEDS=N FIRST=S JOBS=J`` runs ``rand_block`` on the N
seeds from S (1 unless given), J at a time, on the main simulator unless
``SWEEP_SIM=verilator`` is given, with ``+RAND_SEED`` set to the seed and the
options that every entry of the test in ``dv/tests/rand.list`` shares. It prints the seeds hitting each feature
cross (below), the seconds a seed, the pass and fail counts and every failing
seed, marked known when ``dv/tests/known_failures.list`` names it with its
seed. It fails when a seed fails or a passing seed printed no features.
CI leaves it out. At least 1,000 seeds are run before a release.

The split six-core tests run cores 0 to 2 on segment 0 and cores 4 to 6 on
segment 1 with ``P = 24``, 6-word mask slices and every clock controller at
the released response limit (7, 9 and 11 cycles on each segment). They run
the same cores in serial mode first, from the pins and from the sequencer at
read latency 16, and fail when a node overruns, when a segment carries less
than 95 % stimulus and expected bits, when a pattern costs more than 8 words
of overhead, or when the parallel set takes more than 55 % of the serial
cycles. Gaps in a returned stream count as overhead. ``make seg-figures``
runs both and prints the figures.

The count tests drive every count of the fail-bitmap unit and the writer to
65,535 and close the known issue that no test saturated them (Shikoku-PSN,
Known issues, Diagnosis limits). Their March fails on every read: element 0
writes 0, the fifteen others read it six times each, and I/O 0 of every
enabled memory is stuck at 1. With 256 words a controller this gives 69,120
failing reads in a March of about 24,000 cycles.

- ``fbm_count_dropped`` sets limit 1, so up to three reads a cycle are
  dropped and the count saturates in one March. It must stay at 65,535
  through a second March, ``i_trst_n``, Test-Logic-Reset and writes of
  ``FBM_CTRL``, and a configuration write must clear it and the limit's count.
- ``fbm_count_uploaded`` sends every entry into the disabled writer, which
  takes each at once, so ``uploaded`` and ``FBM_DROPPED`` saturate together.
  Both must stay there through a second March, ``i_trst_n`` and a write of
  ``FBM_CTRL`` with bit 0 clear. A configuration write must clear
  ``uploaded`` alone and a write of ``FBM_CTRL`` with bit 0 set
  ``FBM_DROPPED`` alone, and a short March must then be counted from 0 and
  written from the base.
- ``fbm_count_reset`` sets limit 65,535 and runs two Marches, which puts
  ``uploaded``, ``dropped`` and ``FBM_DROPPED`` at 65,535 together. After
  ``i_rst_n`` the three counts and the configuration must read 0 and every
  writer register its reset value.
- ``fbm_count_written`` fills a buffer of 65,535 entries from a 4K-word
  memory of the default table. The rest must be dropped with ``overflow``,
  and after a write of ``FBM_CTRL`` with bit 0 set the next entries must go
  to the base. At about eight cycles an entry its first March takes about
  550,000 cycles, so it runs in the long list, which CI leaves out.

In every test of the fbm list that writes entries, the testbench follows the
write channel at the ports. An entry burst offered before the response of the
previous one fails the test, because the writer keeps at most one entry in
flight. Every ``FBM_WRITTEN`` read in ``fbm_mem_channel`` must be at most the
number of OKAY responses to entry bursts up to its cycle and at least the
number up to 4 cycles before it.

The scheduler tests also watch the ports. Each March group is counted with
the weight of its enabled collars from the cycle before its first macro
access (``o_mem_ce`` with ``o_mem_ready`` low) to the cycle after its last,
and a logic BIST run with the weight of its cores from its first to its last
``o_core_shift_en``. The sum must stay within the budget in every cycle.

The model is given each group's release, two cycles after its last access,
and each run's length, and it gives every grant cycle. A run's grant is
taken as one cycle before its first shift. A group's grant is taken as two
cycles before its first access, which holds only while the fault FIFO does
not pause the controller first. A pause needs a full FIFO, so we take the
grant from the ports only for a group whose earlier groups in the run made
fewer than ``FIFO_DEPTH`` records. For a later group the first access must
come at least two cycles after the model's grant, and the status polls check
the grant itself. Grants taken from the ports must follow the order of the
requests, come within ``3 D + 1`` cycles of each request, ``D`` being the
longest grant held, and equal the model's grant cycles. Every
``SCHED_STATUS`` read during a run is compared with the model's status in
its access cycle.

For two cancels in one cycle, the ``SCHED_CTRL`` write is timed from the
TAP. Its access phase is put in the cycle before the cancel scan's Update-DR
acts, and the delay of an Update-DR after its rising TCK edge is measured
from an earlier start. With ``lbist_done`` alone enabled, ``o_irq`` must rise
in the cycle after the cancels. The second start of ``sched_start_twice`` cannot come from the TAP,
because two Update-DRs are at least 16 cycles apart. The sequencer's
one-bit scan shifts every captured bit one place toward TDO, so the start bit
takes ``busy`` and the scheduler's cancel bit takes bit 0 of ``total``. The
cancel marks that Update-DR on ``o_irq``, and the test fails unless it acts
within cycles ``u + 1`` to ``u + 8``. Controller 2, started with controller 0
but closed before the one-bit scan, gives ``u``.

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
- The logic BIST gives every selected core exactly ``L`` shifts per load and
  ``N + 1`` loads, with one acknowledged capture between loads and none after
  the last. Its requests rise together once every acknowledge has been seen
  low since the end of the load, and each falls in the cycle after its
  acknowledge. It never shifts under a request, holds its controls low in the
  cycle a core changes hands, and compacts into MISRs equal to reference ones
  in loads 2 to ``N + 1`` only. After each load the next starts or the run
  ends within ``window + 1`` cycles, with the overrun bits the specification
  gives (unbounded, ``L`` up to 3, ``N`` up to 2, two cores, any window, every
  configuration loaded through its segment). The window's bound and the cycle
  of an early end are proved by induction in a proof of their own, together
  with invariants that tie the harness's counters to the unit's step and load
  counters, and the other properties by PDR. Its cover run reaches a full run
  on both cores and both kinds of overrun (depth 70).
- The lock opens only on a verify whose field equals the harness's own
  PRESENT encryption of a challenge taken from the nonce handshake, ready and
  not used before. Three failures in a row lock it out until ``i_rst_n``.
  While it is not open, the TAP owns nothing, sends no strobe to the setup
  network and shows a pin-bus enable of 0 (unbounded, the cipher cut to 3
  rounds, the TAP's pins free). The harness's cipher is checked at 31 rounds
  against the published vectors at elaboration.
- The diagnosis writer and the result writer share the write channel one
  burst at a time. Every entry burst carries the entry held on the input, beat
  ``k`` being bits ``32k+31:32k``, to ``FBM_BASE + 16 * FBM_WRITTEN`` below
  ``FBM_SIZE``. Each response reaches the burst it answers, at most one entry
  write is in flight, and every entry taken counts once, as written or as
  dropped for a reason the specification gives. An offered entry waits for
  the response of at most one earlier entry burst. From then until the writer
  takes it, the channel carries at most one result burst before the entry's
  own and is idle in one cycle at most (unbounded, against result bursts of
  one to four beats with three unanswered and a subordinate that stalls and
  answers freely). With the subordinate stalling an address or a beat at
  most one cycle and answering within two, no entry is refused 24 cycles in a
  row (unbounded). The same proof fails at 23 cycles, so the bound is tight.
- Every failing read that a controller takes reaches the arbiter's output
  with its slot, row, failing bits, element, operation and column, at read
  latency 1 and 2 and across holds (unbounded, three collars). Its cover run
  reaches a latency-2 read tagged across a hold (depth 18).
- The fail-bitmap unit sends each controller's entries once and in order,
  with ``busy`` and ``empty`` as the specification gives them, and on the pins
  a controller's room bit is low for at most 23 cycles (unbounded). Its cover
  run reaches three entries waiting at once, the limit reached in a take and
  a room bit low for 15 cycles on the pins (depth 44).
- The scheduler's running total never exceeds the budget, each granted weight
  is released exactly once, grants follow arrival order with the tie order
  controller 0, 1, 2, logic BIST, and every request is granted within
  ``3 D + 1`` cycles when every grant is released within ``D`` cycles
  (unbounded, ``D`` = 3, two members per requester, the configuration held
  while anything waits or runs).
- In parallel mode every valid word of pin pair ``s`` or lane ``s`` reaches
  segment ``s``'s first node once, in order and in the next cycle, and no word
  crosses from node 3 to node 4, and pin pair 0 returns the fail entries
  in place of segment 0's words when they are selected (unbounded, free pins,
  lanes, node outputs and slot scans).

Each of these properties also runs in the simulator in ``make test``, as
concurrent assertions in the RTL or in checker modules under ``dv/checkers``
that are bound into the top testbench: the node's stimulus order
(``node_order_check``), the parser against a decoder of its own
(``rep_parse_check``), the shadow registers after each load against a decode
of the fuse words read (``rep_chain_check``), every failing read reaching
the fault FIFO once and in order through the hold (``hold_check``), the
logic BIST's loads, captures, window, overrun bits, scan-in and MISRs against
each accepted start (``lbist_check``), the lock against the model of its
states that its proof also uses (``auth_model``), with its own PRESENT-128
and the TAP's gating (``auth_check``), and each controller's entries leaving
the fail-bitmap unit once and in order with their tags (``fbm_check``). The
scheduler's and the pipe's properties are assertions in their RTL. The
diagnosis writer's wait bounds are proved only, with no assertion in the
simulator. The gate netlist runs leave the checkers out.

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
``dv/coverage/shk_cover.sv``, bound into the block's units. Most of them watch
the block's pins, and those of the logic BIST, the lock and the March pauses
watch the units' own control signals. The sequencer's error codes count when
the testbench reads them from ``IST_STATUS``.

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
   * - ``cover_otp_ready_kept``
     - ``i_otp_ready`` is still high in the cycle after a program was taken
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
   * - ``cover_chain_reload``
     - the chain SIB closes on a change of master, so the fuse load restarts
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
   * - ``cover_seg_two_lane_word``
     - the sequencer puts a word on both lanes in one cycle
   * - ``cover_seg_lane1_only``
     - the sequencer puts a word on lane 1 alone
   * - ``cover_seg_scan_after_two_lanes``
     - a SCAN waits for the bus to drain while the two segments' latencies
       differ
   * - ``cover_seg_lane_refused``
     - a PLAY header has a lane field that the mode does not allow
   * - ``cover_seg_parallel_on``
     - the bus changes to parallel mode
   * - ``cover_seg_parallel_off``
     - the bus changes back to serial mode
   * - ``cover_seg_both_pins``
     - both pin pairs carry a valid word in one cycle in parallel mode, with
       the pin-bus enable set
   * - ``cover_seg_pair1_return``
     - pin pair 1 returns a valid word
   * - ``cover_apb_unmapped``
     - an access to an unmapped word address completes with ``pslverr``
   * - ``cover_apb_misaligned``
     - an access to an address that is not a multiple of 4 completes with
       ``pslverr``
   * - ``cover_irq_clear_and_set``
     - a W1C write of ``ist_done`` completes in the cycle in which a write
       response arrives
   * - ``cover_lbist_all_cores``
     - a logic BIST run of all eight cores ends after its last load
   * - ``cover_lbist_shortest``
     - a run with L = 1 and N = 1 ends after its last load
   * - ``cover_lbist_wait_low``
     - the requests rise after a wait for an acknowledge that was still high
       at the end of the load
   * - ``cover_lbist_at_window``
     - the slowest acknowledge arrives in cycle ``e_k + window``
   * - ``cover_lbist_overrun_unacked``
     - a run overruns with the requests up and not acknowledged
   * - ``cover_lbist_overrun_high``
     - a run overruns with an acknowledge never seen low
   * - ``cover_lbist_overrun_unraised``
     - a run overruns with every acknowledge seen low and the requests still
       to rise
   * - ``cover_lbist_refused_cores``
     - a start is refused with ``cores`` 0
   * - ``cover_lbist_refused_seed``
     - a start is refused with ``seed`` 0 and ``cores`` not 0
   * - ``cover_lbist_refused_node``
     - a start is refused only because a selected core's node is enabled,
       busy or driving a control output
   * - ``cover_lbist_start_busy``
     - a start command arrives during a run
   * - ``cover_lbist_sig_idle``
     - the signature SIB opens with no run in progress
   * - ``cover_lbist_sig_locked``
     - an Update-DR would open the signature SIB during a run or a start
   * - ``cover_lbist_wait_done``
     - a WAIT_DONE with bit 27 that waited for the logic BIST ends when the
       run is done
   * - ``cover_lbist_reset``
     - ``i_rst_n`` falls during a run
   * - ``cover_auth_open``
     - the lock is enabled and open
   * - ``cover_auth_locked``
     - the lock is in the locked state
   * - ``cover_auth_locked_out``
     - the lock is in the locked-out state
   * - ``cover_auth_cmd_none``
     - an Update-DR under AUTH with command 0
   * - ``cover_auth_cmd_challenge``
     - an Update-DR under AUTH with the new-challenge command
   * - ``cover_auth_cmd_identity``
     - an Update-DR under AUTH with the read-identity command
   * - ``cover_auth_cmd_verify``
     - an Update-DR under AUTH with the verify command
   * - ``cover_auth_cmd_relock``
     - an Update-DR under AUTH with the relock command
   * - ``cover_auth_cmd_unlisted``
     - an Update-DR under AUTH with a command of 5 to 7
   * - ``cover_auth_verify_match``
     - a verify matches and opens the TAP
   * - ``cover_auth_verify_not_ready``
     - a verify finds no ready challenge
   * - ``cover_auth_verify_open``
     - a verify in the open state
   * - ``cover_auth_lockout``
     - a third failure in a row locks the TAP out
   * - ``cover_auth_relock_apb``
     - a write of ``AUTH_CTRL`` relocks the open TAP
   * - ``cover_auth_relock_command``
     - the AUTH relock command relocks the open TAP
   * - ``cover_auth_relock_verify``
     - a relock in the Update-DR cycle of a verify
   * - ``cover_auth_challenge_pending``
     - a new challenge while a nonce is pending
   * - ``cover_auth_challenge_encrypting``
     - a new challenge while the cipher runs
   * - ``cover_auth_challenge_ready``
     - a new challenge while a challenge is ready
   * - ``cover_auth_nonce_held``
     - a nonce is taken in the first cycle of its request, with
       ``i_auth_nonce_valid`` already high
   * - ``cover_chain_reload_relock``
     - a relock closes the open chain SIB, so the fuse load restarts
   * - ``cover_fbm_overflow``
     - a read of ``FBM_STATUS`` shows ``overflow``
   * - ``cover_fbm_error``
     - a read of ``FBM_STATUS`` shows ``error``
   * - ``cover_sched_waiting``
     - a ``SCHED_STATUS`` read shows a waiting request beside a running one
   * - ``cover_sched_refused_controller``
     - a ``SCHED_STATUS`` read shows a controller refused for weight
   * - ``cover_sched_refused_lbist``
     - a ``SCHED_STATUS`` read shows the logic BIST refused for weight
   * - ``cover_sched_cancel_apb``
     - a write of 1 to ``SCHED_CTRL.cancel``
   * - ``cover_sched_lbist_with_march``
     - a core shifts in the same cycle as a March access
   * - ``cover_entry_wait_fifo_full``
     - a diagnosed failing read waits while the fault FIFO is full
   * - ``cover_entry_room_pause``
     - a diagnosed failing read waits for its entry register
   * - ``cover_tag_latency2_kept``
     - a latency-2 collar's record register keeps its read's tag across a hold
   * - ``cover_fbm_three_waiting``
     - all three entry registers hold an entry at once
   * - ``cover_fbm_back_to_back``
     - the serializer starts an entry in the cycle after the last one ends
   * - ``cover_fbm_early_room_take``
     - a controller takes a read in the cycle its entry register empties
   * - ``cover_fbm_past_limit``
     - a failing read past the limit is counted as dropped
   * - ``cover_fbm_limit_in_take``
     - the limit is reached in the cycle of a take
   * - ``cover_fbm_writer_waits``
     - a memory-target entry waits for the writer
   * - ``cover_diag_written``
     - the writer gets the response of a written entry
   * - ``cover_diag_drop_disabled``
     - the writer drops an entry with its enable 0
   * - ``cover_diag_drop_locked``
     - the writer drops an entry with the sequencer lock set
   * - ``cover_diag_overflow``
     - the writer drops an entry into a full buffer
   * - ``cover_diag_error``
     - an entry's burst gets an error response
   * - ``cover_diag_waits_result``
     - an entry's burst waits while a result burst holds the write channel
   * - ``cover_diag_waits_answer``
     - an entry waits for the response of the one before
   * - ``cover_sched_four_requests``
     - four requests are made in one cycle
   * - ``cover_sched_release_and_grant``
     - a release and a grant in one cycle
   * - ``cover_sched_heavy_holds_light``
     - a waiting request that does not fit holds back a lighter one behind it
   * - ``cover_sched_budget_full``
     - the running total equals the budget
   * - ``cover_sched_reset_waiting``
     - ``i_rst_n`` while a request waits
   * - ``cover_sched_ctrl_refused``
     - a controller start refused for weight
   * - ``cover_sched_lbist_refused``
     - a logic BIST start refused for weight
   * - ``cover_sched_cancel_waiting``
     - a cancel ends a waiting logic BIST run
   * - ``cover_sched_cancel_at_grant``
     - a cancel in the cycle of the logic BIST's grant
   * - ``cover_pause``
     - a controller's ``pausing`` is 1
   * - ``cover_pause_leading``
     - a pause counts at element 0
   * - ``cover_pause_in_row``
     - a pause ends and the next element is a pause
   * - ``cover_pause_mid``
     - a pause counts with an access element after it, up to ``last``
   * - ``cover_pause_trailing``
     - a group's weight is released while the controller stands on a pause
   * - ``cover_pause_held_start``
     - hold keeps the operation before a pause on the bus while the
       sequence stands on the pause
   * - ``cover_pause_hold``
     - hold is high while a pause counts
   * - ``cover_pause_hold_end``
     - hold is high in the last cycle of a pause
   * - ``cover_pause_entry``
     - a fail entry leaves its controller while ``pausing`` is 1
   * - ``cover_pause_refused``
     - a start is refused at once with the start block low, so only for a
       microcode without an access element up to ``last``
   * - ``cover_pause_reset``
     - ``i_rst_n`` falls while a controller pauses
   * - ``cover_pause_trst``
     - ``i_trst_n`` or its synchronized copy is low, with ``i_rst_n`` high,
       while a controller pauses
   * - ``cover_reset_apb``
     - ``i_rst_n`` is low during an APB access phase
   * - ``cover_reset_axi_burst``
     - ``i_rst_n`` falls while a read burst is open

Feature crosses of the random test
----------------------------------

Each scenario of ``rand_block`` samples the covergroup ``rand_cover_cg`` in
``dv/coverage/rand_cover.svh`` after its final checks, and prints the same
values on a ``FEATURES`` line. A seed with ``i_rst_n`` in mid-run gives two
scenarios. Every pair of the features below is crossed, which gives 55
crosses of 283 bins. Three of them cannot be hit, because the TAP takes over
only after a pattern set has come back and never in a scenario with a reset
(``scan_master`` off/takeover, ``master_reset`` takeover/sys and
takeover/trst). ``all_units`` counts the scenarios with pattern
sets, logic BIST, all three controllers, a pause, diagnosis and the
scheduler at once. The few seeds of CI cannot hit every bin, so ``make
coverage`` does not require them, and ``make rand-sweep`` prints how many
seeds hit each bin.

.. list-table::
   :header-rows: 1

   * - Feature
     - Bins
     - Seen when
   * - ``scan``
     - off, on
     - a node carries a pattern set
   * - ``lbist``
     - off, on
     - logic BIST runs on cores that no node scans
   * - ``ctrl0``, ``ctrl1``, ``ctrl2``
     - off, on
     - the controller runs a March
   * - ``pause``
     - off, on
     - a microcode holds a pause
   * - ``diag``
     - none, pins, memory
     - the diagnosis target
   * - ``sched``
     - off, on
     - the scheduler is enabled
   * - ``bus``
     - serial, parallel
     - the bus mode
   * - ``master``
     - tap, sequencer, takeover
     - the TAP, or the sequencer, or the sequencer with the TAP taking the
       network in mid-sequence
   * - ``reset``
     - none, sys, trst
     - ``i_rst_n`` or ``i_trst_n`` falls in mid-run
