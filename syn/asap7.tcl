# ASAP7 slow-corner libraries and cells

set platform_dir $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform_dir/lib/NLDM

set std_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib]
set dff_lib $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

set macros [list fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
  fakeram7_128x64 fakeram_32x46 fakeram_256x128 fakeram7_64x256]
set macro_libs {}
foreach macro $macros {
  lappend macro_libs $lib_dir/$macro.lib
}

foreach lib [concat $std_libs $macro_libs] {
  if {![file exists $lib]} {
    error "missing library $lib"
  }
}
