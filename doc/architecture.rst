Lunel-LBIST architecture
========================

Lunel-LBIST drives one scan partition of up to 256 chains of up to 1,024
cells. It takes a compressed stream from 16 tester channels (tester build) or
from memory over AXI4 (in-field build), decodes it into
256-bit slices, shifts each slice in while the previous response shifts out,
pulses the capture clocks, and compacts every unloaded slice to 16 bits. The
same datapath runs pseudorandom LBIST patterns from its LFSR before the stream
patterns. Every decision depends only on the stream, the configuration and
fixed queue depths, so the reference model can predict every cycle.

There is one clock, clk, at 333 MHz. A two-bit phase counter splits it into
ticks of four cycles. Tester channels, shift and scan-out move on ticks, while
capture pulses are single clk pulses passed by clock gates. The TAP of the
tester build runs on tck, the only other clock.

Block diagram
-------------

::

    chan_in[15:0]                                   scan_in[255:0]
        |                                                ^
   +----v-------+  16b  +--------+  64b  +---------+     |
   | tester     |------>| bit    |------>| Huffman |     |
   | ingress    | FIFO  | window | view  | decoder |     |
   | (sync,128w)|       | (128b) |<------|         |     |
   +------------+       +--------+ consume+----+----+     |
                                               |op/take  |
            +----------+   tables   +----------v------+  |
            | profile  |----------->| decode          |  |
            | tables   |<-----------| controller      |  |
            | (2 banks)|    swap    +--------+--------+  |
            +----------+            | queues: cmd 64, |  |
                                    | records 3,      |  |
                                    | expect 4        |  |
                                    +--+-----+----+---+  |
                               commands|     |rec |exp   |
                              +--------v--+  |    |      |
                              | slice     |  |    |      |
                              | assembler |  |    |      |
                              | + PRPG    |  |    |      |
                              | ping-pong |  |    |      |
                              +-----+-----+  |    |      |
                                    |slices  |    |      |
                              +-----v--------v----v---+  |
                              | scan sequencer        |--+--> scan_enable
                              +---+-------------+-----+
                                  |pulses       |unload
                          +-------v------+  +---v---------+  scan_out[255:0]
                          | capture clock|  | X-mask      |<---------
                          | 4 gates      |  | compactor   |--> chan_out[15:0]
                          +-------+------+  +---+---------+
                                  |             | 16b
                          domain_clk[3:0]   MISR, response checker, fail log
                                                |
                       TAP (tck) ---> register file <--- session controller

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Job
   * - Stream ingress
     - lnl_tester_ingress, lnl_axi_reader, lnl_bit_window
     - Wait for the sync word and bank stream words in a 128-word FIFO
       (tester), or fetch them over AXI4 into a 32-word prefetch FIFO and
       deliver one every P cycles (in-field). Keep a 128-bit window and show
       its next 64 bits
   * - Huffman decoder
     - lnl_huffman_decoder
     - Decode one row of up to five codewords (a whole step) or read one raw
       field per cycle
   * - Profile tables
     - lnl_profile_tables
     - Hold the active and shadow profiles, derive decode tables on commit,
       swap at a header or on request
   * - Pseudorandom generator
     - lnl_prpg
     - 64-bit LFSR and 64-output phase shifter with the selected cell as
       extra input
   * - Decode controller
     - lnl_decode_controller, lnl_command_former, lnl_decode_queues
     - Read headers, masks and expect words, sequence Cell, Length and Block
       codewords, form commands and pattern records and queue them
   * - Pointer loop block
     - lnl_decode_loop, lnl_decode_loop_tester, lnl_decode_loop_infield
     - Bit window, Huffman decoder and decode controller with their own copy
       of the active decode tables, one block with flat ports per build
   * - Slice assembler
     - lnl_slice_assembler
     - Place one cluster per cycle into a two-slice ping-pong
   * - Scan sequencer
     - lnl_scan_sequencer
     - Shift on ticks, overlap load and unload, stall when nothing is ready,
       time scan enable
   * - Capture clock
     - lnl_capture_clock, lnl_clock_gate
     - Four gated domain clocks, LOC and LOS bursts
   * - Test-point control
     - lnl_test_points
     - Pick each pattern's test-point entry and drive the 16 group enables
   * - Compactor
     - lnl_xmask_compactor
     - Mask chains and XOR 256 chains into 16 outputs
   * - Signature and session
     - lnl_misr, lnl_session_controller, lnl_response_checker, lnl_fail_log
     - Session phases, MISR, golden compares, expect-word compares
   * - Access
     - lnl_jtag_tap, lnl_apb_slave, lnl_regfile, lnl_regfile_config
     - TAP with a register-access data register (tester), APB4 slave with
       interrupt (in-field), register file

