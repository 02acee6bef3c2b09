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
      |  up to 4 x 16b               | 64b
      +--------------+---------------+
                     v
            [bit window 128b]--64b view-->[row decoder: up to 5 codewords]
                     ^ consume (one-hot)         | row
                     +---------------------------+
                                                 v
 [profile tables] <--swap-- [decode controller] --records--+  (cmd FIFO 64,
   two banks      --tables->   + formation stage            |   records 3,
                                    | commands             |   expect 4)
                                    v                      |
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

Everything listed here is built and covered by `make test`.

- Tester ingress with sync-word start, a 128-word stream FIFO and a window
  that takes up to four stream words a cycle.
- AXI4 read master with a descriptor, INCR bursts that never cross 4 KB,
  several bursts outstanding, a 32-word prefetch FIFO with each word's
  response beside it, delivery every P cycles from a start delay, bus-error
  and underrun detection where a word is needed, a session tag on the read
  ID, and a draining status that refuses a new start.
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
  framing errors, one command a cycle through a formation stage.
- Slice assembler at one cluster per cycle into a two-slice ping-pong, LBIST
  fill from the PRPG and reseed at the LBIST-to-stream hand-over.
- Scan sequencer with load and unload overlap, whole-tick stalls, compare
  unloads, scan-enable setup and hold of 4 to 64 cycles, the LOS scan-enable
  fall at the launch edge, and LBIST-only sessions.
- Capture clock controller with four glitch-free clock gates, LOC and LOS,
  1 to 4 pulses per domain, programmable domain order and gap.
- X-masking compactor of 256 chains into 16 outputs (every chain in three
  outputs), MISR, expected-response checker and a 16-entry failure log.
- Session controller with LBIST and stream phases, golden compares, pattern,
  cycle, shift and stall counters, watchdog and abort. In the in-field build
  a start restarts the tick phase, so the session length does not depend on
  when it starts.
- IEEE 1149.1 TAP with IDCODE, BYPASS and a register-access data register
  (tester build). APB4 slave with one wait state, an interrupt with five
  sources and a safety-manager port (in-field build).
- A C register header for both builds, checked against the RTL package by a
  test.

The doc folder holds the interface specification, the architecture
description, the test plan and the design review.

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys and
Python 3.11. The Python packages are pinned in dv/requirements.txt.

```
make ci
```

This is the test command that CI runs (.ci/run installs what it needs first).
It runs `make lint elab`, then `make test coverage formal mutants` side by
side, each in its own build folder, and takes about an hour on 8 cores.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on both builds, waivers in syn/lint_waivers.vlt |
| `make elab` | Yosys reads each build and fails on a latch outside lnl_clock_gate, a combinational loop, an undriven or a multiply driven net |
| `make test` | Unit tests, reference-model tests and top-level tests of both builds (pytest) |
| `make coverage` | The same tests with line and branch coverage of rtl/, 90% each, and every cover point of the bound checkers |
| `make formal` | SymbiYosys proofs at reduced size |
| `make mutants` | The planted-fault table in dv/mutants (deliberate test bugs, applied to copies) |
| `make stall` | Stall overhead of the two seeded 2% cube sets at 256 by 1,024 on the tester build |
| `make session-time` | In-field session of 4,096 LBIST patterns plus top-up at 256 by 1,024 |
| `make synth`, `make synth-infield` | Flat ASAP7 synthesis and setup timing at the slow corner |
| `make synth-hier`, `make synth-hier-infield` | The same with every unit kept, with per-unit cells and slack |
| `make synth-decoder` | Bit window and decoder alone between registers, for the loop slack |
| `make gate` | Reset from unknown state in Icarus and one session on the synthesized tester netlist |

## Measured results

All figures below were measured on this tree's RTL and tests by the make
target named in the last column. Synthesis figures are after synthesis only, with no placement,
clock tree or routing.

