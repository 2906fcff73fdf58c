# Shikoku-PSN

Shikoku-PSN is a packetized scan and memory-repair block on a 16-bit test
bus. It serves eight logic cores of up to 16 scan channels each, and 24
repairable SRAMs with two spare rows and two spare I/Os each, on one 64 MHz
clock. It targets IHP SG13G2.

```
  TCK/TMS/TDI/TRST --> shk_tap --+--> shk_cfg setup network --> node, controller, collar, FIFO, chain segments
                                 |         ^
  APB4 --> (registers)           |         | (sequencer scans)
  AXI4 <-- (sequencer) ----------+---------+
                    \ bus words
  tbus pins ------> shk_pipe in --> node0 --> node1 --> ... --> node7 --> shk_pipe return --> tbus pins
                                      |core0    |core1            |core7

  shk_mbc[0..2] --ops--> shk_col x8 each --> macro ports
        ^ hold             | fault records
        +-- shk_bira[0..2] <+  (fault FIFO and fail log)
  shk_rep: repair chain through all 24 collars' shadow registers
```

The specification is `doc/interface.rst`. The design review table is
`doc/design_review.rst`, the test plan `doc/test_plan.rst`, and the planted
test bugs `doc/mutants.rst`.

## Features that work today

Everything below runs at the top level in `make test` against the
testbench's behavioural models and the C reference models, with assertions on,
on fixed seeds, some tests from a random initial state of the design, and one
test per group also under Verilator.

- **TAP.** IEEE 1149.1 controller oversampled in `clk`, TCK up to `clk`/4,
  with IDCODE, BYPASS, SETUP and PINBUS. TDO and its enable pass through
  latches that open only while TCK is low. TRST and Test-Logic-Reset clear the
  pin-bus enable.
- **Setup network.** 80 slots with separate configuration and status SIBs for
  every node, controller, fault FIFO and collar, the global segment, and the
  repair-chain slot. Read-back of every field, SIBs closing on a change of
  owner, and the repair-chain SIB locked while a March runs.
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
  repeated. Each controller encodes failing reads into fault records once,
  after its round-robin arbiter.
- **Fault FIFO as fail log.** Records are read and popped through the
  setup network while the March runs.
- **Repair chain.** All 24 shadow registers in one chain, written and read
  through its SIB. Every memory is blocked from the system while the chain is
  open, and a March start is refused then.
- **Build options.** `IST_EN`, `BIRA_EN` and `COMPARE_EN` builds pass lint,
  elaboration and a smoke test.

## Measured results

| Figure | Result | Target | Make target |
| --- | --- | --- | --- |
| Node, 16 channels | 2,145 cells | at most 2,500 | `make synth` |
| Collar, 16K x 64 | 459 cells | at most 600 | `make synth` |
| Collar, 4K x 64 | 441 cells | at most 600 | `make synth` |
| Collar, 1K x 32 | 324 cells | at most 600 | `make synth` |
| Whole block as built | 40,785 cells, clock met by 0.01 ns (synthesis estimate, slow corner) | 64 MHz | `make synth` |
| Bus efficiency, six-core test | 95.36 %, 7 words of overhead per pattern | at least 95 %, at most 8 words | `make test` (`net_efficiency`) |
| March C- per group, no fails | 10N cycles | at most 10N + 64 | `make test` (`mem_marchc_*`) |
| March C- on 16K x 64 | 163,840 cycles for N = 16,384 | at most 10N + 64 | `make test-default-table` |
| Capture response limit, six-core stream | no overrun at 7 cycles, overrun at 8 | 7 cycles | `make test` (`net_capture_limit`, `net_capture_late`) |

Against the architecture's estimates (not targets), `make synth` reports the
setup-network top at 919 cells (estimate 600), each March controller with its
shared fail encoder at 2,941 (estimate 1,500), the TAP at 234 (400) and each
fault FIFO at 1,234. Its "engine" row is the FIFO alone, because the analysis
engine is not built.

## Known issues

- **Not built yet.** The redundancy-analysis engine, the fuse manager
  (power-on load, Apply, Program), the in-system sequencer and the register
  block. Their outputs are driven idle: the OTP and AXI outputs issue nothing,
  every APB access outside reset completes with `pslverr`, and `o_irq` stays low. There is
  no register header yet.
- **No fuse load.** Memories are released as soon as reset ends, with empty
  shadow registers, instead of after the load.
- **Loader segments missing.** Slots 77 and 78 have their SIBs but no segment
  bits, so `setup_readback_loader` fails (listed in
  `dv/tests/known_failures.list`).
- **Analysis off in every build.** With `BIRA_EN = 1` the fault FIFOs still
  act as fail logs, and `log_only` reads 1.
- **Timing margin.** Synthesis meets the clock by only 0.01 ns, on the path
  from the memory read data (input delay 7.3 ns) through compare, arbiter and
  encoder into the FIFO. No layout has been run (`make pnr` does not exist
  yet), and neither have coverage, the formal proofs or netlist equivalence.
- **Area over estimates.** The controller and setup-network top are over the
  architecture's estimates, as listed above.
- **Compare off with gaps.** The returned expected positions are unspecified
  when a gap falls inside a compare-off node's field.
- **Mutants.** The repair chain's share of planted bugs is not drawn yet,
  because its access logic has fewer than three lines that take a fault. Two
  rows are waived, with reasons in `doc/mutants.rst`.
- **Verilator build.** The testbench's C++ is compiled without optimization
  to keep the build short.

## Building and testing

The test command, which CI runs:

    make lint test elab mutants

`make synth` reports cells per unit (not in CI), and `make test-default-table`
runs March C- on the default memory table (not in CI). The tools that run each
step, with their versions, are listed in `tools/README.rst`.
