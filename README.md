# Lunel-LBIST

Lunel-LBIST is an at-speed logic BIST and scan-compression block for one scan
partition of up to 256 chains of 1,024 cells. It decodes a multilevel-Huffman
stream from 16 tester channels or from memory over AXI4 into 64-bit clusters
at one per cycle, shifts 256-bit slices into the chains, pulses four capture
domains, and compacts the responses 16:1 with per-pattern X-masking into the
scan-out pins and a 64-bit MISR. The block is cycle-exact: a Python reference
model predicts every consumed stream word, shift, capture pulse and scan-out
value, and the tests require the RTL to match it with zero deviation.

There are two builds on one core. The tester build (lnl_top_tester) takes its
stream from 16 tester channels and its configuration through an IEEE 1149.1
TAP. The in-field build (lnl_top_infield) reads its stream from memory over
AXI4, is configured over APB4, raises an interrupt and reports to a safety
manager.

```
 chan_in[15:0]                 AXI4 read (in-field)
      |                              |
 [tester ingress]             [AXI reader, 32-word prefetch,
   sync word, 128-word FIFO     delivery every P cycles]
   (register-file macro)
      |  up to 4 x 16b               | 64b
      +--------------+---------------+
     +---------------v-------- pointer loop block --------------+
     | [bit window 128b]--64b view-->[row decoder: 5 codewords] |
     |          ^ consume (one-hot)             | row           |
     |          +-------------------------------+               |
     |                                          v               |
     | [decode tables copy]     [decode controller + stage]     |
     +------^-------------------------------------|-------------+
 [profile tables]                                 |
   two banks               [command former] <-----+ stage
                                    |             | records, expect words
                                    | commands    |
                     (cmd FIFO 64 and literals    v
                      in register-file macros)  (records 3, expect 4)
                                    |                      |
                            [slice assembler + PRPG]       |
                              ping-pong of 2 slices        |
                                    | slices               v
                            [scan sequencer] ----> scan_in[255:0], scan_enable
                               |           |
                    [capture clock]   [X-mask compactor] <---- scan_out[255:0]
                     4 clock gates         |  16 bits
                          |                +--> chan_out[15:0] (tester)
                   domain_clk[3:0]         +--> MISR, response checker, fail log

 tester: tck/tms/tdi/tdo/trst_n --> [TAP] --> [register file]
 in-field: APB4 --> [APB slave] --> [register file] --> irq, sm_* ports
```

## Features

Everything listed here is built and covered by `make test`, except the
clock-gate cell mapping, which `make synth` checks.

- Tester ingress with sync-word start, a 128-word stream FIFO and a window
  that takes up to four stream words a cycle. The stream FIFO, the command
  FIFO and its literal store keep their entries in the platform's 1R1W
  register-file macro, with the head and next entries in flops, so the
  schedule is the same as with flop storage.
- AXI4 read master with a descriptor, INCR bursts that never cross 4 KB,
  several bursts outstanding, a 32-word prefetch FIFO with each word's
  response beside it, bursts of up to 16 beats (half the prefetch FIFO),
  delivery every P cycles from a start delay, bus-error and underrun
  detection where a word is needed, a session tag on the read ID, and a
  draining status that refuses a new start and locks the stream registers.
  Every AXI and APB output comes straight from a flop.
- 128-bit bit window shifted by a one-hot consumed count, with its next 64
  bits straight from flops.
- Row decoder of a canonical Huffman code of up to 32 codewords of up to 16
  bits: per cycle a Cell and a Length codeword, a fail-cluster codeword and up
  to four Block codewords with their raw blocks, up to four Block codewords,
  or one raw field.
- Double-buffered profile tables with commit validation, swap at a pattern
  header and activation while idle.
- 64-bit internal-XOR LFSR (x^64 + x^4 + x^3 + x + 1) with a 64-output phase
  shifter whose extra input is one of 32 selectable cells, normal or inverted.
- Decode controller with pattern headers, all four mask modes, groups split
  across pattern boundaries, the short last cluster, expect sections and
  framing errors, one command a cycle through a formation stage. Window,
  decoder and controller form one block per build with flat ports
  (lnl_decode_loop_tester, lnl_decode_loop_infield), which keeps its own copy
  of the active decode tables, for layout as a hardened macro.
- Slice assembler at one cluster per cycle into a two-slice ping-pong, LBIST
  fill from the PRPG and reseed at the LBIST-to-stream hand-over.
- Scan sequencer with load and unload overlap, whole-tick stalls, compare
  unloads, scan-enable setup and hold of 4 to 64 cycles, the LOS scan-enable
  fall at the launch edge, and LBIST-only sessions.
- Capture clock controller with four glitch-free clock gates, LOC and LOS,
  1 to 4 pulses per domain, programmable domain order and gap. The clock
  gates map to the library's integrated clock-gate cell in synthesis.