| Result | Figure | Target | Measured by |
|---|---|---|---|
| Lint, Verilator -Wall and slang, both builds | no warning, waivers with reasons | no warning | `make lint` |
| Elaboration checks, both builds | no latch outside the clock gates, no loop, no undriven or multiply driven net | none | `make elab` |
| Tests | 496 passed, 0 failed, 3 opt-in tests skipped | all pass | `make test` |
| Schedule deviation, top-level cases of both builds | 0 cycles on every stream word, shift pulse, capture pulse, scan-enable edge, scan-out value and error stop | 0 | `make test` |
| Stall overhead, uniform 2% set, 256 x 1,024, 16 patterns | 8.4% (1,454 stall ticks / 17,408 shift ticks, all stream-bound) | at most 20% | `make stall` |
| Stall overhead, cone 2% set, 256 x 1,024, 16 patterns | 1.5% (267 / 17,408: 263 stream-bound, 4 decoder-bound) | at most 20% | `make stall` |
| In-field session, 4,096 LBIST patterns plus 8 top-up patterns at 256 x 1,024 | 16,882,165 cycles (50.7 ms at 333 MHz), equal to the model | model's count to the cycle | `make session-time` |
| Worst setup slack, tester build, clk at 3.0 ns, ASAP7 RVT slow corner | +826 ps | at least 0 | `make synth` |
| Decoder loop, window flops through the row decoder back to them | +838 ps (tester build), +977 ps (window and decoder alone) | at least 0 | `make synth`, `make synth-decoder` |
| Cells, flops and latches, tester build | 150,771 cells, 16,802 flops and latches, 19,151 um2 | none | `make synth` |
| Worst setup slack, in-field build | +844 ps (decoder loop +847 ps), 151,420 cells, 17,033 flops and latches | at least 0 | `make synth-infield` |
| Gate level: synthesized tester netlist from unknown state in Icarus | leaves reset with every control output known, IDCODE reads back | pass | `make gate` |
| Gate level: one top-level session on the synthesized tester netlist | top_c1_l8_single_chain passes with zero deviation | pass | `make gate` |
| Coverage of the RTL, whole test suite | 99.4% of lines, 98.8% of branches, 192 of 192 cover points, 9 exclusions with reasons | 90% lines, 90% branches, every cover point | `make coverage` |
| Formal proofs | 14 passed, 0 failed | all pass | `make formal` |
| Planted faults | 34 rows: 32 killed, 2 waived as equivalent | at most 2 waived | `make mutants` |

The stall figures come from the design's STALLS and SHIFTS registers, which
the testbench requires to equal the reference model's prediction. The model
splits each stall tick into stream-bound (the decoder was starved for window
bits since it last waited on a queue) and decoder-bound. Over 256 patterns the
model gives 8.9% on the uniform set and 0.9% on the cone set.

## Known issues

- `make pnr` is not built and no placed or routed run is recorded, so the
  release sign-off (routed, no DRC, both corners, hold) is not met. Timing
  figures are after synthesis only.
- `make gate` runs only the tester build and only one small session on the
  netlist, without X chains.
- Formal proofs are reduced. The row decoder is proved for codes of up to
  4 bits (one step, which is complete because the decoder has no state), the
  decode chain (decoder, controller, queues and assembler) is a bounded proof
  of depth 10 at codes of up to 4 bits and two-slice patterns, and it checks
  codewords and commands but not the consumed bits, which the decoder's own
  proof and the chain simulation cover. The command queue is a bounded proof
  of depth 12, and the PRPG has no proof.
- Two planted faults (m02 in the ingress, m16 in the slice assembler) are
  waived as equivalent on written reasoning only, because their equivalence
  rests on another unit's behaviour. The waiver limit of two is used up.
- The row decoder is large, about 42,000 cells alone against 1,460 for the
  one-codeword decoder (`make synth-decoder`), almost all of it per-offset
  length compares and index adders.
- After synthesis the high half of the session cycle counter is the
  second-tightest endpoint group of the tester build (+859 ps against the
  window's +826 ps), because the same-cycle decode error reaches its enable.
  No routed figure exists yet to show where it lands after routing.
- A burst length of 32 lets the reader request only with an empty prefetch
  FIFO and nothing owed, so the prefetch is one burst deep. A burst length of
  16 or less suits short delivery periods.
- The session tag on the read ID has 4 bits. A beat held back by the
  interconnect through 16 sessions and their drains would be taken.
- STREAM_DRAIN is writable again once done is seen, while the reader may
  still be draining, and the reader uses the new limit at once.
- In the in-field build pslverr is an OR of two flops and pready is masked
  by the reset, so neither comes straight from a flop.
- Delivery points are not visible at the in-field ports. The testbench checks
  them through the shift schedule, the final delivered-word count and the
  memory model's return times.
- The decoder's, assembler's and sequencer's checkers, and the decode-chain
  proof, read internal signal names, so a rename breaks their build (not
  their result).
- The full-size top-level case and the stall measurement are skipped in
  `make test` and run with `LNL_TOP_FULL=1` and `make stall`, because of their
  run time. The in-field session-time run is `make session-time` (about
  45 minutes).
- Ten lines of the decode controller's modulo functions are not counted by
  Verilator although they run, and they stay in the coverage figure
  uncovered.
- The in-field testbench keeps its own copy of the tester testbench's
  monitor, because the two have grown apart (fault planting in one, reset
  checks and a light mode in the other).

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
| syn/ | Lint waivers, elaboration checks, SDC and synthesis scripts |
| sw/include/ | Register header for software (lnl_regs.h) |
| doc/ | Specification, architecture, test plan and design review |
