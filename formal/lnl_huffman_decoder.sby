# The decoder holds no state, so a check of one step is a complete proof.
# rows4: codeword lengths 1 to 4 with the decoder built for 4-bit codes,
# every row shape. The 6-bit tasks build the decoder for 6-bit codes and take
# one row shape each: Cell and Length (cell_length6), Length alone
# (length6), raw reads and idle (raw6), Block rows with 1 or 2 codewords left
# (block6_1, block6_2), and a fail-cluster codeword with one Block codeword
# left (fail_cluster6_1).
# Block rows with 3 codewords left and fail-cluster rows with 2 take over 5
# minutes as one check, so we split them by slot (SPLIT_SLOT in the harness):
# the task of slot k takes slots 0 to k-1 as proved and checks slot k, and
# the row task takes every slot as proved and keeps the checker's row
# assertions. The first mismatching slot of any row fails its own task, so
# the tasks of a shape together are the whole check. Slot 2 is split once
# more by which of the slots before it carry a raw block (SPLIT_RAW). Slot 0
# of a fail-cluster row never does, so that shape needs raw0 and raw2 only.
# Block rows with 4 or more codewords left and fail-cluster rows with 3 or
# more are proved by rows4 only.
# cover6: every slot taken, and a fail-block codeword with its raw block at
# every slot, at 6 bits. The view is the full 64 bits in every task. The bit
# account is in lnl_stream_account.sby.
[tasks]
rows4
cell_length6
length6
raw6
block6_1
block6_2
fail_cluster6_1
block6_3_slot0 slot
block6_3_slot1 slot
block6_3_slot2_raw0 slot
block6_3_slot2_raw1 slot
block6_3_slot2_raw2 slot
block6_3_slot2_raw3 slot
block6_3_slot3 slot
block6_3_slot4 slot
block6_3_row
fail_cluster6_2_slot0 slot
fail_cluster6_2_slot1 slot
fail_cluster6_2_slot2_raw0 slot
fail_cluster6_2_slot2_raw2 slot
fail_cluster6_2_slot3 slot
fail_cluster6_2_slot4 slot
fail_cluster6_2_row
cover6

[options]
~cover6: mode bmc
cover6: mode cover
depth 1

[engines]
smtbmc bitwuzla

[script]
rows4: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=4
cell_length6: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=1
length6: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=3
raw6: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=5
block6_1: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=4 -G LEFT_MIN=1 -G LEFT_MAX=1
block6_2: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=4 -G LEFT_MIN=2 -G LEFT_MAX=2
fail_cluster6_1: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=2 -G LEFT_MIN=1 -G LEFT_MAX=1
block6_3_slot0: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=4 -G LEFT_MIN=3 -G LEFT_MAX=3 -G SPLIT_SLOT=0
block6_3_slot1: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=4 -G LEFT_MIN=3 -G LEFT_MAX=3 -G SPLIT_SLOT=1
block6_3_slot2_raw0: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=4 -G LEFT_MIN=3 -G LEFT_MAX=3 -G SPLIT_SLOT=2 -G SPLIT_RAW=0
block6_3_slot2_raw1: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=4 -G LEFT_MIN=3 -G LEFT_MAX=3 -G SPLIT_SLOT=2 -G SPLIT_RAW=1
block6_3_slot2_raw2: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=4 -G LEFT_MIN=3 -G LEFT_MAX=3 -G SPLIT_SLOT=2 -G SPLIT_RAW=2
block6_3_slot2_raw3: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=4 -G LEFT_MIN=3 -G LEFT_MAX=3 -G SPLIT_SLOT=2 -G SPLIT_RAW=3
block6_3_slot3: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=4 -G LEFT_MIN=3 -G LEFT_MAX=3 -G SPLIT_SLOT=3
block6_3_slot4: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=4 -G LEFT_MIN=3 -G LEFT_MAX=3 -G SPLIT_SLOT=4
block6_3_row: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=4 -G LEFT_MIN=3 -G LEFT_MAX=3 -G SPLIT_SLOT=5
fail_cluster6_2_slot0: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=2 -G LEFT_MIN=2 -G LEFT_MAX=2 -G SPLIT_SLOT=0
fail_cluster6_2_slot1: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=2 -G LEFT_MIN=2 -G LEFT_MAX=2 -G SPLIT_SLOT=1
fail_cluster6_2_slot2_raw0: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=2 -G LEFT_MIN=2 -G LEFT_MAX=2 -G SPLIT_SLOT=2 -G SPLIT_RAW=0
fail_cluster6_2_slot2_raw2: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=2 -G LEFT_MIN=2 -G LEFT_MAX=2 -G SPLIT_SLOT=2 -G SPLIT_RAW=2
fail_cluster6_2_slot3: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=2 -G LEFT_MIN=2 -G LEFT_MAX=2 -G SPLIT_SLOT=3
fail_cluster6_2_slot4: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=2 -G LEFT_MIN=2 -G LEFT_MAX=2 -G SPLIT_SLOT=4
fail_cluster6_2_row: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=2 -G LEFT_MIN=2 -G LEFT_MAX=2 -G SPLIT_SLOT=5
cover6: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6
prep -top lnl_huffman_decoder_formal
delete c:*a_account*
slot: delete c:*u_formal_chk.a_*
flatten
setundef -anyseq

[files]
rtl/lnl_pkg.sv
rtl/lnl_window_if.sv
rtl/lnl_dec_if.sv
rtl/lnl_profile_if.sv
rtl/lnl_huffman_decoder.sv
rtl/chk/lnl_huffman_decoder_formal_chk.sv
formal/lnl_decode_tables_formal.sv
formal/lnl_huffman_decoder_formal.sv
