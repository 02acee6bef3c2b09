# m12: step's default arm in advance_group. The function returns zero for
# every slice size but 2, 3 and 4, which have arms of their own, so the
# default step is never read. The registers of the two sides are matched and
# SAT proves each cone between them equal.

[gold]
read_slang --no-synthesis-define gold/rtl/lnl_pkg.sv gold/rtl/lnl_dec_if.sv gold/rtl/lnl_profile_if.sv gold/rtl/lnl_session_if.sv gold/rtl/lnl_decode_controller.sv --top lnl_decode_controller --allow-toplevel-iface-ports
prep -top lnl_decode_controller

[gate]
read_slang --no-synthesis-define gate/rtl/lnl_pkg.sv gate/rtl/lnl_dec_if.sv gate/rtl/lnl_profile_if.sv gate/rtl/lnl_session_if.sv gate/rtl/lnl_decode_controller.sv --top lnl_decode_controller --allow-toplevel-iface-ports
prep -top lnl_decode_controller

[strategy sat]
use sat
depth 1
