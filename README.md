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
                               |           |  <---- scan_out[255:0], diagnosis passes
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
  Every AXI and APB output other than the constant read attributes comes
  straight from a flop.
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
  of the active decode tables. Its decode error leaves it from a register,
  so the session stops one cycle after the decoder finds the error, and the
  in-field reader registers its bus and underrun errors the same way. A
  CODE_BITS parameter of the block sets the longest code its decoder takes,
  so that the layout can run it at a reduced size.
- Slice assembler at one cluster per cycle into a two-slice ping-pong, LBIST
  fill from the PRPG and reseed at the LBIST-to-stream hand-over.
- Scan sequencer with load and unload overlap, whole-tick stalls, compare
  unloads, scan-enable setup and hold of 4 to 64 cycles, the LOS scan-enable
  fall at the launch edge, and LBIST-only sessions. For a partition that
  puts 0 to 4 flop stages into its scan-enable tree (SE_TIMING.pipe, Q), it
  drives every edge Q cycles early, commits each LOS launch Q + 1 cycles
  ahead from the slice assembler's fill forecast, and keeps a copy of the
  stages so that stops and the session end wait for the flops.
- Capture clock controller with four glitch-free clock gates, LOC and LOS,
  1 to 4 pulses per domain, programmable domain order and gap. The clock
  gates map to the library's integrated clock-gate cell in synthesis.
- X-masking compactor of 256 chains into 16 outputs (every chain in three
  outputs), MISR, expected-response checker and a 16-entry failure log.
- Per-chain diagnosis unload. A stream pattern with header bit 17 unloads
  alone in one pass of chain_length shifts per group of 16 chains, output r
  showing chain 16g + r after the mask in pass g, with no capture and no
  scan-enable change between passes. The passes before the last feed
  scan_out back into scan_in through a 256-bit chain-polarity register, so
  chains with inverting scan paths come back intact. A diagnosis pattern
  with compare reads one expect word per shift (up to 16,384), and its
  failure-log entries carry the pass and a diagnose flag, which name the
  failing chain and cell.
- Session controller with LBIST and stream phases, golden compares, pattern,
  cycle, shift and stall counters, watchdog and abort. In the in-field build
  a start restarts the tick phase, so the session length does not depend on
  when it starts.
- IEEE 1149.1 TAP with IDCODE, BYPASS and a register-access data register
  (tester build). APB4 slave with one wait state, an interrupt with five
  sources and a safety-manager port (in-field build). A write with partial
  strobes reaches the register file with a refuse bit and is answered with
  PSLVERR.
- Test-point control: 16 registered group enables on tp_enable, from a table
  of eight entries (a start pattern and a group vector each) and an LBIST
  phase count, with each stream pattern naming its entry in header bits
  20:18.
- Release 1.3, from one constant in lnl_pkg, in a read-only VERSION register
  (0x03F, 0x00010003) of both builds and in the IDCODE version field, which
  holds the major number.
- A C register header for both builds, checked against the RTL package by a
  test.

The doc folder holds the interface specification, the integration guide, the
architecture description, the test plan and the design review.

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy
and Python 3.11. The Python packages are pinned in dv/requirements.txt.
Synthesis, layout and the gate-level runs also need the OpenROAD flow scripts
in `$FLOW_HOME`, OpenSTA and Icarus Verilog.

```
make ci
```

This is the test command that CI runs (.ci/run installs what it needs first).
It runs `make lint elab`, then `make formal` with one proof per core, with
`make mutants-ci` (every row of the planted-fault table) beside it at the
lowest priority. Once formal is done, the coverage pass, which is also the
test pass, joins the planted faults at that priority, and their eqy proofs
start at normal priority. Every stage runs even when an earlier one failed,
the run fails if any did, and it ends with the results of each stage, the
planted faults' counts and pytest's summary line. The job counts follow
`nproc`, so the same command serves a 2-core machine. The measured run times
are in the release sections below.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on both builds, waivers in syn/lint_waivers.vlt |
| `make elab` | Yosys reads each build and fails on a latch outside the clock gate's simulation model, a combinational loop, an undriven or a multiply driven net |
| `make test` | Unit tests, reference-model tests and top-level tests of both builds (pytest over xdist workers, `JOBS` of them, each Verilator model built once and shared) |
| `make coverage` | The same tests with line and branch coverage of rtl/, 90% each, and every cover point of the bound checkers |
| `make formal` | SymbiYosys proofs at reduced size, one task per core, each with a 600 s limit; a task that runs out of time fails |
| `make mutants` | Every row of the planted-fault table (deliberate test bugs, applied to copies) against its tests up to the top level |
| `make mutants-ci` | Every row of the planted-fault table in its CI form: killed and waived rows against their catching test, equivalent rows' proofs, no-build rows' builds, with one summary line of the counts |
| `make mutants-check` | Rows per unit against the quota, moved or gone lines, and the waiver limit |
| `make mutants-eqy` | The eqy proofs of the rows recorded as equivalent, each on its own mutated copy |
| `make stall` | Stall overhead of the two seeded 2% cube sets at 256 by 1,024, in the model and on the tester build, failing if either set stalls for more than 20% of its shift ticks |
| `make session-time` | In-field session of 4,096 LBIST patterns plus top-up at 256 by 1,024 |
| `make synth`, `make synth-infield` | Flat ASAP7 synthesis and setup timing at the slow corner |
| `make synth-hier`, `make synth-hier-infield` | The same with every unit kept, with per-unit cells and slack |
| `make synth-decoder` | Bit window and decoder alone between registers, for the loop slack |
| `make gate` | Reset from unknown state in Icarus, then four sessions on the synthesized tester netlist, the second with X chains and compare unloads, the third a diagnosis unload with a planted defect, the fourth LOS at chain length 1 with test-point entry changes |
| `make gate-infield` | Reset from unknown state in Icarus with APB register reads, then one session on the synthesized in-field netlist |
| `make pnr`, `make pnr-infield` | Layout of each build unit by unit with the stock OpenROAD flow (runs in syn/pnr/runs.mk, one config and one SDC template), at most two runs at once, then the sign-off table (syn/signoff.py) |

## Release 1.3

Release 1.3 adds test-point control. tp_enable, a new 16-bit registered
output of both builds, drives one enable per test-point group of the
partition. TP_TABLE (0x068 to 0x06F) holds eight entries of a start pattern
and a group vector, and TP_CTRL (0x070) the LBIST phase count P. LBIST
pattern n takes the highest entry below P whose start is at most n, and a
stream pattern takes the entry named in header bits 20:18, where 0 turns
every group off. The port shows a pattern's vector from the cycle after the
decision of its first load shift and reads 0 from the cycle after the last
flush pulse or after the error cycle of a stop. TP_STATUS (0x071) reads the
vector, its entry and whether a header named it. VERSION reads 0x00010003,
and IDCODE is unchanged. The feature added lnl_test_points and changed the
decode controller (the header field into the record), the scan sequencer
(the first-load and flush strobes), the session controller (halt in the
error cycle), the decode queues (a record 3 bits wider) and the register
file, which is now split into lnl_regfile and lnl_regfile_config. A
sequencer fault found on the way is fixed: a stop within Q cycles of the
start could reopen the gates while the start's scan-enable rise was still
in the stages. Sessions whose table is zero keep their schedule and
responses.

The figures below were measured on commit e73dd42, whose RTL is this
tree's, unless the table says otherwise.

