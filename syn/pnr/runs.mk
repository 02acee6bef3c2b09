# Layout runs and what differs between them
#
# Each run sets its module and file list, and may set:
#   PARAMS     parameters of the module (VERILOG_TOP_PARAMS, name value pairs)
#   UTIL       core utilization in percent, or AREA, the die as "x0 y0 x1 y1",
#              for units whose pins need more edge than their cells give (about
#              ten pins per micron of die edge)
#   DENSITY    placement density
#   PAD        cell padding in sites on each side, in global and detailed
#              placement, for units whose M2 pin access is crowded
#   MACROS     1 where the unit holds register-file macros
#   BUFFERS    the buffer limit of hold repair in percent of the instances, for
#              units whose inputs reach many flops or outputs through short
#              paths (the resizer's default is 20%, and at least 100 buffers)
#   PORTS      {port fraction} pairs that replace the SDC's default: the time
#              an input arrives, or an output must be valid, as a fraction of
#              the period after the edge
#   HOLD       {port fraction} pairs that replace the minimum delay of 0: the
#              time after the edge before which an input cannot change, or
#              an output must not change
#   FEEDS      {input output} pairs of port patterns with a path through the
#              unit
#   CONSTANTS  {port value} pairs for inputs that the build ties off
#   TIED       outputs that the unit drives with a constant
#   LOOP       registers that start and end the decoder loop, for its report
# A port pattern is matched against each bit's name and its bus name.
#
# The fractions of two connected ports differ by the 0.05 of wire, so every
# budget below appears twice, in the run that drives the port and in the run
# that receives it. These chains are decided in the cycle and fill it:
#   register access: APB pins 0.3, bus 0.37 (APB slave, the TAP bridge's
#     flops are earlier), strobes 0.57 (register file), read data 0.82 and
#     accepted 0.8 (profile tables), captured by the register file. The
#     register file decodes the address it copied in the cycle before the
#     request, so of the bus only req and refuse reach the strobes in the
#     cycle, and the tables get the copied address and data from flops at 0.1.
#   direct start: reader status 0.35, start allowed 0.5 (register file),
#     captured by the session controller. The register file accepts the
#     start pin (0.3) itself, and the lock reaches its profile strobes at
#     0.57.
#   reader draining: reader status 0.35, busy 0.55 (session controller), to
#     the safety manager's pins
#   in-field words: session start and stop 0.25 (session controller), word
#     count 0.45 (reader), captured by the loop block
#   record pop: active geometry 0.25 (profile tables), record 0.5 (queues),
#     pops and take 0.8 (scan sequencer), captured by the queues, the loop
#     block and the assembler
#   command pop: command valid 0.25 (queues), pop 0.55 (assembler), captured
#     by the queues and the loop block
#   command push: formation stage 0.25 (loop block), push 0.6 (command
#     former), captured by the queues
#   loop pushes: session start and stop 0.25 (session controller), record and
#     expect pushes, header accept and swap request 0.55, word room 0.45
#     (loop block), captured by the queues, the profile tables, the ingress
#     and the reader
#   launch forecast: command valid, head, count and next entry 0.25 (queues,
#     from flops), fill cycles 0.65 (assembler), captured by the scan
#     sequencer in its launch commit
#   burst ending: halt and gated 0.45 (scan sequencer), burst ending 0.7
#     (capture clock), captured by the scan sequencer in its early
#     scan-enable rise
#   first load: record 0.5 (queues), header entry, pattern number and LBIST
#     flag 0.65 (scan sequencer, through its record mux), load and flush
#     strobes 0.8 (scan sequencer, from the tick decision like the pops),
#     halt 0.55 (session controller, from the watchdog compare and the abort
#     strobe), captured by the test-point unit. The table and phase count
#     come from register-file flops and keep the default budget.
# The stream settings and the session's start, stop and end leave the
# register file and the in-field session controller from flops at 0.1 and
# reach the reader at 0.15, earlier than the default, because the reader
# decides its word count and draining status from them in the cycle.

