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
     - test_top_infield.py::test_infield_error[underrun_point] and
       [underrun_end], and every in-field session case, whose first delivery
       point comes after the start delay with no underrun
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
     - test_top_infield.py::test_infield_bus_error_timing_independent_of_latency
       (SLVERR under fast and slow memory, identical stop cycle and status),
       test_axi_reader.py (SLVERR, DECERR and RLAST faults under two latencies)
   * - 7
     - After a framing error with bursts outstanding, a retried session took
       stale beats as its first words.
     - Serious
     - Start clears every stream queue. Reworked by second-review case 1
       below for the in-field reader.
     - test_top_sessions.py::test_top_abort_then_clean_session,
       test_top_infield.py::test_infield_start_refused_while_draining_then_stale_beats_dropped
   * - 8
     - A single LBIST-to-stream switch reseeded the LFSR while LBIST clusters
       were still being placed.
     - Serious
     - Three local hand-over points: the record queue after the N-th LBIST
       record, the assembler reseed after the last LBIST cluster, the LBIST
       golden compare when the N-th unload ends.
     - test_slice_assembler.py::test_slice_assembler (LBIST hand-over),
       test_top_sessions.py::test_top_session[top_c193_l24_compare_lbist]
       (both golden compares and the exact cycle count),
       test_top_infield.py::test_infield_lbist_to_stream_handover
   * - 9
     - A fail-block codeword decided whether the next cycle read raw bits,
       with the index add in the loop (about 3.2 ns), or a bubble the model
       did not know.
     - Serious
     - Commit derives both fail codewords. Masked equalities beside the limit
       compares spot them, and a raw block is taken in the same cycle as its
       codeword.
     - test_window_decoder.py (raw blocks straddling stream words in every
       row shape), and make synth-decoder: the window loop through the row
       decoder has 977 ps of setup slack at the ASAP7 slow corner after
       synthesis (no placement or routing)
   * - 10
     - A burst of failed clusters stalled 60 % while per-pattern averages
       passed, and a 128-bit window refused ticks during long groups.
     - Serious
     - Budgets over every stretch, a 128-word stream FIFO and a 64-entry
       command FIFO. The first build missed the 20 % target on both sets with
       a one-codeword decoder, and the decoder change below withdrew the
       expectation of a miss.
     - make stall (uniform 8.4 %, cone 1.5 %, figures in the Lunel-LBIST
       release notes)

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
       Written into the specification (In-field build).
     - test_top_infield.py::test_infield_lost_beat_never_holds_done,
       test_infield_error[early_rlast] and [missing_rlast]
   * - 2
     - The in-field start can arrive in any tick phase, so the same stream
       gave session lengths that differ by up to three cycles or a whole
       stall tick.
     - Serious
     - The in-field start restarts the phase counter, so every count starts
       from the same phase. The tester build starts on the sync word and is
       already aligned.
     - Tester: test_session_controller.py::test_session_controller (start
       cycle after the sync word). In-field:
       test_top_infield.py::test_infield_start_phase (the same session
       started in each of the four phases)
   * - 3
     - LBIST started before its profile could be activated, and a work-ahead
       swap then changed the geometry of a pattern in mid-load.
     - Serious
     - PROFILE_CTRL.activate while idle, LBIST geometry latched at start,
       chain count and length in every pattern record, and an unload alone
       whenever the next pattern's chain length differs.
     - test_profile_tables.py::test_profile_tables (activate),
       test_scan_sequencer.py::test_different_chain_lengths and
       ::test_lbist_to_stream_length_change,
       test_top_infield.py::test_infield_lbist_refused_until_activate
   * - 4
     - TRST_N a few nanoseconds after a register request cleared the address
       and data while the core was taking them, or looked like a new request.
     - Serious
     - Request, write flag, address and data sit in holding registers that
       TRST_N and Test-Logic-Reset do not clear, stable until acknowledged.
       Both sides of the handshake reset from rst_n.
     - test_tap.py::test_tap (TRST_N and Test-Logic-Reset in mid-request),
       test_top_sessions.py::test_top_tap_reset_while_request_in_flight

Review of the decoder change
----------------------------

