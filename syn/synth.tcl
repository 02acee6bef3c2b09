# Flat synthesis onto the ASAP7 slow-corner cells, of the tester build unless
# a caller sets top, file_list and out first
yosys -import

if { ![info exists top] } {
  set top lnl_top_tester
}
if { ![info exists file_list] } {
  set file_list rtl/lnl_tester.f
}
if { ![info exists out] } {
  set out build/synth
}
file mkdir $out
source syn/asap7_libs.tcl

# Cells as black boxes, then the design
read_liberty -overwrite -setattr liberty_cell -lib {*}$libs
read_slang -D SYNTHESIS --ignore-assertions -f $file_list --top $top
hierarchy -check -top $top

# Generic synthesis, with Kogge-Stone carry for the adders
synth -flatten -noabc -top $top \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
chformal -remove
yosys rename -wire
opt -purge

# The clock gates are library cells here, so no latch may be left
select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$_DLATCH_*} {t:$_DLATCH?_*} \
  {t:$_DLATCHSR_*} %u %u %u %u %u
# One integrated clock-gate cell for each capture domain
select -assert-count 4 t:ICGx1_ASAP7_75t_R

# Flops, then timing-driven mapping of the logic at 3000 ps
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
tee -q -o $out/cells.txt stat {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