# Runs of each build, largest first. The runs without a build in their name
# serve both builds.
LNL_RUNS_TESTER := lnl_decode_loop_tester lnl_decode_queues lnl_profile_tables \
  lnl_scan_sequencer lnl_regfile_tester lnl_command_former lnl_slice_assembler \
  lnl_xmask_compactor lnl_fail_log lnl_tester_ingress lnl_session_controller_tester \
  lnl_jtag_tap lnl_capture_clock lnl_misr lnl_response_checker lnl_test_points lnl_reset_sync
LNL_RUNS_INFIELD := lnl_decode_loop_infield lnl_decode_queues lnl_profile_tables \
  lnl_scan_sequencer lnl_regfile_infield lnl_command_former lnl_axi_reader \
  lnl_slice_assembler lnl_xmask_compactor lnl_fail_log lnl_session_controller_infield \
  lnl_capture_clock lnl_misr lnl_response_checker lnl_test_points lnl_apb_slave lnl_reset_sync
LNL_RUNS := $(sort $(LNL_RUNS_TESTER) $(LNL_RUNS_INFIELD))

# Decode loop blocks
# The decoder's longest code is cut to 7 bits. At 12 the block was about
# 36,000 cells after clock-tree and hold repair (about 50,000 at 16), and its
# detailed route peaked above 12 GB and had not converged after more than an
# hour in either of two runs. A loop block is kept under 25,000 cells after
# repair, where its detailed route needs about 10 GB. At 8 it was 25,437
# cells, and at 7 it is about 24,000. A code of 32 codewords needs 5 bits,
# so the row decoder still takes every row shape.
# The window takes the word count at 0.45 from the tester ingress, which
# forces it to zero in reset, and at 0.5 from the reader, which decodes it
# from the session's start and stop and the word count setting. The starved
# flag is decided from the decode step in the cycle, and the reader only
# registers it. Session start and stop, the static mask and the swap grant
# act on the pushes in the cycle.
# At 45% the detailed router left 13,627 violations after two iterations,
# most of them M2 end-of-line keep-outs between abutting cells, so the loop
# blocks run at 35% with a site of padding on each side of every cell.
LNL_LOOP_PORTS := {cmd_pop 0.6} {rec_pop 0.85} {expect_pop 0.85} \
  {rec_push 0.55} {rec_data 0.55} {header_accept 0.55} {expect_push 0.55} {swap_req 0.55} \
  {word_room 0.45}
LNL_LOOP_FEEDS := {start *} {stop *} {swap_ok *} {static_mask rec_data} {rst word_room}
# A record leaves the loop block without its geometry, which the record queue
# fills from the active profile, and decode errors use codes 1 and 2 only.
LNL_LOOP_TIED := error_code?[23]? rec_data?25[6-9]? rec_data?26[0-9]? rec_data?27[0-6]?

lnl_decode_loop_tester_MODULE := lnl_decode_loop_tester
lnl_decode_loop_tester_LIST := tester
lnl_decode_loop_tester_PARAMS := CODE_BITS 7
lnl_decode_loop_tester_UTIL := 35
lnl_decode_loop_tester_PAD := 1
lnl_decode_loop_tester_PORTS := $(LNL_LOOP_PORTS) {word_avail 0.45}
lnl_decode_loop_tester_FEEDS := $(LNL_LOOP_FEEDS)
lnl_decode_loop_tester_LOOP := *u_bit_window*
lnl_decode_loop_tester_TIED := $(LNL_LOOP_TIED)

