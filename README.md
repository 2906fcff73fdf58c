# Shikoku-PSN

Shikoku-PSN is a packetized scan and memory-repair block on a 16-bit test
bus. It serves eight logic cores of up to 16 scan channels each, and 24
repairable SRAMs with two spare rows and two spare I/Os each, on one 64 MHz
clock. A logic BIST retests the cores without stored patterns, and a lock
keeps the TAP shut on a field device until the tester proves that it holds the
device's key. Failing memory reads can be uploaded for diagnosis, a power
budget schedules the concurrent BIST runs, and the bus splits into two
segments that stream side by side. It targets IHP SG13G2.

This is release 1.2. It adds the fail-bitmap upload, the power-budgeted
scheduler and the parallel bus segments to release 1.1. Every feature below is
built and runs at the top level, the whole block is laid out at full size and
proved equal to its RTL, and the known issues at the end list what is still
open.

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
  scrambling with an XOR mask, and groups. Collars with the test mux, read
  latency 1 and 2, compare, and hold on a full fault FIFO with nothing lost or
  repeated. The arbitrated failing read is registered before the fail encoder.
- **Redundancy analysis.** One engine per controller takes a record per cycle,
  back-to-back records of one memory included, and keeps six candidate
  repairs per memory in a register file read in the update stage. It starts
  from the collars' shadow values, held by the chain lock, forces rows and
  I/Os as the specification's rules say, repairs a fault in a replaced line
  with the other kind of spare, and reports status, changed flag and solution
  per memory. With `log_only` set, or `BIRA_EN = 0`, the FIFO is a fail log.
- **Fuse manager.** Power-on load of the 1,024-bit OTP (records with CRC-8,
  skip records, newest record per memory, stop at a bad record with the good
  ones kept), with every memory held until it ends. Apply puts the analysis
  solutions into the shadow registers. Program appends one record per
  unfused memory, covers an interrupted Program's bits with skip records,
  reads every word back and writes the list end last, and refuses what the
  specification's contention table refuses, a Program while an analysis
  runs included.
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
- **Registers.** APB4 map of the specification with the interrupt, W1C status,
  fuse commands behind a key, fail-log head and pop, and the status of every
  unit. The C header is hand-written and a test compiles it into the
  testbench's C side and uses its offsets.
- **Build options.** `IST_EN`, `BIRA_EN`, `COMPARE_EN`, `LBIST_EN`,
  `AUTH_EN`, `FBM_EN` and `SCHED_EN` builds pass lint, elaboration and a smoke
  test. `BUS_SEGMENTS = 1` builds the single bus of release 1.1 and passes
  lint, elaboration and the network tests.

## Measured results

