# m149: the zero that the configuration read mux starts from. Every arm of
# the area case, and every arm of the cases within it, sets the value, so the
# zero in front of the case is never read. The registers of the two sides are
# matched and SAT proves the unit's cones as one partition, because the
# configuration words would otherwise split into some two thousand bit
# partitions of a few gates each.

[gold]
read_slang --no-synthesis-define gold/rtl/lnl_pkg.sv gold/rtl/lnl_regfile_pkg.sv gold/rtl/lnl_regfile_config.sv --top lnl_regfile_config
prep -top lnl_regfile_config

[gate]
read_slang --no-synthesis-define gate/rtl/lnl_pkg.sv gate/rtl/lnl_regfile_pkg.sv gate/rtl/lnl_regfile_config.sv --top lnl_regfile_config
prep -top lnl_regfile_config

[partition *]
merge *

[strategy sat]
use sat
depth 1
