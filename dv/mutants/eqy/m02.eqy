# m02, second half: sync_hit without its !running term. m02.sby proves that
# the session controller never broadcasts armed and running together, so the
# wrapper gives the ingress only such a broadcast. The register-file macro
# model is a black box on both sides, because its file is the same in both,
# and eqy proves its inputs equal, with the wires into it kept so that none
# is tied away to a constant. The registers of the two sides are matched
# and SAT proves each cone between them equal. The session view and the other
# copies of ports are left unmatched, and each macro input is proved as one
# partition.

[gold]
read_slang --no-synthesis-define --keep-hierarchy gold/rtl/lnl_pkg.sv gold/rtl/lnl_word_if.sv gold/rtl/lnl_session_if.sv gold/rtl/fakeregfile_64x64.sv gold/rtl/lnl_rf_storage.sv gold/rtl/lnl_tester_ingress.sv eqy/lnl_tester_ingress_legal.sv --top lnl_tester_ingress_legal --allow-toplevel-iface-ports
hierarchy -top lnl_tester_ingress_legal
blackbox fakeregfile_64x64$*
flatten
setattr -set keep 1 t:fakeregfile_64x64$* %ci1 w:* %i
prep -top lnl_tester_ingress_legal

[gate]
read_slang --no-synthesis-define --keep-hierarchy gate/rtl/lnl_pkg.sv gate/rtl/lnl_word_if.sv gate/rtl/lnl_session_if.sv gate/rtl/fakeregfile_64x64.sv gate/rtl/lnl_rf_storage.sv gate/rtl/lnl_tester_ingress.sv eqy/lnl_tester_ingress_legal.sv --top lnl_tester_ingress_legal --allow-toplevel-iface-ports
hierarchy -top lnl_tester_ingress_legal
blackbox fakeregfile_64x64$*
flatten
setattr -set keep 1 t:fakeregfile_64x64$* %ci1 w:* %i
prep -top lnl_tester_ingress_legal

[match *]
gold-nomatch session.*
gold-nomatch u_tester_ingress.session.*
gold-nomatch u_tester_ingress.chan_in
gold-nomatch u_tester_ingress.words.*
gold-nomatch u_tester_ingress.window_rows
gold-nomatch u_tester_ingress.store_mask

[partition lnl_tester_ingress_legal]
merge u_tester_ingress.u_storage.write_mask u_tester_ingress.u_storage.write_mask
merge u_tester_ingress.u_storage.write_data u_tester_ingress.u_storage.write_data
merge u_tester_ingress.u_storage.read_data u_tester_ingress.u_storage.read_data
merge u_tester_ingress.u_storage.write_addr u_tester_ingress.u_storage.write_addr
merge u_tester_ingress.u_storage.read_addr u_tester_ingress.u_storage.read_addr

[strategy sat]
use sat
depth 1