lnl_decode_loop_infield_MODULE := lnl_decode_loop_infield
lnl_decode_loop_infield_LIST := infield
lnl_decode_loop_infield_PARAMS := CODE_BITS 7
lnl_decode_loop_infield_UTIL := 35
lnl_decode_loop_infield_PAD := 1
lnl_decode_loop_infield_PORTS := $(LNL_LOOP_PORTS) {word_avail 0.5} {starved 0.7}
lnl_decode_loop_infield_FEEDS := $(LNL_LOOP_FEEDS)
lnl_decode_loop_infield_LOOP := *u_bit_window*
lnl_decode_loop_infield_TIED := $(LNL_LOOP_TIED) word_room?[12]?

# Decode queues, with the register-file macros of the command FIFO and the
# literal store
# A record that is forwarded in the cycle of its push takes its geometry and
# unused-chain mask from the active geometry. Push data reaches the macros'
# write pins, which hold for 50 ps, through short paths, and hold repair
# needs about 1,850 buffers there, just over the resizer's default limit.
lnl_decode_queues_MODULE := lnl_decode_queues
lnl_decode_queues_LIST := tester
lnl_decode_queues_UTIL := 40
lnl_decode_queues_MACROS := 1
lnl_decode_queues_BUFFERS := 30
lnl_decode_queues_PORTS := {cmd_push 0.65} {cmd_data 0.65} {literal_push 0.65} \
  {literal_data 0.65} {rec_push 0.6} {rec_data 0.6} {header_accept 0.6} {expect_push 0.6} \
  {cmd.pop 0.6} {rec.pop 0.85} {expect_q.pop 0.85} {rec.record 0.5} {cmd.count 0.25} \
  {cmd.next_cmd 0.25}
lnl_decode_queues_FEEDS := {active_geometry rec.record}

# Profile tables
# Register accesses reach the tables in the cycle of the bus request, and the
# accepted flag and read data go back in it. The address and data come from
# the register file's flops. Commit reasons stop at 6, so the top bit of the
# reason is constant.
lnl_profile_tables_MODULE := lnl_profile_tables
lnl_profile_tables_LIST := tester
lnl_profile_tables_UTIL := 45
lnl_profile_tables_PORTS := {cfg.addr 0.15} {cfg.wdata 0.15} {cfg.write 0.62} \
  {cfg.commit 0.62} {cfg.activate 0.62} {cfg.accepted 0.8} {cfg.rdata 0.82} {prof.swap_req 0.6}
lnl_profile_tables_FEEDS := {cfg.* cfg.accepted} {session.running cfg.accepted} \
  {session.armed cfg.accepted} {cfg.addr cfg.rdata}
lnl_profile_tables_TIED := cfg.commit_reason?3?

# Scan sequencer
# The pops and the slice take are decided in the cycle from the queue heads,
# the session and the configuration, and so are the test points' load and
# flush strobes. The header entry and pattern number leave through the mux
# between the LBIST record and the record head, whose select compares the
# LBIST count with the session's pattern count. The capture and unload
# strobes follow the session's stop and start at once. The fill forecast and
# the burst ending only reach flops. A diagnosis unload registers scan_out
# into scan_in, so scan_out arrives at 0.5 as at the compactor and takes its
# hold buffers.
lnl_scan_sequencer_MODULE := lnl_scan_sequencer
lnl_scan_sequencer_LIST := tester
lnl_scan_sequencer_AREA := 0 0 80 80
lnl_scan_sequencer_BUFFERS := 40
lnl_scan_sequencer_PORTS := {rec.record 0.55} {slice.take 0.8} {rec.pop 0.8} \
  {expect_q.pop 0.8} {shift_tick 0.45} {unload.sample 0.45} {cap.halt 0.45} {cap.gated 0.45} \
  {slice.fill_cycles 0.7} {cap.burst_ending 0.75} {scan_out 0.5} {tp.load 0.8} {tp.flush 0.8} \
  {tp.entry 0.65} {tp.pattern 0.65} {tp.lbist 0.65}