lnl_core holds every unit that both builds share. The bit window, the Huffman
decoder and the decode controller sit in the pointer loop block, which
lnl_core instantiates as lnl_decode_loop_tester or lnl_decode_loop_infield,
depending on the build. lnl_top_tester adds the reset synchronizer, the TAP
and the tester ingress. lnl_top_infield adds the reset synchronizer, the APB4
slave and the AXI4 reader, and brings the session state out to the safety
manager. Both tops have the flat ports of the interface specification.
lnl_core and the two tops are wiring only. Every gate sits in a unit, so the
layout has no run for them (see Physical build).

How a pattern flows
-------------------

Take a stream pattern at 256 chains by 1,024 cells. The decode controller
reads its 32-bit header, pushes a pattern command with the geometry and puts
a record (capture code, mask, flags, geometry) into the record queue. It then
decodes Cell codewords. A normal cell is followed by a Length codeword, and
the pair becomes one group command such as "512 clusters with tap 17
inverted". A failed cluster is followed by eight Block codewords, which the
controller assembles into a 64-bit literal. The decoder takes a whole row of
codewords a cycle: a Cell and its Length, or a fail-cluster codeword with up to
four Block codewords, or up to four Block codewords of the cluster in
progress. So a group costs one cycle and a full-width failed cluster two,
whenever the window holds their bits. The controller registers the row and,
one cycle later, looks up the cell entry and the dictionary bytes and pushes
the command.

The slice assembler pops commands and places one cluster per cycle. A group
cluster is the phase-shifter output for the current LFSR state with the
selected cell on the extra input, and the LFSR steps once for every cluster,
literal or not. Four clusters make a slice, and the ping-pong holds two.

On every tick the sequencer takes a full slice, loads it into the scan_in
register and pulses all four domains in the tick's phase-2 cycle. If no slice
is full at the decision cycle, the whole tick stalls. After 1,024 shifts scan
enable falls after its hold time, the capture burst runs, scan enable rises
again, and the next pattern loads while this one unloads. The compactor takes
scan_out at each unload pulse, forces masked chains to zero, XORs them into 16
bits and drives chan_out a cycle later. The MISR takes the same bits.

Timing closure
--------------

The critical loop runs from the window's flops through the decoder and back.
The window keeps its 128 bits in a register with the next stream bit at bit 0,
so the decoder's 64-bit view needs no rotate. The decoder compares the 16 bits
at each of the 65 view offsets with the sixteen length limits, and checks the
fail-block codeword there, all in parallel. Each offset's length, plus 8
after a fail-block codeword, becomes a one-hot next offset. The slots of the
row are then walked as one-hot vectors: the start of slot k + 1 at position p
is an AND-OR over the at most 24 offsets that can reach p. The consumed count
leaves the decoder one-hot and drives only the window's final shift and its
count subtract. Beside the walk, each slot picks its codeword bits, its
length and its raw block with its one-hot offset and forms its index once,
and the log2 length is one table read at the Length codeword's index. The
index is then exact for every table a commit can produce, whose limits rise
with the length, because one length matches at each offset.

The Length codeword's log2 value goes into the controller's mode, position
and placed-cluster registers in the same cycle, choosing among outcomes
precomputed from registered state, because the next row's block count and the
pattern end depend on it. Everything else of the row waits one stage. The
decoder is large (45,219 cells for window and decoder after synthesis with
``make synth-decoder``, against 1,460 for the one-codeword decoder), almost
all of it the per-offset compares and one-hot steps.

The compactor registers scan_out with the mask applied and XORs 48 chains per
output in the next cycle, about six levels of XOR.

Pointer loop block
------------------

The window, the decoder and the controller's mode, block-count and
slice-position logic form a loop that closes in one cycle, from the window
flops through the row decoder back into the window shift and the mode and
position registers. We keep this loop in one module with flat ports,
lnl_decode_loop, so that its timing can be closed on its own. Each build has
its own wrapper because the windows differ (four 16-bit lanes in the tester
build, one 64-bit lane in the in-field build). The wrappers,
lnl_decode_loop_tester and lnl_decode_loop_infield, have plain vector ports,
and the simulation has the same hierarchy as the synthesis.