- X-masking compactor of 256 chains into 16 outputs (every chain in three
  outputs), MISR, expected-response checker and a 16-entry failure log.
- Session controller with LBIST and stream phases, golden compares, pattern,
  cycle, shift and stall counters, watchdog and abort. In the in-field build
  a start restarts the tick phase, so the session length does not depend on
  when it starts.
- IEEE 1149.1 TAP with IDCODE, BYPASS and a register-access data register
  (tester build). APB4 slave with one wait state, an interrupt with five
  sources and a safety-manager port (in-field build). A write with partial
  strobes reaches the register file with a refuse bit and is answered with
  PSLVERR.
- Release 1.0, from one constant in lnl_pkg, in a read-only VERSION register
  (0x03F) of both builds and in the IDCODE version field, which holds the
  major number.
- A C register header for both builds, checked against the RTL package by a
  test.

The doc folder holds the interface specification, the integration guide, the
architecture description, the test plan and the design review.

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys and
Python 3.11. The Python packages are pinned in dv/requirements.txt. Synthesis,
layout and the gate-level runs also need the OpenROAD flow scripts in
`$FLOW_HOME`, OpenSTA and Icarus Verilog.

```
make ci
```

This is the test command that CI runs (.ci/run installs what it needs first).
It runs `make lint elab`, then `make test coverage formal mutants-ci` side by
side, each in its own build folder. A run of .ci/run in a fresh clone took 76 minutes on 8 cores, with `make test` at 56 minutes and `make coverage` at 74 of them.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on both builds, waivers in syn/lint_waivers.vlt |
| `make elab` | Yosys reads each build and fails on a latch outside the clock gate's simulation model, a combinational loop, an undriven or a multiply driven net |
| `make test` | Unit tests, reference-model tests and top-level tests of both builds (pytest) |
| `make coverage` | The same tests with line and branch coverage of rtl/, 90% each, and every cover point of the bound checkers |
| `make formal` | SymbiYosys proofs at reduced size, three tasks at a time, each with a 600 s limit |
| `make mutants` | Every row of the planted-fault table (deliberate test bugs, applied to copies) against its tests up to the top level |
| `make mutants-ci` | The rows listed in dv/mutants/ci_rows.txt, each against its catching test |
| `make mutants-check` | Rows per unit against the quota, moved or gone lines, and the waiver limit |
| `make stall` | Stall overhead of the two seeded 2% cube sets at 256 by 1,024 on the tester build |
| `make session-time` | In-field session of 4,096 LBIST patterns plus top-up at 256 by 1,024 |
| `make synth`, `make synth-infield` | Flat ASAP7 synthesis and setup timing at the slow corner |
| `make synth-hier`, `make synth-hier-infield` | The same with every unit kept, with per-unit cells and slack |
| `make synth-block`, `make synth-block-infield` | The pointer loop block of each build alone, timed with its layout SDC's port budgets |
| `make synth-decoder` | Bit window and decoder alone between registers, for the loop slack |
| `make gate` | Reset from unknown state in Icarus, then two sessions on the synthesized tester netlist, the second with X chains and compare unloads |
| `make gate-infield` | Reset from unknown state in Icarus with APB register reads, then one session on the synthesized in-field netlist |
| `make pnr`, `make pnr-infield` | Layout of each build with the stock OpenROAD flow: the pointer loop block first, then the top around its abstract, and the sign-off table (syn/signoff.py) |

## Measured results

The figures below name the make target that measured them. Those marked
"this tree" were measured on this tree. The others were measured before the
queue storage moved into the register-file macro, the pointer loop became a
block and the clock gate was mapped to the library cell, and were not rerun
since. The behaviour at the ports did not change (every top-level test passes
at zero deviation), but their cell counts and slacks are not this tree's.
Synthesis figures are after synthesis only, with no placement, clock tree or
routing.

