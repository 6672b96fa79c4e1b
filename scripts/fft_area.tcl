# Standard-cell count of the FFT alone at 32,768 points, SRAM macros as black boxes
yosys -import

set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set cells $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
foreach lib [glob $pdk/sg13g2_sram/lib/*_typ_1p20V_25C.lib] {
  yosys read_liberty -lib $lib
}

# Map as Yosys does by default, or with the flow's adders and ABC script
set mapping [expr { [info exists ::env(FFT_AREA_MAP)] ? $::env(FFT_AREA_MAP) : "generic" }]
if { $mapping ni {generic flow} } {
  error "fft_area: FFT_AREA_MAP is $mapping, not generic or flow"
}
puts "fft_area: $mapping mapping"

# Read only the FFT's own files, because the rest of the engine needs the chip packages
set fft {chp_acq_fft_pkg chp_acq_fft_multiply chp_acq_fft_twiddle chp_acq_fft_rotate chp_acq_fft_stage chp_acq_fft}
set sources {}
foreach name $fft {
  lappend sources rtl/acq/$name.sv
}
yosys read_slang -f rtl/common/common.f {*}$sources --top chp_acq_fft -G Log2Points=15

# Synthesize flat, then map to the IHP SG13G2 cells
if { $mapping eq "generic" } {
  yosys synth -top chp_acq_fft -flatten
  yosys dfflibmap -liberty $cells
  yosys abc -liberty $cells
} else {
  set flow $::env(FLOW_HOME)
  yosys setattr -unset init
  yosys bmuxmap
  yosys synth -top chp_acq_fft -flatten -noabc -extra-map $flow/platforms/common/lcu_kogge_stone.v
  yosys dfflibmap -liberty $cells
  yosys opt

  # Give ABC the flow's driver, load and clock period
  set channel [open syn/constraint.sdc r]
  if { ![regexp {set clk_period ([0-9.]+)} [read $channel] -> period] } {
    error "fft_area: no clock period in syn/constraint.sdc"
  }
  close $channel
  set constraints build/fft_area/abc.constr
  set channel [open $constraints w]
  puts $channel "set_driving_cell sg13g2_buf_4"
  puts $channel "set_load 6.0"
  close $channel
  yosys abc -script $flow/scripts/abc_speed.script -liberty $cells -constr $constraints \
    -D [expr { round($period * 1000) }]
}
yosys opt_clean
yosys tee -o build/fft_area/cells_$mapping.txt stat -liberty $cells