The wrappers have one parameter, CODE_BITS, the longest code that the
block's decoder takes. The product uses the default of 16
(LNL_MAX_CODE_LEN), the longest code a profile can hold. A smaller value
removes the compares and offsets of the longer lengths, and the layout runs
the block that way because it is too large at full size (see Physical
build).

A swap applies to the very next codeword, so the block holds its own copy of
the active decode tables (limits, deltas, fail codes), log2 lengths and
geometry. At a header swap the block loads the copy from the profile tables'
shadow bank in the same cycle in which the tables exchange their banks. It
forms that swap from its own request and the registered ready flag, so no
path leaves the block and comes back. After an activate the tables offer
their new active bank for one cycle, flagged by a flop, and the block copies
it. The cell entries and dictionary bytes stay in the profile tables, because
only the command formation after the stage reads them. For the same reason
the block counts the room of the command FIFO, record queue and expect queue
itself, from its own pushes and the queues' pops, and a bound checker in the
core compares these counts with the queues' counts in every cycle.

The table lists what crosses the block's edge and what drives each side.
"Flop" means that the signal leaves or enters a register with at most a few
gates in between.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Other side
     - Block side
   * - start, stop
     - in
     - Session controller state decode, flop
     - Gate the decoder request, so they start the loop path
   * - lbist_patterns, static_mask
     - in
     - Register file and session controller flops
     - Pattern counter, record mask (on to rec_data)
   * - word_data, word_avail
     - in
     - Stream FIFO head and count (tester ingress or AXI reader)
     - Window merge and count, flops
   * - word_room
     - out
     - Stream FIFO pop
     - Window count compare, logic. Zero while a decode error is pending
   * - starved
     - out
     - AXI reader underrun (in-field), unused in the tester build
     - Decoder, logic
   * - profile_source, profile_activated, swap_ok
     - in
     - Profile tables flops (source is a two-way mux on the activated flop)
     - Table copy and its load enable, profile error
   * - swap_req
     - out
     - Profile tables bank exchange enable
     - Header check on the window view, logic
   * - stage
     - out
     - Command formation (cell and dictionary lookup), command FIFO and
       literal store
     - Command stage flops
   * - rec_push, rec_data, header_accept
     - out
     - Record queue write and its geometry lane
     - Header check and raw read, logic
   * - expect_push, expect_data
     - out
     - Expect queue write
     - Raw read, logic
   * - cmd_pop, rec_pop, expect_pop
     - in
     - Slice assembler and scan sequencer, logic
     - Room count flops
   * - cmd_count, rec_count, expect_count
     - out
     - Bound checker only
     - Room count flops
   * - error_valid, error_code
     - out
     - Session controller stop, error code and cycle count
     - Decode error register, flop

The swap request and the record and expect pushes leave the block from
logic, because registering the swap request would give the pattern command
formed after the header the old geometry. The start and stop inputs only
gate the decoder request and arrive from flops.

Registered decode error
~~~~~~~~~~~~~~~~~~~~~~~

The decoder finds a framing error (an invalid codeword, a bad header, a group
past the last pattern) or a profile error (a swap with no ready shadow) in
the cycle in which it would take the codeword or header, cycle d. The error
leaves the block from a register, so the session controller sees it in cycle
d + 1, and that is the error cycle e from which the stop is counted. Before
the register, the error ran from the window flops through the decoder into
the session controller's stop and cycle count in the same cycle, and it was
the path that failed setup in the layout of the full-size block.

The stop therefore comes one cycle after detection, and the interface
specification defines it that way (see Errors), so the model counts it the
same way and every stop cycle and count stays exact. For example, a framing
error detected in cycle S + 5,000 has its error cycle at S + 5,001. No pulse
comes after S + 5,002, done and the error code are seen from S + 5,003, and
CYCLES holds 5,001.

While the error is pending in cycle d + 1, the loop takes no codeword or raw
field, the command stage, record and expect pushes, header_accept and
swap_req stay low, starved stays low, and word_room reads zero, so the window
takes no stream word. The register gates these with its own output, which is early in the
cycle, and the pointer loop's path is unchanged. In the in-field build no
delivery point is needed in that cycle, so neither an underrun nor a bus
error can arise behind the decode error. The error code, BUS_ERROR and the
interrupt then show the decode error whatever the memory latency.