| Result | Figure | Target | Measured by |
|---|---|---|---|
| Lint, Verilator -Wall and slang, both builds (this tree) | no warning, waivers with reasons | no warning | `make lint` |
| Elaboration checks, both builds (this tree) | no latch outside the clock gate's simulation model, no loop, no undriven or multiply driven net | none | `make elab` |
| Tests (this tree) | 571 passed, 0 failed, 3 opt-in tests skipped | all pass | `make test` |
| Schedule deviation, top-level cases of both builds (this tree) | 0 cycles on every stream word, shift pulse, capture pulse, scan-enable edge, scan-out value and error stop | 0 | `make test` |
| Coverage of the RTL, whole test suite (this tree) | 99.4% of lines, 98.8% of branches, 200 of 200 cover points, 9 exclusions with reasons | 90% lines, 90% branches, every cover point | `make coverage` |
| Formal proofs (this tree) | 35 tasks passed, 0 failed | all pass | `make formal` |
| Planted faults, CI subset (this tree) | 44 rows: 42 killed, 2 waived as equivalent | every listed row killed or waived | `make mutants-ci` |
| Planted faults, whole table | 110 rows: 44 with a recorded kill or waiver (42 killed, 2 waived), 1 survived (m51), 65 drawn and not yet run | every row killed, at most 2 waived | `make mutants` (not run in full) |
| Pointer loop block of the tester build (this tree) | 59,240 cells, 1,069 flops, worst setup +40 ps with the layout SDC's budgets (window to error_valid +51 ps), decoder loop +921 ps | at least 0 | `make synth-block` |
| Stall overhead, uniform 2% set, 256 x 1,024, 16 patterns | 8.4% (1,454 stall ticks / 17,408 shift ticks, all stream-bound) | at most 20% | `make stall` |
| Stall overhead, cone 2% set, 256 x 1,024, 16 patterns | 1.5% (267 / 17,408: 263 stream-bound, 4 decoder-bound) | at most 20% | `make stall` |
| In-field session, 4,096 LBIST patterns plus 8 top-up patterns at 256 x 1,024 | 16,882,165 cycles (50.7 ms at 333 MHz), equal to the model | model's count to the cycle | `make session-time` |
| Tester build, flat, with the macro-backed queues but before the loop block and the library clock gate | 108,895 cells (3 register-file macros), 9,153 flops and latches, 14,156 um2, worst setup +819 ps, decoder loop +825 ps | at least 0 | `make synth` |
| In-field build, flat | +844 ps (decoder loop +847 ps), 151,420 cells, 17,033 flops and latches | at least 0 | `make synth-infield` |
| Gate level, tester netlist from unknown state in Icarus | leaves reset with every control output known, IDCODE reads back | pass | `make gate` |
| Gate level, sessions on the tester netlist | top_c1_l8_single_chain and top_c255_l16_dense_failed_clusters (compare unloads, 23 X chains masked) pass with zero deviation | pass | `make gate` |
| Gate level, in-field netlist from unknown state in Icarus | every output known in and after reset, ID and reset values read over APB with one wait state | pass | `make gate-infield` |
| Gate level, one in-field session on the netlist | infield_c130_l24_stream passes with zero deviation | pass | `make gate-infield` |
| Layout of either build | not run | routed, no DRC, setup at WC and hold at BC met | `make pnr`, `make pnr-infield` |

The stall figures come from the design's STALLS and SHIFTS registers, which
the testbench requires to equal the reference model's prediction. The model
splits each stall tick into stream-bound (the decoder was starved for window
bits since it last waited on a queue) and decoder-bound. Over 256 patterns the
model gives 8.9% on the uniform set and 0.9% on the cone set.

## Planted faults

The table dv/mutants/mutants.tsv holds one-line faults that are deliberately
put into a copy of the RTL to test the tests. The product RTL never carries
them. Each row gives the file and line, the old and new text, the tests to
run (the catching test first, then every unit test that builds the file, then
the top-level test file of each build that holds the unit), its status and
its run time.

`make mutants` first runs every listed test on the unchanged RTL, then plants
each row in its own copy and runs its tests in order until one fails. A
failing test, including a stop by a testbench's cycle watchdog, kills the
row. A build error or a wall-clock time-out (three times the tests' time on
the unchanged RTL, at least 10 minutes) is an error, never a kill. Every
module of the two builds gets one row per 60 lines of its file, rounded up,
at least one and at most the lines that take a fault. At most one row in
twenty, and never more than two, may be waived as equivalent, each with its
reasoning. Rows are drawn with shuf by dv/mutants/draw.sh from the seeds in
dv/tests/cases, the table is committed before any of its new rows runs, and a
row leaves the table only when its line is gone. A row whose fault does not
build stays in the table with that reason, and counts as neither killed nor
survived.

The whole table runs far longer than CI can spend, so CI runs
`make mutants-ci` on the rows listed in dv/mutants/ci_rows.txt, each against
its catching test only: the rows with a recorded kill or waiver from the
table's first runs, and one killed row of every other unit that has one,
picked with shuf from dv/mutants/shuf.seed. Run this way, the runner records
kills only, because a row that passes its catching test has not yet survived
its other tests.

## Known issues

- No layout of either build has been run, so the release sign-off (routed,
  no DRC, setup at WC, hold at BC) is not met. `make pnr` and
  `make pnr-infield` and the sign-off table were run only on a small block and
  top, where hold at BC missed by 12.8 ps at the register-file inputs after
  routing.
- The tester loop block is 59,240 cells after synthesis, 1.3% under the limit
  of one layout run before buffering and clock-tree repair, so it is likely
  over after repair. The plan's next step, the decoder forming index and raw
  block only at the taken slots' offsets, is not built.
