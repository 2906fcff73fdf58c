# Shikoku-PSN

Shikoku-PSN is a packetized scan and memory-repair block on a 16-bit test
bus. It serves eight logic cores of up to 16 scan channels each, and 24
repairable SRAMs with two spare rows and two spare I/Os each, on one 64 MHz
clock. A logic BIST retests the cores without stored patterns, and a lock
keeps the TAP shut on a field device until the tester proves that it holds the
device's key. Failing memory reads can be uploaded for diagnosis, a power
budget schedules the concurrent BIST runs, and the bus splits into two
segments that stream side by side. It targets IHP SG13G2.

This is release 1.5.2, release 1.5 with three corrections. The memory ports
are now timed for the SRAM macros that the default table needs, whose read
data arrives up to 10.0 ns after the clock edge, and the specification states
the access time, setup and hold that the block requires of each memory. To
meet them, every collar keeps the record of a failing read in a register and
pauses its controller from registers, so no path runs from the read data to
the memory enables any more. That changes when a read-latency-1 collar pauses
the March (never the sequence of accesses) and added 0.105 mm² of logic area
after layout. The layout now leaves out the port buffers, whose work the
SDC's drivers and loads already describe, and spends the slack beyond the
clock on area, which brings it to 1.526 mm² of logic cells, under the
1.54 mm² aim, with the same constraints and checks. A node's
scan enable now falls in the second cycle of a capture that meets the
previous acknowledge still high, as the specification always said.

Release 1.5 moved the analysis engines' candidate stores, the fault FIFOs
and the sequencer's word buffers into latches behind clock gates, which took
the logic area after layout from 1.598 mm² to 1.464 mm² with nothing changed
at the ports. A random test now
draws a whole-block scenario from each seed and runs every unit at once. The
faults it found were in assertions and in places where the specification was
silent, so the specification now allows a reset of one cycle, names the hold
that a failing read of a read-latency-2 collar causes when a read follows it,
and allows a scan through a fault FIFO's configuration segment only while the
FIFO is idle. Release 1.4 added the March pause for data-retention test and
stated every output's value at each reset, and release 1.3 took area out with
clock gates, measured hold margins and a registered OTP request. Every feature
below is built and runs at the top level, the whole block is laid out at full
size and proved equal to its RTL, and the known issues at the end list what is
still open.

```
  TCK/TMS/TDI/TRST --> shk_tap --+--> shk_cfg setup network --> node, controller, collar, FIFO, loader, LBIST segments
         shk_auth --lock-->      |         ^
  APB4 --> shk_regs              |         | (sequencer scans)
  AXI4 <-- shk_ist --------------+---------+
                    \ bus words, lanes 0 and 1
  pin pair 0 --> shk_pipe in0 --> node0 .. node3 --serial--> node4 .. node7 --> return0 --> pin pair 0
  pin pair 1 --> shk_pipe in1 -------- parallel ------------^      (parallel: node3 --> return0,
                                   |core0 .. |core3          |core4 .. |core7     node7 --> return1 --> pin pair 1)

  shk_mbc[0..2] --ops--> shk_col x8 each --> macro ports
        ^ hold             | fault records
        +-- shk_bira[0..2] <+  (fault FIFO, analysis engine, fail log)
  shk_rep: repair chain through all 24 shadow registers, fuse manager --> OTP
  shk_lbist: PRPG --> scan-in of the selected cores (muxed with the nodes), MISR per core
  shk_auth: nonce --> PRESENT-128 challenge --> verify over AUTH --> TAP open or locked
  shk_fbm: failing reads of the controllers --> fail entries --> pin pair 0, or shk_ist --> AXI buffer
  shk_sched: group and logic BIST weights --> grants within the power budget
```

The specification is `doc/interface.rst`, and the register map for software
is `include/shk_regs.h`. The design review table is `doc/design_review.rst`,
the test plan `doc/test_plan.rst`, and the planted test bugs
`doc/mutants.rst`.

## Features

Everything below runs at the top level in `make test` against the
testbench's behavioural models and the C reference models, with assertions on,
on fixed seeds, some tests from a random initial state of the design, and one
test per group also under Verilator.

- **TAP.** IEEE 1149.1 controller oversampled in `clk`, TCK up to `clk`/4,
  with IDCODE, BYPASS, SETUP, PINBUS and AUTH. TDO and its enable pass through
  latches that open only while TCK is low. TRST and Test-Logic-Reset clear the
  pin-bus enable.
- **Setup network.** 88 slots with separate configuration and status SIBs for
  every node, controller, fault FIFO, collar, the loader, the logic BIST, the
  fail-bitmap unit and the scheduler, the global segment, the repair-chain
  slot, the signature slot and the bus segment slot. SIBs close on a change
  of master, and the chain SIB is locked while a March or an analysis runs or
  the loader owns the chain. A chain SIB closed by a change of master,
  part-way through a scan or not, runs the fuse load again. The closed path
  grew from 83 to 88 bits in every build, an interface change from release
  1.1, and the slots of a unit left out of a build read closed.
- **Packet network.** Eight 16-channel nodes with field extraction at any bit
  offset, mask slices, shift range, compare on (sticky fail, saturating fail
  count) and compare off (responses written into the returned stream, and a
  slice whose expected words a bus gap splits returned unchanged and flagged
  in a sticky `split` bit), the
  capture handshake with window and overrun, framing errors, one-stage bypass
  when deselected, and the reported pin-to-pin latency, with `PIPE_STAGES` 0
  to 2.
- **Bus segments.** Nodes 0 to 3 and 4 to 7 form two segments. In serial
  mode, after reset, segment 1 follows segment 0 and every stream and latency
  is that of the single bus. In parallel mode each segment takes its own pin
  pair or sequencer lane and returns on its own pin pair, segment 1 with its
  own geometry from the bus segment slot, and each segment's latency is
  reported.
- **Memory test.** Three March controllers with 16-element microcode resetting
  to March C-, address order, four backgrounds, fast-row and fast-column
  scrambling with an XOR mask, and groups. An element with no operation is a
  pause of 64 to 32,505,856 cycles in steps of at most a sixteenth, for
  data-retention test. Hold does not stop a pause, a group keeps its power
  weight through it but not through a trailing one, a `pausing` bit shows it
  in the status segment and `BIST_STATUS`, and a microcode with no access
  element up to `last` is refused. Collars with the test mux, read
  latency 1 and 2, compare, and hold on a full fault FIFO with nothing lost or
  repeated. Every collar keeps a failing read's record in a register, and a
  read-latency-1 collar pauses the March from registers only, so no path runs
  from the read data to the memory enables. The arbitrated failing read is registered before the fail encoder.
- **Redundancy analysis.** One engine per controller takes a record per cycle,
  back-to-back records of one memory included, and keeps six candidate
  repairs per memory in a latch register file read in the update stage. It
  starts from the collars' shadow values, held by the chain lock, forces rows
  and I/Os as the specification's rules say, repairs a fault in a replaced
  line with the other kind of spare, and reports status, changed flag and
  solution per memory. With `log_only` set, or `BIRA_EN = 0`, the FIFO is a fail log.
- **Fuse manager.** Power-on load of the 1,024-bit OTP (records with CRC-8,
  skip records, newest record per memory, stop at a bad record with the good
  ones kept), with every memory held until it ends. Apply puts the analysis
  solutions into the shadow registers. Program appends one record per
  unfused memory, covers an interrupted Program's bits with skip records,
  reads every word back and writes the list end last, and refuses what the
  specification's contention table refuses, a Program while an analysis
  runs included. The specification bounds a Program's duration by a formula in
  the chain length, the records, the OTP read latency and its busy time after
  a program, and names the worst case. Each OTP request is decided a cycle
  ahead and held in a register, so no path runs from the position arithmetic
  to the OTP port.
