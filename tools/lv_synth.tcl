# ============================================================================
# lv_synth.tcl : gatesyn synthesis of one block at the slow corner
# ============================================================================
# gatesyn tools/lv_synth.tcl TOP FILE_LIST SDC OUT_DIR [THREADS] [NAME=VALUE ..]
# The libraries come from the ASAP7 platform under $FLOW_HOME.

lassign $argv top file_list sdc_file out_dir threads
if {$out_dir eq ""} {
    puts stderr "usage: lv_synth.tcl TOP FILE_LIST SDC OUT_DIR \[THREADS\] \[NAME=VALUE ..\]"
    exit 2
}
if {$threads eq ""} {
    set threads 4
}
set parameters [lrange $argv 5 end]
if {![info exists ::env(FLOW_HOME)]} {
    puts stderr "lv_synth.tcl: FLOW_HOME is not set"
    exit 2
}
file mkdir $out_dir

# ----------------------------------------------------------------------------
# Libraries: RVT cells at SS, then the RAM macros
# ----------------------------------------------------------------------------
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set cell_libs [list \
    $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib]
set macro_libs [list \
    $lib_dir/fakeregfile_32x46.lib \
    $lib_dir/fakeregfile_64x64.lib \
    $lib_dir/fakeregfile_128x64.lib \
    $lib_dir/fakeram7_128x64.lib \
    $lib_dir/fakeram7_256x32.lib]
foreach lib [concat $cell_libs $macro_libs] {
    if {![file exists $lib]} {
        puts stderr "lv_synth.tcl: missing library $lib"
        exit 2
    }
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$cell_libs
read_liberty {*}$macro_libs

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# The file list is read as on the simulator's command line (-F).
proc read_file_list {list_file} {
    set base [file dirname [file normalize $list_file]]
    set files {}
    set includes {}
    set fh [open $list_file]
    foreach line [split [read $fh] "\n"] {
        set line [string trim [regsub {//.*$} $line ""]]
        if {$line eq ""} {
            continue
        }
        if {[string match "-F *" $line]} {
            lassign [read_file_list [file join $base [string trim [string range $line 3 end]]]] \
                more_files more_includes
            lappend files {*}$more_files
            lappend includes {*}$more_includes
        } elseif {[string match "+incdir+*" $line]} {
            lappend includes [file normalize [file join $base [string range $line 8 end]]]
        } else {
            lappend files [file normalize [file join $base $line]]
        }
    }
    close $fh
    return [list $files $includes]
}

lassign [read_file_list $file_list] sources include_dirs
set read_options [list -top $top -define LV_RAM_MACROS=1]
foreach dir [lsort -unique $include_dirs] {
    lappend read_options -include $dir
}
foreach parameter $parameters {
    lappend read_options -parameter $parameter
}
read_rtl {*}$read_options {*}$sources
set_thread_count $threads
set_design_rules -same_polarity
link_design $top
read_sdc $sdc_file

# ----------------------------------------------------------------------------
# Synthesis and reports
# ----------------------------------------------------------------------------
synthesize -effort 2 -stages $out_dir/stages
write_netlist $out_dir/$top.v

# Reports go to standard output, which make keeps as the log.
report_tns -max -as_given
report_checks -path_count 300 -format end -as_given
report_checks -as_given
report_memories
report_cell_usage

set cell_count [llength [get_cells -hierarchical *]]
set register_count [llength [all_registers]]
puts "SUMMARY top=$top cells=$cell_count registers=$register_count\
    worst_slack_ps=[format %.1f [worst_slack -max -as_given]]"
report_design_area
