# ASAP7 slow corner libraries and views for synthesis and timing

# Slow corner libraries, RVT, macros last
set platform $env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set cell_libs [list \
    $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macros {fakeram7_256x32 fakeram7_128x64 fakeregfile_128x64 fakeregfile_32x46}
set macro_libs {}
set macro_lefs {}
foreach macro $macros {
    lappend macro_libs $lib_dir/$macro.lib
    lappend macro_lefs $platform/lef/$macro.lef
}
foreach lib [concat $cell_libs $macro_libs] {
    if {![file exists $lib]} {
        puts stderr "missing library $lib"
        exit 1
    }
}
read_liberty $cell_libs
read_liberty $macro_libs

# Layout figures from the technology and cell views
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef $macro_lefs

# Cells the platform bars
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