| Figure | Result | Target | Make target |
| --- | --- | --- | --- |
| Node, 16 channels | 2,175 cells | at most 2,500 | `make synth` |
| Collar, 16K x 64 | 466 cells | at most 600 | `make synth` |
| Collar, 4K x 64 | 446 cells | at most 600 | `make synth` |
| Collar, 1K x 32 | 331 cells | at most 600 | `make synth` |
| Whole block, synthesis | 91,451 cells, clock met by 0.20 ns (synthesis estimate, slow corner) | 64 MHz | `make synth` |
| Timing margin | the same design still meets a 14.06 ns clock (90 % of the period), by 0.05 ns | 10 % of the period on every path | `make synth` |
| Whole block, layout | every net routed (131,747), no router DRC violation, worst setup slack 1.831 ns (slow corner) and 2.369 ns (fast), worst hold slack 0.554 ns (slow) and 0.131 ns (fast) | no negative slack at 64 MHz, slow and fast corners | `make pnr` |
| Hold loop, layout | setup 1.831 ns and hold 4.065 ns (slow corner), setup 5.485 ns and hold 2.704 ns (fast) | no negative slack | `make pnr` |
| Routed netlist equal to the RTL | equivalent, in two proofs (synthesized netlist to RTL, routed to synthesized netlist) | equivalent, no undecided result | `make equiv` |
| Netlist in the simulator | `fuse_repair_flow` (seed 13), `lbist_gate`, `auth_gate`, `fbm_default_table`, `sched_bringup`, `seg_pins_two_sets` and `gate_reset_x` pass on the synthesized netlist, default table | one top-level test through every unit, an unlock, a logic BIST run, a diagnosed March, a scheduled test and a parallel-mode test, every control output known after reset from x | `make gate` |
| Logic BIST run time | equal to the specification's formula `2 + (N + 1) L + sum(2 + w_k + d_k)` in every run, 7 cycles for L = 1, N = 1 and an acknowledge after one cycle, up to 48 in the longer runs | the formula | `make test` (`lbist_timing`) |
| Logic BIST signatures | equal to the C model's on every core, over four seeds and L equal to, shorter and longer than the chains | the C model | `make test` (`lbist_signatures`, `lbist_inject`) |
| Lock response after a verify | the status scanned right after the verify at TCK = clk/4 shows the TAP open. Ready reads 0 over APB 31 cycles after the nonce is taken and 1 at 34 | the final status at the next Capture-DR, ready from 33 cycles | `make test` (`auth_unlock`) |
| Bus efficiency, six-core test | 95.36 %, 7 words of overhead per pattern | at least 95 %, at most 8 words | `make test` (`net_efficiency`) |
| March C- per group, no fails | 10N cycles | at most 10N + 64 | `make test` (`mem_marchc_*`) |
| March C- on 16K x 64 | 163,840 cycles for N = 16,384 | at most 10N + 64 | `make test-default-table` |
| Capture response limit, six-core stream | no overrun at 7 cycles, overrun at 8 | 7 cycles | `make test` (`net_capture_limit`, `net_capture_late`) |
| Repair rate | 8,933 of 8,933 repairable maps (100.00 %) over 10,000 seeded maps, no false repair | at least 98 % | `make repair-rate` (400 maps in `make test`) |
| Fuse load, full fuse, OTP latency 8 | 1,594 cycles (default table), 1,222 (small table) | at most 2,000 | `make test-default-table`, `make test` (`fuse_load_timing`) |
| PLAY rate at AXI read latency 16 | 1.00 bus word per cycle | one word per cycle | `make test` (`ist_play_rate`) |
| Split six-core set, two bus segments, P = 24 | 95.36 % on each segment, 7 words of overhead per pattern, 774 of 1,510 serial cycles (51.3 %), the same from the pins and from the sequencer at AXI read latency 16, no overrun with every acknowledge at the released limit | at least 95 % per segment, at most 8 words, at most 55 % of the serial cycles | `make seg-figures` (`seg_split_pins`, `seg_split_ist`) |
| Two-lane PLAY at AXI read latency 16 | 1.00 bus word per cycle on each lane, no gap after the first word | no gap on either lane | `make test` (`seg_play_rate`) |
| Fail entries on the pins, three controllers uploading | 24.3 to 24.5 cycles per entry of each controller, a failing read waits at most 23 cycles for its entry register, every entry equal to the C model's | 8 cycles an entry, 24 per controller with three uploading, at most the specification's 23 | `make test` (`fbm_pins_rate`, `fbm_pins_faults`) |
| Fail entries in memory | 399 entries into a buffer across 4 KB boundaries, no burst across one, every entry equal to the C model's | no burst across 4 KB, the C model | `make test` (`fbm_mem_boundary`) |
| Scheduler grants, four requests in one cycle, a budget that never binds | granted 11, 12, 13 and 14 cycles after the Update-DR, one to four cycles after their requests, every March C- group in 10N cycles | each grant within five cycles, 10N + 64 | `make test` (`sched_four`) |
| Scheduler with a budget that binds | the running weight at the ports reaches the budget and never exceeds it, every grant in the C model's cycle and order | never above the budget, arrival order | `make test` (`sched_binding`) |
| Line and branch coverage of the RTL | 97.2 % of lines (1,052 of 1,082), 99.0 % of branches (782 of 790), all 127 cover points hit, with the exclusions of `dv/coverage/exclusions.txt` | at least 90 % | `make coverage` |
| Planted bugs | 43 of 50 killed, 7 proved equivalent, none waived | every row killed or proved, at most two waived | `make mutants` |

