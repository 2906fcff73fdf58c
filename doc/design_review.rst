Design review
=============

The plan was reviewed twice before and during the design, each time by
readers who worked concrete cases through it. The table keeps each fault that
held, in our own terms, with the fix and the test or run that covers it. The
test names are those of ``make test``. Faults found later, in verification,
are listed after the two reviews in the same form.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 30 25

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covering test or run
   * - F1
     - high
     - At TCK = clk/4, TDO was loaded two to three cycles after the
       synchronized shift edge, 62 to 94 ns after TCK rose, so the host's
       sample at 62.5 ns took every read-back bit late.
     - The shifting register's new bit is on TDO from the same clock edge
       that shifts it, 31 to 47 ns after TCK rises. The specification states
       the ratio of 4 and the output budget.
     - ``setup_idcode_bypass`` (IDCODE and BYPASS at clk/4, sampled on the
       rising edge), ``setup_readback``
   * - F2
     - high
     - Configuration, status and the repair chain shared SIBs, so polling
       BIST or loader status shifted live microcode, collar settings and all
       shadow registers during a March or the fuse load.
     - Separate configuration and status SIBs per unit. The repair chain has
       its own SIB, locked closed while the loader owns the chain.
       Configuration is written only while its unit is idle.
     - ``net_status_poll``, ``mem_status_poll``, ``fuse_refusals`` (loader
       status scanned and the locked chain SIB written during the load, then
       the loaded chain read back)
   * - F3
     - high
     - At read latency 2, with the record register full and back-to-back
       reads, a second read already inside the macro replaced the held data,
       so a fail was lost or logged against the wrong row.
     - Every collar has one record register. A latency-1 collar pauses while
       its register is full and not taken and a read is at compare, and the
       macro keeps that read's data. A latency-2 collar also pauses while an
       access is inside the macro and the register is occupied and not taken,
       or loading.
     - ``mem_hold_lat1``, ``mem_hold_lat2`` with the ``hold_check`` checker,
       and the unbounded hold proof of ``make formal`` (three collars at read
       latency 1 and 2, FIFO depth 2)
   * - F4
     - high
     - A repair installed by Apply lost its changed flag in a verify run, so
       Program wrote no record and the repair was gone at the next power-on.
     - Analysis starts from the current shadow value. Apply sets an unfused
       bit per memory, and Program encodes the shadow value of every unfused
       memory.
     - ``fuse_verify_program``, ``fuse_repair_flow``
   * - F5
     - high
     - A Program cut by reset, or one failed fuse bit, left a record with a
       bad CRC, and every later load stopped before pass 2 and released all
       memories unrepaired.
     - The start bit is written last. A bad CRC stops parsing, but the newest
       good records before it are still loaded and an error is flagged.
       Program is refused after a load error.
     - ``fuse_load_error`` (good records, then a bad CRC or an invalid
       index), ``fuse_program_reset`` (reset after each OTP word of a Program,
       then load)
   * - F6
     - medium
     - After the TAP took the network from the sequencer, the SIBs stayed as
       the sequencer left them, so the TAP's first scan landed in node
       offsets and microcode.
     - Every SIB closes in the cycle after the network changes master.
     - ``setup_sib_owner`` (TAP ownership ending and starting),
       ``ist_tap_preempt`` (the TAP takes the network after the sequence
       opened SIBs, and its first scan reads the closed length)
   * - F7
     - high
     - A 16K x 64 collar with an encoded record register came to about 720
       cells against the limit of 600.
     - A collar keeps its record unencoded, as its row and failing-bit
       vector, and each controller encodes the first and last failing I/O
       and the more-than-two flag once, after its arbiter.
     - ``make synth``, collar cells per collar type
   * - F8
     - medium
     - A full four-phase capture handshake needed 5 + 2d cycles before the
       first shift, and the six-core stream offers 8, so overrun was set on
       every pattern once the clock controller took 3 cycles.
     - Shifting resumes one cycle after the rising acknowledge, the return
       to zero overlaps the next shifts, and the specification states the
       response limit (d of 7 cycles for the six-core stream).
     - ``net_capture_limit`` (d = 7, no overrun), ``net_capture_late``
       (d = 8, overrun)
   * - F9
     - medium
     - The engine estimate of 4,000 cells left out about 1,900 state flops
       and the state select.
     - The estimate is 6,000 cells, and the state may live in a register
       file behind the RAM wrapper.
     - ``make synth`` reports the engine on its own row. The candidate store
       is now read in the update stage, with no forwarding register and no
       copy of the shadow values, which took each engine from 12,244 to
       10,214 cells, still over the estimate (listed in the README)
   * - F10
     - medium
     - A sequencer SCAN right after PLAY captured node status while the last
       slices were still in node 7's pipeline.
     - A SCAN after a PLAY waits for the reported pipe latency, and the
       specification gives the tester the same draining rule.
     - ``ist_play_stream`` (PLAY of the six-core stream, then SCANs with
       record of every node's status against the C stream model)

The fuse capacity (one insertion using every spare of all 24 memories needs
1,168 bits of the 1,024) is a property of the format. Fuse-full reports it.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 30 25

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covering test or run
   * - S1
     - high
     - The shadow registers drive the repair ports directly, so while the
       chain rotated (Apply, Program, or the chain SIB open) a memory in
       system use saw its neighbours' bits as repairs, and a March on another
       controller logged false faults.
     - Every memory is blocked and ``o_mem_ready`` low while the chain SIB is
       open or the loader owns the chain. The chain SIB cannot open during a
       March, a March start is refused while the chain is open or owned, and
       Apply and Program are refused during a March.
     - ``setup_chain``, ``mem_chain_lock``, ``fuse_refusals`` (Apply and
       Program refused during a March, the load and with the chain SIB open,
       every memory held while the loader owns the chain)
   * - S2
     - high
     - A Program cut before a start bit left body bits set behind a zero
       start bit. The next Program appended at the same place, the OTP merged
       the two records, and every later load stopped at a bad CRC.
     - Six ones (start bit, index 31) form a skip record that the loader
       passes over. Program covers a non-blank tail with skip records, last
       one first, and counts them in its fit check.
     - ``fuse_program_reset``
   * - S3
     - high
     - A sense-amplifier fault after an earlier row repair fails in the spare
       row too, and the engine declared the memory unrepairable although a
       spare I/O would repair it.
     - A fault in a replaced row forces its I/Os, and a fault in a replaced
       I/O forces its row. Only a fault in both a replaced row and a replaced
       I/O is unrepairable.
     - ``bira_replaced``, ``engine_replaced_lines``
   * - S4
     - high
     - TDO moved 31 to 47 ns after TCK rose at every rate, inside the high
       phase below about 10.7 MHz, so a host sampling late in the high phase
       read every bit early.
     - TDO and its enable pass through latches transparent while the TCK pin
       is low.
     - ``setup_tdo_timing`` (clk/16 and clk/4)
   * - S5
     - medium
     - TRST left the pin-bus enable set, so the TAP kept ownership, the pins
       kept feeding the bus and open SIBs stayed open.
     - TRST and Test-Logic-Reset clear the pin-bus enable, which ends TAP
       ownership and closes the SIBs.
     - ``setup_trst``, ``net_trst_midscan``
   * - S6
     - medium
     - The changed flags stayed set after Apply, so a second Apply marked
       fused repairs as unfused and Program wrote them again, reaching
       fuse-full on repairs that fit.
     - Apply clears a memory's changed flag once its solution is in the
       shadow register.
     - ``fuse_two_rounds``

Found in verification
---------------------

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 30 25

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covering test or run
   * - V1
     - high
     - A fuse bit that failed to program inside a new record was found by the
       read-back only after the record's start bit was set. A reset before a
       successful retry left a record with a bad CRC at the end of the list,
       so every later load flagged an error and every Program was refused.
     - Every programmed word is read back, a start bit is written only after
       its record read back correctly, and the bit at the old end of the list
       is written last, so the list grows in one step or not at all.
     - ``fuse_mismatch``, ``fuse_mismatch_reload``
   * - V2
     - low
     - The load issued one more OTP read after it ended, so a Program started
       at once could have met a stray read response.
     - The load reads only words it still needs, and an assertion checks that
       the OTP port is idle when the load ends.
     - ``fuse_load_resets``, ``fuse_load_timing`` with the assertion on
   * - V3
     - high
     - A gap on the bus between the two words that carry a compare-off
       node's expected positions moved the earlier word past the insertion
       point, so the returned stream carried a mix of responses and the
       tester's own bits with nothing to mark it.
     - The node returns that slice unchanged and sets the sticky ``split``
       status bit, which the node status segment and ``NODE_STATUS`` report.
       Gaps elsewhere leave the returned data as without them.
     - ``net_compare_split`` (a gap at every word of a crossing field, one
       and two compare-off nodes, compare on, ``COMPARE_EN`` = 0), the node
       proof with its cover run
   * - V4
     - medium
     - A CAPTURE that met the previous acknowledge still high (the
       acknowledge first seen in cycle ``c - 1`` or ``c``) left
       ``o_core_scan_en`` high from ``c + 2`` until the delayed request
       rose, because scan enable was cleared only by the request's rise.
       The stream model allowed either value there, so no test saw it.
     - Scan enable is cleared whenever a capture is armed, and an assertion
       holds it low in the cycle after. The stream model predicts it low
       from ``c + 2``, the request after an acknowledge that falls in
       ``c + 1`` or ``c + 2``, and an open handshake at END.
     - ``net_capture_ack_high`` and ``net_capture_late`` (both fail on the
       block before the fix), ``net_capture_end_open``
   * - V5
     - high
     - The memory ports were constrained with a 1024 x 64 macro's access
       time and no enable setup. The default table's 16K x 64 and 4K x 64
       memories need the 8192 x 32 and 2048 x 64 macros, whose data comes
       1.6 to 2.1 ns later, and their enables need about 1 ns of setup. The
       hold path from the read data through compare and the record arbiter
       to the memory enables then missed the clock at the slow corner.
     - Every collar keeps the record of one failing read in a register, and
       a latency-1 collar pauses from registers only, so no path runs from
       the read data to the enables. The SDC and the specification give each
       controller's access time and each pin class's setup and hold.
     - ``make synth`` and ``make pnr`` (read data and enable paths, no path
       between them), ``fix_lat1_pair_read``, ``fix_lat1_pair_write``,
       ``fix_lat1_one_read``, ``fix_lat1_full_pause``, the hold proof with
       its model of the pause rule

Analysis storage change
-----------------------

The analysis engine was changed to read its candidate store in the update
stage and to take each slot's starting value from the collars' shadow
registers instead of a copy of its own. We worked the cases in which the
shadow registers can change while an analysis still needs them through the
changed plan.

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 30 25

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covering test or run
   * - A1
     - high
     - With the engine reading the live shadow registers, a TAP scan that
       opened the chain SIB after a March ended but before its last record
       was processed would shift new values under the engine, so later
       records of that test would see the wrong replaced lines. The
       controller stays busy until its records are in the engine, so the
       window is closed in this design, but no rule kept it closed.
     - The chain SIB is locked while any controller's ``analysis_busy`` is
       1, and the specification's lock and contention rules say so.
     - ``bira_chain_lock``, the engine's ``a_shadow_held`` assertion
   * - A2
     - high
     - Program rotates the whole repair chain. Requested in the same window,
       it would move every shadow value under the engine.
     - Program is refused with error 5 while any ``analysis_busy`` is 1.
     - ``fuse_analysis_busy``

Logic BIST and test-access lock
-------------------------------

The plan for the logic BIST and the lock on the TAP was reviewed before any of
their design, one reader per unit, each with the requirements, the whole plan
and the released specification. The fixes below are in the specification.

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 30 25

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covering test or run
   * - L1
     - high
     - With L = 1 and N = 2, a clock controller that lowers its acknowledge
       two cycles after the request falls still holds it high at the next
       capture. The unit then counts a stale overrun, skips the capture, or
       waits for a fall that never comes and keeps the core until reset.
     - Each capture waits until every selected acknowledge has been seen
       low before the requests rise. The window counts from the end of the
       load and bounds both the fall and the rise, and its expiry sets
       overrun and ends the run. The run-time formula includes the wait.
     - ``lbist_timing`` (L = 1, slow falls, run time equal to the formula),
       ``lbist_overrun`` (slow fall, stuck high, never rising, then a
       passing run), the logic BIST proof with a free acknowledge
   * - L2
     - medium
     - The first estimate left out the status shift bits, the ownership and
       acknowledge flags, the registered core outputs and stored expected
       signatures with compare, about 3,500 cells against 2,500.
     - The MISRs are the signature segment, shifted in place behind a SIB
       that is locked during a run. No expected signature is stored, and
       software or the tester compares.
     - ``make synth`` reports the unit and its port multiplexers beside
       their estimates
   * - L3
     - medium
     - Two new slots among the old ones, left out of the leave-out build,
       moved released positions and gave the builds different path lengths,
       so one program wrote microcode into the wrong segment.
     - Three slots are appended after the repair chain (80 to 82) in every
       build. With ``LBIST_EN`` = 0 they read closed and never open.
     - ``lbist_path`` in the default and every leave-out build
   * - L4
     - low
     - A node cut off mid-handshake keeps its capture request high while it
       reads idle and disabled. A start on its core was accepted, and at the
       end the port went back to a node driving a request.
     - A start is also refused while a selected core's node drives scan
       enable, shift enable or capture request high.
     - ``lbist_refuse_open``, and the port multiplexer's assertions that no
       core control is high at a change of owner
   * - K1
     - high
     - At TCK = clk/4 the tester's next Capture-DR comes 8 to 13 cycles after
       the verify's Update-DR, inside the 31 rounds of the cipher. It reloads
       the field, so the right answer failed, and three such unlocks locked
       the device out.
     - The nonce is encrypted when it arrives, and ready rises only once the
       result is stored. A verify compares in its Update-DR cycle, and a
       relock in the same cycle wins.
     - ``auth_unlock`` (clk/4, status read at once after the verify),
       ``auth_relock_verify``
   * - K2
     - high
     - A PINBUS session left the pin-bus enable at 1 after the instruction
       changed. A relock then left the pins feeding the nodes of a locked
       device, or aborted the key-on sequence with error 5.
     - Every entry into the locked state clears the pin-bus enable, and the
       TAP's ownership and the pin select are gated by the open state.
     - ``auth_relock`` (relock by AUTH, APB and lock-out with the pins
       streaming and another instruction current, then a sequence)
   * - K3
     - high
     - With the chain SIB open and a chain read part-way, an APB relock
       closed every SIB mid-scan and released all 24 memories with their
       shadow registers shifted by the bits read so far. TRST did the same.
     - Whenever the chain SIB closes other than at Update-DR, the fuse load
       runs again and every memory is held until it ends.
     - ``auth_chain_reload`` (relock and TRST part-way through a chain
       scan), ``setup_trst``
   * - K4
     - medium
     - With a key per device, a field station could not tell which key a
       locked part needs, because every part has the same IDCODE, and each
       wrong guess cost an attempt.
     - A static 64-bit identity is readable through AUTH while locked.
     - ``auth_unlock`` (identity read, key derived in the model, unlocked at
       the first attempt)

Two rules came out of the design and its tests rather than the review. An
overrun whose cores had all been seen low but whose requests were still to
rise had no core to blame, so every selected core is marked in that case and
a run that ends early always shows an overrun. The node's own assertions
failed on a request held without an acknowledge while its configuration was
shifted, which the specification allows, so they are off while its
configuration SIB is open.

Review of the fail-bitmap upload, the scheduler and the bus segments
--------------------------------------------------------------------

The plan for the three features of release 1.2 was reviewed before their
design. The fixes below are in the specification.

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 30 25

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covering test or run
   * - D1
     - high
     - With the memory target, entries could leave only while a sequence
       ran. In an ``IST_EN`` = 0 build, with the sequencer lock set, after a
       TAP preemption, a WAIT_DONE timeout or a write error, the first
       failing read filled the entry register and the March held for ever.
       The target could not be changed while the controller was busy, so
       only ``i_rst_n`` recovered, and every engine result was lost.
     - The diagnosis writer is enabled over APB and works whether a sequence
       runs or not. When it is disabled, not built or locked, when the buffer
       is full and after an error response, entries are counted as dropped
       and never hold the March. Entries past the limit do not use the entry
       register.
     - ``fbm_mem_limits`` (writer disabled, write error, full buffer),
       ``fbm_mem_lock`` (lock set, and the ``IST_EN`` = 0 build),
       ``fbm_mem_preempt`` (TAP preemption and WAIT_DONE timeout),
       ``fbm_limit``, ``fbm_count_dropped``, ``fbm_count_uploaded`` and
       ``fbm_count_reset`` (the counts at 65,535), ``fbm_resets`` (the
       writer's counts after ``i_rst_n``): the March ends and the counts are
       right. The ``fbm`` proof (the room bit low at most 23 cycles on the pins,
       unbounded) and the writer's wait proof ``ist_diag_wait`` (unbounded).
   * - D2
     - high
     - A key-on program waited for a diagnosed controller with WAIT_DONE and
       ended while the controller's last entry was still in flight. The
       run's count was short, and the entry landed at the start of the next
       run's buffer.
     - A diagnosed controller's ``busy`` falls only once its last entry has
       left on the pins or has its write response.
     - ``fbm_keyon`` (last reads failing in several memories, slow write
       responses, the buffer read as soon as the program is done),
       ``fbm_mem_channel`` (entry bursts among result bursts under four
       channel timings, ``FBM_WRITTEN`` against the responses)
   * - D3
     - high
     - Entries of 12 bytes at ``base + 12k`` put a 3-beat burst across every
       4 KB boundary (entry 341 covers bytes 4092 to 4103 of an aligned
       buffer), which AXI4 forbids.
     - Entries of 16 bytes, a 16-byte-aligned base, and the size counted in
       entries.
     - ``fbm_mem_boundary`` (more than 256 entries into a buffer across a
       4 KB boundary, every burst checked by the AXI model)
   * - D4
     - medium
     - A 90-bit entry in six pin words left six bits for the sync field, and
       one serializer shared by three controllers gives each of them one
       entry every 18 cycles, not every six.
     - One 128-bit entry with a 12-bit sync field, eight words on the pins
       and four beats in memory. The plan states eight cycles an entry, and
       24 a controller with three uploading.
     - ``fbm_pins_rate`` (three diagnosed controllers failing at once, every
       entry framed and matched, the rate measured), ``fbm_pins_faults``
   * - P1
     - high
     - A controller checked each group's weight only when the group came up.
       With group 1 over the budget, the run stopped after group 0 and
       reported ``done``, and group 1's memories, never tested, read as
       clean. A logic BIST start that was refused after it had been accepted
       had already cleared its status and signatures.
     - Every weight is checked at the start. The controller checks its eight
       groups in eight cycles while it reads busy, and an oversize start is
       refused as a release 1.1 refusal is, with its bit in the scheduler's
       ``refused`` mask. The logic BIST checks its weight with its other
       refusal reasons.
     - ``sched_oversize`` (a controller with its second group over the
       budget and a logic BIST run over it: refused, status, fail bits,
       signatures and memories unchanged, no access), ``sched_start_twice``
       (a second start during the check is ignored, and a start refused for
       weight with analysis on starts no analysis test)
   * - P2
     - medium
     - A log-only group whose FIFO filled held its weight for as long as
       nobody popped the log. A logic BIST start behind it waited busy and
       owned its cores, and only ``i_rst_n`` could end it.
     - A cancel, from the scheduler's status segment or ``SCHED_CTRL``,
       withdraws a waiting logic BIST request. The run ends refused and
       returns its cores. The progress bound is stated on the condition that
       granted groups drain.
     - ``sched_cancel`` (the cancel behind a held group, then a node test of
       the returned cores and the drained March), ``sched_cancel_twice``
       (both cancels in one cycle, a cancel with only controllers waiting
       and one while the run shifts)
   * - P3
     - low
     - One Update-DR that starts three controllers and the logic BIST makes
       four requests in one cycle. With one grant a cycle the last one waits
       longer than the plan's two cycles.
     - The specification states the grant cycles ``u + 11`` to ``u + 14``,
       which still keep a March C- group within ``10 N + 64``.
     - ``sched_four`` (each grant against the TAP's Update-DR, March C- per
       group within ``10 N + 64``)
   * - P4
     - low
     - From the released per-bit costs the scheduler comes to about 1,000
       cells and the block to about 90,000, which does not fit the released
       die at the utilization that hold repair needs. The plan still gave
       65,000.
     - The estimates are 1,000 cells for the scheduler and about 90,000 for
       the block, and the die is sized for about 128,000 cells after hold
       repair.
     - ``make synth`` and ``make pnr``
   * - B1
     - high
     - The split six-core set at ``P = 12`` with 3-word mask slices carries
       72 of 76 words (94.7 %) per segment. It also leaves the first node of
       each segment four cycles for its clock controller, against the
       released limit of seven, so the released controllers overrun on
       every pattern.
     - Each segment's mask slice is padded to 6 words, which keeps the
       released response limits of 7, 9 and 11 cycles, and the set runs at
       ``P = 24``: 95.4 % per segment and 51 % of the serial cycles.
     - ``seg_split_pins`` and ``seg_split_ist`` (every acknowledge at the
       released limit without overrun, efficiency, overhead and cycle ratio
       against their targets, ``make seg-figures``)
   * - B2
     - high
     - A PLAY on both lanes needs one read beat a cycle. With 16-beat bursts,
       two outstanding and the released 128-byte fetch-ahead, a burst can
       only issue 18 cycles before its first use once 18 words are untaken,
       so reads reach about 0.89 beats a cycle and the split set takes 57 %
       of the serial cycles.
     - Read bursts of at most 8 beats within a 32-byte block, with four
       outstanding, inside the released fetch-ahead and four-word buffer. The
       specification states the burst rule.
     - ``seg_play_rate`` (a two-lane PLAY at read latency 16 with no gap on
       either lane), the AXI model's check of burst length, boundary and
       outstanding reads in every sequencer test

Review of the area plan
-----------------------

The plan for clock gates, the hold-repair margin and the fuse manager's deep
path was reviewed once before the work, by one reader with the requirements
and the whole plan. The plan already holds every fix below.

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 30 25

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covering test or run
   * - G1
     - medium
     - The plan aimed at a fifth less logic area on optimistic counts.
       Recomputed, the gates save about 0.16 to 0.19 mm². About 2,450
       memory-port outputs need about 0.8 ns of delay each for the macros'
       hold time whatever the margin, so hold repair saves only about 0.13
       to 0.17 mm².
     - The hold budget is kept by endpoint class (memory-port outputs, shift
       and chain bits, ungated feedback registers, gated banks), the margin
       is measured on a trial layout of the gated design, and the aim is at
       least 15 % less logic area after layout (at most 1.61 mm²).
     - ``make pnr`` (logic area, gates, delay cells by endpoint class against
       release 1.2)
   * - G2
     - medium
     - A SIB on the main clock feeds a gated segment, whose first bit must
       take the SIB's old value although its clock comes a gate delay later.
       The gate has one size, may not be resized, and can drive many clock
       pins, so the skew grows with its load and shows at the slow corner
       too. The same holds from the loader into the first shadow bit, along
       the repair chain between gated banks, and from core scan-out into the
       MISRs.
     - Synthesis limits the registers behind one gate by the gate's drive.
       The skew is in the hold and setup budget at both corners of the
       layout, and the margin is measured on the gated design. In gate-level
       simulation the gated clock reaches its registers in the same step as
       the clock.
     - ``make pnr`` (no negative setup or hold slack at either corner, the
       gates' enable checks timed), ``gate_gated_shift`` on the netlist in
       ``make gate`` (setup network and repair chain shifted through gated
       segments against the C model)
   * - G3
     - low
     - A register on the fuse manager's deep path delays each OTP request by
       a cycle, so the load ends later, which the plan had not stated. A
       register between the lock and the TAP's ownership would let an
       Update-DR open a SIB in the cycle after an APB relock.
     - The request decision is registered inside the fuse manager, after
       the restart enters it. The specification states the added cycle and
       the new load times, and no register goes between the lock and the
       TAP's ownership.
     - ``fuse_load_timing`` (request cycles and load time),
       ``fuse_request_boundary`` (reset, TRST and a change of master while a
       decided request waits), the relock and TRST tests during a load, the
       lock and repair-chain proofs unchanged

Review of the March pause
-------------------------

The plan for the pause element was reviewed once before the work, by one
reader with the requirements and the whole plan. The plan already holds every
fix below. The reader also took the plan's "last-element flag" for a 17th bit
of each element that a pause code would have to share. The format has no
such flag, because the last element's index is a field of its own, so only
the plan's wording changed.

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 30 25

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covering test or run
   * - R1
     - medium
     - A microcode of pauses only, on a controller with two groups and the
       scheduler on. Group 0 is granted and issues no access, so its weight
       is never released, because the release comes at a group's last
       access. The controller's next request then either overwrites a stored
       weight that stays in the running total until reset, or waits for
       ever with every request behind it queued.
     - A start with no access element from element 0 to ``last`` is refused
       at the start check the released way (``refused`` set, nothing else
       changes), and the specification lists the reason with the others.
     - ``pause_refusal`` (a pause-only microcode and one whose access
       elements all lie past ``last``, with the scheduler on: refused, total
       unchanged, no access, then a normal run)
   * - R2
     - low
     - The plan gave March C-'s longest write-to-read gap as about ``2 N``.
       It is about ``4 N`` (the ``w0`` of ⇑(r1,w0) at address 0 and the
       ``r0`` of ⇓(r0,w1) at the same address), and across a pause the gap
       is ``D`` plus up to about ``3 N`` by the address orders. A test with
       ``T`` between ``2 N`` and ``4 N`` would see March C- find the cell,
       and a "short" pause just below ``T`` would still find it.
     - The plan states ``4 N``. The retention tests take ``T >= 8 N``, a
       finding pause of ``D >= T`` and a short pause of at most ``T - 3 N``
       less the stated cycles, checked with the C model's access times.
     - ``pause_retention`` (``T`` = 1,024 at ``N`` = 64, the C model's
       longest gaps asserted: March C- 253, the short pause 958, the finding
       pause at least 1,121)
   * - R3
     - low
     - The plan budgeted 300 cells. A 25-bit counter per controller, of
       which the address index register gives only 10 to 14 bits, its end
       detect, the code decode and control come to about 400 to 500.
     - The budget is 500 cells for the three controllers, about
       0.006 mm², within the 0.019 mm² that release 1.3 leaves below its
       area aim.
     - ``make synth`` (the controllers' cells against release 1.3),
       ``make pnr`` (logic area at most 1.61 mm²)

Review of the latch candidate store and the whole-block random test
-------------------------------------------------------------------

The plan for holding the analysis engines' candidate stores in latches and
for a random test of the whole block was reviewed once before any design
work, by one reader with the requirements and the whole plan. The plan
already holds every fix below.

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 30 25

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covering test or run
   * - C1
     - medium
     - Controller 2 (``N`` = 1,024) with a retention cell of ``T`` = 8,192
       and a short pause of 4,000, and in the same group a memory with
       three I/Os stuck, uploading to the pins. Each failing read holds the
       controller about 7 cycles, so the cell at address 900 waits about
       12,200 cycles instead of about 5,900 and flips. A C model that times
       the accesses from the stated rules alone predicts no failure, and
       every March, analysis and entry check then mismatches.
     - A seed places a retention cell only on a controller whose run cannot
       hold, or the C model takes the access times that the memory model
       saw, and those times are checked against the stated rules where
       nothing held.
     - ``rand_block``, on the seeds that place retention cells beside
       failing memories or diagnosis (``make rand-sweep``)
   * - C2
     - medium
     - Serial mode, node 3 with compare off, and controller 1 uploading to
       the pins. The return path of pin pair 0 carries the entries, node
       3's responses never reach the pins, and the returned-stream check
       fails on every slice.
     - A seed draws the pin target only where pin pair 0 carries no pattern
       set, and the memory target otherwise.
     - ``rand_block``, whose scenario draw takes the pins only with pin
       pair 0 free, with seeds of both kinds in ``dv/tests/rand.list``
   * - C3
     - medium
     - A word opens on the clock edge at which the write register, the slot
       status and the solution register sample data read from it. With a
       blocking latch model, slot A's latches can take the write register's
       old word (slot C's) before the write register samples, so slot A
       ends with candidates built from slot C's word, depending on the
       simulator's order of events.
     - The latch model updates with a nonblocking assignment, written with
       an event list because one simulator runs a nonblocking assignment in
       ``always_latch`` as a blocking one. The wrapper's test samples its
       read data with a flop at the opening edge in both simulators.
     - ``rf_directed`` and ``rf_random`` in both simulators (a copy with
       blocking latches fails every entry of the second simulator), the
       engine's testbench
   * - C4
     - medium
     - In the single-clock proof mode the clock is free data, so a proof
       can keep a word's gate closed, skip a write, and report a repair
       that leaves a fault uncovered. The wrapper's gate latch and write
       register also start in any state, so a latch-to-flop proof differs
       from the first cycle.
     - The wrapper's proof runs in the multiclock mode with the gates'
       initial state constrained closed. The engine, hold and M021 proofs
       read a cycle model of the register file from a proof-only file
       list.
     - ``make formal`` (``rf_latch``, ``bira_engine``, ``hold``,
       ``hold_cover``, ``mutant_m021``)
   * - C5
     - low
     - One gate per word would drive 234 latch enables, about 36 times the
       load that release 1.3 allows a gate. At the released bits per gate a
       word needs about 36 gates, so the saving is about 0.068 mm², not
       0.09 to 0.1, which leaves about 0.01 mm² below the 1.54 mm² aim.
     - A word's enables are split over gates within the released drive
       limit, or one gate drives a buffered gated net with the tree's delay
       in the timing budget. The saving is restated as 0.07 to 0.09 mm², and
       the aim stays at 1.54 mm².
     - ``make synth`` (engine cells and area), ``make pnr`` (logic area at
       most 1.54 mm², no negative slack at both corners)