| Target | Required | Measured | Measured by |
|---|---|---|---|
| Schedule with test points | tp_enable on the model's value in every cycle, every other port as before | 0 cycles of deviation in the 20 tests of test_top_test_points.py (tester build) and the 12 of test_top_infield_test_points.py, and in the 36 directed stops of both builds and the tester's links case in test_top_tp_stops.py. Every other top-level case also checks tp_enable at 0, and the partition shows scan_out 0 to 3 cycles late | `make test` |
| Stall overhead, 256 x 1,024, 16 patterns | at most 20% | uniform set 8.4% (1,454 / 17,408 at Q = 0 and 4), cone set 1.5% (267 / 17,408 at Q = 0, 266 at Q = 4), equal to release 1.2 (on c2c977c, whose RTL is this tree's) | `make stall` |
| Session time, 4,096 LBIST patterns plus 8 top-up patterns, 256 x 1,024 | the model's count to the cycle | 16,882,165 cycles, equal to the model and to release 1.2 (on c2c977c) | `make session-time` |
| Clock, tester build, flat | 333 MHz at the slow corner | +835 ps worst setup after synthesis, decoder loop +837 ps (window to decode controller +906 ps), 111,371 cells, 10,400 flops, 14,505 um2 | `make synth` |
| Clock, in-field build, flat | 333 MHz at the slow corner | +830 ps worst setup after synthesis, decoder loop +830 ps (window to decode controller +879 ps), 124,051 cells, 12,636 flops, 16,037 um2 | `make synth-infield` |
| Gate level, tester netlist | reset from X, one top-level test | reset from X passes with tp_enable known and 0, and top_c1_l8_single_chain (83,568 checks), top_c255_l16_dense_failed_clusters (126,742 checks), diag_c200_l128_defect (283,987 checks) and tp_los_length_one_entry_changes (104,946 checks) pass with 0 errors, on the netlist of e73dd42 with the testbench of e9a2361 | `make gate` |
| Gate level, in-field netlist | the same | reset from X with APB reads passes with tp_enable known and 0, and infield_c130_l24_stream passes with 32,377 checks and 0 errors | `make gate-infield` |
| Planted faults of the changed units | every row killed or proved | m145 to m152 drawn (quota of lnl_test_points and lnl_regfile_config, and the changed lines), six killed against their whole test lists and m149 and m151 proved equivalent; 40 moved rows run with their catching tests (38 killed, m73 and m124 still do not build); all 14 proofs proved again | `make mutants` rows, `mutants.py prove` |

Layout runs of the new and changed units (`make pnr` and `make pnr-infield`
runs, each started on its own with `make pnr-run-<run>` and read by
syn/signoff.py). The RTL of every run is this tree's. The sequencer ran on
the run table of 079e2c1, the register files on that of e73dd42, which
differ from this tree's only in the session controller's budgets and die.

| Run | Cells after CTS | Area um2 | Setup WNS WC | Hold WNS BC | DRC | Antenna | Run time | Peak memory |
|---|---|---|---|---|---|---|---|---|
| lnl_test_points | 1,081 | 120.6 | +104.7 ps | +16.5 ps | 0 | 0 | 3.9 min | 0.9 GB |
| lnl_scan_sequencer | 10,707 | 1,386.8 | +21.7 ps | +7.0 ps | 0 | 0 | 72.8 min | 5.1 GB |
| lnl_regfile_tester | 11,218 | 1,514.0 | +70.7 ps | +21.2 ps | 0 | 0 | 74.6 min | 4.1 GB |
| lnl_regfile_infield | 12,581 | 1,645.6 | +42.8 ps | +18.2 ps | 0 | 0 | 73.3 min | 4.3 GB |
| lnl_session_controller_tester | 2,304 | 327.8 | +212.3 ps | +14.6 ps | 0 | 0 | 15.5 min | 2.9 GB |
| lnl_session_controller_infield | 2,302 | 328.5 | +78.9 ps | +19.1 ps | 0 | 0 | 10.0 min | 1.6 GB |
| lnl_decode_queues | 9,863 | 1,764.1 | +33.3 ps | +12.6 ps | 0 | 0 | 30.9 min | 3.7 GB |

The session controller's first run, with halt due at 0.45 of the period,
missed setup at WC by 41.8 ps on the watchdog compare from the
configuration to halt. halt now leaves at 0.55 and the test-point unit takes
it at 0.6, and the second run signed off. The session controller also needed
a larger die, because the configuration it takes grew by the test-point
table. The runs shared the machine with each other, with the syntheses and
with simulations, so their run times are upper bounds.

The two decode loop blocks were not laid out again. The decode controller
change only copies header bits 20:18 into the record it pushes, three more
bits on rec_data with no change to the loop, but it does change the blocks.
Their first runs, started together with `make -k -j2`, stopped after
floorplanning, because the flow's own make found no rule for
2_1_floorplan.sdc. Their second runs were started one make each and reached
detailed routing, where the kernel's out-of-memory killer ended the tester
block's route while five routes shared the machine, and the in-field block
was stopped to save the others. A resumed tester route was stopped after
its first pass to leave the machine to CI. The loop's own timing is
unchanged in synthesis (+837 ps and +830 ps above), and the release 1.2
sign-off of both blocks stands for the loop, not for this RTL.

### What was run on this tree

- `.ci/run` in a fresh clone of commit 9a460f3 (this tree's RTL and tests,
  and the table of planted faults) with CI=true, started on 4 cores
  (`taskset -c 4-7`, so `make ci` took 4 jobs) with the pytest workers
  moved onto all 8 cores halfway, while layout runs, the syntheses and a
  session-time simulation shared the machine: 3,085 s in all. lint and elab
  passed. Formal passed 55 of 55 tasks, the longest being the bit window's
  word16 at 556 s of its 600 s under that load. `make mutants-ci` ran all
  139 rows: 121 killed, 14 proved, 0 waived, 2 no-build, 2 gone, 0 survived
  and 0 errors. The tests passed (1,449 passed, 5 opt-in tests skipped) with
  284 of 284 cover points, but the coverage stage failed on two exclusions
  of lnl_regfile_config, whose lines had moved up by one with the
  phase-count change. They now point at their lines, and the coverage report
  on the same data then passes with 99.3% of lines (1,963 of 1,976) and
  98.5% of branches (989 of 1,004). `.ci/run` was not run again on this
  tree, and not on 8 idle cores, so the requirements' half hour on 8 cores
  is not measured for this release.
- The unit, model and top-level tests of each branch before it was merged,
  and the merged test-point, stop, register and version tests again on the
  merged tree.
- `make synth`, `make synth-infield`, `make gate`, `make gate-infield`,
  `make stall` and `make session-time`, with the figures above.
- The planted-fault rows and proofs in the table above, and `make
  mutants-check`.
- The formal tasks of release 1.2, on the tree of 2b9d6c1, each alone two
  at a time and as a suite, to look for margin (see the known issues). No
  task was cut.
- The layout runs in the table above, read by syn/signoff.py.
- Not run on this tree: `make mutants` as a whole, `make synth-hier`, the
  layout of the decode loop blocks and of the units that did not change, and
  a test-point case on the in-field netlist.

## Release 1.2

Release 1.2 adds the per-chain diagnosis unload. A stream pattern with
header bit 17 unloads alone in G = ceil(chain_count / 16) passes of
chain_length shifts, back to back, and output r shows chain 16g + r after
the mask in pass g. The passes before the last recirculate every chain
through scan_in, XORed with the new CHAIN_POLARITY register (0x060 to 0x067),
so each pass starts from the captured response. The decode controller reads
G x L expect words for a diagnosis pattern with compare, and failure-log
entries carry the pass (FAIL_LOG1 bits 19:16) and a diagnose flag (bit 20).
VERSION reads 0x00010002, and IDCODE is unchanged. The feature changed the
decode controller, the scan sequencer, the compactor, the response checker
and the register file, and the failure log's entry grew from 42 to 47 bits.
Sessions without a diagnosis pattern keep their schedule.

The figures below were measured on commit c06023f unless the table says
otherwise. Its RTL is this tree's but for comments, the sequencer checker's
names and the package's order of register addresses.

| Target | Required | Measured | Measured by |
|---|---|---|---|
| Schedule with diagnosis patterns | every stream bit, scan-out bit, capture pulse and failure-log entry on the model's cycle and value | 0 cycles of deviation in 44 tester-build diagnosis tests (test_top_diagnosis.py, the full-size case at 256 x 1,024 included) and 17 in-field ones (test_top_infield_diagnosis.py). The partition checks every chain after every recirculating pass, and planted defects come back as exactly their chain and cell | `make test` |
| Stall overhead, 256 x 1,024, 16 patterns | at most 20% | uniform set 8.4% (1,454 / 17,408 at Q = 0 and 4), cone set 1.5% (267 / 17,408 at Q = 0, 266 at Q = 4), equal to release 1.1 | `make stall` |
| Session time, 4,096 LBIST patterns plus 8 top-up patterns, 256 x 1,024 | the model's count to the cycle | 16,882,165 cycles, equal to the model and to release 1.0 | `make session-time` |
| Clock, tester build, flat | 333 MHz at the slow corner | +794 ps worst setup after synthesis, decoder loop +794 ps (window to decode controller +872 ps), 107,338 cells, 10,079 flops, 14,129 um2 | `make synth` |
| Clock, in-field build, flat | 333 MHz at the slow corner | +880 ps worst setup after synthesis, decoder loop +906 ps (window to decode controller +918 ps), 120,946 cells, 12,315 flops, 15,673 um2 | `make synth-infield` |
| Gate level, tester netlist | reset from X, one top-level test | reset from X passes, top_c1_l8_single_chain (41,804 checks) and top_c255_l16_dense_failed_clusters (82,318 checks) pass with 0 errors, and diag_c200_l128_defect (13 passes, its defect read back as the one failure-log entry) passes with 224,304 checks and 0 errors (on 7beb510, same netlist) | `make gate` |
| Gate level, in-field netlist | the same | reset from X with APB reads passes, infield_c130_l24_stream passes with 30,567 checks and 0 errors | `make gate-infield` |
| Planted faults of the changed units | every row killed or proved | m138 to m144 drawn (quota and changed lines) and killed against their whole test lists, 35 moved rows killed by their catching tests, the eight proofs reading changed files proved again | `make mutants` rows, `mutants.py prove` |

Layout runs of the changed units (`make pnr` and `make pnr-infield` runs,
read by syn/signoff.py). The loop blocks ran at CODE_BITS 7 as before, on
the RTL of commit 9538c5a, which differs from this tree's in the loop only
by the package's order of constants. The other units ran
on the RTL of commit be3df2c, which differs from this tree's only in
comments and in the package's order of constants.

| Run | Cells after CTS | Area um2 | Setup WNS WC | Hold WNS BC | DRC | Antenna | Run time | Peak memory |
|---|---|---|---|---|---|---|---|---|
| lnl_decode_loop_tester, CODE_BITS 7 | 23,239 | 2,815.7 | +25.3 ps (loop +188.0 ps) | +9.6 ps | 0 | 0 | 148.3 min | 8.5 GB |
| lnl_decode_loop_infield, CODE_BITS 7 | 23,598 | 2,828.2 | +23.9 ps (loop +118.6 ps) | +14.6 ps | 0 | 0 | 165 min from start to end, 76.4 min in the logs of the resumed run | 9.6 GB |
| lnl_scan_sequencer | 10,770 | 1,392.3 | +52.4 ps | +18.3 ps | 0 | 0 | 35.0 min | 5.2 GB |
| lnl_xmask_compactor | 4,442 | 517.6 | +452.0 ps | +16.1 ps | 0 | 0 | 17.7 min | 2.4 GB |
| lnl_regfile_infield | 10,592 | 1,395.2 | +57.1 ps | +20.6 ps | 0 | 0 | 79.9 min | 4.0 GB |
| lnl_regfile_tester | 8,996 | 1,204.2 | +65.0 ps | +17.6 ps | 0 | 0 | 78.3 min | 3.9 GB |
| lnl_fail_log | 4,249 | 609.7 | +153.3 ps | +15.0 ps | 0 | 0 | 24.4 min | 5.9 GB |
| lnl_response_checker | 370 | 50.0 | +547.0 ps | +20.1 ps | 0 | 0 | 2.8 min | 0.9 GB |

The runs shared the machine with each other, with the syntheses and with
simulations, so their run times are upper bounds. The kernel's out-of-memory
killer ended the in-field loop block's first detailed-route pass while other
routes ran beside it, and the run was resumed from its global route. The
sequencer and the in-field register file were stopped once to leave memory
to the loop blocks, and run again from the start in two steps (through
global route, then to the end).

### What was run on this tree

- The unit and top-level tests of each changed unit on its own branch, and
  then on the merged branches: test_top_diagnosis.py and
  test_top_infield_diagnosis.py (61 passed), test_top_sessions.py (99
  passed, the opt-in full-size case skipped), test_top_infield.py and
  test_top_infield_tags.py (174 passed), the model's tests (357 passed), and
  the sequencer, compactor, failure log, decode controller and register
  file tests. `make lint` and `make elab` pass on the merged tree.
- `.ci/run` in a fresh clone of commit 851895d (this tree's RTL, tests and
  table) on 6 cores (`taskset -c 0-5`, nice 10) with CI=true, while four
  layout runs shared the machine: 34.6 minutes in all, 2,060 s in `make ci`.
  lint and elab passed. `make mutants-ci` ran all 131 rows (115 killed, 12
  proved, 0 waived, 2 no-build, 2 gone, 0 survived, 0 errors) in 16.5
  minutes. The tests passed (1,279 passed, 5 opt-in tests skipped) with
  99.3% of lines (1,882 of 1,895), 98.5% of branches (954 of 969) and 242 of
  242 cover points. Formal passed 52 of 53 tasks, so the run failed:
  lnl_bit_window's word16 task, whose unit the release did not change, ran
  out of its 600 s under that load. Run alone afterwards on two cores it
  passed in 87 s. `.ci/run` was not run on 8 idle cores on this tree, so
  the requirements' half hour on 8 cores is not measured for it.
- `make synth`, `make synth-infield`, `make gate`, `make gate-infield`,
  `make stall` and `make session-time`, with the figures above.
- The planted-fault rows and proofs in the table above.
- The layout runs in the table above. The profile tables, whose budget moved
  in the last sign-off, were also laid out again, on the RTL of 6e05e74
  (equal to this tree's for that unit but for the package): 16,103 cells,
  +78.7 ps setup at WC, +16.1 ps hold at BC, 0 DRC and 0 antenna.
- Not run on this tree: `make mutants` as a whole, `make synth-hier`, the
  layout of the units that did not change, and a diagnosis case on the
  in-field netlist.

## Layout sign-off after release 1.1

Releases 1.0 and 1.1 went out without their `make pnr` sign-off. Three runs
had not signed off: the two decode loop blocks, whose detailed route at
CODE_BITS 12 did not finish on this machine, and the in-field register file,
which missed setup by 1.8 ps. All three now sign off, so every run of
`make pnr` and `make pnr-infield` is routed with no DRC and no antenna
violation, no negative setup slack at WC and no negative hold slack at BC.

The decode loop blocks are laid out at CODE_BITS 7. At 8 the tester block
was 25,437 cells after clock-tree synthesis and hold repair, above the
25,000 at which a loop block's detailed route fits in about 10 GB, so that
run was stopped after global routing (which had no overflow). A code of 32
codewords needs 5 bits, so at 7 the row decoder still takes every row shape.
A block with a reduced CODE_BITS takes only profiles whose codes fit, so it
serves the layout and its tests, never the product. The full-size loop is
timed by `make synth` and `make synth-infield`. The reduced length is a
tested one. test_decode_chain.py::test_reduced_code_length runs the loop
block cycle by cycle on the model's schedule at CODE_BITS 7 and 16 with the
tester's word geometry, and with the in-field word geometry (64-bit words,
one lane) against the model's data only. test_window_decoder.py runs the
window and decoder at 7 with the in-field words. Their cases reach every row
shape, raw blocks straddling words, framing errors in every codeword
position, and profiles whose longest code is exactly 7, which the model's
encoder makes with `--code-bits 7`. Utilization and padding stay at 35% and
one site, as the run table set them.

The register file now copies the bus's write bit, address and data in every
cycle and decodes the copy, because both hosts hold them from the cycle
before req (the APB setup phase, and the TAP bridge's copy of its holding
registers in its idle cycles, one cycle ahead of req). Of the bus only req
and refuse reach the profile strobes in the cycle, the profile tables get
the address and data from flops, and their read data joins the read mux at
its last level. No cycle moved at the register bus, and the register file's
unit test, the TAP, profile table and version tests, and the register
access cases of both top-level test files pass on it. Both register files
and the TAP were laid out again. The profile tables' address and data
budget moved from 0.55 to 0.15 of the period, because they now come from
flops. Their signed-off run (4876605, whose RTL is this tree's) assumed the
later arrival, so it stands.

| Run | RTL of commit | Cells after CTS | Area um2 | Setup WNS WC | Hold WNS BC | DRC | Antenna | Run time | Peak memory |
|---|---|---|---|---|---|---|---|---|---|
| lnl_decode_loop_tester, CODE_BITS 7 | fb196f5 | 23,491 | 2,836.2 | +38.2 ps (loop +234.0 ps) | +15.8 ps | 0 | 0 | 85.7 min | 9.7 GB |
| lnl_decode_loop_infield, CODE_BITS 7 | fb196f5 | 24,079 | 2,893.7 | +47.8 ps (loop +139.7 ps) | +16.7 ps | 0 | 0 | 116.0 min | 10.1 GB |
| lnl_regfile_infield | 6858656 | 8,622 | 1,135.0 | +32.0 ps | +17.2 ps | 0 | 0 | 46.6 min | 3.7 GB |
| lnl_regfile_tester | 6858656 | 8,144 | 1,078.2 | +59.7 ps | +22.3 ps | 0 | 0 | 48.1 min | 3.7 GB |
| lnl_jtag_tap | 6858656 | 1,210 | 200.7 | +557.0 ps | +17.9 ps | 0 | 0 | 9.9 min | 2.9 GB |

The loop blocks' RTL at fb196f5 is this tree's, and the run table of that
commit differs from this tree's only in the loop blocks' CODE_BITS (set to 7
for these runs), the register file's budgets and comments. The RTL of 6858656
is this tree's. Each figure was read by syn/signoff.py from the run's reports.
The two loop blocks ran side by side with simulations on the other cores. The
in-field block's first detailed-route pass was ended by the kernel's
out-of-memory killer at 7.6 GB, while the tester block's route and
simulations shared the machine, and the run was resumed from its global route
once memory allowed, so its run time includes the lost pass. The tester
block's route went from 17,826 violations after its first pass to 0 after its
sixth, and the in-field block's from 18,933 to 0 after its eighth. Each run's
time is an upper bound, because every run shared the machine.

### What was run for that sign-off

- `.ci/run` in a fresh clone of commit a35b63f on 4 cores (`taskset -c 0-3`)
  with CI=true, while the in-field loop block's detailed route and other
  simulations shared the machine: 2,535 s. lint and elab passed. Formal
  passed 52 of 53 tasks, and lnl_bit_window's word16 task ran out of its
  600 s under that load. `make mutants-ci` ran 121 rows: 108 killed, 10
  proved, 0 waived, 2 no-build and 1 gone (m116, before it came back), with
  0 survived and 0 errors. The tests passed (1,095 passed, 5 opt-in tests
  skipped). Coverage reached 99.3% of lines and 98.5% of branches with 222
  of 222 cover points, but failed on two exclusions of the register file's
  read-mux defaults, which the unreset request copy reaches before the first
  clock. Those exclusions were dropped (3359f80), and the coverage report on
  the same data then passes with 99.2% of lines (1,850 of 1,864) and 98.4% of
  branches (939 of 954).
- The four rows that came back, in their CI form (`mutants.py run
  --catching-only --no-base m11 m12 m83 m116`): m11 and m116 killed, m12
  and m83 proved.
- `.ci/run` in a fresh clone of commit 3359f80 (this tree's RTL, tests and
  table) on 8 cores with CI=true and the machine otherwise idle: 1,168 s
  (19.5 minutes), every stage passing. lint and elab took 25 s, formal
  passed 53 of 53 tasks by 569 s, and `make mutants-ci` ran all 124 rows:
  110 killed, 12 proved, 0 waived, 2 no-build, 0 survived and 0 errors, in
  10.3 minutes (49.5 minutes of CPU, 65% of objects from the cache). The
  tests passed (1,095 passed, 5 opt-in tests skipped), with 99.2% of lines
  (1,850 of 1,864), 98.4% of branches (939 of 954) and 222 of 222 cover
  points.
- The layout runs in the table above, read by syn/signoff.py.
- Not run on that tree: `make synth`, `make synth-infield`, `make gate`,
  `make gate-infield`, `make stall`, `make session-time`, `make mutants` as a
  whole, and the layout of the units that did not change.

## Release 1.1

Release 1.1 adds the pipelined scan enable for launch-on-shift. The
partition may put Q flop stages (0 to 4, SE_TIMING.pipe) into its
scan-enable tree. The sequencer then drives every edge Q cycles early,
commits each LOS launch in cycle L - Q - 1 on the slice assembler's fill
forecast (a launch that cannot be committed stalls its tick), and waits on
its own copy of the stages before the gates return to clk, at the session
end and at every stop. With Q = 0 the block runs release 1.0's schedule.
The figures of release 1.0 below stand for the units the feature left
unchanged. These are the figures of the feature and of the units it
changed (the sequencer, the slice assembler, the decode queues, the
register file and the capture clock). They were measured on commit 6e3c06b,
whose RTL and tests are this tree's but for the register file's request
copy (see the known issues).

| Target | Required | Measured | Measured by |
|---|---|---|---|
| Schedule at every Q | every stream bit, scan-out bit, scan-enable edge at the flops and the port, and capture pulse on the model's cycle | 0 cycles of deviation in the top-level cases at Q = 0, 1, 2 and 4 in LOC and LOS, LBIST LOS at 256 chains for Q = 0 to 4 with no stall, the launch corners with the last slice ready from L - Q - 2 to L - Q + 1, and stops by error, abort and timeout from L - Q - 2 to L + 1, in both builds | `make test` |
| Stall overhead at Q = 4 with LOS captures, 256 x 1,024, 16 patterns | at most 20% | uniform set 8.4% (1,454 / 17,408, 8.4% at Q = 0), cone set 1.5% (266 / 17,408, 1.5% at Q = 0) | `make stall` |
| Clock, tester build, flat | 333 MHz at the slow corner | +821 ps worst setup after synthesis, decoder loop +821 ps (105,179 cells, 9,638 flops, 13,795 um2) | `make synth` |
| Clock, in-field build, flat | 333 MHz at the slow corner | +798 ps worst setup after synthesis, decoder loop +892 ps (117,620 cells, 11,871 flops, 15,289 um2) | `make synth-infield` |
| Layout of the changed units | every net routed, no DRC, setup at WC and hold at BC met | 5 of the 6 changed units signed off (capture clock, slice assembler, scan sequencer, decode queues, tester register file). The in-field register file missed setup at WC by 1.8 ps after two attempts, and signed off after the register file's request copy (see Layout sign-off after release 1.1) | `make pnr`, `make pnr-infield` |
| Tests | all pass | 1,071 passed, 0 failed, 5 opt-in tests skipped (`pytest -n 3`) | `make test` |
| Formal | every proof passes | 53 tasks passed, 0 failed, among them the capture clock's new burst-ending task and the assembler and FIFO proofs with the fill forecast and the next entry | `make formal` |
| Gate level, tester netlist | reset from X, one top-level test | top_c1_l8_single_chain (41,804 checks) and top_c255_l16_dense_failed_clusters (82,318 checks) pass with 0 errors, the scan enable checked at the partition's flops | `make gate` |
| Planted faults of the changed units | every row killed or proved | m133 to m136 drawn for the changed units and killed. Of the rows that only moved, the register file's and the capture clock's were run again and killed, the sequencer's m31, m32, m49, m50, m52 and m53 were killed by their first test, and the CI subset's rows of the changed units were run with their catching test | `make mutants` rows |

## Release 1.0

Release 1.0 has every feature listed above. Its layout sign-off was not met
when it went out: every unit signed off except the two decode loop blocks,
which had two attempts each at CODE_BITS 12 and did not finish detailed
routing on this machine. They signed off later at CODE_BITS 7 (see Layout
sign-off after release 1.1). Each figure below names the make
target that measured it and the tree it was measured on. Synthesis figures
are after synthesis only, with no placement, clock tree or routing. Figures
"on release 1.0's RTL" were measured on commit 624351e, the RTL of release
1.0. Release 1.1 changed the sequencer, the slice assembler, the decode
queues, the register file and the capture clock, and its own figures are in
the section above.

### Targets of the requirements

| Target | Required | Measured | Measured by |
|---|---|---|---|
| Schedule | every stream bit, scan-out bit and capture pulse on the model's cycle | 0 cycles of deviation on every stream word, shift pulse, capture pulse, scan-enable edge, scan-out value and error stop in the top-level cases of both builds | `make test` |
| Stall overhead, uniform 2% set, 256 x 1,024, 16 patterns | at most 20% | 8.4% (1,454 stall ticks / 17,408 shift ticks, all stream-bound), on release 1.0's RTL | `make stall` |
| Stall overhead, cone 2% set, 256 x 1,024, 16 patterns | at most 20% | 1.5% (267 / 17,408: 263 stream-bound, 4 decoder-bound), on release 1.0's RTL | `make stall` |
| Capture | launch to capture one 333 MHz period in every domain, no pulse outside the count | every pulse checked by the capture-clock monitor and the partition model in every top-level case | `make test` |
| Session time, 4,096 LBIST patterns plus 8 top-up patterns at 256 x 1,024 | the model's count to the cycle | 16,882,165 cycles (50.7 ms at 333 MHz), equal to the model, on release 1.0's RTL | `make session-time` |
| Clock, tester build, flat | 333 MHz at the slow corner | +907 ps worst setup after synthesis, decoder loop +911 ps, on release 1.0's RTL | `make synth` |
| Clock, in-field build, flat | 333 MHz at the slow corner | +832 ps worst setup after synthesis, decoder loop +892 ps, on release 1.0's RTL | `make synth-infield` |
| Layout | every net routed, no DRC, setup at WC and hold at BC met | not met on release 1.0: 21 of 23 runs signed off, and the two decode loop blocks did not finish detailed routing at CODE_BITS 12 after two attempts each. Both signed off later at CODE_BITS 7 (see Layout sign-off after release 1.1) | `make pnr`, `make pnr-infield` |
| Lint | no warning | no warning on both builds, waivers with reasons in syn/lint_waivers.vlt | `make lint` |
| Elaboration | no unintended latch, loop, undriven or multiply driven net | none on both builds | `make elab` |
| Tests | all pass | 698 passed, 0 failed, 3 opt-in tests skipped | `make test` (within `make ci`) |
| Coverage | 90% lines, 90% branches, every cover point | 99.4% of lines (1,783 of 1,794), 98.8% of branches (898 of 909), 213 of 213 cover points, in the 2-core CI run below | `make coverage` (within `make ci`) |
| Formal | every proof passes, bounded proofs state their depth | 52 tasks passed, 0 failed. The bounded proofs and their depths are in the known issues | `make formal` |
| Planted faults, the CI subset of release 1.0 | every row killed or waived | 63 rows, 63 killed | `make mutants-ci` (within `make ci`) |
| Planted faults, whole table | every survivor gets a test or an eqy or mcy proof, at most two waived | 116 rows: 103 killed, 8 proved equivalent (m51, m56, m101, m120, m123 and m127 with eqy, m102 and m128 with an sby proof and eqy), 2 waived (m02, m16), 2 do not build (m73, m124), and m116, whose line is gone, kept and marked so | `make mutants` (never run whole; rows run in groups), `make mutants-eqy` |
| Gate level, tester netlist | reset from X with every control output known, one top-level test | leaves reset from X in Icarus with every control output known and IDCODE read back. top_c1_l8_single_chain (41,250 checks) and top_c255_l16_dense_failed_clusters (23 X chains masked, compare unloads, 76,948 checks) pass with 0 errors, on release 1.0's RTL | `make gate` |
| Gate level, in-field netlist | the same | leaves reset from X in Icarus with every output known, with APB reads. infield_c130_l24_stream (28,844 checks) passes with 0 errors, on release 1.0's RTL | `make gate-infield` |
| CI run time, 8 cores | within 30 minutes | 20.5 minutes (1,231 s) in a fresh clone of commit 6644556, while layout runs and two syntheses shared the machine. Every stage passed but coverage, which failed only because the register file's exclusions still named its old lines (fixed since). Earlier, 26.7 minutes (1,600 s) on commit f9bbc06. The 8-core run on release 1.0 did not finish its test pass under the machine's load before the release (see What was run) | `.ci/run` (`make ci`) |
| CI run time, 2 cores | within 100 minutes | 81.1 minutes (`taskset -c 0,1`, fresh clone of commit 7d1f81c, release 1.0's RTL and tests, on a machine shared with layout runs and syntheses). Every stage passed but mutants-ci, which failed three rows whose lines had moved (fixed since, see What was run) | `.ci/run` (`make ci`) |

The stall figures come from the design's STALLS and SHIFTS registers, which
the testbench requires to equal the reference model's prediction. The model
splits each stall tick into stream-bound (the decoder was starved for window
bits since it last waited on a queue) and decoder-bound. Over 256 patterns the
model gives 8.9% on the uniform set and 0.9% on the cone set.

### Synthesis

| Result | Figure | Measured by |
|---|---|---|
| Tester build, flat | 104,060 cells, 9,627 flops, 3 register-file macros, 4 ICG cells, 13,653 um2, worst setup +907 ps, decoder loop +911 ps, on release 1.0's RTL | `make synth` |
| In-field build, flat | 116,681 cells, 11,860 flops, 2 register-file macros, 4 ICG cells, 15,146 um2, worst setup +832 ps, decoder loop +892 ps, on release 1.0's RTL | `make synth-infield` |
| Window and row decoder alone | 45,219 cells, 797 flops, worst setup +769 ps, loop +774 ps, on an earlier tree with the same decoder | `make synth-decoder` |

Flat synthesis took about 30 minutes each here, side by side and beside
layout runs, almost all of it in ABC.

### Layout sign-off

`make pnr` and `make pnr-infield` lay out every unit of each build in its
own run from one config (syn/pnr/config.mk), one run table (syn/pnr/runs.mk)
and one SDC template (syn/pnr/unit.sdc), at most two runs at once with four
threads each, then syn/signoff.py reads every run's reports and prints the
sign-off table. lnl_core and the two tops hold wiring only and are in no run;
their full-size timing comes from `make synth` and `make synth-infield`. The
decode loop blocks ran at CODE_BITS 12 for release 1.0 (about 50,000 cells at
the full 16) and now run at 7, both at 35% utilization with a site of padding
on each side of every cell.

These runs signed off on release 1.0's RTL for the units they hold, each with
the run table and SDC template of its time (the later changes to the
template touch other runs only). Since the runs at 9841027, the response
interface lost one signal that the MISR, the response checker and the
session controllers never read, so their netlists differ only by that
unconnected input. Setup is read at WC and hold at BC after
detailed routing, and every run has a setup and hold TNS of 0.
The in-field register file and session controller later gave the AXI
reader its settings and the session's start, stop and end at 0.1 of the
period instead of 0.25, and the register file's bus answer to the APB slave
a minimum delay of 0.01 instead of 0. Their routed databases were timed
again against these budgets (OpenROAD with the routed parasitics):
stream_cfg has +74.7 ps, and start, stop and end have +34.8, +104.5 and
+102.4 ps at WC, and the bus answer has +10.6 ps of hold at BC. The runs
of the compactor, the APB slave and the AXI reader take their RTL from
624351e and the run table of release 1.0.

| Run | Commit | Cells after CTS | Area um2 | Setup WNS WC | Hold WNS BC | DRC | Antenna | Run time | Peak memory |
|---|---|---|---|---|---|---|---|---|---|
| lnl_decode_queues | 23a854a | 10,033 | 1,777.0 | +15.5 ps | +12.8 ps | 0 | 0 | 29.9 min | 4.1 GB |
| lnl_profile_tables | 4876605 | 16,102 | 2,209.2 | +85.9 ps | +23.2 ps | 0 | 0 | 59.6 min | 6.0 GB |
| lnl_scan_sequencer | 0df01bc | 9,531 | 1,240.0 | +133.9 ps | +13.6 ps | 0 | 0 | 42.9 min | 4.2 GB |
| lnl_slice_assembler | 0df01bc | 4,816 | 666.2 | +195.1 ps | +17.9 ps | 0 | 0 | 21.6 min | 2.9 GB |
| lnl_fail_log | 9841027 | 3,699 | 542.6 | +106.4 ps | +16.4 ps | 0 | 0 | 17.2 min | 2.4 GB |
| lnl_axi_reader | 624351e | 15,384 | 2,180.2 | +20.2 ps | +18.1 ps | 0 | 0 | 35.8 min | 5.6 GB |
| lnl_regfile_infield | 9841027 | 8,171 | 1,097.5 | +26.3 ps | +17.2 ps | 0 | 0 | 21.6 min | 3.7 GB |
| lnl_session_controller_infield | a9a43bd | 2,329 | 325.3 | +261.1 ps | +20.3 ps | 0 | 0 | 4.5 min | 2.4 GB |
| lnl_regfile_tester | 9841027 | 7,181 | 973.9 | +5.3 ps | +14.2 ps | 0 | 0 | 19.6 min | 3.5 GB |
| lnl_command_former | 9841027 | 4,228 | 426.9 | +104.6 ps | +19.5 ps | 0 | 0 | 7.2 min | 2.8 GB |
| lnl_tester_ingress | 9841027 | 1,737 | 460.4 | +38.9 ps | +12.3 ps | 0 | 0 | 4.0 min | 2.1 GB |
| lnl_xmask_compactor | 624351e | 3,841 | 464.8 | +451.6 ps | +19.0 ps | 0 | 0 | 10.1 min | 2.3 GB |
| lnl_apb_slave | 624351e | 52 | 7.2 | +25.5 ps | +24.6 ps | 0 | 0 | 2.6 min | 1.0 GB |
| lnl_session_controller_tester | 9841027 | 2,353 | 327.0 | +444.2 ps | +17.8 ps | 0 | 0 | 4.7 min | 2.3 GB |
| lnl_jtag_tap | 6644556 | 1,214 | 201.6 | +556.0 ps | +18.6 ps | 0 | 0 | 3.8 min | 1.8 GB |
| lnl_capture_clock | 9841027 | 468 | 60.9 | +554.4 ps | +17.8 ps | 0 | 0 | 3.8 min | 1.6 GB |
| lnl_misr | 9841027 | 418 | 59.7 | +537.0 ps | +22.5 ps | 0 | 0 | 2.7 min | 1.5 GB |
| lnl_response_checker | 9841027 | 333 | 46.0 | +549.8 ps | +18.7 ps | 0 | 0 | 3.1 min | 1.5 GB |
| lnl_reset_sync | 6644556 | 14 | 3.0 | +577.8 ps | +22.5 ps | 0 | 0 | 1.8 min | 0.9 GB |

The loop blocks' runs at CODE_BITS 12 did not sign off, and their runs at 7
replace them:

| Run | Result |
|---|---|
| lnl_decode_loop_tester, CODE_BITS 12 | Second attempt, at 35% with padding: 36,130 cells after CTS, +56.0 ps setup (decoder loop +187.2 ps) and +20.0 ps hold after CTS, global routing without overflow (48.6% on M2). The kernel's out-of-memory killer ended its first detailed-routing pass at 12.5 GB while simulations shared the machine. Resumed from global routing, the pass was still unfinished after 40 minutes and was stopped. The first attempt, at 45%, was stopped after three passes and 90 minutes at 12,758 violations |
| lnl_decode_loop_infield, CODE_BITS 12 | Second attempt, at 35% with padding, alone on the machine at first: 35,655 cells after CTS, +19.2 ps setup (decoder loop +118.9 ps) and +20.1 ps hold after CTS, global routing without overflow (48.0% on M2). Its first detailed-routing pass ended at 27,736 violations after 41 minutes at a peak of 13.9 GB, and the second pass was at 23,759 after 13 minutes when it was stopped, because it could not converge in the time left for it. The first attempt, at 45%, gave +16.1 ps and +20.0 ps after CTS and was stopped at global routing |
Each run shared the machine with simulations and CI runs, so the run times
are upper bounds.

### Layout of the pipelined scan enable

The pipelined scan enable changed six units, and each was laid out again on
the RTL of the commit in the table with the run table of this tree. The
decode queues' hold repair needed 1,983 buffers, so their run raises the
resizer's buffer limit to 30% of the instances. Four signals now
cross between units. Each has a budget on both sides in the run table, and
the routed slack below was read again from each routed database with its
parasitics.

| Signal | From, budget | To, budget | Path in the cycle | Routed setup slack at WC |
|---|---|---|---|---|
| cmd.count, cmd.next_cmd | decode queues, 0.25 | slice assembler, 0.3 | none, both leave the command FIFO's flops | +385.1 ps and +409.2 ps into fill_cycles |
| slice.fill_cycles | slice assembler, 0.65 | scan sequencer, 0.7 | sum of the clusters of the command FIFO's head, next entry and count | +207.9 ps out, +306.8 ps in |
| cap.burst_ending | capture clock, 0.7 | scan sequencer, 0.75 | the burst walker's flops gated by cap.halt and cap.gated, which the sequencer drives at 0.45 | +344.0 ps out, +171.0 ps in |

| Run | Commit | Cells after CTS | Area um2 | Setup WNS WC | Hold WNS BC | DRC | Antenna | Run time | Peak memory |
|---|---|---|---|---|---|---|---|---|---|
| lnl_capture_clock | 3240524 | 456 | 61.2 | +344.0 ps | +18.3 ps | 0 | 0 | 3.9 min | 1.6 GB |
| lnl_slice_assembler | 3240524 | 5,035 | 705.7 | +173.7 ps | +16.9 ps | 0 | 0 | 18.2 min | 2.9 GB |
| lnl_regfile_tester | 3240524 | 7,729 | 1,013.7 | +16.3 ps | +18.8 ps | 0 | 0 | 20.0 min | 3.6 GB |
| lnl_regfile_infield | 3240524 | 7,796 | 1,050.3 | -1.8 ps, not met | +19.4 ps | 0 | 0 | 18.8 min | 4.2 GB |
| lnl_scan_sequencer | 3240524 | 10,421 | 1,312.1 | +62.7 ps | +16.8 ps | 0 | 0 | 16.5 min | 4.3 GB |
| lnl_decode_queues | 3240524 | 10,322 | 1,796.5 | +20.7 ps | +13.9 ps | 0 | 0 | 19.2 min | 4.2 GB |

The RTL of commit 3240524 is this tree's but for the register file and the
TAP bridge. The sequencer's worst path is
still rec.record to the pops, now through the launch hold as well, at
+62.7 ps against +133.9 ps before the feature. The in-field register file
missed setup after two attempts, and both register files were laid out
again on the request copy (see Layout sign-off after release 1.1).

### What was run

- `.ci/run` in a fresh clone of commit 7d1f81c (release 1.0's RTL and tests;
  the README, the layout run table and the fault table's line numbers
  differ) on 2 cores (`taskset -c 0,1`) with an empty HOME and CI=true,
  while layout runs, syntheses and simulations shared the machine: 4,867 s
  (81.1 minutes). lint and elab passed, formal 52 of 52, 698 tests passed
  with 3 opt-in skipped, coverage 99.4% of lines (1,783 of 1,794) and 98.8%
  of branches (898 of 909) with 213 of 213 cover points. mutants-ci killed
  60 of its 63 rows and failed the run on the other three (m41, m117 and
  m121), whose lines in the AXI reader had moved with its registered
  drain-limit compare. The table now follows the lines, and those rows are
  killed again by their catching tests.
- `.ci/run` in a fresh clone of commit 62d2640 (release 1.0 but for its
  README) on 8 cores, started while two layout runs, a synthesis and
  simulations shared the machine: lint and elab passed in 24 s, formal 52
  of 52 by 508 s, and mutants-ci killed 63 of 63 rows. Its coverage pass,
  which is also the test pass, was about a third done after 41 minutes
  under that load when the release was cut, so this run gives no CI time
  and no test or coverage figure.
- `.ci/run` in a fresh clone of commit 6644556 on 8 cores: 1,231 s, with every
  stage passing but coverage, which then named five register-file lines from
  before a change. That tree lacks release 1.0's AXI reader fix, the removal of
  last_shift and their tests.
- `make synth` and `make synth-infield` side by side, then `make gate` and
  `make gate-infield`, `make stall` and `make session-time` (the design
  simulated in 755 s, the model in 462 s), all on commit 624351e and all
  passing with the figures above.
- test_axi_reader.py (91 passed with test_core_word_shape.py),
  test_top_infield.py (87 passed) and test_top_infield_tags.py (2 passed)
  on the AXI reader's final RTL, and the reader's new fault rows m130 to m132
  against their unit tests (all killed).
- `dv/mutants/mutants.py prove` on every equivalent row, one at a time under
  a 6 GB address-space limit: m51 proved in 263 s, m56 in 5 s, m102 in 25 s,
  m120 in 73 s, m123 in 38 s, m127 in 17 s and m128 in 130 s. m101 ran out
  of memory in SAT under that limit, so it stands on its earlier run (135 s
  without the limit). Faults planted in copies made the new proofs fail:
  m128.sby with the decoder's first slot reached on any request, m128.eqy
  with the invalid-row flag also gated by take, m102.sby with the session
  start no longer clearing group_left or with the error no longer parking
  the controller, and m102.eqy with the former loading group_cell on every
  push but a pattern's, or with its wrapper passing every stage entry
  through.
- The layout runs in the sign-off tables.
- Not run on release 1.0: `make mutants` as a whole, `make synth-hier`,
  `make synth-hier-infield`, `make synth-decoder` and the full-size
  top-level case (`LNL_TOP_FULL=1`).

## Planted faults

The table dv/mutants/mutants.tsv holds one-line faults that are deliberately
put into a copy of the RTL to test the tests. The product RTL never carries
them. Each row gives the file and line, the old and new text, the tests to
run (the catching test first, then every unit test that builds the file, then
the top-level test file of each build that holds the unit), its status and
its run time.

`make mutants` first runs every listed test on the unchanged RTL, then plants
each row in its own copy and runs its tests until one fails. The suite's
collection hook in dv/tests/conftest.py puts the long modules (the top-level
tests first) ahead of the rest, so a row with more than one test file does
not run them in the listed order. A failing test, including a stop by a
testbench's cycle watchdog or a bound checker's assertion, kills the row. A
build error or a wall-clock time-out (three times the tests' time on
the unchanged RTL, at least 10 minutes) is an error, never a kill. Every
module of the two builds gets one row per 60 lines of its file, rounded up,
at least one and at most the lines that take a fault. A feature also draws
rows from the lines it changed, one per 20 changed lines that take a fault
(`draw.sh SEED --since REV`, from dv/tests/cases/mutants_changed_lines_draw.seed),
half from control and half from datapath lines like the quota. At most one row in
twenty, and never more than two, may be waived as equivalent, each with its
reasoning. Rows are drawn with shuf by dv/mutants/draw.sh from the seeds in
dv/tests/cases, the table is committed before any of its new rows runs, and a
row leaves the table only when its line is gone. A row that left the table
before it ever ran comes back under its own id, with its operator applied to
the line that now does its line's job (see the table history below). A row
whose fault does not build stays in the table with that reason, and counts as neither killed nor
survived.

A row whose fault no reachable input can show is proved equivalent with eqy
instead of waived. Its status is `equivalent`, with the name of its config in
dv/mutants/eqy, and `make mutants-eqy` plants every such row in its own copy
and proves it against the unchanged RTL. A proof that fails, errs or is
undecided after 10 minutes fails the target. Every proof runs at full size.
Where the fault only changes logic that nothing reads, or only logic whose
inputs the register file limits, eqy matches the registers of the two sides
and proves each cone between them with SAT. Where the fault sits in a top or
in lnl_core, which hold wiring, every unit instance is kept as a black box on
both sides (`read_slang --keep-hierarchy`, then `blackbox`), because the
units' files are the same in the two trees. Only the file with the fault and
the unit that reads its net stay whole, and eqy proves every box input and
every port equal after the unread cells are removed. Such a config proves
nothing about a fault inside a boxed unit, so it is only used for a row
whose file stays whole. Where the fault is hidden only by what a
neighbouring unit never sends, the proof is split in two. An sby file beside
the config proves that property of the neighbour on the unchanged RTL at
full size, and the config's wrapper gives the faulty unit only inputs with
that property, so the eqy run covers the unit alone. The runner proves the
sby file first and counts the row proved only when both pass. For example,
m128 drops the ST_STEP term of the controller's invalid-row flag. m128.sby
shows that the decoder flags an invalid row only for a step request that
goes, and m128.eqy then proves the controller alone with its registers
matched. m83 turns the other way round, because the fault sits in the
decoder and the controller hides it. m83.sby runs two copies of the
controller and the former from a common state, one of them with a free log2
length on every row that completes no group, and proves by induction that
their registers and outputs stay equal. m83.eqy then proves the decoder
alone, with its log2 length shown only for a row that completes a group.
Where the fault is hidden only by the states that reset leaves reachable, both sides start from the state after
reset (`sim -w` in the config), the registers on the fault's path stay
unmatched, and ABC's PDR finds the invariant. The wrappers beside the configs
connect two units as the builds do, or give an input only the values that
the register file accepts. The rows that no original test killed stand as
follows.

| Row | Unit | Outcome | Evidence |
| --- | --- | --- | --- |
| m02 | lnl_tester_ingress | proved | m02.sby, the tester session controller never gives armed and running together (induction, full size), then m02.eqy, the ingress with armed cleared while running (SAT) |
| m12 | lnl_decode_controller | proved | m12.eqy, advance_group never reads the default step (SAT) |
| m16 | lnl_slice_assembler | proved | m16.sby, the command former and the full decode queues give a pattern or literal head a zero count and hold a head until it pops or the queues clear (induction), then m16.eqy, the assembler alone from reset with such heads (PDR) |
| m51 | lnl_scan_sequencer | proved | m51.eqy, sequencer and capture clock together (PDR from reset) |
| m56 | lnl_capture_clock | proved | m56.eqy, whole unit from reset, ports matched (PDR) |
| m68 | lnl_tap_bridge | killed | test_tap.py::test_tap, bus outputs checked in a core reset |
| m83 | lnl_huffman_decoder | proved | m83.sby, the controller and the former read the log2 length only for a row that completes a group (induction over two copies), then m83.eqy, the decoder alone with the log2 length shown only for such rows (PDR) |
| m101 | lnl_decode_loop | proved | m101.eqy, nothing in the loop reads lbist_geometry (SAT) |
| m102 | lnl_command_former | proved | m102.sby, the controller forms a continue entry only after a pushed group command (PDR from reset), then m102.eqy, the former alone from reset with such stage entries (PDR) |
| m120 | lnl_axi_reader | proved | m120.eqy, burst lengths 1 to 16 (SAT) |
| m123 | lnl_top_infield | proved | m123.eqy, units as black boxes, the session controller reads sync_hit only in the tester build (SAT) |
| m127 | lnl_core | proved | m127.eqy, units as black boxes, lnl_top_tester never reads decoder_starved (SAT) |
| m128 | lnl_decode_controller | proved | m128.sby, the decoder flags an invalid row only for a step request (one step, full size), then m128.eqy, the controller alone with such rows (SAT) |
| m149 | lnl_regfile_config | proved | m149.eqy, every arm of the read mux sets the value, so its default is never read (SAT, the unit in one partition) |
| m151 | lnl_decode_loop | proved | m151.eqy, nothing in the loop reads the session's halt (SAT) |

CI runs the whole table through `make mutants-ci`, each row in the form
that its status asks for. A killed row runs against its catching test (the
first entry of its tests column) and must be killed. A waived row runs
against its catching test too, and counts as waived when it survives. An
equivalent row runs its proof, the sby file first where there is one and
then the eqy config, and must be proved. A no-build row (m73 and m124) is
planted and must fail to build, and one that builds is an error. A gone row
is counted but not run. The run ends with one summary line that gives the
total and the count of each outcome (killed, proved, waived, no-build, gone,
survived and error), and `make ci` repeats it. A survived row, an error or a
problem found by the quota check fails the run. Run this way, the runner
records kills only, because a row that passes its catching test has not yet
survived its other tests.

Most of a row's time goes into the Verilator build of its testbench, so the
rows' builds share a ccache folder (build/ccache, at most 2 GB). A one-line
fault leaves many of a testbench's C++ files unchanged, and a row whose
testbench another row has already built compiles only the rest. The rows run
longest first by their recorded seconds. Each row's line gives its wall time,
the CPU time of the processes it waited for and the largest resident memory
of any one of them. The catching test of every killed and waived row is one
pytest node, which comes ahead of the test files in its tests column.

Within `make ci` the rows start beside the formal proofs at the lowest
priority (nice 19), so they take only the cores that the proofs leave idle,
and the coverage pass joins them at that priority once formal is done. The
eqy proofs of the equivalent rows wait until formal is done and then run at
normal priority, so that each has a core within its 10-minute limit. The
runner skips its own run of the catching tests on the unchanged RTL, because
the coverage pass runs the same tests on the same tree.

### Table history

The table keeps every id it ever held. Its git history shows no row whose old
or new text was rewritten. m42's text took the spaces of its reformatted
line, and m114 and m116 moved from lnl_core into the session controller with
their lines. The rows that left the table are these.

| Row | Fault as drawn | Status when it left | Why it left | Now |
| --- | --- | --- | --- | --- |
| m03 to m10 | bit window and row decoder | killed | lines gone when the decoder began to take a whole step per cycle | out |
| m11 | lnl_decode_controller, the session start's `mask_word <= '0;` removed | drawn, never run | line deleted with the start-time clears that every header repeats | back on the header's clear of mask_word, killed |
| m12 | lnl_decode_controller, `step = 2'd0;` ahead of advance_group's case, flipped to `2'd1` | drawn, never run | line deleted in the same change as m11's | back on the case's default arm, proved |
| m13 | lnl_decode_queues, cmd_forward | killed, after it first survived | line gone when the controller moved to whole rows | out |
| m22 | lnl_session_controller, the pass select | killed | line gone with the in-field session changes | out |
| m40 | lnl_huffman_decoder, `dec.index[k] = '0;` | killed | line gone when each slot's index was formed once | out |
| m43, m44 | lnl_apb_slave | killed | lines gone when APB transfers were answered from the register file's flops | out |
| m83 | lnl_huffman_decoder, `dec.length_log2 = '0;` flipped to `'1` | drawn, never run | line gone in the same decoder change as m40's | back on the zero that the log2 length reads without a Length codeword, proved |
| m116 | lnl_core, `resp.last_shift` dropped from pattern_end | killed, then marked gone | line gone when patterns began to count in the pulse cycle of the last unload shift | back on the compactor's last_pulse, which now holds the last-shift term, killed |
| m32 | lnl_scan_sequencer, the two arms of `scan_in <= do_load ? slice.data : '0;` swapped | killed | line gone when scan_in began to take the load slice and the recirculated scan_out through one AND-OR level | marked gone, kept |
| m129 | lnl_scan_sequencer, the two arms of the unload count's wrap swapped | killed | line gone when the unload count began to wrap at the end of each diagnosis pass | marked gone, kept |

Each returning row keeps its operator on the line that now does its old
line's job. m11 removes the mask word's clear, which every header now makes,
and test_decode_controller.py::test_decode_controller[restart_mid_mask] kills
it. m12 flips step's default, now the case's default arm, which
advance_group never reads (as on the first line, where the case overwrote
step on every path). m83 flips the zero arm of the log2 read. On its first
line the flip forced every log2 length to all ones, while here it only
reaches rows without a Length codeword, which nothing reads, so it is proved
equivalent. m116 drops the last-shift term, now in the compactor's
last_pulse, so every unload shift ends a pattern, and
test_compactor.py::test_random_masks_latency_context kills it. The four rows
were committed before they ran and were run against their whole test lists
(`mutants.py run --jobs 2 --record m11 m12 m83 m116`). m11 was killed after
61 minutes, m116 after 14 minutes by
test_top_sessions.py::test_top_session[top_c64_l16_capture_modes] through
the compactor checker's last-pulse assertion, and m12 (50 minutes) and m83
(29 minutes) survived before their proofs. The table then held 124 rows: 110
killed, 12 proved equivalent and 2 that do not build (m73, m124). No row is
waived, because m02 and m16, the two waived rows until then, are now proved
with an sby file and an eqy config each. The register file's larger file
added m137, which its catching test kills.

The diagnosis unload moved rows of the sequencer, compactor, decode
controller and register file, which were followed onto their lines and run
again against their catching tests (35 rows, all killed), and rewrote the
lines of m32 and m129, which are marked gone. The sequencer's quota then drew
m138 to m140, and the changed lines drew m141 (decode controller), m142
(sequencer), m143 (compactor) and m144 (register file) with `--since
6e05e74`. The seven new rows were committed before they ran and were run
against their whole test lists (`make mutants MUTANT_ARGS="--record --jobs 2
m138 ..."`), and all seven were killed. The eight proved rows whose files
changed (m12, m51, m83, m101, m102, m123, m127, m128) were proved again with
`mutants.py prove`. The table holds 131 rows: 115 killed, 12 proved
equivalent, 2 that do not build (m73, m124) and 2 gone (m32, m129).
`mutants.py check` passes.

Release 1.3 moved rows of the sequencer, decode controller, decode loop,
lnl_core, both tops and the register file, whose configuration registers
went into lnl_regfile_config with m107, m110 and m111. `mutants.py follow`
moved every row whose text sits on one line only. m11, m49, m50, m91 and
m138, whose text now stands on more than one line, were put on the line
that the inserted lines had pushed their own line to. The new rows were
drawn with dv/tests/cases/mutants_test_points_draw.seed: m145 and m146 for
the test-point unit's quota and m147 to m149 for the configuration module's,
then m150 (register file) and m151 (decode loop) with `--since aecf15c`, and
m152 (sequencer) with `--since aecf15c` once the sequencer's stop fix had
come in. The other changed units had no changed line left that takes a
fault. Every new row was committed before it ran.

m145 to m151 ran against their whole test lists (`mutants.py run --jobs 2
--nice 10 --record`) on the tree of their draw, before the sequencer's stop
fix and the top-level test-point cases came in. m146 and m147 were killed by
test_top_sessions.py::test_top_session[top_c64_l16_capture_modes], m148 and
m150 by test_regfile.py::test_regfile[tester], and m145 by
test_test_points.py::test_test_points[core_reset_mid_pattern] after 20
minutes, the top-level tests having passed it. m149 and m151 survived
their lists and are proved equivalent by m149.eqy (the configuration read
mux sets its value in every arm, one partition for the whole unit) and
m151.eqy (nothing in the decode loop reads halt). m152 ran on the merged
tree with `--no-base` and was killed by top_c64_l16_capture_modes. The 40
rows of the changed units that moved (m147 among them) ran in their CI form
(`mutants.py run --catching-only --no-base --record`), and 38 were killed
while m73 and m124 still do not build. Every proof reads the package, which
changed, so all 14 were proved again with `mutants.py prove`. The proofs of
m123 and m127 now read the test-point unit, its interface and the register
file's package and configuration module, and m51's wrapper connects the
sequencer's test-point port. The table holds 139 rows: 121 killed, 14
proved equivalent, 2 that do not build (m73, m124) and 2 gone (m32, m129).
`mutants.py check` passes.

The ids m130 and m131 were drawn on four branches at once, for six
different faults. The merges kept the AXI reader's three rows as m130 to
m132 and renumbered the others with their text unchanged: the capture
clock's row became m133, the slice assembler's two rows m134 and m135, and
the sequencer's row m136. No id has been reused for another fault after its
row left. m33 to m46 and m129 entered the table with their outcome already
recorded, in the commit that drew them, so for those rows the table was not
committed before their run.

## Known issues

- The requirements' later work is built as far as the test-point control
  registers. Shift-power limiting by toggle-aware fill, several partitions
  with a tester-channel allocator and the packetized streaming scan network
  are not built.
- The decode loop blocks were not laid out again for release 1.3, although
  the record they push grew by the three header bits (see Release 1.3), so
  their last sign-off is on release 1.2's RTL. Two layout runs started
  together with `make -k -j2 pnr-run-...` stopped after floorplanning with
  the flow's make finding no rule for 2_1_floorplan.sdc, while runs started
  one make each went through. `make pnr` starts its runs the same way and
  was not run as a whole on this tree, so it may stop there too.
- The loop blocks are laid out at CODE_BITS 7, not at the full 16, and the
  in-field loop block runs at that length only against the model's data,
  not on a predicted cycle schedule, and through lnl_decode_loop with the
  in-field parameters rather than through lnl_decode_loop_infield itself.
  Committing a profile does not check its codes against a reduced
  CODE_BITS, so a reduced block given longer codes would not flag them.
- The compactor's hold repair adds 1,131 buffers (3,841 cells after CTS
  against 2,090 after synthesis). Every scan_out bit reaches its capture
  flop through one gate, and the template gives scan_out a minimum delay of
  0 against a compactor flop, so each path needs the unit's skew plus the
  20 ps hold margin in buffers. The run raises the resizer's buffer limit
  from 20% to 40% of the instances to allow them. A minimum delay for
  scan_out taken from the partition's clock would save most of them.
- The in-field session controller's first run missed setup by 4.4 ps on
  the draining flag's path to busy, whose budget was then moved from 0.45
  to 0.55 of the period.
- When simulations, syntheses or CI share a 24 GB machine with a loop
  block's detailed route, the kernel's out-of-memory killer may end the
  route, as it ended the in-field loop block's first pass at CODE_BITS 7
  beside the tester block's route, so layouts need the machine without
  other large jobs.
- The register file decodes a copy of the write bit, address and data taken
  in the cycle before req, so it relies on every host holding them there.
  The APB slave passes the setup phase's fields and the TAP bridge copies
  its holding registers in its idle cycles, so both do. An APB master that
  skips the setup phase, or changes paddr between setup and access, reaches
  the register file with the setup phase's fields. The register file's
  checker asserts the hold in simulation, and the APB checker asserts that
  every access phase begins the cycle after a setup phase with the same
  address and direction. The copy flops have no
  reset, because they load in every cycle, reset included, and an access
  may begin in the first cycle after reset. Nothing reads them without req.
- The register file's timing relies on synthesis keeping the nets marked
  keep, where req, refuse and the start pin meet the terms known early.
  Without them ABC put the profile read data six cells deep again. Each
  kept net carries its reason beside it. The configuration registers now
  sit in lnl_regfile_config, so no register-file source passes about 600
  lines of logic (381 and 262).
- A diagnosis pattern with compare needs a 32-bit expect word for every
  shift, two ticks of the 16 tester channels, so in the tester build its
  unload stalls about one tick per shift (13,176 stall ticks for 13,312
  shifts at 200 x 1,024 in the model). This follows from the expect-word
  format and is not counted against the stall target, whose cube sets have
  no diagnosis pattern.
- The testbench's partition shows scan_out 0 to 3 cycles after each pulse,
  drawn per case, with random bits before it is valid, so a delay of 3 sits
  exactly at the specification's limit. A CHAIN_POLARITY bit above the chain count drives ones
  into the scan_in of an unused chain in recirculating passes, which the
  specification allows and no test looks at.
- The reference model simulates a captured X as 0 and recirculates it, like
  any bit. This is safe because the mask or the compare enables hide every
  X-capable chain, as for ordinary patterns, and the model flags a stream
  that breaks the rule.
- The partition's control points reach chains 0 to 31 for every group, so
  a pattern of fewer than 32 chains sees only some groups (16 to 31 chains
  see groups 0 to 7), and the points of domains 1 to 3 sit on nets that are
  about 1 in 4 or 3 in 4 biased rather than seldom set. The check that the
  cloud with every group off keeps the old responses is a digest of
  responses, not a proof.
- The reference model does not predict a core reset, so tp_enable at 0 in
  reset is checked by the testbench's own rule. The tester build's model
  stops with an IndexError when a decode error planted by an early last
  pattern ends the session with no group overrun. The in-field model takes
  the same stream, and the stop tests use placements that the model
  predicts.
- The stop tests' decode errors in a stream phase are placed by an early
  last pattern, because the decoder reads a header only after a record pop.
  Their placements were found by an offline search and are fixed in
  dv/tests/cases/top_tp_stops.json, and each test checks that its stop
  lands where it should.
- Chains at or above the chain count read zero in a diagnosis pass because
  the decode queues add them to the record's mask, as for ordinary
  patterns. The compactor itself does not force them.
- Diagnosis on the synthesized netlist is run for one case only
  (diag_c200_l128_defect in `make gate`), at Q = 0 with no inverting link
  and CHAIN_POLARITY at zero, and no in-field diagnosis case runs on gates.
  Inverting links are combined with a chain-length change in no test, and
  the model's `--polarity auto` takes the parity at the first stream
  pattern's length.
- `make gate` and `make gate-infield` need `PY` to name a Python with the
  packages of dv/requirements.txt, because dv/gate/run_top_case.py imports
  the test modules. With the default `python3` of a plain machine they fail.
  The logic cloud's netlist is built in build/cloud of the tree whatever
  LNL_BUILD_DIR says, so runs side by side share it.
- dv/top_infield/session_time.py prints the model's cycle count on its
  design line. The design's count is checked by the safety-manager monitor
  in every cycle, and the run fails if it differs, but the count is not
  read back from the design.
- The per-unit budgets are matched across runs by hand in syn/pnr/runs.mk,
  and nothing in the repository checks that both sides of a crossing agree.
  A one-off script that read both builds' nets with Yosys found one slip
  (the session controller took the reader's draining flag before the reader
  gives it), which is fixed. The script is not kept, because home-made timing
  and sign-off tools are outside the requirements' scope. Any change to the
  RTL or to syn/pnr runs every unit again.
- Formal tasks have a 600 s limit each, counted in wall time. Run two at a
  time at nice 5 on the 8-core machine at a load average of 2 to 5, every
  one of the 53 tasks of release 1.2 ended within 63 s (the stream account's
  block6_2 62 s, the bit window's word16 59 s), about 990 s of CPU in all,
  and each stays under 240 MB. The whole suite at two jobs and a load
  average of 14 to 21 passed in 1,010 s with no task above 123 s. With
  layout runs on the machine, however, word16 ran out of its limit, and
  tasks of 13 to 24 s ended after 522 to 538 s, a slowdown of 20 to 40
  times that no smaller proof would win back. The proofs therefore keep
  their sizes. Cuts of word16 to four 8-bit or two 16-bit lanes (30 s and
  28 s) were tried and not taken, because they leave out the tester's lane
  width or its four-lane placement. A loaded machine can still fail `make
  formal` and CI without a fault. The test-point proof takes about 2 s.
- A row's whole test list names the unit tests that build its file and the
  two top-level session files (test_top_sessions.py, test_top_infield.py),
  so test_top_diagnosis.py and test_top_infield_diagnosis.py are in no
  row's list, and faults that only a diagnosis pattern shows (m141, m142)
  are caught by unit tests. `mutants.py check` does not check that a killed
  row's first entry names one existing pytest node. m24 and m28 named a
  test that had become parametrized, which was found by hand and fixed.
- `make mutants` (every row against its whole test list) has not been run
  as a whole, and CI runs each row against its catching test only, so a
  row's killed status means that its catching test kills it. The four rows
  that came back (m11, m12, m83, m116) were run against their whole lists.
  m123 and m127 are proved with the units as black boxes, and m02, m16, m83,
  m102 and m128 by an sby proof of the neighbouring unit on the unchanged RTL
  together with an eqy config whose wrapper relies on it. m16's wrapper also
  treats a clear of the queues as the session start, which holds because
  lnl_core connects the queues' clear to the session's start, and m16.sby
  names signals inside lnl_rf_fifo, so a rename breaks its build (not its
  result). A black-box config could once miss an input that is tied
  straight to a constant, because the tie's wire name was removed before
  the comparison. m02, m101, m123 and m127 now keep the wires into their
  boxes, and a planted tie into a boxed unit makes m127.eqy fail.
- The suite's collection hook puts the top-level test files ahead of the
  others, so `make mutants` does not run a row's test files in the listed
  order, and a row whose unit test would kill it may wait for a long
  top-level case first.
- m73 and m124 flip a top's INFIELD tie, which lnl_core's word-shape check
  rejects at elaboration, so they never build. They stay in the table with
  that reason. The in-field top has no other line that takes a fault, so it
  has no killed row.
- Formal proofs are reduced. The row decoder is proved in one step, which is
  complete because it holds no state: every row shape at codes of up to 4
  bits, and at up to 6 bits for Cell and Length rows, Length rows, raw reads,
  Block rows with one to three codewords left and fail-cluster rows with one
  or two Block codewords left. Block rows with three left and fail-cluster
  rows with two take more than five minutes as one check, so they are proved
  slot by slot, each slot taking the slots before it as proved and slot 2
  split again by which earlier slots carry a raw block. Longer Block and
  fail-cluster rows are proved at 4 bits only. The decoder's bit account
  (bits consumed are the taken codewords with their raw blocks, in slot
  order, or the raw field) is proved for the unsplit tasks, and the window's
  stream pointer by induction. The decode chain is a bounded proof of depth
  10 at codes of up to 4 bits and two-slice patterns. Its entry account
  (commands, literals, records and expect words against the codewords and raw
  fields) is proved without a bound by k-induction, on the decoder,
  controller and command former with free queue pops, at the same sizes.
  Queue order is left to the queue proofs: the register-file FIFO is proved
  equal to the flop FIFO without a bound at depths 4, 5 and 8, and the decode
  queues without a bound at a command depth of 4 and to 12 steps at full
  depth. The PRPG and MISR are proved equal to the package step functions at
  full width, and `test_model_galois.py` compares their RTL maps with the
  model's GF(2) matrices.
- The decoder's formal properties, including its bit account, are deferred
  immediate assertions, because the decoder has no clock. The decode entry
  account and its induction invariants run only in their proof, not in
  simulation, and the invariants read the controller's and the command
  former's state.
- The full-depth decode queue proof runs on abc bmc3. When it finds a
  failure the task ends as an error without a trace, and a trace needs a
  rerun with smtbmc. Under CI's load several proofs take 340 to 470 s of
  their 600 s limit.
- The per-slot index is equal to the former per-offset index for every
  table whose limits rise with the length, which every committed profile
  and the reset table have (the checker asserts it in simulation). This was
  shown at codes of up to 6 bits by a one-off miter. At full width it was not
  decided.
- `make synth-hier` and `make synth-hier-infield` were not run on this tree,
  so there are no per-unit cell counts of it.
- The row decoder is large: window and decoder are 45,219 cells after
  synthesis against 1,460 for the one-codeword decoder
  (`make synth-decoder`), almost all of it per-offset length compares and
  one-hot steps.
- The write-mask polarity of the register-file macro is not stated in its
  Liberty view. The model and the FIFOs take a 1 as write-enable, and the
  gate-level runs use the same model, so they do not check it either.
- A request waiting for ARREADY outlives the drain limit, as AXI requires, so
  the next session's first burst waits behind it, and a slave that never
  accepts it makes that session underrun. The latency bound in the
  specification is sufficient, not necessary.
- AXI and APB outputs are synchronous-reset flops, so they fall at the first
  clock edge of a reset, not at the reset edge itself.
- Delivery points are not visible at the in-field ports. The testbench checks
  them through the shift schedule, the final delivered-word count and the
  memory model's return times.
- Several checkers (decoder, assembler, sequencer, the loop edge, the
  register file) and the proofs read internal signal names, so a rename
  breaks their build (not their result). The decode-chain and decode-account
  proofs reach the controller and the command former through their shared
  front end (formal/lnl_decode_front_formal.sv), and the capture clock, bit
  window, FIFO and decode queue proofs assert the property expressions of
  their bound checkers by name. The loop block keeps its room
  counts as output ports only for its checker.
- The full-size top-level case and the stall measurement are skipped in
  `make test` and run with `LNL_TOP_FULL=1` and `make stall`, because of their
  run time. The in-field session-time run is `make session-time` (about
  45 minutes).
- Ten lines of the decode controller's modulo functions are not counted by
  Verilator although they run, and they stay in the coverage figure
  uncovered.
- In cycle d + 1 of a decode error the tester build's window takes no word
  from the stream FIFO. No port shows this, so only the model's tests and
  the loop block's checker cover it.
- The in-field framing-error cases place the next delivery point in cycle
  d or d + 1 with start delays and periods found with the model. A
  model-only test checks that each case still reaches its corner.
- Under pytest-xdist, a test that rewrites a case folder that other tests
  read must go through `sim.shared` or be listed in dv/tests/conftest.py to
  run on one worker.
- The fill forecast adds a cycle when a pattern command heads the command
  FIFO in the commit cycle. On a stream the decoder produces, that pattern
  command's cluster commands are never there yet in that cycle, so the term
  cannot decide a commit, and a fault in it shows only in the assembler's
  unit tests (the two chain-length-1 cases reach the state at the top level).
- The slice assembler's proof of the fill forecast covers the stream phase
  with pattern commands on slice boundaries, as the decoder sends them. The
  LBIST forecast is checked in simulation only, and the decoder and the
  assembler are not proved together.
- The sequencer's checker asserts that an LBIST launch is never held for its
  commit, not that an LBIST launch tick never stalls. The latter is checked
  by the top-level LBIST LOS cases at 256 chains.
- The full-size LBIST LOS cases, the whole stop sweep at every Q and the
  launch corners outside the CI subset run only under `LNL_TOP_FULL=1` and
  were not run. Decode errors cannot be placed at a chosen cycle, so the
  per-cycle stop sweep uses timeouts and aborts, and framing, bus and
  underrun errors are run at Q = 4 in the in-field build only.
- The session time at Q = 4 was not simulated. The model's LBIST session
  tool (lbist_session, 4,096 patterns at 256 x 1,024) gives 16,881,869
  cycles at Q = 4, four more than at Q = 0, with the same stalls.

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
| doc/ | Specification, integration guide, architecture, test plan and design review |