Storage
-------

The small queues (the record queue, the expect queue, the failure log and the
in-field prefetch FIFO) are lnl_fifo on an lnl_storage flop array. No flop
array exceeds 4,096 bits, and the largest is the prefetch FIFO at 32 by 65 (a
word and its bad flag).

Queue storage
~~~~~~~~~~~~~

The two large queues keep their entries in the ASAP7 platform's 1R1W
register-file macro (fakeregfile_64x64, 64 words of 64 bits with a bit write
mask), which the RTL reaches only through the lnl_rf_storage wrapper.

.. list-table::
   :header-rows: 1

   * - Queue
     - Entries
     - Entry
     - Macros
   * - Command FIFO (lnl_rf_fifo in lnl_decode_queues)
     - 64
     - A command (42 bits) and its literal cluster (64 bits)
     - 2
   * - Tester stream FIFO (lnl_tester_ingress)
     - 128 words in 32 rows
     - Four 16-bit stream words, written one at a time through the mask
     - 1

The macro registers its read address, so data comes one cycle after the
address. If the head were read from the macro, a push into an empty FIFO would
reach the head a cycle late, and so would a push at count 1 followed by a pop,
or a pop and a push together at count 1 or 2. We therefore keep the head entry
and the entry after it in flops. A push that lands in either of them is
written there directly, and only older entries are written into the macro.
Every cycle the macro reads the entry behind the next one, addressed from the
read pointer of the coming cycle, so a pop refills the next entry at once. The
stream FIFO does the same with whole rows: its head and next rows hold the
four oldest words at any alignment, so the window can still take four words a
cycle.

The liberty times rdata_out from rclk only, with no arc from the write port,
so the model returns the old word when a word is read on the edge that writes
it. That happens only when a push lands right behind the next entry. The
pushed data then waits one cycle in a late register, which is taken instead of
the macro's read data.

Count, empty, full, push and pop acceptance and the head are the same as
lnl_fifo's in every cycle, so every queue holds the same entries in the same
cycles as with flop arrays and the schedule does not move. The miter in
formal/lnl_rf_fifo.sby proves lnl_rf_fifo equal to lnl_fifo without a bound
at width 2 and depths 4, 5 and 8 (`make formal`), and dv/tests/test_fifo_rf.py
runs it against a queue model on the macro's simulation model at the command
entry's full shape.

The simulation model (rtl/fakeregfile_64x64.sv) is written from the macro's
LEF and liberty, since the platform's own Verilog model has one address and
ORs on write. It is hidden when SYNTHESIS is defined, so Yosys takes the macro
as a black box from the liberty that syn/asap7_libs.tcl reads, and the timing
scripts read the same liberty.

Pipelined scan enable
---------------------

A partition of 262,144 scan flops cannot take one scan-enable net in one
period, which the LOS fall needs. The integrator therefore puts Q flop stages
on clk (0 to 4, SE_TIMING.pipe) into the scan-enable tree, and the interface
specification gives every scan-enable rule at the flops (Pipelined scan
enable, under Timing contract). The pulses keep their cycles, so the shift and
capture logic does not change. What changes is when the sequencer drives
scan_enable, when it may launch, and what it waits for.

Edges ahead of time
~~~~~~~~~~~~~~~~~~~

The sequencer keeps its two age counters. It compares the pulse age with
H - Q instead of H, and the age of scan_enable's last change with U + Q
instead of U, since the port changes Q cycles before the flops do. With
H = Q = 4 an edge is due on the port in the very cycle of the pulse that
fixes it, so it must be registered one cycle earlier, from what is already
known then: the LOC fall and the final fall from the pending shift (shift_q
high in k - 1), and the rise after capture from the capture clock's
burst_ending, which its burst walker raises in the cycle before the last
capture pulse. The start rise cannot move ahead of the start, so the first
shift of a session waits for U + Q cycles after S + 1.

The launch forecast
~~~~~~~~~~~~~~~~~~~

The LOS fall is registered in C = L - Q - 1, which for Q of 2 or more lies in
phase 1, 2 or 3 of the tick before the launch. In that cycle the sequencer
sees from its load count that the next load shift is the last of an LOS
pattern, and commits the launch if the assembler's fill_cycles is at most
Q - 1 and the tick's setup and records are already there. It then registers
the fall and sets a committed flag, and the phase-0 decision of the launch
tick shifts only on that flag. An uncommitted launch tick is an ordinary
stall tick. With Q = 1 the commit is the phase-0 decision itself, and with
Q = 0 the sequencer works as before.

