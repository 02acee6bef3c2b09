Lunel-LBIST architecture
========================

Lunel-LBIST drives one scan partition of up to 256 chains of up to 1,024
cells. It takes a compressed stream from 16 tester channels, decodes it into
256-bit slices, shifts each slice in while the previous response shifts out,
pulses the capture clocks, and compacts every unloaded slice to 16 bits. The
same datapath runs pseudorandom LBIST patterns from its LFSR before the stream
patterns. Every decision depends only on the stream, the configuration and
fixed queue depths, so the reference model can predict every cycle.

There is one clock, clk, at 333 MHz. A two-bit phase counter splits it into
ticks of four cycles. Tester channels, shift and scan-out move on ticks, while
capture pulses are single clk pulses passed by clock gates. The TAP runs on
tck, the only other clock.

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
            | (2 banks)|    swap    | cmd FIFO 64,    |  |
            +----------+            | records 3,      |  |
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
     - lnl_tester_ingress, lnl_bit_window
     - Wait for the sync word, bank stream words in a 128-word FIFO, keep a
       128-bit window and show its next 64 bits
   * - Huffman decoder
     - lnl_huffman_decoder
     - Decode one canonical codeword or read one raw field per cycle
   * - Profile tables
     - lnl_profile_tables
     - Hold the active and shadow profiles, derive decode tables on commit,
       swap at a header or on request
   * - Pseudorandom generator
     - lnl_prpg
     - 64-bit LFSR and 64-output phase shifter with the selected cell as
       extra input
   * - Decode controller
     - lnl_decode_controller
     - Read headers, masks and expect words, sequence Cell, Length and Block
       codewords, emit commands and pattern records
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
   * - Compactor
     - lnl_xmask_compactor
     - Mask chains and XOR 256 chains into 16 outputs
   * - Signature and session
     - lnl_misr, lnl_session_controller, lnl_response_checker, lnl_fail_log
     - Session phases, MISR, golden compares, expect-word compares
   * - Access
     - lnl_jtag_tap, lnl_regfile
     - TAP with a register-access data register, register file

lnl_core holds every unit that a later in-field build will share.
lnl_top_tester adds the reset synchronizer, the TAP and the tester ingress, and
has the flat ports of the interface specification.

How a pattern flows
-------------------

Take a stream pattern at 256 chains by 1,024 cells. The decode controller
reads its 32-bit header, pushes a pattern command with the geometry and puts
a record (capture code, mask, flags, geometry) into the record queue. It then
decodes Cell codewords. A normal cell is followed by a Length codeword, and
the pair becomes one group command such as "512 clusters with tap 17
inverted". A failed cluster is followed by eight Block codewords, which the
controller assembles into a 64-bit literal. So a group costs the decoder two
cycles and a failed cluster nine.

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

The critical loop is the window read pointer, the 64-bit view, the sixteen
limit compares with the two fail-codeword equalities, the length select and
the pointer add. The index add and the table lookups sit after it, and the
decode mode register depends only on the fail equalities and the current mode.
A fail-block codeword and its 8 raw bits are taken in the same cycle, so a
failed cluster always costs nine decoder cycles.

The compactor registers scan_out with the mask applied and XORs 48 chains per
output in the next cycle, about six levels of XOR.

Storage
-------

Every FIFO is lnl_fifo on an lnl_storage flop array. No array exceeds 4,096
bits: the command FIFO keeps its 64 literal words in a separate 64 by 64
array beside it, and the stream FIFO is 128 by 16.

Verification
------------

The reference model in dv/model is Python with NumPy. It holds the encoder,
decoder, compactor, MISR and the cycle predictor, written from the interface
specification without reading the RTL. Unit testbenches in dv/unit check the
hardest units against models written from the same document, and the top-level
testbench in dv/top drives the tester build through its ports with a tester
model, a partition model and a JTAG driver.