The first build decoded one codeword a cycle and missed the stall target by
far. The plan changed to a whole decode step per cycle, and one reviewer read
the changed plan against the requirements.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A full-width failed cluster takes its fail-cluster codeword and four
       Block codewords in one cycle. Built as a chain of added offsets with a
       64-to-1 select per codeword, the loop needs several times the period,
       and two codewords a cycle would leave the uniform set at about 140 % of
       the decoder's capacity.
     - Serious
     - The window keeps its next bits in a register shifted by the one-hot
       consumed count. The decoder finds the code length and fail flags at
       every offset, turns them into one-hot next offsets and chains one-hot
       offsets, each step an AND-OR over at most 24 predecessors. The
       fallback of three codewords a cycle was not needed.
     - make synth-decoder (977 ps of loop slack alone), make synth (loop
       slack in the whole build), make stall
   * - 2
     - At 256 chains with two clusters left, a Cell and Length pair of log2
       value 1 ends the pattern, but a later log2 lookup let the next cycle
       read the next header's bits as codewords. At 200 chains the same delay
       hid the slice position, so a failed cluster after a group took four
       Block codewords where the short last cluster has one.
     - Serious
     - The Length codeword's log2 comes out of the decoder in the row's
       cycle and selects one of the outcomes precomputed from registered
       state, straight into the mode, position and placed-cluster registers.
       Only cell entries, dictionary bytes and command formation sit in the
       following stage, and command room counts the command in flight.
     - test_decode_chain.py (exact_end_256, exact_end_255, exact_end_200,
       short_fail_after_group_200), test_top_sessions.py::test_top_session
       [top_c256_l16_groups_end_patterns], [top_c255_l16_groups_end_patterns],
       [top_c200_l32_groups_end_patterns] and
       [top_c197_l24_short_failed_after_group]
   * - 3
     - A group split at a pattern boundary needs a push for its rest after
       the next header, but the row table gave it no cycle, so the design
       and the model could each pick a different one.
     - Minor
     - The continuation has its own row: one cycle, no codeword, one group
       command, with command room.
     - test_decode_chain.py and test_decode_controller.py
       (split_group_then_swap),
       test_top_sessions.py::test_top_session[top_c256_l16_group_across_swap]

Review of the tester build's code
---------------------------------

The tester build's RTL and testbench were read once more after they first ran
end to end. Each finding got its change and a test that fails without it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - lnl_core took the session interface without a modport, so the stock
       flow's synthesis could not read it with its hierarchy kept.
     - Minor
     - Every interface port has a modport. The core drives its units from an
       internal broadcast interface and passes the session state out on the
       control modport.
     - make lint (both builds), make synth-hier (per-unit cells and slack
       with the hierarchy kept)
   * - 2
     - After a trial placement the tightest path (+155 ps) ended on the enable
       of the 64-bit session cycle counter.
     - Minor
     - The counter is two halves with a registered carry, and the count read
       is exact.
     - test_session_controller.py (counter wrap across the halves), make synth
   * - 3
     - The cycle predictor did not model errors, abort, the watchdog or a
       core reset, so those top-level tests checked only end state.
     - Serious
     - The predictor gives the error cycle, the last shift and capture
       pulse, the scan-enable fall, the return of the domain clocks, the
       cycle done is seen and the counters read afterwards. The testbench
       checks them cycle by cycle, and a core reset is checked every cycle
       against the specification's reset rules.
     - test_top_sessions.py::test_top_watchdog_stop,
       ::test_top_abort_then_clean_session, ::test_top_abort_crossing,
       ::test_top_session[top_c200_l40_framing_error] and
       [top_c193_l24_profile_error], ::test_top_core_reset_during_capture
       and ::test_top_core_reset_during_shift, test_model_errors.py
   * - 4
     - Cover points existed only in the decode controller's checker.
     - Minor
     - Every bound checker has the cover points its unit needs, and make
       coverage requires each to be hit.
     - make coverage
   * - 5
     - Unit testbenches repeated clock, reset and drive code, and the decode
       controller's testbench read internal signals by name, so a renamed
       signal could blind it.
     - Minor
     - A common testbench package in dv/unit/common. The decode controller's
       testbench drives and checks its ports and checker outputs only.
     - test_decode_controller.py, and the unit tests that use the common
       package (capture, sequencer, compactor, failure log)