The assembler derives fill_cycles from flops only. The clusters m that the
take slot lacks are 0 when it is full and otherwise the slice's cluster count
less fill_index, since the take slot is then the one being filled. In the
LBIST phase fill_cycles is m. In the stream phase it is m when the command
FIFO holds them, and one more when the head is a pattern command. The head
gives its count less group_done (a group), 1 (a literal) or 0 (a pattern
command), and the entry behind it, which lnl_rf_fifo already keeps in flops,
gives its count the same way. Any commit needs m of at most 3, and every
entry in front of the pattern's last cluster gives at least one cluster, so a
third entry only has to exist. The sum of the head's clusters, the next
entry's clusters and max(count - 2, 0) is therefore exact wherever it
matters, and nothing reads the macro. fill_cycles saturates at LNL_FILL_LATE
(4), which no Q accepts.

At 256 chains in LBIST the assembler places one cluster a cycle and the
sequencer takes one slice a tick. In the worst case, a slice placed just in
time in L - 6 to L - 3, m is 3 at C = L - 5 for Q = 4, which still commits.
A rule that waited for a full slot in C would stall every such pattern by a
tick, 16,384 cycles over a session of 4,096 patterns.

The pipeline copy
~~~~~~~~~~~~~~~~~

The sequencer keeps its own copy of the stages, a shift register of
LNL_SE_PIPE_MAX flops fed by scan_enable and reset with the core. Stage Q of
the copy (the port itself for Q = 0) is scan enable at the flops. The gates'
return to pass-through, the sequencer's idle state and the stop follow that
stage. After a stop the sequencer drops scan_enable once the hold, counted at
the flops, allows it, and keeps the gates closed until the copy shows scan
enable low at the flops. An edge already on the port runs through the copy
like any other, so a committed launch that a stop cancels still brings its
fall to the flops at L, and the gates open one cycle later at the earliest.

Q is taken from the configuration at the end of cycle S and held until the
sequencer is idle, so the copy's depth never changes under a 1. Between
sessions the port and every stage are low.

Configuration and model
~~~~~~~~~~~~~~~~~~~~~~~

The field is SE_TIMING bits 18:16, reset 0, refused above LNL_SE_PIPE_MAX
like an out-of-range setup or hold, and locked with the rest of the
configuration. It reaches the sequencer as cfg.se_pipe. Software sets it with
LNL_SE_TIMING_PIPE from sw/include/lnl_regs.h, and
dv/tests/test_regs_header.py checks the macro against the package's field
positions. The reference model takes Q as a configuration input beside setup
and hold, the testbench's partition model holds Q stages between scan_enable
and its chains, and tester programs and golden cycle counts are made for the
Q of the integrated part.

Per-chain diagnosis unload
--------------------------

Compaction tells which outputs failed, not which chain. When failing cells
alias on one output, or the failure log shows several outputs in one shift,
a failure cannot be traced to a cell. A pattern with the diagnose bit (header
bit 17) is therefore unloaded chain by chain: G = ceil(chain_count / 16)
passes of L shifts, with output r showing chain 16g + r in pass g. The
feature needs no new port, only the chain-polarity register.

Passes and recirculation
~~~~~~~~~~~~~~~~~~~~~~~~

The decode controller copies the bit into the pattern record, and the
sequencer unloads such a record alone, like a compare pattern, so it never
waits for the next record to decide. Beside its shift count the sequencer
keeps a pass count. The count wraps at the end of every pass, and the
pattern's last shift, which ends the pattern for PATTERNS, the flush and the
final compare, is only the last shift of pass G - 1. Scan enable and the
capture clocks see one long unload, so nothing changes for a scan-enable
pipeline.

In passes 0 to G - 2 the sequencer registers scan_out XOR CHAIN_POLARITY into
scan_in at the decision of each shift, three cycles after the previous pulse,
so every chain is back at its captured state after L shifts. The polarity
bit cancels an odd number of inversions on the chain's scan path. Without it,
a chain with one inverting link would come back complemented, read wrong in
every odd pass and fill the failure log with false entries (finding 1 of the
diagnosis review in the design review). The select of scan_in comes from the
unload's own flops, so scan_out passes through one XOR and one AND-OR level
to its flop, like the compactor's capture of scan_out. The last pass shifts
zeros in, and the next pattern loads alone after it.

