# m16, second half: group_done also stepped by pattern and literal commands.
# m16.sby proves that the command head holds until it is popped or the session
# starts and that a pattern or literal command there carries a zero count, so
# the wrapper gives the assembler only such commands. A group command pops on
# its last cluster, which clears group_done, so group_done is zero whenever
# another command reaches the head, and a zero count then leaves it there on
# both sides. Both sides start from the state that reset leaves. group_done,
# the wrapper's held kind and the decisions that read them stay unmatched, so
# that PDR finds that invariant, and every other register is matched.

[gold]
read_slang --no-synthesis-define gold/rtl/lnl_pkg.sv gold/rtl/lnl_session_if.sv gold/rtl/lnl_cmd_if.sv gold/rtl/lnl_slice_if.sv gold/rtl/lnl_prpg.sv gold/rtl/lnl_slice_assembler.sv eqy/lnl_slice_assembler_legal.sv --top lnl_slice_assembler_legal --allow-toplevel-iface-ports
prep -top lnl_slice_assembler_legal
sim -clock clk -reset rst -rstlen 2 -n 2 -w

[gate]
read_slang --no-synthesis-define gate/rtl/lnl_pkg.sv gate/rtl/lnl_session_if.sv gate/rtl/lnl_cmd_if.sv gate/rtl/lnl_slice_if.sv gate/rtl/lnl_prpg.sv gate/rtl/lnl_slice_assembler.sv eqy/lnl_slice_assembler_legal.sv --top lnl_slice_assembler_legal --allow-toplevel-iface-ports
prep -top lnl_slice_assembler_legal
sim -clock clk -reset rst -rstlen 2 -n 2 -w

[match *]
gold-nomatch holding
gold-nomatch held_kind
gold-nomatch cmd.*
gold-nomatch u_slice_assembler.cfg
gold-nomatch u_slice_assembler.prpg_seed
gold-nomatch u_slice_assembler.prpg_cluster
gold-nomatch u_slice_assembler.u_prpg.seed
gold-nomatch u_slice_assembler.u_prpg.cluster
gold-nomatch u_slice_assembler.u_prpg.next_state
gold-nomatch u_slice_assembler.group_done
gold-nomatch u_slice_assembler.group_last
gold-nomatch u_slice_assembler.is_group
gold-nomatch u_slice_assembler.stream_work

# The PRPG state and cell select are each proved as one partition, because
# their bit slices would each carry the whole mux in front of them
[partition lnl_slice_assembler_legal]
merge u_slice_assembler.prpg_state u_slice_assembler.prpg_state
merge u_slice_assembler.prpg_cell u_slice_assembler.prpg_cell

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
xprop off