- **Logic BIST.** One 32-bit PRPG with a phase shifter feeds the 16 channels
  of every selected core. A run is `N + 1` loads of `L` shifts with a
  four-phase capture on all selected cores at once between loads, bounded by a
  window from the end of the load, with a per-core overrun that ends the run.
  One 32-bit MISR per core compacts loads 2 to `N + 1` and is read in place
  as the signature segment, locked during a run. Starts on a core whose node
  is enabled, busy or still driving a control are refused. The core ports
  switch between node and logic BIST with no pulse, and scan tests of the
  other cores and March runs go on at the same time. WAIT_DONE bit 27 waits
  for it, and APB shows its status and interrupt.
- **Test-access lock.** With `i_auth_enable` set, the TAP is locked after
  reset. SETUP and PINBUS then act as BYPASS and the pins are ignored, while
  the sequencer and APB work. The AUTH register reads the device identity,
  takes a nonce as challenge, encrypts it with PRESENT-128 under the device
  key as soon as it arrives, and opens the TAP on a verify that matches, in
  the verify's Update-DR cycle. One attempt per challenge, lock-out after
  three failures until reset, and relock by AUTH or APB, which clears the
  pin-bus enable. Neither the key nor the cipher state reaches TDO or APB.
- **Fail-bitmap upload.** With diagnosis on for a controller, every failing
  read also becomes a 128-bit fail entry with its controller, memory,
  element, operation, row, column and failing bits, while the fault records
  still go to the analysis. One entry register per controller sits behind a
  room flop on the arbiter's take, and a round-robin serializer sends whole
  entries either to pin pair 0 as eight framed words, or to a diagnosis
  writer in the sequencer that writes each entry as one 4-beat burst into a
  buffer given over APB, whether or not a sequence runs. Entries past a limit,
  and memory-target entries with the writer disabled, locked, not built,
  full or after an error, are counted as dropped and never hold the March. A
  diagnosed controller stays busy until its last entry has left.
- **Power-budgeted scheduler.** A 4-bit weight per collar and per core and a
  budget. A start whose group or run weighs more than the budget is refused
  and changes nothing else. Each March group and each logic BIST run asks for
  a grant, and grants come in arrival order, one a cycle, while the running
  total fits the budget. A waiting logic BIST run can be cancelled. With the
  enable at 0 every request is granted at once and release 1.1's timing
  holds.
- **In-system sequencer.** SCAN, PLAY, WAIT, WAIT_DONE and END fetched over
  AXI4 in bursts of up to 8 beats with four outstanding, PLAY at one bus word
  per cycle on lane 0, lane 1 or, in parallel mode, one payload word a cycle
  on both lanes, the result block with every write response checked, lock, TAP
  priority, and error codes 1 to 6.
- **Resets.** The specification gives every output's value while `i_rst_n`
  is low, from the first cycle after it and under the TAP reset, and no port
  takes a transfer while the logic behind it is in reset. The tests check
  every output in every cycle of a reset in mid-traffic and make an access
  on every port in the first cycle after it. A reset may be a single edge
  with `i_rst_n` low, which leaves the block as a longer one does, except for
  the latency fields of `BUILD` in cycle 0.
- **Registers.** APB4 map of the specification with the interrupt, W1C status,
  fuse commands behind a key, fail-log head and pop, and the status of every
  unit. The C header is hand-written and a test compiles it into the
  testbench's C side and uses its offsets.
- **Clock gates.** Synthesis turns the shared enable of a register bank into
  the library's integrated clock gate (`sg13g2_lgcp_1`), with at most 16
  registers behind one gate for its single drive strength. The RTL keeps the
  enables of its registers and instantiates gates only for its latch arrays
  (below). A register with a synchronous reset is
  reset with its gate open, which the synthesis report checks on the netlist.
  The block is not scan-inserted. A scan insertion would put the scan-enabled
  gate of the library (`sg13g2_slgcp_1`) in place of each gate.
