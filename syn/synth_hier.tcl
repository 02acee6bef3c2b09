# Synthesis with every unit kept as its own module, for per-unit area and slack
yosys -import

if { ![info exists top] } {
  set top lnl_top_tester
}
if { ![info exists file_list] } {
  set file_list rtl/lnl_tester.f
}
if { ![info exists out] } {
  set out build/synth_hier
}
file mkdir $out

source syn/asap7_libs.tcl

# Cells as black boxes, then the design as the stock flow reads it
read_liberty -overwrite -setattr liberty_cell -lib {*}$libs
read_slang -D SYNTHESIS --ignore-assertions --keep-hierarchy -f $file_list --top $top
hierarchy -check -top $top

# Give each module its plain name back where only one instance uses it
set modules [tee -q -s result.string select -list-mod =*]
set names {}
foreach module $modules {
  set base [lindex [split $module "\$"] 0]
  if { $base ne $module && [llength [lsearch -all -glob $modules "$base\$*"]] == 1 } {
    yosys rename $module $base
    chtype -map $module $base
    lappend names $base
  } else {
    lappend names $module
  }
}

# Wrappers, and the register file's configuration registers, are flattened into
# the unit that holds them, and every other module stays
setattr -mod -set keep_hierarchy 1 =*
foreach wrapper {lnl_storage lnl_fifo lnl_rf_storage lnl_rf_fifo lnl_sync_bit lnl_reset_sync
  lnl_clock_gate lnl_regfile_config} {
  if { [lsearch -exact $names $wrapper] >= 0 } {
    setattr -mod -unset keep_hierarchy =$wrapper
  }
  if { [lsearch -glob $names "$wrapper\$*"] >= 0 } {
    setattr -mod -unset keep_hierarchy =$wrapper\$*
  }
}
flatten
opt_clean

# Generic synthesis, with Kogge-Stone carry for the adders
synth -noabc -top $top -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
chformal -remove
yosys rename -wire
opt -purge

# Latches, flops, then timing-driven mapping of each module at 3000 ps
techmap -map $platform/yoSys/cells_latch_R.v
dfflibmap {*}$lib_args {*}$dont_use
opt
setundef -zero

set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
abc -script $::env(FLOW_HOME)/scripts/abc_speed.script {*}$lib_args {*}$dont_use \
  -constr $out/abc.constr -D 3000

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y

tee -o $out/check.txt check -assert -mapped
tee -q -o $out/cells.txt stat -top $top {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
