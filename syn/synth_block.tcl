# Pointer loop block of the tester build synthesized alone onto the ASAP7
# slow-corner cells, flat inside, as the layout run reads it
yosys -import

if { ![info exists top] } {
  set top lnl_decode_loop_tester
}
if { ![info exists out] } {
  set out build/synth_block
}
file mkdir $out

source syn/asap7_libs.tcl

set sources [list \
  rtl/lnl_pkg.sv \
  rtl/lnl_session_if.sv \
  rtl/lnl_word_if.sv \
  rtl/lnl_window_if.sv \
  rtl/lnl_dec_if.sv \
  rtl/lnl_profile_if.sv \
  rtl/lnl_bit_window.sv \
  rtl/lnl_huffman_decoder.sv \
  rtl/lnl_decode_controller.sv \
  rtl/lnl_decode_loop.sv \
  rtl/$top.sv]

read_liberty -overwrite -setattr liberty_cell -lib {*}$libs
read_slang -D SYNTHESIS --ignore-assertions {*}$sources --top $top
hierarchy -check -top $top

synth -flatten -noabc -top $top \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
chformal -remove
yosys rename -wire
opt -purge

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