- **Latch arrays.** The register file behind the engines' candidate stores,
  the fault FIFOs and the sequencer's word buffers keeps each bit in a latch
  (`sg13g2_dlhrq_1`). A write register takes the data at the end of the write
  cycle, and in the high phase of the next cycle the word's clock gates
  (`shk_clock_gate`, the library's `sg13g2_lgcp_1`, one for every 16 latches)
  open its latches, which close with the register's value at the falling
  edge. A read in that cycle passes through the open latches, so the file
  keeps the flop array's cycle behaviour, back-to-back writes and reads of one
  word included. The arrays have no reset, as before.
- **Build options.** `IST_EN`, `BIRA_EN`, `COMPARE_EN`, `LBIST_EN`,
  `AUTH_EN`, `FBM_EN` and `SCHED_EN` builds pass lint, elaboration and a smoke
  test. `BUS_SEGMENTS = 1` builds the single bus of release 1.1 and passes
  lint, elaboration and the network tests.

## Measured results

| Figure | Result | Target | Make target |
| --- | --- | --- | --- |
| Node, 16 channels | 1,879 cells (1,866 in release 1.5) | at most 2,500 | `make synth` |
| Collar, 16K x 64 | 471 cells (394 in release 1.5), with its 75-bit record register | at most 600 | `make synth` |
| Collar, 4K x 64 | 458 cells (379) | at most 600 | `make synth` |
| Collar, 1K x 32 | 318 cells (265) | at most 600 | `make synth` |
| Whole block, synthesis | 71,185 cells and 1.286 mm² (69,208 cells and 1.194 mm² in release 1.5, 71,713 cells and 1.333 mm² in release 1.4), clock met by 0.18 ns (synthesis estimate, slow corner) | 64 MHz | `make synth` |
| Analysis engine, synthesis | 6,231 cells and 0.109 mm² for the largest of the three (7,154 cells and 0.150 mm² in release 1.4), its 1,872-bit store in latches | smaller than release 1.4 | `make synth` |
| Clock gates and latches, synthesis | 1,612 gates of synthesis in front of 8,265 of the 11,801 registers, at most 8 behind one gate, 428 gates of the latch arrays in front of 6,524 of the 6,526 latches, at most 16 behind one, and 4,995 of the 6,051 registers with a reset behind a gate that the reset opens | every reset register reset with its gate open | `make synth` |
| Timing margin | the same design still meets a 14.06 ns clock (90 % of the period), by 0.04 ns | 10 % of the period on every path | `make synth` |
| Paths before repair (ideal clock, wires by fan-out) | worst path 1.465 ns (the registers' written count to `o_axi_awaddr`), from the read data 3.634 ns (into a collar's fail flag), into the memory enables 6.332 ns, no path from the read data to the enables, worst path through the TAP 2.436 ns (TDO latch to `o_tdo`), from a latch array's word through the update back to a register 7.481 ns | every path meets the clock, no path from `i_mem_rdata` to `o_mem_ce` or `o_mem_we` | `make synth` |
| Whole block, layout | with the memory ports constrained by the default table's macros, every net routed (93,451), no router DRC violation, worst setup slack 0.464 ns (slow corner) and 1.996 ns (fast), worst hold slack 0.274 ns (slow) and 0.082 ns (fast), no warning from the timer's constraint checks (no unconstrained end point, latch pins included) | no negative slack at 64 MHz, slow and fast corners | `make pnr` |
| Logic area, layout | 90,000 cells and 1.526 mm² of logic cells, no port buffers (release 1.5.1: 96,496 cells and 1.569 mm² with them, release 1.5: 93,958 cells and 1.464 mm², release 1.4: 96,307 cells and 1.598 mm²) | at most 1.54 mm² | `make pnr` |
| Hold repair, layout | 10,299 delay cells (0.164 mm²) and 2,206 hold buffers (0.016 mm²), none of them for a latch, against 20,989 delay cells (0.32 mm²) in release 1.2 | within the hold budget below | `make pnr` |
| Clock gates, layout | all 1,612 gates kept unchanged, enable checks met by 3.559 ns (setup) and 0.463 ns (hold) at the slow corner, 8.281 ns and 0.205 ns at the fast one | no negative slack | `make pnr` |
| Latch arrays, layout | 6,526 latches, every pin timed. Write register into the open latches: 0.518 ns borrowed of 7.552 ns (slow), 0.370 of 7.712 ns (fast), hold 8.072 ns and 7.869 ns. Read through the latches into the 842 write registers: setup 9.021 ns (slow) and 12.785 ns (fast), hold 0.602 ns and 0.188 ns | no negative slack, no unconstrained latch pin, no added exception | `make pnr` |
| Memory ports, layout | from the read data: setup 3.777 ns and hold 1.198 ns (slow corner), 4.818 ns and 1.936 ns (fast). Into the enables: setup 3.232 ns and hold 0.969 ns (slow), 9.457 ns and 0.162 ns (fast). No path from the read data to the enables at either corner | no negative slack with the specification's memory timing, no such path | `make pnr` |
| Routed netlist equal to the RTL | equivalent, in two proofs (synthesized netlist to RTL in 33 s with synthesis's hints for its 1,612 gates and the 6,526 latches compared as state, routed to synthesized netlist in 5 s, over the 14,565 cones that the layout's high effort rebuilt) | equivalent, no undecided result | `make equiv` |
| Netlist in the simulator | `fuse_repair_flow` (seed 13), `lbist_gate`, `auth_gate`, `fbm_default_table`, `sched_bringup`, `seg_pins_two_sets`, `gate_gated_shift`, `gate_reset_traffic` and `gate_reset_x` pass on the synthesized netlist with its clock gates and latch arrays and on the routed netlist (`NETLIST=` the layout's), default table | one top-level test through every unit, an unlock, a logic BIST run, a diagnosed March, a scheduled test, a parallel-mode test, the setup network and repair chain shifted through gated segments, a reset in mid-traffic, every output at the specification's reset values from x | `make gate` |
| Logic BIST run time | equal to the specification's formula `2 + (N + 1) L + sum(2 + w_k + d_k)` in every run, 7 cycles for L = 1, N = 1 and an acknowledge after one cycle, up to 48 in the longer runs | the formula | `make test` (`lbist_timing`) |
| Logic BIST signatures | equal to the C model's on every core, over four seeds and L equal to, shorter and longer than the chains | the C model | `make test` (`lbist_signatures`, `lbist_inject`) |
| Lock response after a verify | the status scanned right after the verify at TCK = clk/4 shows the TAP open. Ready reads 0 over APB 31 cycles after the nonce is taken and 1 at 34 | the final status at the next Capture-DR, ready from 33 cycles | `make test` (`auth_unlock`) |
| Bus efficiency, six-core test | 95.36 %, 7 words of overhead per pattern | at least 95 %, at most 8 words | `make test` (`net_efficiency`) |
| March C- per group, no fails | 10N cycles | at most 10N + 64 | `make test` (`mem_marchc_*`) |
| March C- on 16K x 64 | 163,840 cycles for N = 16,384 | at most 10N + 64 | `make test-default-table` |
| Pause duration at the macro ports | exactly `D` idle cycles for the shortest code and for mantissas 0 and 15 at exponents 0, 3, 6 and 8 (64 to 31,744 cycles), pauses in a row, leading and trailing | the specification's rule | `make test` (`pause_duration`, `pause_boundaries`) |
| Longest pause code | 32,505,856 cycles for every code, shown by induction on the counter | the specification's rule | `make formal` (`mbc_pause`) |
| Data-retention fault, T = 1,024, N = 64 | March C- (longest gap 253 cycles) and a 768-cycle pause (958) miss it, 1,024-cycle pauses (1,121 at least) find it in all four memories, with repair through Apply and Program | the C model's gaps and outcome | `make test` (`pause_retention`) |
| Program time, OTP latency 8 | 5,613 cycles in the specification's worst case on the default table with ready low 4 cycles after each program (bound 5,641), 5,297 with ready kept high (bound 5,321), and 4,869 in the same case on the small table (bound 4,897) | the specification's bound | `make test-default-table`, `make test` (`fuse_program_time_worst`) |
| Outputs at each reset | every output equal to the specification's table in every cycle of `i_rst_n` in a fuse load, a March with a PLAY and a TAP scan and with write responses held, and of `i_trst_n` mid-scan, with an access on every port from cycle 0 | the table | `make test` (`reset_sys`, `reset_trst`) |
| Capture response limit, six-core stream | no overrun at 7 cycles, overrun at 8 | 7 cycles | `make test` (`net_capture_limit`, `net_capture_late`) |
| Capture under a still-high acknowledge | scan enable low from cycle `c + 2`, the request one cycle after the acknowledge is first seen low but not before `c + 2`, `overrun` set, with the acknowledge first seen one cycle before the CAPTURE and in its cycle, and falling up to 12 cycles later | the specification's rule | `make test` (`net_capture_ack_high`, `net_capture_end_open`) |
| Pause behind a record register, read latency 1 | one cycle left out when two collars fail the same read and a read follows, none when a write follows or the record is taken in the next cycle, and a pause that starts when the next read reaches compare behind a full fail log and ends when the record is taken. Every access time equal to the rule and the March simulator | the specification's rule | `make test` (`fix_lat1_pair_read`, `fix_lat1_pair_write`, `fix_lat1_one_read`, `fix_lat1_full_pause`) |
| Repair rate | 8,933 of 8,933 repairable maps (100.00 %) over 10,000 seeded maps, no false repair | at least 98 % | `make repair-rate` (400 maps in `make test`) |
| Fuse load, full fuse, OTP latency 8 | 1,597 cycles (default table) and 1,247 (small table) over the test's images; first read in cycle 26 of the load | at most 2,000 | `make test-default-table`, `make test` (`fuse_load_timing`) |
| PLAY rate at AXI read latency 16 | 1.00 bus word per cycle | one word per cycle | `make test` (`ist_play_rate`) |
| Split six-core set, two bus segments, P = 24 | 95.36 % on each segment, 7 words of overhead per pattern, 774 of 1,510 serial cycles (51.3 %), the same from the pins and from the sequencer at AXI read latency 16, no overrun with every acknowledge at the released limit | at least 95 % per segment, at most 8 words, at most 55 % of the serial cycles | `make seg-figures` (`seg_split_pins`, `seg_split_ist`) |
| Two-lane PLAY at AXI read latency 16 | 1.00 bus word per cycle on each lane, no gap after the first word | no gap on either lane | `make test` (`seg_play_rate`) |
| Fail entries on the pins, three controllers uploading | 24.3 to 24.5 cycles per entry of each controller, a failing read waits at most 23 cycles for its entry register (worked out from the stated record rule), every entry equal to the C model's | 8 cycles an entry, 24 per controller with three uploading, at most the specification's 23 | `make test` (`fbm_pins_rate`, `fbm_pins_faults`) |
| Fail entries in memory | 399 entries into a buffer across 4 KB boundaries, no burst across one, every entry equal to the C model's | no burst across 4 KB, the C model | `make test` (`fbm_mem_boundary`) |
| Scheduler grants, four requests in one cycle, a budget that never binds | granted 11, 12, 13 and 14 cycles after the Update-DR, one to four cycles after their requests, every March C- group in 10N cycles | each grant within five cycles, 10N + 64 | `make test` (`sched_four`) |
| Scheduler with a budget that binds | the running weight at the ports reaches the budget and never exceeds it, every grant in the C model's cycle and order | never above the budget, arrival order | `make test` (`sched_binding`) |
| Line and branch coverage of the RTL | 97.3 % of lines (1,089 of 1,119), 98.9 % of branches (821 of 830), all 142 cover points hit, with the exclusions of `dv/coverage/exclusions.txt`. The random test's feature crosses are counted by the sweep, not here | at least 90 % | `make coverage` |
| Planted bugs | 62 of 70 killed, 8 proved equivalent, none waived | every row killed or proved, at most two waived | `make mutants` |
| Register-file wrapper | `rf_directed` and `rf_random` pass in both simulators against a flop reference at three sizes, with the read data taken by a flop at the edge that opens a written word. Copies that return the new word in the write cycle, write a cycle late or update the latches with blocking assignments fail (the last in the second simulator only) | the flop array's cycle behaviour | `make test` (`rf_directed`, `rf_random`) |
| Whole-block random test | On this release's RTL, 200 of 200 seeds pass (20,000 to 20,199), every one of the 280 reachable bins of the feature crosses hit, every unit running together in 31 seeds, 5.9 s a seed. On release 1.5's RTL, 1,000 of 1,000 seeds passed (20,000 to 20,999, each scenario drawn from the simulator's seed), every unit running together in 121 seeds, 10.7 s a seed on a loaded machine. Earlier, 1,000 of 1,000 seeds passed on the flop arrays of release 1.4 with the assertion fixes, and 300 of 300 in the second simulator | every seed passes or is listed with its reason | `make rand-sweep` |

The layout of `make pnr` holds 90,000 cells (1.53 mm² of cells, 71.5 % of the
core of a 1,504 um square die) after the clock tree and hold repair. The
ports get no buffers of their own (`DONT_BUFFER_PORTS`), because the SDC
gives every input its driver and every output its load and the timer checks
those paths as they stand. The 6,287 port buffers took 0.046 mm², and without
them the memory ports need 0.020 mm² more hold repair. Every step runs at
the router's high effort, and setup repair gives the slack beyond the clock
back for area (see `tools/README.rst`), which took another 0.021 mm² out and
the worst setup slack from 0.929 ns to 0.464 ns. One clock tree drives every register and latch, gated or not, so the
gates sit inside the balanced tree and the tree buffers the gated nets of the
latch arrays. Its report also gives the reset at 0.464 ns of setup and
0.225 ns of hold slack at the worst corners. A path into an open latch
borrows the time it needs and ends there with zero slack, so the report
takes the worst paths at the other end points and watches the latch arrays
apart: the write register into the latches, with the time borrowed, and the
read through the latches back into the write registers. It fails when one of
these paths is missing, when no latch sits behind a gate, when a path runs
from the read data to the memory enables, when the timer's own constraint
checks give any warning, when a port other than `clk` lacks a minimum or a
maximum delay on either edge, when `clk` is not the specification's 15.625 ns,
when the layout's SDC holds a timing exception that `syn/shk.sdc` does not or
an exception there has no comment giving its reason, when the router's
wiring check finds a fault, when a library limit of slew, capacitance or
fanout is broken, or when the flow takes over an hour. `make synth` likewise
fails on another clock in the SDC, on a node or collar that it cannot find,
and on cell counts that do not add up.

Hold repair pads every end point to a margin over the SDC's 0.1 ns hold
uncertainty: 0.1 ns for paths into registers and 0.16 ns for the output ports,
which the flow applies in a second repair after the clock tree
(`syn/cts_post.tcl`). The margins come from six trial layouts of the gated
design, which lost up to 0.076 ns of hold slack into registers and up to
0.131 ns to the memory ports between the estimate after the clock tree and
the routed, extracted result. The final layout lost at most 0.067 ns and
0.025 ns there (its hold drift lines). The estimates use wire values that
follow the extraction rules (`syn/layer_rc.tcl`), because the platform's
values made the long wires and the top of the clock tree too slow and so
nearly doubled the error at the ports. The hold budget of `make pnr`, by the
class of end point that each repair cell serves:

| End points | Delay cells | Hold buffers | Area |
| --- | --- | --- | --- |
| Memory-port outputs (`o_mem_*`) | 8,026 | 406 | 0.131 mm² |
| Shift and chain bits (segment and shadow registers) | 31 | 1,198 | 0.009 mm² |
| Gated banks | 853 | 395 | 0.016 mm² |
| Latches | 0 | 0 | 0 |
| Clock-gate enables | 10 | 5 | under 0.001 mm² |
| Ungated registers | 1,378 | 198 | 0.023 mm² |
| Other ports | 1 | 4 | under 0.001 mm² |

The memory ports keep their delay cells whatever the margin, because the
macros' hold times are in their output delays: 1.11 ns for the write data,
1.02 ns for the address and 0.55 ns for the enables, the slow corner's, which
one SDC applies at both corners. The system port passes through to the
memory pins with only 0.2 ns of input delay, so most of these cells sit on
those paths. The repair ports change only in cycles without an access and get
no hold, which saved 0.033 mm² in a trial layout.

`make formal` proves, at small sizes, that the analysis candidate update
covers every record and never assigns a spare twice, that the engine feeds
each update with its memory's own state, that every stimulus bit reaches its
channel exactly once and in order and the returned words and `split` are
right (depth 24, three whole patterns), that the fuse record parser agrees
with a decoder written from the specification, that a power-on load leaves
exactly the decoded fuse content in the shadow registers with resets at any
cycle, and that the hold loses and duplicates no record at read latency 1 and
2, with every pause of a latency-1 collar checked against a model of the
stated rule and a reset at any cycle. It also proves that the logic BIST gives each selected core exactly `L`
shifts per load and one acknowledged capture between loads, never shifts
under a request, switches a core only with its controls low, compacts only in
loads 2 to `N + 1` and ends each capture within the window or with overrun
(`L` up to 3, `N` up to 2, two cores), and that the lock opens only on the
encryption of a fresh challenge from the nonce source, locks out after three
failures for good, and leaves the TAP owning nothing and the pin bus disabled
while not open (a three-round cipher behind the TAP's pins). For release 1.2
it proves that every failing read a controller takes reaches the arbiter with
its slot, row, bits, element, operation and column at read latency 1 and 2,
that the fail-bitmap unit sends each controller's entries once and in order
and keeps a controller's room bit low for at most 23 cycles on the pins, that
the diagnosis writer and the result writer share the write channel burst by
burst with every entry counted once and no entry waiting for more than one
result burst, that the scheduler's total never exceeds the budget, every
weight is released once and grants follow arrival order within their bound,
and that in parallel mode every word of a pin pair or lane reaches its own
segment only. For release 1.4 it proves, by induction over every code and the
index widths of both tables, that a pause counter ends after exactly the
code's duration, and within the longest duration if the code changes during
the pause. For release 1.5 it proves, in the multiclock mode with every gate
closed at the start, that the latch register file gives the same read data
as its flop cycle model at every rising edge and in every high phase (four
words of three bits, two gates a word). In the single-clock mode the clock is
free data and a proof could skip a word's write, so the engine, hold and M021
proofs read that cycle model from a proof-only file list in place of the
latch array. All but the node proof are unbounded. Apart from the writer's
wait, the same properties run in every `make test` as concurrent assertions,
in the RTL or in the checkers of `dv/checkers`.

A whole-block random test (`rand_block`) draws one scenario from each seed and
runs every unit at once. A scenario takes the bus mode and geometry, pattern
sets on some nodes (random field layouts, masks, compare on or off, capture
windows, late acknowledges and injected errors), logic BIST on the cores that
no node scans, and March runs on all three controllers with random microcode,
short pauses, read latency 1 and 2 and faults from single cells to beyond the
spares. It adds analysis or a fail log, diagnosis to the pins (only where pin
pair 0 carries no pattern set) or to memory, and the scheduler with random
weights and budget. The sequencer or the TAP is master, the TAP takes over in
mid-sequence on some seeds, APB polls throughout and the AXI timing is
random. Some seeds drop `i_rst_n` or TRST in mid-run and draw a second
scenario, and some end with Apply, Program and a power-on load. Every result
is checked against the C models. A data-retention cell is timed by the stated
rules only on a controller that cannot hold. Elsewhere the March model
takes the access times that the memory model saw, and those gaps are checked
against the stated timing. `rand_mem_solo` runs the memory side alone with
the TAP as master. CI runs the seeds of `dv/tests/rand.list`, and `make
rand-sweep` runs any number outside CI. The seeds found three kinds of
failure, none of them in the logic. Design assertions fired after a reset of
one cycle, so the assertions now take the sampled reset into account and
`fix_reset_one_cycle` and `fix_power_up_one_cycle` reach the case. Records of
a fail log were lost when a sequencer scan passed through the FIFO's
configuration segment, which shifts in place, so the specification now
forbids that scan while the FIFO holds records and the test no longer makes
it. A failing read of a read-latency-2 collar followed by a read holds the
March for a cycle, which the design review had planned and the specification
now states, with `fix_lat2_fail_pause` at the ports.

With an ideal clock before repair, every path meets the clock, and `make
synth` fails if one does not. The worst is 1.465 ns, the read data (from
`i_mem_rdata` into a collar) 3.634 ns, the paths into the memory enables
6.332 ns and the worst through the TAP 2.436 ns. `make synth` also fails
when any path runs from `i_mem_rdata` to `o_mem_ce` or `o_mem_we`. Paths into a latch are reported apart, and
the build fails if one into or out of a latch is negative. The path from the lock through the TAP's
ownership and the restarted fuse load ends at the fuse manager's decision
register, and like every path through the TAP it has at least those 2.436 ns.
The reset is timed in synthesis only to open the clock gates, and its buffer
tree is built in the layout, so its paths are reported apart (1.239 ns
without a tree). Synthesis spends spare slack on area, which is why the
margin is checked by the build at 90 % of the period.

Against release 1.4 and the architecture's estimates (not targets), `make
synth` reports the largest instance of each unit, with its clock gates (those
of synthesis and those of the latch arrays), the registers behind them and
its latches:

| Unit | Cells | Release 1.4 | Gates | Gated registers | Latches | Estimate |
| --- | --- | --- | --- | --- | --- | --- |
| Analysis engine, each | 6,231 | 7,154 | 120 | 0 of 324 | 1,872 | 6,000 |
| Fuse manager | 3,394 | 3,424 | 97 | 531 of 605 | 0 | 2,000 |
| March controller, each | 3,043 | 2,877 | 70 | 452 of 562 | 0 | 1,500, and about 170 for the pause |
| Fault FIFO, each | 950 | 940 | 30 | 102 of 167 | 216 | none given |
| Node, each | 1,879 | 1,871 | 27 | 206 of 355 | 0 | 2,500 (limit) |
| Collar, 16K x 64 | 471 | 387 | 18 | 129 of 137 | 0 | 600 (limit) |
| Setup-network top | 745 | 742 | 26 | 204 of 213 | 0 | 600 |
| Sequencer | 2,828 | 2,773 | 62 | 288 of 452 | 260 | 4,000 |
| Diagnosis writer | 448 | 455 | 1 | 3 of 17 | 0 | 300 |
| Registers | 1,016 | 1,012 | 19 | 140 of 159 | 0 | 1,200 |
| TAP | 209 | 211 | 7 | 44 of 54 | 2 | 400 |
| Logic BIST | 1,942 | 1,932 | 56 | 438 of 482 | 0 | 2,500 |
| Logic BIST port multiplexers | 349 | 346 | 0 | none | 0 | 150 |
| Test-access lock | 1,617 | 1,620 | 18 | 142 of 342 | 0 | 1,600 |
| Fail-bitmap unit | 1,275 | 1,269 | 38 | 282 of 343 | 0 | 2,000 |
| Scheduler | 1,431 | 1,424 | 25 | 188 of 206 | 0 | 1,000 |
| Pipe with both bus segments | 493 | 489 | 5 | 29 of 109 | 0 | 400 for the bus segments |

The engine's area falls from 150,097 µm² to 108,763 µm², each fault FIFO's by
about 4,100 µm² and the sequencer's by about 2,900 µm², although the FIFOs
and the sequencer have a few more cells. Each controller gained a 10-bit tag
register per collar for the records that wait there, and each collar its
record register (75 flip-flops at 16K x 64). The latches take a write register of
one word per array. A trial with 8 latches behind each gate came to about
3,300 µm² more per engine.

## Known issues

- **Little room under the area aim.** The layout's 1.526 mm² of logic cells
  leave 0.014 mm² under the aim of 1.54 mm². The record registers, their tags
  and their clock gates add about 0.09 mm² in synthesis, and the memory
  ports' hold repair is 0.131 mm². Two savings were worked out but not made:
  one row-and-expected register per controller in place of the eight
  collars' own (about 245 flip-flops, 0.012 mm²), and dropping the arbiter's
  one-cycle copy of the taken read (about 232 flip-flops, 0.011 mm²), which
  would move the fault FIFO's and the fail-bitmap unit's intake one cycle
  earlier and change when the March pauses. Synthesis at its high effort took
  0.6 % off the synthesized area in a trial and was proved equivalent, but is
  not used, so no layout has measured it.
- **Gaps in the layout checks.** The report counts the timer's constraint
  warnings in the form that `check_setup` writes them, and the flow's own log
  also warns that the 7.0 ns limit from `clk` to `tck` ends at the data pins
  of the two TDO latches. The path on through an open latch to `o_tdo` is
  then timed from the latch's opening, so the 10 ns from the `clk` register
  to the pad that the SDC's comment states is not checked end to end, and
  the leg from `tck` to `o_tdo` has a maximum delay only, its hold being
  timed against `clk`. The report does not check which library each corner
  read or that the final timing used extracted wires (both are set in the
  config), nor the period of `tck`. `make pnr` does not run the equivalence
  check or the netlist tests, which stay `make equiv` and `make gate`.
- **Output transitions.** Without port buffers an output is driven straight
  from the logic. Under the SDC's load of 0.01 pF the slowest output
  transition is 1.52 ns at the slow corner (`o_apb_prdata[1]`), and 12
  outputs exceed 1.0 ns, against 0.83 ns at most with the buffers. The
  library's 2.51 ns limit is the only bound, because the SDC sets no
  transition limit on the outputs and the integration has stated none.
- **Memory timing.** The SDC gives each class of memory pins the slow
  corner's hold time (the larger) at both corners, because one SDC serves
  both, so the fast corner is padded past the macros' need (0.43 ns there
  against 1.11 ns for the write data). The access times assume a bank
  multiplexer of 0.5 ns and a macro clock balanced with the block's at most
  0.2 ns of transition, which the integration must meet. A collar built for
  read latency 2 still decides a pause from the compare in the same cycle,
  so the specification asks a latency-2 memory for its data within 6.0 ns of
  the edge. The default table builds no such collar, so no layout times that
  path, and the figure is an estimate from release 1.5's hold loop, not a
  measurement.
- **Pause rule.** A read of a latency-1 collar now pauses behind a waiting
  record whether it fails or not, so a run with records waiting behind a full
  FIFO or another collar can take a cycle more or less than in release 1.5.
  The sequence of accesses and every record are unchanged. The pause of a
  latency-2 collar whose record waits behind another collar is stated only
  as "as needed", and the March simulator treats it as the latency-1 rule.
- **Capture checks.** The node proof assumes the handshake closed at every
  CAPTURE and does not check scan enable, so the capture that meets a high
  acknowledge is covered by `net_capture_ack_high` and a node assertion only.
  The stream model still only warns at a START that comes before an
  acknowledge, at a CAPTURE absorbed by an open handshake, and at a framing
  error during a handshake, and no test reaches these. The random test still
  keeps late acknowledges off the last capture.
- **Synthesis margin.** The layout estimate of `make synth` meets the clock
  by 0.18 ns (1.03 ns in release 1.4), on a path from `i_rst_n` to
  `o_axi_wdata`, and the build at 90 % of the period by 0.04 ns (0.02 ns in
  release 1.4). Synthesis trades that slack against area differently from run
  to run (0.002 ns to 0.71 ns in the builds with clock gates). The layout
  meets every path at the slow corner with at least 0.464 ns to spare (1.530
  ns in release 1.4), on the reset's path into the TAP, since its setup
  repair now gives the slack beyond the clock back for area.
- **Area over estimates.** The engine, the fuse manager, the controller, the
  setup-network top, the lock, the logic BIST's port multiplexers, the
  scheduler and the diagnosis writer are over the architecture's estimates, as
  listed above. The scheduler checks each controller's groups at the start
  with an adder tree of its own per requester, and the writer's beat
  multiplexer, address adder and buffer compare take most of its cells. The
  152 multiplexers of the core ports take two cells each in this library,
  which the estimates left out. The engine is still 303 cells over its
  estimate with its store in latches, and its 234-bit write register is a
  plain flip-flop bank that loads every cycle.
- **Banks left without a gate.** Synthesis leaves an enable as a multiplexer
  where the bank is small, the enable is late or gating saves nothing. The
  lock's key register reloads every cycle and its cipher state shares its hold
  path with the final key addition, so neither is gated (200 of the lock's 342
  registers). The few read-only bits of each configuration segment load at
  capture under an enable of their own and keep their multiplexers. The
  Program unit's 32-bit data register came out three cells larger with a gate
  and is written as before.
- **Reset timed in synthesis.** Every register with a reset has the reset in
  its enable, and an enable without timing keeps its multiplexer, so the SDC
  times `i_rst_n` in synthesis as well. Synthesis builds no tree for the reset,
  so `make synth` reports its paths apart and does not fail on them. The
  layout builds the tree and meets them. The ideal-clock report put the reset
  at -0.002 ns in one release 1.3 build and at 0.970 ns in the final one.
- **Hold margins.** The two margins keep 0.024 ns (registers) and 0.029 ns
  (ports) over the largest estimate error seen on six trial layouts, and the
  error moved by about 0.02 ns between runs, so the reserve is thin. The port
  margin is applied by a hook that takes the registers out of a second hold
  repair with a temporary false path and puts them back, because the flow has
  one margin for all end points. With one margin of 0.14 ns for all, a trial
  came to 1.6107 mm², just over the aim. Memory-port hold is timed against an
  ideal capture clock, so it also depends on this block's own clock latency.
  The chain class of the hold budget is found by register name (`*shift_r*`,
  `*shadow_r*`, which also takes the TAP's shift registers), so a renamed
  register would move to another class.
- **Utilization.** The core is 73.8 % full at 60 % utilization, and the die
  shrank with the logic to 1,451 um. The 7,301 pins take every track of the
  edge. The layouts at this setting ran without negative slack, and the
  release 1.0 failure of hold at 60 % came before the clock gates and the
  measured margins.
- **Gates of the latch arrays.** Each gate drives 16 latches, within the load
  that release 1.3 allows the synthesized gates. A layout with one gate per
  234-bit word, whose gated net the clock tree buffers, came to 1.445 mm²
  (0.019 mm² less) with setup slack of 0.683 ns and 2.143 ns, hold slack of
  0.264 ns and 0.096 ns, and about 0.23 ns more latency in the tree. It was
  not proved equal to the RTL or run in the simulator, so the released split
  stays at 16 (`LATCHES_PER_GATE`). The gates of the arrays are told apart
  from those of synthesis by their instance name (`u_cell`).
- **Latch timing.** A path into an open latch borrows time and shows zero
  setup slack, so the worst path of the reports is taken at the other end
  points, and the latch paths are reported apart. The closest latch check is
  the hold of the read through a latch that opens on the same edge at which
  the write register samples it, 0.214 ns at the fast corner.
- **No sign-off beyond the router.** No KLayout DRC or LVS was run on the
  layout and no metal density fill was added.
- **Equivalence limits.** The routed netlist is proved equal to the RTL
  through the synthesized netlist. A direct proof gave no answer within an
  hour. The proof starts from a reset, does not look for glitches on clocks
  and resets or at the crossings from TCK. The reference of the RTL still
  holds x constants where clocked case statements of the TAP, the node and
  the sequencer set a register in several branches, and where a pause
  counter selects its tick by a variable index that the exponent's limit
  keeps in range. They are masked by the register's enable or unreachable,
  but the proof lets the netlist fill them with any value. The proof reads each clock gate as the enable of the registers
  behind it, on synthesis's hints, so the gate's latch and AND are not
  checked as a circuit, and a glitch on a gated clock is left to the cell and
  the layout's enable checks. A planted fault in a gate of a deep unit ended
  with no answer after an hour rather than with a difference, which still
  fails `make equiv`. The latch arrays are compared as state, latch by
  latch. The gate wrapper places the library's gate cell for synthesis, so
  the reference holds that cell too, and the wrapper's behavioural latch and
  AND (what the simulators run) are not proved against it. A reference with
  the behavioural gate gave no answer after 1,458 s of 1,800 and left every
  array latch unpaired. A planted fault that fed one latch from its
  neighbour's write-register bit ended with no answer after 729 s, naming
  that latch as the suspect, which fails `make equiv` but gave no
  counterexample.
- **Netlist runs.** In the simulator without delays a register behind a gate
  would take its edge a few events after the registers on the plain clock,
  which may already show their new values. The netlist runs therefore use a
  copy of the kit's cell models in which every flip-flop drives its outputs
  through a 10 ps buffer, so every edge of a time step lands before any
  register output moves. The array latches, whose enables come from a gate,
  get the same 10 ps buffer, because they open in the same step as the
  registers that read them. `fuse_repair_flow` also passed without it on
  both netlists, so it guards the order of events rather than a seen
  failure. The TDO latches and the gate's own latch keep the kit's models. A
  pass says nothing about timing.
- **Program time bound.** The specification's worst case (an empty list with
  skip records up to bit 587, then 24 records without spares) was found by a
  search over record sets and list ends, which stopped at list ends of 71
  bits, because a later end costs more read cycles than it can gain. It is
  not proved. The tests show the bound and its close value on the cases they
  run (`fuse_program_time_*`). Every timed run keeps `i_otp_ready` high
  while a request waits, so the one cycle that each such wait may add is not
  tested, and no Program from a list end at bit 992 or later was run.
- **Proofs.** The node proof is bounded at depth 24, which holds three whole
  patterns at its size. The load proof shows that a load that ends leaves the
  right content, at three memories and a 64-bit fuse. That every load ends is
  shown by the fuse tests only.
- **OTP request checks.** The OTP model checks every request cycle that the
  specification states, in every test. The first read of a restarted load is
  not checked against its cycle 26, because the load's cycle 0 cannot be seen
  at the ports. A decided request can never meet a restarted load, because
  the chain SIB closes only while the loader is idle, so that half of the drop
  rule is checked by an assertion in the RTL only. `fuse_load_timing` holds
  the load against the specification's two figures, which it repeats. Its
  fuse images are drawn from a seed of their own, so that a process added
  elsewhere in the testbench no longer changes them, and the simulators draw
  different images from it. Every program word is read back before the next
  one, so the bound between two program requests is never reached.
- **Reset tests.** `reset_sys` and `reset_trst` check every output against
  the specification's table in the default build only. The rows that other
  builds change are written into the checks but never run. `o_apb_prdata` is
  checked at six registers, and `o_apb_pslverr` outside access phases. Read
  beats or write responses of bursts issued before a reset are not injected,
  because the specification requires the subordinate to be reset with the
  block. The reset group drives the block's inputs with `force`, so it runs on
  the RTL only, and the netlist runs check the table through `gate_reset_x`
  and `gate_reset_traffic`. The TDO latches open while `i_rst_n` is low, so
  `i_rst_n` now reaches the latch enable next to TCK, and the layout times
  that path like any other, with no check of its own.
- **Pause area.** The pause adds 620 cells to the three controllers (`make
  synth` of release 1.3 with only the pause's files changed, against release
  1.3), over the plan's budget of about 500. The largest controller is 2,877
  cells in the final build, against 2,708. The counter takes about 120 cells
  a controller and the search for the last access element up to `last` about
  66. A tick from a mask and a carry chain shared with the index step were
  tried and were no smaller. Nodes and collars were not changed, but
  synthesis moves their counts with the rest of the block (node 1,871 against
  1,881, collars 387, 391 and 264 against 386, 382 and 265).
- **Pause proofs and checks.** The proof of the pause counter (`make
  formal`, `mbc_pause`) covers the counter with a model of the index
  register. Its wiring into the controller is checked by assertions in
  simulation only. The longest code (31 x 2^20 cycles) is shown by that proof,
  not by a test. The counter's high prescaler bits and tick count have no
  reset, because every pause loads them in its first cycle. The hold tests
  (`pause_hold_lat1`, `pause_hold_lat2`) read the hold signal through the
  bound hold checker to place their cycles, and `pausing` is read over APB,
  which may lag the register by a cycle, so the edges of a pause are judged
  from the macro ports only.
- **Analysis windows.** A March start, a chain-SIB open or a Program while
  `analysis_busy` is 1 and the controller is idle must be refused, but the
  controller stays busy until its records are in the engine, so no test
  reaches that window (`bira_start_refused`, `bira_chain_lock` and
  `fuse_analysis_busy` check that none opens).
- **Checker limits.** The hold checker takes each read's expected data from
  the background on the operation bus, which the collar uses too. The
  default memory table has no latency-2 collar, so latency 2 is tested on the
  small table only, and with analysis on the fault FIFO never fills, so no
  test pauses an analysis run at latency 2.
- **Logic BIST and lock proofs.** The lock proof takes the command and field
  from the lock's data register inside the unit, so the register's layout
  and that it never captures the encrypted challenge are shown by the tests
  only (`auth_secrecy`, `auth_unlock`). Its induction names registers of the
  cipher. The logic BIST proof compares the MISRs during a run, not the order
  in which the signature segment shifts them out, and does not assert the
  refusal status. Its capture window is proved by induction in a separate
  proof, because PDR steps through every count of the window, and that
  induction names the unit's step, load and last-load registers.
- **Node checks during a configuration scan.** The specification lets a
  node's capture request stay high without an acknowledge until its
  configuration is written, and that configuration shifts in place. The
  node's handshake assertions are therefore off whenever its configuration
  SIB is open, also while a pattern set runs with that SIB left open.
- **Cipher lines in coverage.** Verilator 5.052 counts no case arm that
  leaves a function by `return`, so the 16 S-box arms of the cipher read as
  uncovered although every test with a challenge runs them. The same holds
  for four lines of the collar's background function. The fail-bitmap unit's
  three width functions run only at elaboration, so their 10 lines and 6
  branches read as uncovered too. One branch of the scheduler's assertion
  logic, taken when its configuration is shifted while a request waits or a
  group runs, is never reached, because no test does that. Nor is one arm of
  the fuse parser's write position (`write_started` in `shk_rep_parse`),
  which by our reading is taken when a record's last bit and the next
  record's start bit fall in one two-bit parse step. The pause counter's
  assertion logic has a branch for a code that changes during a pause, which
  the specification leaves unspecified and no test does. All of these are
  counted as missed, not excluded.
- **Planted bugs on checker logic.** The draw script skips assertions but
  not the registers that only feed them, so row M061 fell on the reference
  count of the pause counter's assertions. No test can tell it from the
  design, and it is closed by an equivalence proof. The reset changes gave
  one row (M065), because their other lines (the zeroing of data while valid
  is low, and the latch enable that names the reset) take none of the draw's
  operators.
- **Planted-bug draw.** The draw on the logic BIST took its files when the
  port multiplexers still sat in `shk_top`. One of its four rows fell on a
  line of the top that is not logic BIST logic (the controllers' start
  block), and no row lies on the multiplexers, which take none of the draw's
  operators.
- **Planted bugs closed by proof.** Two of the four rows drawn on the bus
  segments (M047, M049) change values that no output can show, a reset value
  of pin pair 1's return register that serial mode masks and the output of
  the slot that is locked in the one-segment build, so they are closed by
  equivalence proofs rather than by tests.
- **Diagnosis limits.** The hold bound of the memory target is stated in
  writer transactions, not cycles. The writer's proof (`ist_diag`) shows its
  part of it against a subordinate that stalls and answers freely: an offered
  entry waits for the response of at most one earlier entry, and then for at
  most one result burst before its own. A bound in cycles is proved
  (`ist_diag_wait`) only against a subordinate that stalls an address or a
  beat at most one cycle and answers within two. There no entry is refused 24
  cycles in a row, and the same proof with a bound of 23 fails. Neither bound
  has an assertion in simulation. The fail-bitmap proof bounds the room bit
  on the pins only, so that a failing read waits for at most three more
  entries of the writer is not proved. The writer's proof does not show that
  the write channel takes turns between the two writers: its result writer,
  like the sequencer's, leaves a cycle idle between bursts, so the diagnosis
  writer always gets in, and a copy of the writer without the turn-taking
  still passed the proof. The uploaded and dropped counts and
  `FBM_DROPPED` are driven to 65,535 in `make test` (`fbm_count_dropped`,
  `fbm_count_uploaded`, `fbm_count_reset`), but `FBM_WRITTEN` reaches its limit
  only in `fbm_count_written`, which takes about 550,000 cycles and runs in
  `make test-default-table`, not in CI. No test changes the fail-bitmap
  configuration while a diagnosed controller is busy, which the
  specification does not allow.
- **Scheduler limits.** The scheduler's proof assumes that the requesters keep
  their protocol (a request held until its grant, configuration unchanged
  while anything waits), which the controllers' and the logic BIST's own
  assertions check in simulation only. The specification gives no pin or
  register that shows a grant in its own cycle, so the tests' port monitor
  takes the grant from a group's first access. Where the fault FIFO can be
  full when a group begins (`sched_paused`), it checks only that the first
  access comes no earlier than two cycles after the C model's grant, and the
  grant itself is bounded by status polls. Whether a start refused for a
  release 1.1 reason clears the idle controller's bit in the logic BIST's
  mask is not defined by the specification and is not tested.
- **Bus segment slot shifts in place.** Like every configuration segment, the
  bus segment slot is shifted in place, so a scan that passes through the
  open slot while a pattern set streams changes the mode bit by bit. The
  specification says so. An update stage would cost about 25 flip-flops.
- **Verilator build.** The testbench's tasks and functions, and those of the
  memory and core models and most checkers, are kept out of line, with the
  models' loops rolled, so the build with the default parameters writes
  about 22 MB of C++ (no file above 2.5 MB) in place of 371 MB, and a compile
  job takes under 1 GiB. The AXI and OTP models stay inlined, because
  Verilator orders a block only by what the block itself reads, and out of
  line their functions read the design's ports too late. The default build
  is compiled at -O1, because its tests run 3.3 to 3.8 times faster than at
  -O0, which repays its longer build (about 4 minutes of processor time)
  over its 216 coverage entries. The engine testbench and the builds with
  parameters run few and short entries, so they stay at -O0 with their C++
  joined into two compile units, about 1.5 to 2 minutes each. The level
  follows from a build's options alone, so the Verilator entries of `make
  test` and `make coverage` share the default build. A build with parameters
  leaves out the test groups that none of its tests belongs to. The test
  runner starts the build with the most entries first, at most two at a time
  in coverage, and starts each build's runs as soon as it is done. Each build
  still compiles Verilator's own runtime files, about 14 s of processor time
  a build.
- **Latch register file checks.** The latch-to-flop proof runs at four words
  of three bits, not at the engines' 234 x 8, and assumes both arrays start
  with the same content. It has no delays, so glitches, skew between `clk`
  and the gated clocks and the latches' timing at the falling edge are left
  to the layout. The engine with latches is argued from the proof and the
  engine proof on the cycle model, not proved in one piece. With a copy whose
  latches update with blocking assignments, `engine_back_to_back` still
  passed in the second simulator and only `engine_random` failed (on the
  wrapper's own assertion), so the wrapper's tests carry that case. Both
  users of the registered-read RAM tie its read enable to 1, so holding the
  read register with the enable low is never run, and a copy that ignored
  the enable could not be told from the design.
- **Elaboration of the gate wrapper.** The elaboration check reads the
  wrapper's behavioural latch and AND (`-U SYNTHESIS`), because it has no
  cell library, so the branch that places the gate cell is read by
  synthesis only.
- **One-cycle reset.** The specification now allows a reset of one cycle,
  which release 1.4 neither allowed nor excluded. Design assertions that
  checked into the next cycle fired after it and now take the sampled reset
  into their condition, and the logic is unchanged. `fix_reset_one_cycle`
  and `fix_power_up_one_cycle` reach it in the main simulator. The second
  simulator does not reproduce the firing even on the old assertions, and
  the reset group and `gate_reset_x` cannot run a one-cycle reset, because
  their check window never opens.
- **Random test limits.** A takeover by the TAP always falls in the WAIT
  before the sequencer's WAIT_DONE, needs a pattern set, and never comes with
  a reset. A reset falls only in a seed's first scenario. With the TAP as
  master, TRST falls after the pattern sets have drained, because TRST clears
  the pin-bus enable, while the logic BIST and the Marches still run. The
  stream model predicts no acknowledge still open at END, so a late
  acknowledge is drawn only with a short window and never at the last
  capture. After a sequencer run the signatures are read only in the
  program's recorded scan. No seed starts from an OTP image with records, so
  analysis never starts from non-zero shadow registers, and the diagnosis
  writer's overflow, error responses and drops are not drawn. On a
  controller with several failing memories or with diagnosis, where the
  specification lets the holds take as long as needed, the access times are
  checked only as gaps never shorter than stated. The test refuses any scan
  through the configuration segment of a unit that runs (controller, fault
  FIFO, collar, logic BIST, fail-bitmap unit, scheduler), which is stricter
  than the specification, whose rule names only the fault FIFO. The sweep
  draws every seed's scenario from the simulator's seed, so a change to the
  test moves the scenarios of all sweep seeds. The CI entries pin theirs with
  `+RAND_SEED` and pin their master, bus mode, reset, takeover and repair end
  with plusargs.


## Building and testing

The test command, which CI runs:

    python3 scripts/ci_stages.py lint test elab mutants formal coverage

It runs the make targets of the same names side by side, gives each a share
of the cores and prints each stage's wall-clock and processor time. `make
lint test elab mutants formal coverage` runs the same checks one after the
other.

The last `.ci/run` on a fresh clone with an empty HOME passed in 37 minutes
33 seconds on eight cores with 320 tests passed, while two layouts and other
simulations shared the machine, so its times are longer than on an idle one:

| Stage | Wall clock | Processor time |
| --- | --- | --- |
| mutants | 37:28 | 56:10 |
| coverage | 32:08 | 79:53 |
| test | 27:11 | 67:35 |
| formal | 27:07 | 9:43 |
| lint | 3:28 | 0:58 |
| elab | 0:04 | 0:02 |

On an idle machine, release 1.5.1 took 17 minutes 55 seconds with 123
minutes of processor time. Held to two cores (`taskset -c 0,1`, which the
stages take as two cores), it passed in 69 minutes 12 seconds with 119
minutes of processor time, against CI's limit of 120 minutes. Coverage ended
last (69:09), after test (49:50), mutants (44:15) and formal (12:13). This
release adds three test entries of about 10 s each and was not run on two
cores.

A test group is a file `dv/tests/GROUP_tests.svh` with a task
`run_GROUP_test`, which `dv/tb/shk_tb.sv` includes and calls, and a list
`dv/tests/GROUP.list`. Its tests are named `GROUP_...`, because the test runner
finds a test's group by that prefix when it leaves unused groups out of a
Verilator build. A new group's call in `shk_tb.sv` sits inside
`` `ifndef SKIP_GROUP_TESTS `` like the others. Without that guard the group is
simply built into every Verilator build.

One test runs with `make test TEST_ARGS="--only pause_duration --out
build/one"`, and any option of `dv/run_tests.py` can be passed the same way.
`make mutants ROWS=M061,M062` runs only the named planted bugs and writes
their outcomes into the result column of `doc/mutants.rst`, while `make
mutants` runs every row, as CI does, and leaves the table as it is.

`make rand-sweep SEEDS=1000 FIRST=20000 JOBS=4` runs the whole-block random
test on 1,000 seeds from 20,000, prints the seeds that hit each feature cross,
the pass and fail counts and every failing seed, and fails on any failure.

`make synth` reports cells per unit and timing, `make pnr` lays out the whole
block and prints its figures, `make equiv` proves the routed netlist equal to
the RTL and `make gate` runs the netlist in the simulator. `make
test-default-table` runs the default memory table and `make repair-rate` the
10,000-map repair rate. None of these runs in CI. The layout's settings and
the constraints are in `syn/`. The tools that run each step, with their
versions, are listed in `tools/README.rst`.