- The decode error leaves the loop block unregistered and has +51 ps against
  the layout SDC's budgets after synthesis. It stays combinational because a
  register would move the stop and the cycle count, so it is the likeliest
  path to fail after layout.
- The planted-fault table is not run in full. 65 rows (the units rewritten
  for the physical build and the in-field findings, and m56, m61 to m73) are
  drawn and not run, and m51 survived its tests (likely equivalent,
  unproved, and the waiver limit is used up).
- Two planted faults (m02 in the ingress, m16 in the slice assembler) are
  waived as equivalent on written reasoning only, because their equivalence
  rests on another unit's behaviour.
- Formal proofs are reduced. The row decoder is proved in one step, which is
  complete because it holds no state: every row shape at codes of up to 4
  bits, and at up to 6 bits for Cell and Length rows, Length rows, raw reads,
  Block rows with one or two codewords left and fail-cluster rows with one
  Block codeword left (longer Block and fail-cluster rows take more than five
  minutes at 6 bits). The decoder's bit account (bits consumed are the taken
  codewords with their raw blocks, in slot order, or the raw field) is proved
  for the same tasks, and the window's stream pointer by induction. The
  decode chain is a bounded proof of depth 10, and its entry account
  (commands, literals, records and expect words against the codewords and raw
  fields) of depth 6, both at codes of up to 4 bits and two-slice patterns.
  Queue order is left to the queue proofs: the register-file FIFO is proved
  equal to the flop FIFO without a bound at depths 4, 5 and 8, and the decode
  queues without a bound at a command depth of 4 and to 12 steps at full
  depth. The PRPG and MISR are proved equal to the package step functions at
  full width, and `test_model_galois.py` compares their RTL maps with the
  model's GF(2) matrices.
- The decoder's formal properties, including its bit account, are deferred
  immediate assertions, because the decoder has no clock, and the decode
  entry account runs only in its proof, not in simulation.
- The gate-level runs and the flat synthesis figures above were made before
  the loop block and the library clock gate (and the in-field ones also
  before the macro-backed queues), and were not rerun on this tree.
- `make stall` prints whether the target is met but does not fail on a miss.
  The target itself is asserted only on the model (test_model_predictor.py).
- The row decoder is large, about 42,000 cells alone against 1,460 for the
  one-codeword decoder (`make synth-decoder`), almost all of it per-offset
  length compares and index adders.
- The write-mask polarity of the register-file macro is not stated in its
  Liberty view. The model and the FIFOs take a 1 as write-enable.
- A write with partial strobes reaches the register file as a write to the
  reserved word 0xFFF, so that word must stay unmapped.
- A request waiting for ARREADY outlives the drain limit, as AXI requires, so
  the next session's first burst waits behind it, and a slave that never
  accepts it makes that session underrun. The latency bound in the
  specification is sufficient, not necessary.
- AXI and APB outputs are synchronous-reset flops, so they fall at the first
  clock edge of a reset, not at the reset edge itself.
- The session tag on the read ID has 4 bits. A beat held back by the
  interconnect through 16 sessions and their drains would be taken.
- Delivery points are not visible at the in-field ports. The testbench checks
  them through the shift schedule, the final delivered-word count and the
  memory model's return times.
- Several checkers (decoder, assembler, sequencer, the loop edge) and the
  decode-chain proof read internal signal names, so a rename breaks their
  build (not their result). The loop block keeps its room counts as output
  ports only for its checker.
- The full-size top-level case and the stall measurement are skipped in
  `make test` and run with `LNL_TOP_FULL=1` and `make stall`, because of their
  run time. The in-field session-time run is `make session-time` (about
  45 minutes).
- Ten lines of the decode controller's modulo functions are not counted by
  Verilator although they run, and they stay in the coverage figure
  uncovered.

## Repository layout

| Folder | Contents |
|---|---|
| rtl/ | RTL, file lists lnl_tester.f and lnl_infield.f, bound checkers in rtl/chk |
| dv/model/ | Python reference model (encoder, decoder, cycle predictor, ingress models, compactor, MISR) |
| dv/unit/ | Unit testbenches and their common package |
| dv/top/, dv/top_infield/, dv/cloud/ | Top-level testbenches of both builds, partition model and its logic cloud |
| dv/tests/ | pytest tests, seeds and case parameters in dv/tests/cases |
| dv/mutants/ | Mutation flow and its table |
| formal/ | SymbiYosys proofs |
| syn/ | Lint waivers, elaboration checks, SDCs, synthesis scripts, layout configs (syn/pnr) and the sign-off table script |
| sw/include/ | Register header for software (lnl_regs.h) |
| doc/ | Specification, architecture, test plan and design review |
