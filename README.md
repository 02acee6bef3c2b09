# Lunel-LBIST

Lunel-LBIST is an at-speed logic BIST and scan-compression block for one scan
partition of up to 256 chains of 1,024 cells. It decodes a multilevel-Huffman
stream from 16 tester channels into 64-bit clusters at one per cycle, shifts
256-bit slices into the chains, pulses four capture domains, and compacts the
responses 16:1 with per-pattern X-masking into the scan-out pins and a 64-bit
MISR. The block is cycle-exact: a Python reference model predicts every
consumed stream word, shift, capture pulse and scan-out value, and the tests
require the RTL to match it with zero deviation.

This release holds the tester build (lnl_top_tester). The in-field build is
not built yet (see Known issues).

```
 chan_in[15:0]
      |
 [tester ingress]--128-word FIFO-->[bit window 128b]--64b-->[Huffman decoder]
   sync word                              ^ consume            | index, raw
                                          +--------------------+
                                                               v
 [profile tables] <--swap-- [decode controller] --records--+  (cmd FIFO 64,
   two banks      --tables->        | commands             |   records 3,
                                    v                      |   expect 4)
                            [slice assembler + PRPG]       |
                              ping-pong of 2 slices        |
                                    | slices               v
                            [scan sequencer] ----> scan_in[255:0], scan_enable
                               |           |
                    [capture clock]   [X-mask compactor] <---- scan_out[255:0]
                     4 clock gates         |  16 bits
                          |                +--> chan_out[15:0]
                   domain_clk[3:0]         +--> MISR, response checker, fail log

 tck/tms/tdi/tdo/trst_n --> [IEEE 1149.1 TAP] --> [register file]
```

## Features

Everything listed here is built and covered by `make test`.

- Tester ingress with sync-word start, a 128-word stream FIFO and a 128-bit
  bit window that consumes 0 to 64 bits a cycle.
- Canonical Huffman decoder of up to 32 codewords of up to 16 bits, one
  codeword a cycle, with masked equalities for the fail-cluster and fail-block
  codewords and the raw block taken in the same cycle.
- Double-buffered profile tables with commit validation (Kraft sum, symbol
  count, lengths, fail indices, geometry), swap at a pattern header and
  activation while idle.
- 64-bit internal-XOR LFSR (x^64 + x^4 + x^3 + x + 1) with a 64-output phase
  shifter whose extra input is one of 32 selectable cells, normal or inverted.
- Decode controller with pattern headers (check field, sequence number,
  capture code, mask modes none, new, reuse and static, swap, compare, last),
  Cell, Length and Block modes, failed clusters with the short last cluster,
  groups split across pattern boundaries, expect sections and framing errors.
- Slice assembler at one cluster per cycle into a two-slice ping-pong, LBIST
  fill from the PRPG and reseed at the LBIST-to-stream hand-over.
- Scan sequencer with load and unload overlap, whole-tick stalls, compare
  unloads, scan-enable setup and hold of 4 to 64 cycles, and the LOS
  scan-enable fall at the launch edge.
- Capture clock controller with four glitch-free clock gates, LOC and LOS,
  1 to 4 pulses per domain, programmable domain order and gap.
- X-masking compactor of 256 chains into 16 outputs (every chain in three
  outputs), MISR, expected-response checker and a 16-entry failure log.
- Session controller with LBIST and stream phases, golden compares, pattern,
  cycle, shift and stall counters, watchdog and abort.
- IEEE 1149.1 TAP with IDCODE, BYPASS and a register-access data register
  crossing into the core clock with a request/acknowledge handshake.
- A C register header, checked against the RTL package by a test.

The doc folder holds the interface specification, the architecture
description, the test plan and the design review.

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang and Python 3.11.
The Python packages are pinned in dv/requirements.txt.

```
make lint elab test coverage formal mutants
```

This is the test command that CI runs (.ci/run installs what it needs first).
It takes about 30 minutes on 8 cores.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the tester build, waivers in syn/lint_waivers.vlt |
| `make elab` | Yosys reads the whole build and fails on a latch outside lnl_clock_gate, a combinational loop, an undriven or a multiply driven net |
| `make test` | Unit tests, reference-model tests and top-level tests (pytest) |
| `make coverage` | The same tests with line and branch coverage of rtl/, 90% each |
| `make stall` | Stall overhead of the two seeded 2% cube sets at 256 by 1,024 |
| `make synth` | Flat ASAP7 synthesis and setup timing at the slow corner |
| `make gate` | Reset from unknown state in Icarus and one session on the synthesized netlist |
| `make formal` | SymbiYosys proofs at reduced size |
| `make mutants` | The planted-fault table in dv/mutants (deliberate test bugs, applied to copies) |