Bypass and logging
~~~~~~~~~~~~~~~~~~

The compactor's captured register already holds scan_out with the mask
applied. For a diagnosis shift it skips the XOR trees and takes output r from
a 16-to-1 multiplexer over chains r, 16 + r, up to 240 + r, selected by the
pass that travels with the shift. Masked chains and chains at or above the
chain count read zero, and the MISR and the response checker take the 16
bits as for any unload shift. The unload and response contexts carry the
pass and the diagnose bit, and so does the failure-log entry, which grows
from 42 to 47 bits. The failing chain is 16 x pass + output and the cell is
L - 1 - shift.

A diagnosis pattern with compare has G x L expect words. The controller
counts them as L words G times with a 4-bit pass count beside its expect
count, loaded from registered state outside the expect state, so no
multiplier and no new logic sits on the codeword paths of the pointer loop.

Configuration and model
~~~~~~~~~~~~~~~~~~~~~~~

CHAIN_POLARITY is eight configuration words at 0x060 to 0x067, reset to zero
and locked with the rest of the configuration. The integration guide tells
how to fill it from the chain stitching. The reference model and the
testbench's partition model take inverting links on each chain and a
planted defect, a flipped captured cell that must come back as exactly its
chain and cell in the failure log. The partition model checks after every
recirculating pass that each chain holds its captured values again.

Test-point control
------------------

Random patterns seldom set some nets, so the partition can hold control and
observation points, split into up to 16 groups that must not all be on at
once. The block drives one enable per group on tp_enable and switches the
groups between LBIST phases, and each stream pattern names its own set in the
header. The feature adds the port, a table of eight entries (a start pattern
and a group vector each) with the phase count P in the register file, three
header bits in the pattern record, and lnl_test_points between the sequencer
and the port.

Phase pick
~~~~~~~~~~

LBIST pattern n takes the highest entry below P whose start is at most n. We
never search the table when the pattern starts. lnl_test_points keeps the
number of the next LBIST pattern (0 at the start, the current number plus one
at each first load), and eight registered comparators mark the entries whose
start that number has reached and that lie below P. A priority pick of the
highest marked entry and its vector is registered as well, so the vector is
ready two cycles after the previous first load, and the next first load comes
at least a tick later. Entry 0 is always marked, so the rule is total.

A stream pattern takes entry h from header bits 20:18 through the record, and
h = 0 turns every group off. The header bits were reserved, so the check
nibble already covers them. A release 1.2 stream has zero there and runs with
every group off, whatever entry 0 holds for the LBIST phase (finding 30 of
the test-point review in the design review).

Change cycles
~~~~~~~~~~~~~

The sequencer raises a strobe in the decision cycle n of each pattern's first
load shift, the term that pops a stream record, extended to LBIST patterns,
and a second strobe at the decision of the last flush shift. The unit
registers the pattern's vector at the end of n, so the port changes from
n + 1, and clears it two cycles after the flush decision, from the cycle
after the last flush pulse. No stall is added, because the sequencer already
makes the decision in that cycle.

The session controller broadcasts halt in the error cycle e, one cycle
before stop. While halt or stop is high the next value is 0 and a first load
strobe is ignored, because its pulse never happens, so the port reads 0 from
e + 1 (finding 27). A core reset clears the flop like scan_enable, and the
integration guide asks that the enables be qualified by the partition's own
reset or test mode (finding 29).

Configuration and model
~~~~~~~~~~~~~~~~~~~~~~~

TP_TABLE (0x068 to 0x06F), TP_CTRL (0x070) and TP_STATUS (0x071) sit in the
register file beside the static mask and are locked the same way. The
reference model gives each pattern's entry and every change of tp_enable,
and the testbench compares the port in every cycle. The testbench's logic
cloud has control points gated by the group enables, so the partition model,
kyupy and the golden signatures all depend on the vector that each capture
sees.

Shift-power limiting
--------------------

Shift power follows the number of scan cells that change at each shift pulse.
A transition in a load, a bit that differs from its neighbour in the chain,
toggles one cell at every later shift as it moves along, so with pseudorandom
fill about half of a load's neighbouring bits toggle the whole partition at
83 MHz. Toggle-aware fill lets a load repeat a chain's previous bit wherever
the cube does not care. The encoder chooses where in the stream, and the LBIST
phase holds blocks at a programmed rate. The response's own transitions stay
as the capture left them.