Review of the in-field build's code
-----------------------------------

The in-field build's RTL and testbench were read after they first ran end to
end. Each finding got its change and a test that fails without it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - arvalid was built from logic. A request loaded in the cycle the session
       ended was withdrawn through stop and ended, and the output was masked
       by reset, so a raised request could fall before arready.
     - Serious
     - arvalid, rready, arid, araddr and arlen are flops. The end is taken
       from the registered stop and ended, so nothing is loaded after it. A
       burst decided in the end cycle rises in the next cycle and is owed
       and drained like any other.
     - test_axi_reader.py::test_end_around_request_load_with_slow_arready,
       ::test_request_decided_at_end_is_drained,
       ::test_no_request_decided_after_end,
       ::test_request_held_through_drain_limit,
       test_top_infield.py::test_infield_abort_around_request_load and
       ::test_infield_request_held_past_drain_limit, the AXI checker and
       formal/lnl_axi_reader.sby
   * - 2
     - pslverr was an OR of two flops and pready was masked by reset.
     - Minor
     - pready, pslverr and prdata are the register file's answer flops. The
       one-wait-state rule is unchanged.
     - test_regfile.py::test_apb_slave, the APB checker,
       test_top_infield.py::test_infield_bus_outputs_change_at_clock_edges_only
   * - 3
     - STREAM_DRAIN and the stream descriptor could be rewritten during a
       drain, and the reader used the new limit at once.
     - Minor
     - The STREAM registers refuse writes with PSLVERR while the reader
       drains as well as while a session runs.
     - test_regfile.py::test_regfile[infield],
       test_top_infield.py::test_infield_stream_registers_locked_in_session_and_drain
   * - 4
     - With a burst length of 32 the reader could request only with an empty
       prefetch FIFO and nothing owed, so bus latency showed as underruns at
       short delivery periods.
     - Serious
     - The burst length is at most half the prefetch depth (16), and
       STREAM_BURST refuses 17 to 32. The specification gives the memory
       latency under which no underrun can occur.
     - test_axi_reader.py::test_longest_burst_at_shortest_period_without_underrun
       and ::test_latency_bound_with_every_point_needed,
       test_top_infield.py::test_infield_longest_burst_at_shortest_period,
       test_regs_header.py::test_stream_limits_match_package
   * - 5
     - The in-field testbench kept its own copy of the tester monitor, and the
       two testbench tops repeated their clock and partition set-up, so a fix
       in one could miss the other.
     - Minor
     - One monitor with the builds' differences as a flag and a case field,
       and one bench (clock, partition, monitor, cycle watchdog) used by both
       tops.
     - test_top_bringup.py, test_top_sessions.py, test_top_cloud.py and
       test_top_infield.py, all at zero deviation
   * - 6
     - The decode controller and the decode queues named their local
       parameters in CamelCase, the other units in upper case.
     - Minor
     - Module-level constants are upper case in every unit.
     - make lint

Review of the physical build
----------------------------