lnl_scan_sequencer_FEEDS := {* slice.take} {* rec.pop} {* expect_q.pop} \
  {session.stop shift_tick} {session.stop unload.sample} {session.stop cap.halt} \
  {session.start cap.gated} {* tp.load} {* tp.flush} {rec.record tp.entry} \
  {rec.record tp.pattern} {session.lbist_patterns tp.entry} \
  {session.lbist_patterns tp.pattern} {session.lbist_patterns tp.lbist}

# Command former, combinational between the loop block's formation stage and
# the queues
lnl_command_former_MODULE := lnl_command_former
lnl_command_former_LIST := tester
lnl_command_former_AREA := 0 0 40 40
lnl_command_former_PORTS := {cmd_push 0.6} {cmd_data 0.6} {literal_push 0.6} {literal_data 0.6}
lnl_command_former_FEEDS := {stage *_push} {stage *_data} {prof.active *_data}

# Slice assembler, with its PRPG
# The command pop is decided in the cycle from the queue head and the
# session. The fill forecast adds up the clusters of the command FIFO's
# head, next entry and count, and the LBIST geometry sets the slice size.
# The hold bits of the command and its next entry took the pins past the
# edge of a 45% die (1,991 pins for 1,960 places), so the die is larger.
lnl_slice_assembler_MODULE := lnl_slice_assembler
lnl_slice_assembler_LIST := tester
lnl_slice_assembler_UTIL := 38
lnl_slice_assembler_PORTS := {slice.take 0.85} {cmd.pop 0.55} {cmd.count 0.3} \
  {cmd.next_cmd 0.3} {slice.fill_cycles 0.65}
lnl_slice_assembler_FEEDS := {* cmd.pop} {cmd.* slice.fill_cycles} \
  {session.lbist_geometry slice.fill_cycles}

# Compactor
# Half the period belongs to the partition, so scan_out arrives at 0.5.
# Every scan_out bit reaches its capture flop through one gate, and hold
# repair needs about two buffers on each of over 300 such paths, more than
# the resizer's default limit.
lnl_xmask_compactor_MODULE := lnl_xmask_compactor
lnl_xmask_compactor_LIST := tester
lnl_xmask_compactor_UTIL := 40
lnl_xmask_compactor_BUFFERS := 40
lnl_xmask_compactor_PORTS := {unload.sample 0.5} {scan_out 0.5}

# Capture clocks, with their clock gates
# The burst ending comes from the burst walker's flops, gated by halt, gated
# and reset in the cycle.
lnl_capture_clock_MODULE := lnl_capture_clock
lnl_capture_clock_LIST := tester
lnl_capture_clock_AREA := 0 0 24 24
lnl_capture_clock_PORTS := {cap.halt 0.5} {cap.gated 0.5} {cap.burst_ending 0.7}
lnl_capture_clock_FEEDS := {cap.halt cap.burst_ending} {cap.gated cap.burst_ending} \
  {rst cap.burst_ending}

# Failure log, with its FIFO
lnl_fail_log_MODULE := lnl_fail_log
lnl_fail_log_LIST := tester
lnl_fail_log_UTIL := 45

lnl_misr_MODULE := lnl_misr
lnl_misr_LIST := tester
lnl_misr_AREA := 0 0 20 20

lnl_response_checker_MODULE := lnl_response_checker
lnl_response_checker_LIST := tester
lnl_response_checker_AREA := 0 0 20 20

# Test points
# Every output leaves a flop. The table and phase count only reach the
# comparators and the table read, and the strobes and the halt only pick the
# next state.
lnl_test_points_MODULE := lnl_test_points
lnl_test_points_LIST := tester
lnl_test_points_AREA := 0 0 20 20
lnl_test_points_PORTS := {tp.load 0.85} {tp.flush 0.85} {tp.entry 0.7} {tp.pattern 0.7} \
  {tp.lbist 0.7} {session.halt 0.6}

# The top's reset synchronizer
lnl_reset_sync_MODULE := lnl_reset_sync
lnl_reset_sync_LIST := tester
lnl_reset_sync_AREA := 0 0 10 10

