# Bit window and Huffman decoder synthesized alone onto the ASAP7 slow-corner
# cells, with registered inputs and outputs around them
yosys -import

# LNL_BUILD_DIR moves the output, as it does for the simulations
if { [info exists ::env(LNL_BUILD_DIR)] } {
  set out $::env(LNL_BUILD_DIR)/synth_decoder
} else {
  set out build/synth_decoder
}
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]

set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}
set dont_use {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $cell
}

set sources {
  rtl/lnl_pkg.sv
  rtl/lnl_session_if.sv
  rtl/lnl_word_if.sv
  rtl/lnl_window_if.sv
  rtl/lnl_dec_if.sv
  rtl/lnl_profile_if.sv
  rtl/lnl_bit_window.sv
  rtl/lnl_huffman_decoder.sv
  syn/lnl_decoder_syn_top.sv
}
set top lnl_decoder_syn_top

read_liberty -overwrite -setattr liberty_cell -lib {*}$libs
read_slang -D SYNTHESIS --ignore-assertions {*}$sources --top $top
hierarchy -check -top $top

synth -flatten -noabc -top $top \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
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