## Measured results

All figures below were measured on this tree by the make target named in the
last column. Synthesis figures are after synthesis only, with no placement,
clock tree or routing.

| Result | Figure | Target | Measured by |
|---|---|---|---|
| Lint, Verilator -Wall and slang | no warning, waivers with reasons | no warning | `make lint` |
| Elaboration checks | no latch outside the clock gates, no loop, no undriven or multiply driven net | none | `make elab` |
| Tests | 300 passed, 0 failed, 3 opt-in tests skipped | all pass | `make test` |
| Schedule deviation, top-level cases | 0 cycles on every stream word, shift pulse, capture pulse, scan-enable edge and scan-out value | 0 | `make test` |
| Stall overhead, uniform 2% set, 256 x 1,024, 16 patterns | 148.6% (25,871 stall ticks / 17,408 shift ticks) | at most 20% | `make stall` |
| Stall overhead, cone 2% set, 256 x 1,024, 16 patterns | 67.2% (11,705 / 17,408) | at most 20% | `make stall` |
| Worst setup slack, clk at 3.0 ns, ASAP7 RVT slow corner | +822 ps | at least 0 | `make synth` |
| Decoder loop (window pointer and count back to themselves) | +1,411 ps | at least 0 | `make synth` |
| Cells, flops and latches | 101,237 cells, 16,794 flops and latches, 13,625 um2 | none | `make synth` |
| Gate level: synthesized netlist from unknown state in Icarus | leaves reset with every control output known, IDCODE reads back | pass | `make gate` |
| Gate level: one top-level session on the synthesized netlist | top_c1_l8_single_chain passes with zero deviation | pass | `make gate` |
| Coverage of the RTL, whole test suite | 99.2% of lines, 98.5% of branches, 6 of 6 cover points, 7 exclusions with reasons | 90% lines, 90% branches | `make coverage` |
| Formal proofs | 11 passed, 0 failed | all pass | `make formal` |
| Planted faults | 30 rows: 28 killed, 2 waived as equivalent | at most 2 waived | `make mutants` |

The stall figures come from the design's STALLS and SHIFTS registers, which
the testbench requires to equal the reference model's prediction. `make stall`
also prints the model's own figure for a plain configuration of the same cube
sets (148.7% and 67.4%).

## Known issues

- Stall overhead misses the 20% target on both seeded 2% cube sets (148.6%
  uniform, 67.2% cone, `make stall`). The decoder sets the pace: about 900
  failed clusters per pattern at nine decoder cycles each. The encoder is a
  greedy one, so part of the figure is encoder quality.
- The in-field build is not built: AXI4 read master with descriptor and
  prefetch FIFO, APB4 slave with interrupt, the safety-manager port and its
  session-time target. Its rules are fixed in the specification.
- Cover points exist only in the decode controller's checker (6 of them).
  Ten lines of the decode controller's modulo functions are not counted
  by Verilator although they run, and they stay in the figure uncovered.
- `make pnr` is not built and no placed or routed run is recorded. The stock
  flow's own synthesis step cannot read lnl_core, because slang's
  keep-hierarchy mode rejects its session interface port, which has no
  modport. `make gate` runs only one small session on the netlist, without
  X chains.
- Formal proofs are reduced: the Huffman decoder is proved for code lengths up
  to 6 bits, the command queue is a bounded proof of depth 12, the PRPG has
  no proof and there is no single proof across the whole decode chain.
- Two planted faults (m02 in the ingress, m16 in the slice assembler) are
  waived as equivalent on written reasoning only, because their equivalence
  rests on another unit's behaviour.
- The cycle predictor does not model watchdog, abort and resets, so those
  top-level tests check the end state and the specification's rules but not
  every cycle.
- The full-size top-level case and the stall measurement are skipped in
  `make test` and run with `LNL_TOP_FULL=1` and `make stall`, because of their
  run time.
- The Huffman decoder is combinational, so its bound checker uses deferred
  immediate assertions instead of concurrent ones.

## Repository layout

| Folder | Contents |
|---|---|
| rtl/ | RTL, file list lnl_tester.f, bound checkers in rtl/chk |
| dv/model/ | Python reference model (encoder, decoder, cycle predictor, compactor, MISR) |
| dv/unit/ | Unit testbenches |
| dv/top/, dv/cloud/ | Top-level testbench, partition model and its logic cloud |
| dv/tests/ | pytest tests, seeds and case parameters in dv/tests/cases |
| dv/mutants/ | Mutation flow and its table |
| formal/ | SymbiYosys proofs |
| syn/ | Lint waivers, elaboration checks, SDC and synthesis scripts |
| sw/include/ | Register header for software (lnl_regs.h) |
| doc/ | Specification, architecture, test plan and design review |