# Tester ingress, with its stream FIFO's macro
# Its outputs are forced to zero in reset and by the session state in the
# cycle.
lnl_tester_ingress_MODULE := lnl_tester_ingress
lnl_tester_ingress_LIST := tester
lnl_tester_ingress_UTIL := 40
lnl_tester_ingress_MACROS := 1
lnl_tester_ingress_PORTS := {sync_hit 0.45} {taken 0.45} {dropped 0.45} {words.avail 0.4} \
  {words.room 0.5}
lnl_tester_ingress_FEEDS := {rst sync_hit} {session.* sync_hit} {rst taken} {session.* taken} \
  {rst dropped} {session.* dropped} {rst words.avail} {session.* words.avail}

# TAP, with its synchronizers and register-bus bridge
lnl_jtag_tap_MODULE := lnl_jtag_tap
lnl_jtag_tap_LIST := tester
lnl_jtag_tap_UTIL := 40
lnl_jtag_tap_TIED := bus.refuse

# APB slave, combinational between the APB pins and the register bus
# Without flops, each of its paths would need the whole hold margin in
# buffers, more than the resizer allows. So the APB pins keep the build SDC's
# minimum input delay of 100 ps, and the register file's bus answer holds
# 0.01 of the period (30 ps) after the edge.
lnl_apb_slave_MODULE := lnl_apb_slave
lnl_apb_slave_LIST := infield
lnl_apb_slave_AREA := 0 0 20 20
lnl_apb_slave_HOLD := {psel 0.033} {penable 0.033} {pwrite 0.033} {paddr 0.033} \
  {pwdata 0.033} {pstrb 0.033} {bus.ack 0.01} {bus.error 0.01} {bus.rdata 0.01}
lnl_apb_slave_PORTS := {bus.req 0.37} {bus.write 0.37} {bus.addr 0.37} {bus.wdata 0.37} \
  {bus.refuse 0.37} {prdata 0.37} {pready 0.37} {pslverr 0.37}
lnl_apb_slave_FEEDS := {paddr bus.addr} {pwdata bus.wdata} {pwrite bus.write} \
  {pwrite bus.refuse} {pstrb bus.refuse} {psel bus.req} {penable bus.req} {rst bus.req} \
  {bus.ack bus.req} {bus.ack pready} {bus.error pslverr} {bus.rdata prdata}

# AXI reader, with its FIFOs
# The word count is offered from the reader's own flops, the word count
# setting and the session's start and stop, and the window's room only
# decides the pop. The status follows the session's stop and end. The read
# attributes, the single-word count's upper bits and some status and error
# code bits are constant.
lnl_axi_reader_MODULE := lnl_axi_reader
lnl_axi_reader_LIST := infield
lnl_axi_reader_UTIL := 45
lnl_axi_reader_PORTS := {cfg 0.15} {session.start 0.15} {session.stop 0.15} \
  {session.ended 0.15} {status 0.35} {words.avail 0.45} {words.room 0.5} {decoder_starved 0.75}
lnl_axi_reader_FEEDS := {session.* status} {cfg words.avail} {session.* words.avail} \
  {rst words.avail}
lnl_axi_reader_TIED := arburst arcache arprot arsize error_code status words.avail

# Register file, one run per build
# The bus holds write, address and data from the cycle before req, and the
# register file decodes its copy of them. The profile strobes follow req and
# refuse through a few gates, and the copied address and data leave for the
# tables from flops, so their budget is 0.1 rather than 0.5 behind the bus.
# The tables' read data joins the read mux at its last level, and their
# accepted flag only reaches the bus error. A start is allowed from the
# session and profile state, and the start pin, accepted here, locks the
# profile strobes in the same cycle.
LNL_REGFILE_PORTS := {bus.req 0.42} {bus.write 0.42} {bus.addr 0.42} {bus.wdata 0.42} \
  {bus.refuse 0.42} {reader_status 0.4} {prof_cfg.addr 0.1} \
  {prof_cfg.wdata 0.1} {prof_cfg.write 0.57} {prof_cfg.commit 0.57} \
  {prof_cfg.activate 0.57} {prof_cfg.accepted 0.85} {prof_cfg.rdata 0.87} {start_allowed 0.5}