The layout of `make pnr` holds 128,296 cells (1.89 mm² of cells, 64.8 % of a
1,750 um square die) after the clock tree, port buffers and hold repair. Its
report also gives the reset at 2.512 ns of setup and 0.398 ns of hold slack at
the worst corners, and the two paths that synthesis flags as the tightest:
memory read data into a controller's address index (3.377 ns at the slow
corner) and the fuse manager's walk field into the OTP address (3.728 ns).

`make formal` proves, at small sizes, that the analysis candidate update
covers every record and never assigns a spare twice, that the engine feeds
each update with its memory's own state, that every stimulus bit reaches its
channel exactly once and in order and the returned words and `split` are
right (depth 24, three whole patterns), that the fuse record parser agrees
with a decoder written from the specification, that a power-on load leaves
exactly the decoded fuse content in the shadow registers with resets at any
cycle, and that the hold loses and duplicates no record at read latency 1 and
2. It also proves that the logic BIST gives each selected core exactly `L`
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
segment only. All but the node proof are unbounded. Apart from the writer's
wait, the same properties run in every `make test` as concurrent assertions,
in the RTL or in the checkers of `dv/checkers`.

`make synth` reports the hold loop (from `i_mem_rdata` through compare, grant
and hold to `o_mem_ce`) at 0.875 ns of slack by its estimate, and the worst
path through the TAP, from the lock state through the TAP's ownership, the
setup network's change of master and the restarted fuse load to the OTP, at
1.233 ns with an ideal clock before repair. Synthesis spends
spare slack on area, which is why the margin is checked by the build at 90 %
of the period.

Against the architecture's estimates (not targets), `make synth` reports:

| Unit | Cells | Estimate |
| --- | --- | --- |
| Analysis engine, each | 10,235 | 6,000 |
| Fuse manager | 4,274 | 2,000 |
| March controller, each | 3,307 | 1,500 |
| Setup-network top | 1,157 | 600 |
| Sequencer | 3,593 | 4,000 |
| Diagnosis writer | 437 | 300 |
| Registers | 1,254 | 1,200 |
| TAP | 251 | 400 |
| Logic BIST | 2,260 | 2,500 |
| Logic BIST port multiplexers | 347 | 150 |
| Test-access lock | 1,766 | 1,600 |
| Fail-bitmap unit | 1,836 | 2,000 |
| Scheduler | 1,657 | 1,000 |
| Pipe with both bus segments | 500 | 400 for the bus segments |

## Known issues

- **Synthesis margin.** The build at 90 % of the period meets its clock by
  0.05 ns. Synthesis trades that slack against area differently from run to
  run (0.02 ns to 0.18 ns in earlier builds), and the layout meets every path
  at the slow corner with at least 1.83 ns to spare.
- **Area over estimates.** The engine, the fuse manager, the controller, the
  setup-network top, the lock, the logic BIST's port multiplexers, the
  scheduler and the diagnosis writer are over the architecture's estimates, as
  listed above. The scheduler checks each controller's groups at the start
  with an adder tree of its own per requester, and the writer's beat
  multiplexer, address adder and buffer compare take most of its cells. The 152 multiplexers of the
  core ports take two cells each in this library, and the lock's flops need a
  multiplexer each to hold, which the estimates left out. About 1,870 of the engine's 1,960 flip-flops are its 8 x 234-bit
  candidate store. The library has no enable flip-flop, so every stored bit
  costs a flip-flop and a multiplexer. Gating the store's write clock would
  save most of the multiplexers, but the library's clock-gate cell is marked
  as not to be used, so the design does not rely on it.
