# Entry account of the decode controller without a bound: every group,
# literal, pattern, record and expect entry pushed toward the queues against
# the codewords and raw fields the decoder took (lnl_decode_account_formal_chk),
# with the hold flag and block mask of each command from free hold entries and
# a free hold block, and each pattern's expect words against L, or G x L for a
# diagnosis pattern.
# Codewords are 1 to 4 bits long and patterns at most two slices long. The
# harness leaves out the queues and the slice assembler and pops freely, which
# covers every taker. The prove task is a k-induction of depth 3 with the
# harness's strengthening invariants, and the cover task shows that every
# kind of entry is reached.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define lnl_pkg.sv lnl_session_if.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_decode_controller.sv lnl_command_former.sv lnl_decode_tables_formal.sv lnl_decode_front_formal.sv lnl_decode_account_formal_chk.sv lnl_decode_account_formal.sv --top lnl_decode_account_formal
prep -top lnl_decode_account_formal
select -assert-count 17 c:*a_account_*
flatten
setundef -anyseq

[files]
rtl/lnl_pkg.sv
rtl/lnl_session_if.sv
rtl/lnl_window_if.sv
rtl/lnl_dec_if.sv
rtl/lnl_profile_if.sv
rtl/lnl_huffman_decoder.sv
rtl/lnl_decode_controller.sv
rtl/lnl_command_former.sv
rtl/chk/lnl_decode_account_formal_chk.sv
formal/lnl_decode_tables_formal.sv
formal/lnl_decode_front_formal.sv
formal/lnl_decode_account_formal.sv
