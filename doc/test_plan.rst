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
       sampling in reset, first tick after reset
   * - test_window_decoder.py
     - Random canonical codes, raw blocks and raw fields straddling words,
       invalid codewords, a codeword taken when its last bit arrives
   * - test_profile_tables.py
     - Commit validation and derived tables, locks, swap and activate, reset
       in mid-commit
   * - test_prpg_misr.py
     - LFSR, phase shifter and MISR against the equations, every tap normal
       and inverted
   * - test_decode_controller.py
     - Every decoder action and its conditions, framing and profile errors,
       group split and continuation, backpressure, swap backlog
   * - test_decode_chain.py
     - Window to assembler on model streams, chain counts 256, 255, 193, 65
       and 1 with failed last clusters, swap with a codeword in the swap cycle,
       a group of 4,096 over one-slice patterns, the last cell inverted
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
     - Start after the sync word, watchdog, abort, error timing, golden
       compares, counters, reset in mid-session
   * - test_regfile.py, test_tap.py
     - Register map, refusals and locks, TAP states and instructions, TAP
       reset alone and core reset alone in mid-request
   * - test_model_*.py
     - Reference model: code, round trip, compactor, galois checks of the
       LFSR, phase shifter and MISR, predictor rules
   * - test_top_*.py
     - Tester build through its ports: cycle-exact sessions at reduced
       geometries, LOC and LOS, all mask modes, profile swap, compare
       patterns with planted faults, resets in mid-traffic, register rules,
       watchdog and abort

Cover points are the ``cover property`` statements of the bound checkers,
and ``make coverage`` requires every one of them to be hit. They are the
decode controller's group continuation, its waits on a full command FIFO,
record queue and expect queue, and its framing and profile errors.

Opt-in runs outside ``make test``: the full-size session
(``LNL_TOP_FULL=1``) and the stall measurement (``make stall``).

In-field build (planned)
------------------------

The in-field build is not built yet. Its tests are planned as follows.

.. list-table::
   :header-rows: 1

   * - Case
     - Planned test
   * - Read burst returning 8 of 16 beats, and a burst with an early RLAST
     - Memory model that drops beats. Done and the error code must rise a
       fixed 2 cycles after the error, draining must refuse a new start, and
       done must never wait for the lost beats.
   * - Start in each of the four tick phases
     - The same stream started at four phases must give the same session
       cycle count and schedule.
   * - First delivery point and delivery points after the last word
     - Random memory latency below the start delay, exact cycle count, no
       underrun.
   * - SLVERR and DECERR long before the word is needed
     - Two memory latencies with identical stop cycle and status.
   * - Error with bursts outstanding followed by a new start
     - Long memory latency, clean second session.
   * - 4,096 LBIST patterns plus top-up
     - Session cycle count equal to the model's.
