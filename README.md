# Shikoku-PSN

Shikoku-PSN is a packetized scan and memory-repair block on a 16-bit test
bus. It serves eight logic cores of up to 16 scan channels each, and 24
repairable SRAMs with two spare rows and two spare I/Os each, on one 64 MHz
clock. It targets IHP SG13G2.

```
  TCK/TMS/TDI/TRST --> shk_tap --+--> shk_cfg setup network --> node, controller, collar, FIFO, loader segments
                                 |         ^
  APB4 --> shk_regs              |         | (sequencer scans)
  AXI4 <-- shk_ist --------------+---------+
                    \ bus words
  tbus pins ------> shk_pipe in --> node0 --> node1 --> ... --> node7 --> shk_pipe return --> tbus pins
                                      |core0    |core1            |core7

  shk_mbc[0..2] --ops--> shk_col x8 each --> macro ports
        ^ hold             | fault records
        +-- shk_bira[0..2] <+  (fault FIFO, analysis engine, fail log)
  shk_rep: repair chain through all 24 shadow registers, fuse manager --> OTP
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
  with IDCODE, BYPASS, SETUP and PINBUS. TDO and its enable pass through
  latches that open only while TCK is low. TRST and Test-Logic-Reset clear the
  pin-bus enable.
- **Setup network.** 80 slots with separate configuration and status SIBs for
  every node, controller, fault FIFO, collar and the loader, the global
  segment and the repair-chain slot. SIBs close on a change of master, and the
  chain SIB is locked while a March runs or the loader owns the chain.
- **Packet network.** Eight 16-channel nodes with field extraction at any bit
  offset, mask slices, shift range, compare on (sticky fail, saturating fail
  count) and compare off (responses written into the returned stream), the
  capture handshake with window and overrun, framing errors, one-stage bypass
  when deselected, and the reported pin-to-pin latency, with `PIPE_STAGES` 0
  to 2.
- **Memory test.** Three March controllers with 16-element microcode resetting
  to March C-, address order, four backgrounds, fast-row and fast-column
  scrambling with an XOR mask, and groups. Collars with the test mux, read
  latency 1 and 2, compare, and hold on a full fault FIFO with nothing lost or
  repeated. The arbitrated failing read is registered before the fail encoder.
- **Redundancy analysis.** One engine per controller takes a record per cycle,
  back-to-back records of one memory included, and keeps six candidate
  repairs per memory. It starts from the current shadow value, forces rows and
  I/Os as the specification's rules say, repairs a fault in a replaced line
  with the other kind of spare, and reports status, changed flag and solution
  per memory. With `log_only` set, or `BIRA_EN = 0`, the FIFO is a fail log.
- **Fuse manager.** Power-on load of the 1,024-bit OTP (records with CRC-8,
  skip records, newest record per memory, stop at a bad record with the good
  ones kept), with every memory held until it ends. Apply puts the analysis
  solutions into the shadow registers. Program appends one record per
  unfused memory, covers an interrupted Program's bits with skip records,
  reads every word back and writes the list end last, and refuses what the
  specification's contention table refuses.
- **In-system sequencer.** SCAN, PLAY, WAIT, WAIT_DONE and END fetched over
  AXI4 in bursts of up to 16 beats with two outstanding, PLAY at one bus word
  per cycle, the result block with every write response checked, lock, TAP
  priority, and error codes 1 to 6.
- **Registers.** APB4 map of the specification with the interrupt, W1C status,
  fuse commands behind a key, fail-log head and pop, and the status of every
  unit. The C header is hand-written and a test compiles it into the
  testbench's C side and uses its offsets.
- **Build options.** `IST_EN`, `BIRA_EN` and `COMPARE_EN` builds pass lint,
  elaboration and a smoke test.

## Measured results

| Figure | Result | Target | Make target |
| --- | --- | --- | --- |
| Node, 16 channels | 2,132 cells | at most 2,500 | `make synth` |
| Collar, 16K x 64 | 461 cells | at most 600 | `make synth` |
| Collar, 4K x 64 | 441 cells | at most 600 | `make synth` |
| Collar, 1K x 32 | 320 cells | at most 600 | `make synth` |
| Whole block | 87,127 cells, clock met by 0.86 ns (synthesis estimate, slow corner) | 64 MHz | `make synth` |
| Timing margin | the same design still meets a 14.06 ns clock (90 % of the period), by 0.06 ns | 10 % of the period on every path | `make synth` |
| Bus efficiency, six-core test | 95.36 %, 7 words of overhead per pattern | at least 95 %, at most 8 words | `make test` (`net_efficiency`) |
| March C- per group, no fails | 10N cycles | at most 10N + 64 | `make test` (`mem_marchc_*`) |
| March C- on 16K x 64 | 163,840 cycles for N = 16,384 | at most 10N + 64 | `make test-default-table` |
| Capture response limit, six-core stream | no overrun at 7 cycles, overrun at 8 | 7 cycles | `make test` (`net_capture_limit`, `net_capture_late`) |
| Repair rate | 8,912 of 8,912 repairable maps (100.00 %) over 10,000 seeded maps, no false repair | at least 98 % | `make repair-rate` (400 maps in `make test`) |
| Fuse load, full fuse, OTP latency 8 | 1,583 cycles (default table), 1,213 (small table) | at most 2,000 | `make test-default-table`, `make test` (`fuse_load_timing`) |
| PLAY rate at AXI read latency 16 | 1.00 bus word per cycle | one word per cycle | `make test` (`ist_play_rate`) |
| Line and branch coverage of the RTL | 99.5 % of lines, 99.8 % of branches, with the exclusions of `dv/coverage/exclusions.txt` | at least 90 % | `make coverage` |
| Planted bugs | 27 of 30 killed, 3 proved equivalent, none waived | every row killed or proved, at most two waived | `make mutants` |

`make formal` proves, at small sizes, that the analysis candidate update
covers every record and never assigns a spare twice, that the engine feeds
each update with its memory's own state, that every stimulus bit reaches its
channel exactly once and in order (depth 20), that the fuse record parser
agrees with a decoder written from the specification (depth 15), and that
the hold loses and duplicates no record at read latency 1 and 2.

`make synth` reports the hold loop (from `i_mem_rdata` through compare, grant
and hold to `o_mem_ce`) at 1.29 ns of slack. Synthesis spends spare slack on
area, which is why the margin is checked by the build at 90 % of the period.

Against the architecture's estimates (not targets), `make synth` reports:

| Unit | Cells | Estimate |
| --- | --- | --- |
| Analysis engine, each | 12,244 | 6,000 |
| Fuse manager | 4,235 | 2,000 |
| March controller, each | 3,133 | 1,500 |
| Setup-network top | 941 | 600 |
| Sequencer | 3,504 | 4,000 |
| Registers | 755 | 1,200 |
| TAP | 239 | 400 |

## Known issues

- **Area over estimates.** The engine, the fuse manager, the controller and
  the setup-network top are over the architecture's estimates, as listed
  above. Most of the engine is its 8 x 234-bit candidate store. The library
  has no enable flip-flop, so every stored bit costs a flip-flop and a
  multiplexer. Gating the store's write clock took one engine from 12,233 to
  7,292 cells in a trial synthesis, but the library's clock-gate cell is
  marked as not to be used, so the design does not rely on it.
- **Fuse Program time.** Program rotates the repair chain and reads every
  programmed word back, several thousand cycles plus the OTP's programming
  time, with every memory blocked throughout. The specification sets no limit.
- **Proofs not complete.** The second load pass, which shifts the decoded
  fuse content into the repair chain, is checked in simulation against the C
  decoder but not proved. The node and parser proofs are bounded (depth 20
  and 15), and their properties live in the proof harnesses, while the
  top-level tests check the same behaviour against the C models.
- **Layout not run.** `make pnr` does not exist yet, so there is no routed
  timing, no hold check at the fast corner and no netlist equivalence or
  gate-level run. Resets are timed only after placement.
- **Compare off with gaps.** The returned expected positions are unspecified
  when a gap falls inside a compare-off node's field.
- **Analysis start window.** A March start while `analysis_busy` is 1 must be
  refused, but the controller stays busy until its analysis ends, so no test
  reaches that window (`bira_start_refused` checks that none opens).
- **Verilator build.** The testbench's C++ is compiled without optimization
  to keep the build short. The top-level build still takes several minutes.

## Building and testing

The test command, which CI runs:

    make lint test elab mutants formal coverage

`make synth` reports cells per unit and timing (not in CI),
`make test-default-table` runs the default memory table and `make repair-rate`
the 10,000-map repair rate (neither in CI). The tools that run each step, with
their versions, are listed in `tools/README.rst`.