- **Layout area and hold margin.** The layout adds about a quarter to the cell
  area, mostly hold buffers for the 0.2 ns hold margin at the fast corner,
  because nearly every register's feedback path is short. Hold repair stops
  at its buffer limit and the rest is repaired after global routing, so the
  fast-corner hold slack of 0.131 ns (from a collar's shadow register to its
  macro's spare-row port) is below the margin the repair aims for, though not
  negative. At 60 % core utilization hold failed by 0.039 ns in release 1.0,
  so the layout keeps 50 %, and the die grew with the block.
- **No sign-off beyond the router.** No KLayout DRC or LVS was run on the
  layout and no metal density fill was added.
- **Equivalence limits.** The routed netlist is proved equal to the RTL
  through the synthesized netlist. A direct proof gave no answer within an
  hour. The proof starts from a reset, does not look for glitches on clocks
  and resets or at the crossings from TCK. The reference of the RTL still
  holds x constants where clocked case statements of the TAP, the node and
  the sequencer set a register in several branches. They are masked by the
  register's enable, but the proof lets the netlist fill them with any
  value.
- **Fuse Program time.** Program rotates the repair chain and reads every
  programmed word back, several thousand cycles plus the OTP's programming
  time, with every memory blocked throughout. The specification sets no limit.
- **Proofs.** The node proof is bounded at depth 24, which holds three whole
  patterns at its size. The load proof shows that a load that ends leaves the
  right content, at three memories and a 64-bit fuse. That every load ends is
  shown by the fuse tests only.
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
  group runs, is never reached, because no test does that. All of these are
  counted as missed, not excluded.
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
  over its 183 coverage entries. The engine testbench and the builds with
  parameters run few and short entries, so they stay at -O0 with their C++
  joined into two compile units, about 1.5 to 2 minutes each. The level
  follows from a build's options alone, so the Verilator entries of `make
  test` and `make coverage` share the default build. A build with parameters
  leaves out the test groups that none of its tests belongs to. The test
  runner starts the build with the most entries first, at most two at a time
  in coverage, and starts each build's runs as soon as it is done. Each build
  still compiles Verilator's own runtime files, about 14 s of processor time
  a build.

## Building and testing

The test command, which CI runs:

    python3 scripts/ci_stages.py lint test elab mutants formal coverage

It runs the make targets of the same names side by side, gives each a share
of the cores and prints each stage's wall-clock and processor time. `make
lint test elab mutants formal coverage` runs the same checks one after the
other.

The last `.ci/run` on a fresh clone with an empty HOME took 17 minutes 50
seconds on eight cores and used 116 minutes of processor time:

| Stage | Wall clock | Processor time |
| --- | --- | --- |
| coverage | 17:44 | 51:28 |
| test | 10:56 | 32:47 |
| mutants | 13:12 | 22:40 |
| formal | 8:44 | 7:44 |
| lint | 1:37 | 0:51 |
| elab | 0:02 | 0:02 |

The same run held to two cores of that machine (`taskset -c 0,1`, which the
stages take as two cores) passed in 74 minutes with 124 minutes of processor
time, against CI's limit of 120 minutes. Coverage ended last. It gets one job
of the two, so once the other stages have ended one core stays idle for its
last 25 minutes.

A test group is a file `dv/tests/GROUP_tests.svh` with a task
`run_GROUP_test`, which `dv/tb/shk_tb.sv` includes and calls, and a list
`dv/tests/GROUP.list`. Its tests are named `GROUP_...`, because the test runner
finds a test's group by that prefix when it leaves unused groups out of a
Verilator build. A new group's call in `shk_tb.sv` sits inside
`` `ifndef SKIP_GROUP_TESTS `` like the others. Without that guard the group is
simply built into every Verilator build.

`make synth` reports cells per unit and timing, `make pnr` lays out the whole
block and prints its figures, `make equiv` proves the routed netlist equal to
the RTL and `make gate` runs the netlist in the simulator. `make
test-default-table` runs the default memory table and `make repair-rate` the
10,000-map repair rate. None of these runs in CI. The layout's settings and
the constraints are in `syn/`. The tools that run each step, with their
versions, are listed in `tools/README.rst`.