Last-slice register and merge
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The assembler keeps a 256-bit last-slice register with the last bit it placed
for every chain. Every placement passes one merge, which takes the generated
bits where an 8-bit block mask is 0 and the register's bits where it is 1, and
then writes its in-range bits back at its slice position. The register is
cleared at the session start and in the reseed cycle after the last LBIST
cluster, so every stream starts from zeros whatever the LBIST phase did
(finding 34 of the toggle-aware fill review in the design review). The flush
and the diagnosis recirculation are not placed by the assembler and leave it
alone. The merge is one AND-OR per bit behind the existing cluster mux, and
the register's read is a 4:1 mux on the fill index, so the assembler still
places one cluster a cycle. At 64 chains or fewer the held cluster is the
one placed in the cycle before, which the single-cycle placement has already
written.

Holds in the stream
~~~~~~~~~~~~~~~~~~~

Bit 7 of a cell entry, spare until now, marks a hold entry. A hold group is
decoded like any group, and the command former sets its command's block mask
to all ones. A continuation into the next pattern reuses the group's entry,
hold bit included. In a failed cluster, a Block codeword at the profile's
enabled hold-block index stands for the held byte. The former compares the
row's block indices with it and sets the literal command's mask bits, and the
command FIFO entry grows by the hold flag and the 8-bit mask. Commit refuses
a profile whose enabled hold-block index equals the fail-block index,
because the pointer loop would read raw bits behind it.

The pointer loop never looks at a cell entry and compares only the fail-block
index, so decoding does not change. A hold group costs exactly what a group
costs, and the cycle predictor's rules stand. The LFSR steps for every cluster
placed, held ones included, so every other cluster's pseudorandom bits are
the same with and without holds.

LBIST hold rate
~~~~~~~~~~~~~~~

LBIST.hold sets k from 0 to 3. Block b of an LBIST cluster takes the
generated bits when cells 40 + b, 48 + b and 56 + b of the generating state,
the first k of them, are all 1, so a block refreshes with probability 2^-k.
The decision is an AND of up to three state bits per block, in parallel with
the phase shifter. At k = 0 every block refreshes and the phase is exactly
that of release 1.3. LBIST never stalls, so the in-field session's cycle
count does not depend on k, while its golden signatures do.

Configuration and model
~~~~~~~~~~~~~~~~~~~~~~~

The hold entries and the hold block sit in the profile, PROF_CELL bit 7 and
PROF_FAIL 24:16, and k in LBIST 29:28. The reference model decodes holds,
keeps the register and gives every load. Its encoder has a toggle-aware mode
with an optional budget on each pattern's count of differing neighbouring
load pairs, spent only while the cycle predictor keeps the set within the
stall target. The model also predicts the shift toggle count of every pulse,
and the testbench's partition counts it and compares.

In-field build
--------------

The AXI reader requests the stream words in INCR bursts that never cross a
4 KB boundary, with several bursts outstanding, and only while the prefetch
FIFO has room for every beat already requested. Each beat carries a bad flag
(SLVERR, DECERR or a misplaced RLAST) through the FIFO. The window takes a
word only at delivery points, every P cycles from a start delay after the
session start, so memory latency never enters the schedule. An empty FIFO at
a needed delivery point is an underrun, and a bad word raises a bus error only
where it is needed. Both leave the reader from a register, like the decode
error, so their error cycle is the cycle after detection, and no delivery
point after the detection is needed. The read ID carries a session tag, so
beats of an earlier session that return late are dropped. Done never waits
for the bus: a separate draining status refuses a new start until the beats
owed have returned or the drain limit has passed, and the stream registers
refuse writes while a session runs or the reader drains. Beats still owed at
the drain limit are counted against their tag, and a start that would reuse
that tag is refused until they have come back, so a late beat is never taken
as a word of a later session.

A burst is at most 16 beats, half the prefetch FIFO, so the reader can ask
for the next burst while the previous one is still being delivered. With a
burst of 32 the FIFO would be one burst deep and bus latency would show as
underruns at short delivery periods. Every AXI and APB output is a flop,
except the read attributes (arsize, arburst, arcache and arprot), which are
constants. The reader takes the session end from the registered stop, so it never loads a
request after the end, and a request raised in the cycle after the end is
held until ARREADY and drained like any other.

