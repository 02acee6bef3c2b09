# m128, second half: the invalid-row flag without its ST_STEP term. The
# controller only asks for a step in ST_STEP, and m128.sby proves that the
# decoder reports an invalid row only for a step request that goes, so the
# wrapper gives the controller only such rows. The registers of the two sides
# are matched and SAT proves each cone between them equal. The request and
# the gated flag stay unmatched, so that the state reaches the flag's cone,
# and the wrapper registers the request before its ports for the same reason.

[gold]
read_slang --no-synthesis-define gold/rtl/lnl_pkg.sv gold/rtl/lnl_dec_if.sv gold/rtl/lnl_profile_if.sv gold/rtl/lnl_session_if.sv gold/rtl/lnl_decode_controller.sv eqy/lnl_decode_controller_legal.sv --top lnl_decode_controller_legal --allow-toplevel-iface-ports
prep -top lnl_decode_controller_legal

[gate]
read_slang --no-synthesis-define gate/rtl/lnl_pkg.sv gate/rtl/lnl_dec_if.sv gate/rtl/lnl_profile_if.sv gate/rtl/lnl_session_if.sv gate/rtl/lnl_decode_controller.sv eqy/lnl_decode_controller_legal.sv --top lnl_decode_controller_legal --allow-toplevel-iface-ports
prep -top lnl_decode_controller_legal

[match *]
gold-nomatch dec.op
gold-nomatch dec.go
gold-nomatch dec_legal.op
gold-nomatch dec_legal.go
gold-nomatch dec_legal.invalid
gold-nomatch dec_legal.raw
gold-nomatch dec_legal.raw_block
gold-nomatch dec_legal.index
gold-nomatch u_controller.static_mask
gold-nomatch u_controller.rec_data
gold-nomatch u_controller.stage
gold-nomatch u_controller.expect_data

# Copies of ports are left unmatched, and each wide register is proved as one
# partition, because its bit slices would each carry the whole mux in front
# of it
[partition lnl_decode_controller_legal]
merge stage stage
merge u_controller.run_placed u_controller.run_placed
merge u_controller.run_left u_controller.run_left
merge u_controller.run_clusters u_controller.run_clusters
merge u_controller.header u_controller.header
merge expect_data expect_data
merge u_controller.geometry u_controller.geometry
merge u_controller.run_pos u_controller.run_pos
merge u_controller.run_overrun u_controller.run_overrun
merge u_controller.run_done u_controller.run_done

[strategy sat]
use sat
depth 1
