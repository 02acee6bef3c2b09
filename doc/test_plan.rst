Test plan
=========

Every test runs under pytest from dv/tests and drives a Verilator testbench,
the reference model, or both. Expected values come from the reference model in
dv/model or from a model written into the test from the interface
specification, never from the design. Random tests use fixed seeds, and the
seeds and case parameters live in dv/tests/cases.

Tester build
------------

.. list-table::
   :header-rows: 1

   * - Test file
     - What it covers
   * - test_ingress.py
     - Sync word only when armed, sampling phase, FIFO full drops ticks, no
       sampling in reset, first tick after reset, up to four words handed to
       the window in one cycle
   * - test_window_decoder.py
     - Random canonical codes (lengths 1 to 16, complete and incomplete),
       every row shape, blocks_left 1 to 8, rows cut by the window edge, the
       view edge and command room, raw blocks straddling stream words,
       invalid codewords at each slot, swaps with a codeword arriving in the
       swap cycle, the 64-bit single-lane window, checkers quiet in reset
   * - test_profile_tables.py
     - Commit validation and derived tables, locks, swap and activate, reset
       in mid-commit
   * - test_prpg_misr.py
     - LFSR, phase shifter and MISR against the equations, every tap normal
       and inverted
   * - test_decode_controller.py
     - Every row kind and its conditions, driven and checked at the ports,
       command room with the command in flight, a literal over two rows,
       framing and profile errors, group split and continuation, swap
       backlog
   * - test_decode_chain.py
     - Window to assembler on model streams with the bits consumed and the
       pops of every cycle checked, chain counts 256, 255, 193, 65 and 1 with
       failed last clusters, groups ending a pattern exactly at 256, 255 and
       200 chains, a short failed cluster after a group, a split group
       followed by a swap header, dense failed clusters, room running out
       mid-step, swap with a codeword in the swap cycle, a group of 4,096
       over one-slice patterns, the last cell inverted
   * - test_slice_assembler.py
     - Cluster placement, ping-pong, LBIST hand-over, geometry changes
   * - test_scan_sequencer.py
     - Stalls, overlap, compare unloads, chain-length changes, scan-enable
       setup and hold, LOS spacing, error stop, reset in mid-pattern
   * - test_capture_clock.py
     - Every descriptor field at its limits, LOC and LOS, reset in a burst,
       pulse width and count from an independent monitor
   * - test_compactor.py, test_fail_log.py
     - Compaction matrix, masks, latency, response checker and failure log
   * - test_session_controller.py
     - Start after the sync word, in-field start and phase restart, stream
       errors and their priority, LBIST only, busy and ended, watchdog,
       abort, error timing, golden compares, the cycle counter across its
       halves, reset in mid-session
   * - test_regfile.py, test_tap.py
     - Register maps of both builds, refusals and locks, the interrupt
       rules, the APB4 slave (wait state, PSLVERR, PSTRB), TAP states and
       instructions, TAP reset alone and core reset alone in mid-request
   * - test_model_*.py
     - Reference model: code, round trip, compactor, galois checks of the
       LFSR, phase shifter and MISR, predictor rules, hand-worked rows of
       every shape, the command pipeline, each error kind, abort and the
       watchdog
   * - test_top_*.py
     - Tester build through its ports: cycle-exact sessions at reduced
       geometries, LOC and LOS, all mask modes, profile swap, compare
       patterns with planted faults, dense failed clusters, groups ending
       patterns, a group split across a swap header, resets in mid-traffic
       checked every cycle, register rules, and framing, profile, watchdog
       and abort stops checked cycle by cycle against the model

Cover points are the ``cover property`` statements of the bound checkers in
rtl/chk. ``make coverage`` finds every one of them and requires each to be
hit. An exclusion names the checker file and label with its reason.

Opt-in runs outside ``make test``: the full-size session
(``LNL_TOP_FULL=1``), the stall measurement (``make stall``) and the in-field
session-time run (``make session-time``).

In-field build
--------------

.. list-table::
   :header-rows: 1

   * - Test file
     - What it covers
   * - test_axi_reader.py
     - Random ARREADY, latency and RVALID gaps, several bursts outstanding,
       4 KB splits, outstanding and room limits, SLVERR, DECERR, early and
       missing RLAST with identical error cycles under two latencies, bad
       words never needed, underrun at a delivery point and at the end,
       drain ended by return and by limit, stale beats after abort and
       retry, reset in mid-traffic
   * - test_top_infield.py
     - The in-field build through its ports at zero deviation: stream only,
       LBIST only, LBIST plus top-up with both golden compares, every error
       kind, abort, watchdog, start refused while draining and a second
       session with stale beats dropped, the same session started in each of
       the four phases, LBIST refused before the profile is activated, a
       lost beat never holding done, a bad word never needed, resets in
       mid-burst, mid-capture and mid-APB access with an access and an
       sm_start in the first cycle after reset, random initial state, and a
       reduced session of the session-time shape