A start from the safety manager or from CTRL.start restarts the tick phase
counter, so the session length does not depend on when it was started. The
safety manager reads busy, done, pass, fail, the error code and the 64-bit
session cycle count straight from the core, and the interrupt has five
sources with enables and write-one-to-clear status.

Physical build
--------------

The full-size tester build is about 104,000 cells after synthesis
(``make synth``), and a flat layout of that size does not fit the 24 GB
machines we lay out on. Two layout attempts of the loop block at
full size did not route there either. We therefore lay out the design unit
by unit, as the requirements allow for a block past 40,000 cells, and
synthesize and time the full-size design of each build flat with
``make synth`` and ``make synth-infield``. Their netlists also
run the gate-level tests. There is no layout of a whole build.

``make pnr`` lays out every run of the tester build and ``make pnr-infield``
every run of the in-field build, with the stock OpenROAD flow. These rules
hold for the runs:

* Every module of a build is in exactly one run. A run holds one unit, or a
  unit with the small modules it instantiates, so no run needs a wrapper.
  Units with interface ports are read with slang's top-level interface ports,
  which become flat ports named after the port and the signal (cfg.addr).
* lnl_core and the two tops are wiring only and get no run.
* No run is above 40,000 cells, counted after clock-tree and hold repair, not
  only after synthesis.
* A run passes with every net routed, no router DRC or antenna violation,
  and no negative setup or hold slack at the slow and fast corners (WC and
  BC).
* One config (syn/pnr/config.mk) and one SDC template (syn/pnr/unit.sdc) serve
  every run. What differs between runs (module, parameters, floorplan,
  macros, port budgets and the paths through a unit) sits in one run table,
  syn/pnr/runs.mk.
* At most two runs go side by side, each with four threads and a peak of
  about 10 GB or less, so that two fit a 24 GB machine. A run shared by both
  builds is made once while its inputs are unchanged.

.. list-table::
   :header-rows: 1

   * - Run
     - Also holds
     - Build
   * - lnl_decode_loop_tester, lnl_decode_loop_infield
     - lnl_decode_loop, lnl_bit_window, lnl_huffman_decoder,
       lnl_decode_controller
     - One each, at CODE_BITS = 7
   * - lnl_tester_ingress
     - lnl_rf_storage and one register-file macro
     - Tester
   * - lnl_jtag_tap
     - lnl_tap_bridge, two lnl_sync_bit, lnl_reset_sync on tck
     - Tester
   * - lnl_axi_reader
     - Its prefetch FIFO and burst tracker (lnl_fifo, lnl_storage)
     - In-field
   * - lnl_apb_slave
     -
     - In-field
   * - lnl_regfile, lnl_session_controller
     -
     - One each (INFIELD = 1 in the in-field build)
   * - lnl_decode_queues
     - lnl_rf_fifo, lnl_rf_storage and two register-file macros, the record
       and expect FIFOs
     - Both
   * - lnl_slice_assembler
     - lnl_prpg
     - Both
   * - lnl_capture_clock
     - Four lnl_clock_gate
     - Both
   * - lnl_fail_log
     - Its FIFO
     - Both
   * - lnl_profile_tables, lnl_scan_sequencer, lnl_command_former,
       lnl_xmask_compactor, lnl_misr, lnl_response_checker, lnl_reset_sync
     -
     - Both

The loop block is about 50,000 cells at full size, so
its runs cut the decoder's longest code to 7 bits through CODE_BITS. At 12 it
was about 36,000 cells after repair, and its detailed route needed more memory
and time than these machines give. At 7 it is about 24,000 cells, and a code of
32 codewords, which needs 5 bits, still gives the row decoder every row shape. A reduced block takes only profiles whose codes
fit, so it serves the layout and its own unit test, never the product. The
full-size loop is timed with the rest of its build by ``make synth`` and
``make synth-infield``. The sign-off table of ``make pnr`` and
``make pnr-infield`` gives the cells after repair, the slack, the run time and
the peak memory of every run.

Verification
------------

The reference model in dv/model is Python with NumPy. It holds the encoder,
decoder, compactor, MISR and the cycle predictor, written from the interface
specification without reading the RTL. Unit testbenches in dv/unit check the
hardest units against models written from the same document. The top-level
testbench in dv/top drives the tester build through its ports with a tester
model, a partition model and a JTAG driver, and dv/top_infield drives the
in-field build with an AXI memory model, an APB driver and a safety-manager
driver.