LNL_REGFILE_FEEDS := {* prof_cfg.write} \
  {* prof_cfg.commit} {* prof_cfg.activate} {reader_status start_allowed} \
  {status start_allowed} {prof_cfg.active_valid start_allowed}

# The tester build has no start pin, no reader and no interrupt. The stream
# base is word aligned, so its low bits are constant.
lnl_regfile_tester_MODULE := lnl_regfile
lnl_regfile_tester_LIST := tester
lnl_regfile_tester_UTIL := 45
lnl_regfile_tester_PORTS := $(LNL_REGFILE_PORTS)
lnl_regfile_tester_FEEDS := $(LNL_REGFILE_FEEDS)
lnl_regfile_tester_CONSTANTS := {start_pin 0} {reader_status 0}
lnl_regfile_tester_TIED := irq stream_cfg

lnl_regfile_infield_MODULE := lnl_regfile
lnl_regfile_infield_LIST := infield
lnl_regfile_infield_PARAMS := INFIELD 1
lnl_regfile_infield_UTIL := 45
lnl_regfile_infield_PORTS := $(LNL_REGFILE_PORTS) {stream_cfg 0.1}
# The bus answer comes from flops and holds for 0.01 of the period, which
# the APB slave takes.
lnl_regfile_infield_HOLD := {bus.ack 0.01} {bus.error 0.01} {bus.rdata 0.01}
lnl_regfile_infield_FEEDS := $(LNL_REGFILE_FEEDS)
lnl_regfile_infield_TIED := stream_cfg

# Session controller, one run per build
# It takes the ingress's sync hit and the sequencer's shift tick at 0.5, and
# the register file's start allowed at 0.55 for the start pin. Busy follows
# the reader's draining flag in the cycle. The draining flag is one of the
# reader's status bits, so it arrives with them. Halt is the error cycle's
# own term, from the decode and stream errors, the abort strobe and the
# 32-bit watchdog compare. At 0.45 the compare, which starts from the
# configuration at 0.3, missed setup by 42 ps, so halt leaves at 0.55. The
# test-point unit only selects its next state with it. The configuration it
# takes grew by the test-point table, and its 1,977 pins need a die of 52 um
# a side.
LNL_SESSION_PORTS := {sync_hit 0.5} {shift_tick 0.5} {start_allowed 0.55} \
  {reader_draining 0.4} {busy 0.55} {session.halt 0.55}
LNL_SESSION_FEEDS := {reader_draining busy} {error_valid session.halt} \
  {stream_error_valid session.halt} {abort_req session.halt} {cfg session.halt}

lnl_session_controller_tester_MODULE := lnl_session_controller
lnl_session_controller_tester_LIST := tester
lnl_session_controller_tester_AREA := 0 0 52 52
lnl_session_controller_tester_PORTS := $(LNL_SESSION_PORTS)
lnl_session_controller_tester_FEEDS := $(LNL_SESSION_FEEDS)
lnl_session_controller_tester_CONSTANTS := {start_pulse 0} {reader_draining 0}

lnl_session_controller_infield_MODULE := lnl_session_controller
lnl_session_controller_infield_LIST := infield
lnl_session_controller_infield_PARAMS := INFIELD 1
lnl_session_controller_infield_AREA := 0 0 52 52
lnl_session_controller_infield_PORTS := $(LNL_SESSION_PORTS) {session.start 0.1} \
  {session.stop 0.1} {session.ended 0.1}
lnl_session_controller_infield_FEEDS := $(LNL_SESSION_FEEDS)