After synthesis the tester build was about 161,000 cells, which no flat
layout on these machines can route. The plan added a physical build (queue
storage in the register-file macro, the pointer loop as a hardened block,
library clock gates and generated domain clocks), and it was read once more
against the flow and the synthesized netlist. The layout runs that cover
these rows were first made on the tester build's block, so each row says
which runs stand and which do not. Rows 6 and 7 were found by that layout.
The layout has since moved to one run per unit, and the decode error is now
registered at the block's edge (see the last review below). The rows are
kept as they were found. Rows 3, 4 and 6 describe the block and the top
around its abstract, which are no longer laid out. The ``make synth-block``
targets that some rows name were removed with the block's own SDC.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The block of window, decoder and controller was about 61,300 cells,
       and about 65,000 with the queue logic the controller held, before
       buffering and clock-tree repair. The top was about 55,600. Neither run
       fitted the limit of about 60,000 cells.
     - Serious
     - Only the loop is in the block (lnl_decode_loop_tester and
       lnl_decode_loop_infield): window, decoder, controller state, the
       command stage registers and a copy of the active decode tables.
       Command formation and the queues are in the core, and the queues'
       storage is in register-file macros. If the block is over the limit
       after clock-tree repair, the decoder forms index and raw block only at
       the taken slots' offsets.
     - make synth-block (50,675 cells and 1,069 flops with the per-slot
       index, against 59,240 before). make pnr on the tester block: 57,378
       cells after the flow's synthesis before the per-slot index, 67,432
       after clock-tree repair, of which 9,426 were hold buffers (row 6).
       With the per-slot index the flow's synthesis gives 50,422 cells.
   * - 2
     - The macro reads one cycle after the address. A push into an empty
       FIFO, a push at count 1 followed by a pop, or a pop and a push
       together at count 1 or 2 would reach the head a cycle late.
     - Serious
     - Head and next entries (rows of four words in the stream FIFO) are
       flops loaded straight from push data while the FIFO is short. The
       macro only prefetches the entry behind next. A push that lands right
       behind next waits one cycle in a late register, because the macro
       returns the old word on a read during a write.
     - formal/lnl_rf_fifo.sby (miter against lnl_fifo, unbounded at depths 4,
       5 and 8), formal/lnl_decode_queues.sby (unbounded at a command depth
       of 4, bounded at 12 steps at full depth), test_fifo_rf.py, the bound
       checkers of the FIFO and the ingress, and every top-level test at zero
       deviation
   * - 3
     - The worst paths after synthesis crossed the block edge: the decode
       error into the session controller's stop and cycle count (+660 ps),
       and the active decode tables from the profile tables into the decoder
       (+724 ps). Block I/O delays fixed before the top exists would fail
       after layout.
     - Serious
     - The block keeps its own copy of the active decode tables, loaded at
       the swap from registered inputs, so the tables reach the decoder from
       block flops. The decode error stays combinational, because a register
       would move the stop and the cycle count. The session controller's
       side of it is about 350 ps after synthesis (make synth), so the block
       SDC leaves it 700 ps and the block the rest. Every block port has a
       budget, and a port without one stops the SDC.
     - make synth-block and make pnr. With the first budget of 1,100 ps the
       error output failed by 505 ps after clock-tree synthesis (row 7).
   * - 4
     - With two corners the abstract is written as slow and fast libraries,
       but the top read one typical library at both corners, so it found no
       library or checked hold with slow arcs. One block could not serve both
       builds, whose windows differ.
     - Serious
     - Each block's abstract is written at both corners, and the top reads
       the slow library at WC and the fast one at BC, keeping out the typical
       library the flow adds. One block per build, each with its own config
       and SDC.
     - Hold at BC into and out of the block in the sign-off table of make pnr
       and make pnr-infield (not run on the design; run on a small block and
       top, where it found a post-route hold miss of 12.8 ps at the
       register-file inputs)
   * - 5
     - The register-file macros have their power pins on M4 only, and the
       stock grid reaches macros from M5, so they were left unpowered with
       the flow's grid check off.
     - Serious
     - The project's grid script (syn/pnr/pdn.tcl) gives the macros M5
       stripes down to their M4 rails and up to M6, and the grid check runs
       after the grid is built and on the routed layout.
     - Grid check in make pnr. On a small top with one register file the
       project grid passes and the stock grid fails with the macro's VDD
       unconnected. On the tester block the grid check passes.
   * - 6
     - The block's ports were timed against the clock at its clock pin, while
       its own tree reaches its flops 150 to 300 ps later. Every input then
       needed up to 340 ps of hold delay at the fast corner: 9,426 hold
       buffers, 10% more area and 67,432 cells after clock-tree repair, and
       global routing failed with 1,572 overflows around the table copy's
       inputs.
     - Serious
     - The ports are timed against a virtual clock for the top's flops with
       130 ps of latency, under the block's insertion delay at the fast
       corner, because the top's clock-tree synthesis balances the block's
       tree. The clock pin has no driving cell, and hold keeps 20 ps of
       uncertainty for skew instead of the 50 ps that include jitter.
     - make pnr, second tester run and the first in-field run (see the
       Lunel-LBIST integration guide, section Layout sign-off)
   * - 7
     - The window's starved flag left the tester block with a 1,200 ps
       budget although nothing in the tester top reads it, and it failed
       setup by 575 ps after clock-tree synthesis. The decode error failed
       by 505 ps against its 1,100 ps budget.
     - Serious
     - The tester block has no starved port. In the in-field block starved
       feeds the reader's underrun check, which stops the session like the
       decode error, so both have the 700 ps budget of the stop path.
     - make synth-block and make pnr (second tester run)

