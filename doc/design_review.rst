Design review
=============

The plan was reviewed before any design work by reviewers who had no part in
it. They worked concrete cases through it and reported only faults they could
show. A second reading of the plan and the requirements added four more cases.
Each row gives the failing case, its severity, the fix (or the reason for none)
and the test or run that covers it. A test named here lives in dv/tests.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - At 256 chains the last-cluster width was chain_count mod 64, which is 0.
       Chains 192 to 255 got no stimulus and a failed last cluster expected no
       Block codewords, so the decoder lost its place.
     - Serious
     - The last cluster is chain_count - 64(K - 1) wide, 1 to 64, and short only
       when chain_count is not a multiple of 64.
     - test_decode_chain.py::test_last_cluster_width (256, 255, 193, 65 and 1
       chains with failed last clusters), test_top_sessions.py at 256, 255,
       193, 65 and 1 chains
   * - 2
     - LOS with setup and hold of 4 put capture 8 periods after the launch,
       where the capture target needs 1.
     - Serious
     - In LOS the scan-enable fall is registered at the launch edge and is a
       one-cycle path in the SDC. Setup and hold govern LOC and the rise after
       capture. Pipelining the LOS scan enable stays later work.
     - test_scan_sequencer.py::test_los_spacing_and_scan_enable
   * - 3
     - A compare unload takes a 32-bit expect word per tick while the channels
       bring 16 bits, and no rule stalled the unload.
     - Serious
     - A compare unload shifts only on a tick whose expect word has been read.
       The model predicts these stalls.
     - test_scan_sequencer.py::test_compare_unload_alone_with_expect_word_stalls
       and ::test_compare_unload_at_full_chain_length,
       test_top_sessions.py::test_top_planted_response_fault
   * - 4
     - In-field, the first delivery point came before any read beat could
       arrive, and delivery points after the last word counted as underruns.
     - Serious
     - A programmed start delay before the first delivery point. A delivery
       point is needed only while stream words remain.
     - Not built: the in-field build is not in this release
   * - 5
     - A compare pattern with an X chain hidden by the compare enables still
       fed all 16 outputs to the MISR.
     - Serious
     - In compare patterns the MISR takes only enabled outputs. Elsewhere the
       mask must cover every X chain, and the model flags a stream that does
       not.
     - test_top_sessions.py::test_top_hidden_x_keeps_signature (one session
       with compare patterns, X chains and golden compares, under three sets
       of random X values)
   * - 6
     - An SLVERR beat long before its use made the stop cycle depend on memory
       latency.
     - Serious
     - Each word carries its response through the prefetch FIFO, and the error
       is raised where the word is needed.
     - Not built: the in-field build is not in this release
   * - 7
     - After a framing error with bursts outstanding, a retried session took
       stale beats as its first words.
     - Serious
     - Start clears every stream queue. Reworked by second-review case 1
       below for the in-field reader.
     - test_top_sessions.py::test_top_abort_then_clean_session; the in-field
       part is not built
   * - 8
     - A single LBIST-to-stream switch reseeded the LFSR while LBIST clusters
       were still being placed.
     - Serious
     - Three local hand-over points: the record queue after the N-th LBIST
       record, the assembler reseed after the last LBIST cluster, the LBIST
       golden compare when the N-th unload ends.
     - test_slice_assembler.py::test_slice_assembler (LBIST hand-over),
       test_top_sessions.py::test_top_session[top_c193_l24_compare_lbist]
       (both golden compares and the exact cycle count)
   * - 9
     - A fail-block codeword decided whether the next cycle read raw bits,
       with the index add in the loop (about 3.2 ns), or a bubble the model
       did not know.
     - Serious
     - Commit derives both fail codewords. Masked equalities beside the limit
       compares spot them, and a raw block is taken in the same cycle as its
       codeword.
     - test_window_decoder.py::test_raw_block_straddles_words, and make
       synth: the window loop has 1,411 ps of setup slack at the ASAP7 slow
       corner after synthesis (no placement or routing)
   * - 10
     - A burst of failed clusters stalled 60 % while per-pattern averages
       passed, and a 128-bit window refused ticks during long groups.
     - Serious
     - Budgets over every stretch, a 128-word stream FIFO and a 64-entry
       command FIFO. Both 2 % cube sets are expected to miss the 20 % target.
     - make stall (figures in the README, both sets miss the target)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A read burst that returns 8 of 16 beats, or ends with an early RLAST,
       kept done low forever, because done waited for the drain, and so did
       the watchdog's timeout.
     - Serious
     - Done and the error code rise a fixed 2 cycles after the error. A
       separate draining status refuses a new start, and RLAST ends its burst.
       Written into the specification (In-field build rules).
     - Not built yet: planned as an in-field test with a memory model that
       drops beats
   * - 2
     - The in-field start can arrive in any tick phase, so the same stream
       gave session lengths that differ by up to three cycles or a whole
       stall tick.
     - Serious
     - The in-field start restarts the phase counter, so every count starts
       from the same phase. The tester build starts on the sync word and is
       already aligned.
     - Tester: test_session_controller.py::test_session_controller (start
       cycle after the sync word). In-field: not built yet
   * - 3
     - LBIST started before its profile could be activated, and a work-ahead
       swap then changed the geometry of a pattern in mid-load.
     - Serious
     - PROFILE_CTRL.activate while idle, LBIST geometry latched at start,
       chain count and length in every pattern record, and an unload alone
       whenever the next pattern's chain length differs.
     - test_profile_tables.py::test_profile_tables (activate),
       test_scan_sequencer.py::test_different_chain_lengths and
       ::test_lbist_to_stream_length_change
   * - 4
     - TRST_N a few nanoseconds after a register request cleared the address
       and data while the core was taking them, or looked like a new request.
     - Serious
     - Request, write flag, address and data sit in holding registers that
       TRST_N and Test-Logic-Reset do not clear, stable until acknowledged.
       Both sides of the handshake reset from rst_n.
     - test_tap.py::test_tap (TRST_N and Test-Logic-Reset in mid-request),
       test_top_sessions.py::test_top_tap_reset_while_request_in_flight
