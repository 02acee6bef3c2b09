# In-field build with every unit kept as its own module
set top lnl_top_infield
set file_list rtl/lnl_infield.f
set out build/synth_hier_infield
source syn/synth_hier.tcl
