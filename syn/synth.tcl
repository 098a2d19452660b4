# Hierarchical synthesis of one build on ASAP7

yosys -import

set build $::env(BUILD)
set out_dir $::env(SYNTH_OUT)
set clock_period $::env(CLOCK_PERIOD)
set unit_module ""
if {[info exists ::env(UNIT_MODULE)]} {
  set unit_module $::env(UNIT_MODULE)
}
source [file dirname [info script]]/asap7.tcl

# list the libraries for the report
set lists [open $out_dir/libs.txt w]
puts $lists [join [concat $std_libs $macro_libs] "\n"]
close $lists
set lists [open $out_dir/macros.txt w]
puts $lists [join $macros "\n"]
close $lists

# read cells and macros as black boxes
foreach lib [concat $std_libs $macro_libs] {
  read_liberty -overwrite -setattr liberty_cell -lib $lib
}

# read the build with the macro tiling selected
set blackboxes {}
foreach macro $macros {
  lappend blackboxes --blackboxed-module $macro
}
read_slang -D SYNTHESIS -D CIE_RAM_MACROS --keep-hierarchy --ignore-assertions --compat=vcs --top cie_top \
  -f rtl/cie_$build.f -f syn/macros.f {*}$blackboxes
setattr -unset init
hierarchy -check -top cie_top

# Take one unit as elaborated inside cie_top, so it keeps the top's parameters,
# and name it after its module.
set top cie_top
if {$unit_module ne ""} {
  set top [lindex [split $unit_module "\$"] 0]
  hierarchy -top $unit_module
  yosys rename $unit_module $top
}

# Keep every unit below the top, the DRBG of the randomness unit and the
# metadata cache inside the metadata engine as their own modules, so area is
# reported per unit. The AES stages are kept as well, so ABC maps them one at a
# time. Everything else below a unit is flattened.
set kept 0
foreach module [split [string trim [tee -q -s result.string select -list-mod *]] "\n"] {
  set module [string trim $module]
  if {[regexp {^cie_\w+\$cie_top\.u_\w+$} $module] ||
      [regexp {^cie_rng_drbg\$cie_top\.u_rng\.u_\w+$} $module] ||
      [regexp {^cie_mdc\$cie_top\.u_mde\.u_mdc$} $module] ||
      [regexp {^cie_aes_stage\$cie_top\.u_aes_pipeline\.gen_stage\[\d+\]\.u_\w+$} $module]} {
    # brackets are wildcards in a selection, so match them with ?
    setattr -mod -set keep_hierarchy 1 [string map {[ ? ] ?} $module]
    incr kept
  }
}
if {$unit_module eq "" && $kept < 10} {
  error "synth $build: only $kept unit modules found"
}
log "synth $build: keeping $kept unit modules"

synth -flatten -noabc -top $top -run :fine \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v

# refuse any array that would stay in flops above the macro threshold
set memory_max_bits 4096
set oversized 0
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if {$path eq ""} {
    continue
  }
  set index [string first "/" $path]
  set module [string range $path 0 [expr {$index - 1}]]
  set instance [string range $path [expr {$index + 1}] end]
  set bits [expr {[rtlil::get_param -uint $module $instance WIDTH] *
    [rtlil::get_param -uint $module $instance SIZE]}]
  log "synth $build: memory $path holds $bits bits"
  if {$bits > $memory_max_bits} {
    incr oversized
  }
}
if {$oversized > 0} {
  error "synth $build: $oversized memories exceed $memory_max_bits bits without a macro"
}

synth -noabc -top $top -run fine: \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
chformal -remove
delete t:\$print

# name flops after the registers they hold
yosys rename -wire
opt -purge

# Map latches and flops. Full adders are left to ABC, because extract_fa
# takes about a minute per AES stage on the XOR trees and the design has few adders.
techmap
opt -fast -purge
techmap -map $platform_dir/yoSys/cells_latch_R.v

set dont_use {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $cell
}
dfflibmap -liberty $dff_lib {*}$dont_use
opt
setundef -zero

# map logic for the clock period
set constr_file $out_dir/abc.constr
set constr [open $constr_file w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
set lib_args {}
foreach lib $std_libs {
  lappend lib_args -liberty $lib
}
# Use the default delay script of the abc pass. The flow's speed script runs its
# mapping five times and takes about three minutes per AES stage.
abc {*}$lib_args {*}$dont_use -constr $constr_file -D $clock_period

# clean up and tie constants
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y

# report and write the netlist
tee -o $out_dir/check.txt check
set stat_libs {}
foreach lib [concat $std_libs $macro_libs] {
  lappend stat_libs -liberty $lib
}
tee -o $out_dir/stat.txt stat {*}$stat_libs
tee -q -o $out_dir/stat.json stat -json {*}$stat_libs
check -assert -mapped
write_verilog -noexpr -nohex -nodec $out_dir/$top.v
log "synth $build: netlist written"