Review of the unit-by-unit layout and the pipelined scan enable
---------------------------------------------------------------

Two layout attempts of the full-size loop block did not route on these
machines, so the layout moved to one run per unit, with the decode error
registered at the loop block's edge. The first later-work feature, the
pipelined scan enable, was planned at the same time. One reviewer read both
changes against the requirements. In the rows on the pipelined scan enable,
D is the number of flop stages that the integrator puts into the scan-enable
tree, called Q in the specification and the code, and L is the launch cycle
at the scan flops.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - LBIST at 256 chains with LOS and D = 4. The last load slice starts
       filling when the slice before it leaves, eight cycles earlier, and is
       ready at L - 4 at the earliest, but the fall must be decided at L - 5.
       Every LOS pattern then stalls a tick, which adds 16,384 cycles to a
       session of 4,096 patterns that should have no stall. Reduced chain
       counts never show it.
     - Serious
     - The launch is committed on a forecast. It is committed when the
       clusters that the last slice still lacks fit in the cycles left at
       one a cycle, and their source (the PRPG, or entries in the command
       FIFO) is already there. At D = 0 the rule is release 1.0's.
     - test_top_sessions.py::test_top_pipe_lbist_los and
       test_top_infield.py::test_infield_pipe_lbist_los (256 chains, Q = 0
       to 4, no stall, the model's cycle count),
       test_model_pipe.py::test_lbist_los_never_stalls and
       ::test_lbist_los_just_in_time_at_pipe_two
   * - 2
     - A decoder-bound LOS pattern whose last slice is ready at L - 2
       launches at L with D = 0 and at L + 4 with D = 3, so the schedule
       depends on D. The cycle in which the launch is decided was not
       defined, so a slice ready exactly at L - D could split the design and
       the model.
     - Serious
     - The launch is decided in cycle L - D - 1 from registered state only.
       The schedule depends on D through this rule alone, and the model, the
       tester programs and the golden cycle counts are made for the D of the
       integrated part.
     - test_top_sessions.py::test_top_pipe_launch_corner (the cases
       los_pipe1 to los_pipe4, last slice ready from L - Q - 2 to
       L - Q + 1), ::test_top_pipe_launch_pattern_head, and
       test_model_pipe.py, which checks that each case still reaches its
       corner
   * - 3
     - D = 4 and LOS. The fall is driven at L - 4 and an error stops the
       session at L - 3. No launch follows, but the 0 still reaches the flops
       at L, and the pass-through pulses that follow the sequencer's own low
       scan enable reach flops whose scan enable is still high.
     - Serious
     - The sequencer keeps a D-deep copy of the pipeline, and the return to
       pass-through, the session end and every stop wait on its last stage.
       An edge already driven completes, and the fall after a stop is timed
       at the flops.
     - test_top_sessions.py::test_top_pipe_stop_near_launch and
       ::test_top_pipe_stop_while_launch_not_committed,
       test_top_infield.py::test_infield_pipe_stop_near_launch and
       ::test_infield_pipe_error, with the partition model's scan-enable and
       pulse checks, and test_model_pipe.py::test_stop_near_the_launch
   * - 4
     - Three layout runs side by side at about 12 GB each need 36 GB on a
       24 GB machine. A 40,000-cell limit counted after synthesis also lets a
       39,000-cell unit grow past it in clock-tree and hold repair, as the
       first block layout grew by 10,000 cells (physical build, rows 1
       and 6).
     - Serious
     - At most two runs at once, each with four threads and a measured peak
       of about 10 GB. The limit is checked on the cell count after
       clock-tree and hold repair.
     - The sign-off table of make pnr and make pnr-infield, with the cell
       count after repair and the peak memory of every run
   * - 5
     - In-field, a framing error detected in cycle d now reaches the session
       controller from a register in cycle d + 1. A delivery point in that
       cycle with an empty prefetch FIFO would add an underrun, or one with a
       bad word a bus error, so the error reported would depend on memory
       latency.
     - Serious
     - While the registered decode error is pending, the loop consumes and
       pushes nothing, the window takes no delivery, and no other error is
       recorded. The specification states it under Errors.
     - test_top_infield.py::test_infield_framing_error_whatever_the_next_point
       (the next delivery point in the detection cycle or the one after,
       each with a good word, a bad word and an empty FIFO, all with the same
       status, error address, interrupt and stop cycle),
       test_model_errors.py::test_infield_framing_error_hides_the_next_point
       and ::test_window_takes_nothing_while_a_decode_error_is_registered,
       test_axi_reader.py::test_decode_error_wins_in_its_detection_cycle
   * - 6
     - The in-field delivery period and the scan-enable pipeline depth were
       both called P.
     - Minor
     - The pipeline depth is called Q (SE_TIMING.pipe), because the
       specification already uses D for the in-field start delay.
     - None needed

Review of the per-chain diagnosis unload
----------------------------------------

The second later-work feature reads a pattern's responses chain by chain in
passes of 16 chains, recirculating the chains between passes. One reviewer
read the requirements, the plan and the specification of the block as built,
before the feature was built. Each row names the tests that cover it now.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - 256 x 1,024, a diagnosis pattern with compare. Chain 20's scan path
       has one inverting link, as stitching often leaves. The first pass
       rotates it once, so the second pass reads its complement. Every shift
       then mismatches on output 4, the failure log fills with 16 false
       entries and drops the rest, and a real defect read in a later pass is
       lost. Chains read in even passes come out right, and a partition
       model with plain chains never shows it.
     - Serious
     - A 256-bit chain-polarity register, reset to zero and locked in a
       session, is XORed into the recirculated bit. The model and the
       partition model take per-chain inversions.
     - test_top_infield_diagnosis.py::test_infield_diagnosis_session[infield_c193_l20_diagnose_inverted]
       and ::test_infield_diagnosis_defect_names_chain_and_cell[infield_c193_l20_diagnose_inverted_defect]
       (chains 20 and 150 with three and one inverting links, read in passes
       1 and 9, and a defect in chain 20), ::test_infield_diagnosis_full_size
       (a defect in chain 241, read in pass 15),
       ::test_infield_diagnosis_wrong_polarity_fills_the_log,
       test_top_diagnosis.py::test_top_diagnosis_case[diag_c64_l16_inverted_links]
       and [diag_c64_l16_wrong_polarity],
       test_top_diagnosis.py::test_top_diagnosis_polarity_cases_differ_as_expected,
       test_scan_sequencer.py::test_diagnosis_wrong_polarity. The partition
       checks every chain after every recirculating pass.
   * - 2
     - The plan said that no budget moves, but the decode controller
       rejects header bit 17 as reserved and counts L expect words, while a
       diagnosis pattern with compare needs G x L, up to 16,384.
     - Minor
     - The controller takes bit 17 and counts G x L expect words. The loop
       block is synthesized and laid out again with the other changed units.
     - test_top_infield_diagnosis.py::test_infield_diagnosis_full_size
       (256 x 1,024 with compare, 16,384 expect words, the last one flipped
       and logged as pass 15, shift 1,023),
       test_decode_controller.py::test_decode_controller[diagnose_full_size],
       test_decode_controller.py::test_reserved_bit_refused,
       test_top_diagnosis.py::test_top_diagnosis_case[diag_c256_l1024_between_ordinary]
       with ::test_top_diagnosis_full_size_expect_words (the same at the
       tester's pins). ``make synth`` and ``make
       synth-infield`` meet the clock with the loop at +794 ps and +906 ps,
       and both loop blocks sign off in layout at CODE_BITS 7 (see the
       Lunel-LBIST release notes, section Release 1.2).

Review of the test-point control registers
------------------------------------------

The third later-work feature drives 16 test-point group enables from a table
of eight entries, switched between LBIST phases and named per stream pattern
in the header. One reviewer read the requirements, the plan and the
specification of the block as built, and worked the ordinary, limit and
budget cases through it. The rows keep the review's numbering.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 27
     - S = 100 with WATCHDOG = 4,001, and stream pattern p names entry 3
       (0x0030) with its first load shift decided in cycle 4,101, the
       timeout's cycle e. The sequencer still decides in e and raises its
       first-load strobe, and only the pulse is cancelled. Taken as an
       event, the stop would leave tp_enable at 0x0030 from 4,102 after the
       gates return to pass-through, until the next session or a core reset.
       An abort written in 4,100 or a decode error seen in 4,100 does the
       same.
     - Serious
     - The stop dominates. The session controller broadcasts halt in e, and
       the unit's next value is 0 whenever halt or stop is high, so a first
       load strobe in e or later is ignored and tp_enable reads 0 from e + 1.
     - test_top_tp_stops.py::test_tester_tp_stop and ::test_infield_tp_stop
       (timeout, abort and decode error at e = n - 1, n and n + 1 around a
       first load, in an LBIST and a stream phase, 36 stops, the port
       compared every cycle with the checker bound),
       test_test_points.py::test_test_points[stops_around_an_lbist_load] and
       [stops_around_a_stream_load] (halt in every cycle around a first
       load), formal/lnl_test_points.sby task control (the port is 0 from the
       cycle after halt and while stop is high), and the bound checker
       lnl_test_points_chk with its cover points for a halt one cycle before,
       in and after a first load.
   * - 28
     - LOS at chain length 1, decided in n = 4,101 with the launch in 4,103.
       A registered output changes in 4,102, not 4,101 as the plan said, and
       a decode error seen at the unit in e clears the port in e + 1 at the
       earliest, so the model and the checker would disagree with every
       pattern.
     - Minor
     - The change cycles are n + 1, e + 1 and k + 1 after the last flush
       pulse. The path from the port to the test points has one period at
       LOS with chain length 1, and the port's output delay (1,500 ps against
       each domain clock, like scan_in) is the binding budget.
     - Every top-level case compares tp_enable in every cycle, among them
       test_top_test_points.py::test_top_test_points[tp_los_length_one_entry_changes],
       [tp_los_length_one_entry_changes_q2] and
       [tp_lbist_los_length_one_phase_changes]. Both SDCs give tp_enable its
       output delay, and ``make gate`` runs
       tp_los_length_one_entry_changes on the tester netlist.
   * - 29
     - rst_n falls in cycle 5,000 during a capture burst with tp_enable =
       0x0030. The synchronous reset clears the port from 5,001, and the 0
       takes up to a period to reach the test points while the domain clocks
       already pass through, so "at once" does not hold.
     - Minor
     - The specification states the bound: 0 from the first cycle that
       begins in reset, with up to two pass-through edges before the test
       points see it. The integration guide asks that the enables also be
       qualified by the partition's reset or test mode.
     - test_top_test_points.py::test_top_core_reset_with_groups_on and
       test_top_infield_test_points.py::test_infield_tp_reset_mid_capture (a
       reset in mid-capture with groups on, the port checked at every edge in
       reset, and a register access in the first cycle after it),
       test_test_points.py::test_test_points[core_reset_mid_pattern].
   * - 30
     - P = 2, entry 0 = 0x00FF, entry 1 = 0xFF00 from pattern 2,048. A
       release 1.2 top-up stream has bits 20:18 = 0, so every top-up pattern
       would run with groups 0 to 7 on, and its responses and final golden
       compare would no longer match. With P = 8 no stream pattern could run
       with every group off.
     - Minor
     - Header value 0 means every group off, and values 1 to 7 name entries
       1 to 7. Entry 0 serves LBIST phase 0 only.
     - test_top_test_points.py::test_top_test_points[tp_release_1_2_topup_after_lbist]
       with ::test_release_1_2_stream_after_lbist_phase_with_groups_on (the
       stream and its responses equal those of the same case without a
       table), and
       test_top_infield_test_points.py::test_infield_tp_release_1_2_stream_after_lbist.

Review of the toggle-aware fill
-------------------------------

The fourth later-work feature lets the stream hold clusters and blocks and
the LBIST phase hold blocks at a programmed rate, so that loads carry fewer
transitions. One reviewer read the requirements, the plan and the
specification of the block as built, and worked the ordinary, limit and
budget cases through it. The rows keep the review's numbering.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 31
     - The plan counted scan_in changes per shift. A transition toggles one
       cell at every later shift, so at 256 x 1,024 a pattern that changes 50
       chains at every shift meets a per-shift budget of 51 and ends its load
       with about 51,000 toggling cells, while one shift that changes all 256
       chains breaks it and toggles only 256 cells afterwards. The response's
       transitions, about half the flops after a random-pattern capture, were
       left out, so a figure for LBIST at k = 3 hid a peak equal to k = 0.
     - Serious
     - The budget is on the pattern's count of differing neighbouring load
       pairs, which bounds the load's part of every shift. The specification
       defines the shift toggle count over whole chains, load and response.
       The model predicts it at every pulse (toggles.py), the partition model
       counts it with its own X flags from the cloud's cones, and ``make
       power`` reports both figures.
     - Every top-level case of both builds compares the partition's count
       with the model's at every shift pulse and fails on a missing or extra
       pulse (test_top_holds.py, test_top_infield_holds.py and every older
       top-level test). test_model_toggles.py checks the prediction against
       a per-cell loop and a second count over chain windows, and ``make
       power`` gives both figures for every fill mode and every k.
   * - 32
     - Uniform set, 256 chains, a per-shift budget of 51. About one
       pseudorandom cluster fits per slice, so about 1,000 clusters per
       pattern become failed clusters with held fill. Most of their blocks
       have no care bit and must equal a random held byte, which a
       dictionary byte matches about one time in eight, so they go raw at
       about 70 bits a cluster. About 70,000 bits per pattern against the
       16,384 that a pattern's ticks bring is a stall above 300%.
     - Serious
     - A hold block in Block mode (no raw bits, resolved by the command
       former, merged in the assembler by a block mask) makes a held X block
       one codeword. The encoder spends the budget only while the cycle
       predictor keeps the set within the 20% stall target, and reports the
       patterns left over it.
     - ``make power`` and ``make stall`` in every stream mode (the stall
       target holds in each), test_model_encoder_toggle.py
       ::test_stall_check_stops_the_spending,
       ::test_no_spending_when_the_stream_already_stalls_too_much and
       ::test_budget_within_the_predicted_stall, and the hold-block cases of
       test_top_holds.py::test_top_hold_blocks and the in-field build
   * - 33
     - The refill rule replaced only pseudorandom clusters. A slice with two
       failed clusters whose X blocks took dictionary byte 0x00 against
       random held bytes toggles about 56 chains, above the budget, with
       nothing left to replace. About one slice in five has two or more
       failed clusters, so the forced count was undefined.
     - Minor
     - A cluster's forced minimum is its care bits that differ from the held
       values. Any cluster above it may be refilled, failed ones included, in
       a fixed order: most toggles saved per added stream bit, then position.
     - test_model_encoder_toggle.py::test_refill_to_the_forced_minimum,
       ::test_refilled_failed_clusters_carry_held_bits and
       ::test_over_budget_report, and the over-budget and forced columns of
       ``make power``
   * - 34
     - A top-up stream encoded after 4,096 LBIST patterns at k = 2 holds a
       care bit 1 on chain 70 from the last LBIST slice. Run with N = 0 or
       after k = 0, chain 70 gets another bit, the targeted fault goes
       untested, and goldens recomputed from the same stream still pass, so
       the care-bit invariant breaks silently.
     - Minor
     - The last-slice register is cleared again in the reseed cycle after the
       last LBIST cluster, so every stream starts from zeros whatever the
       LBIST phase did.
     - test_top_holds.py::test_top_hold_first_cluster_after_lbist (the same
       hold stream after N = 0, 2, 3 and 5 at k = 0, 2 and 3, with identical
       stream-phase loads) and the in-field equivalent,
       test_model_lbist_hold.py::test_stream_loads_do_not_depend_on_lbist_phase,
       test_slice_assembler_holds.py::test_start_clears_last_slice, the
       assembler checker's assertion that the register is zero after a start
       and after the reseed, and formal/lnl_slice_merge.sby
