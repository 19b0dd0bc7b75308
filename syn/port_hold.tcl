# ============================================================================
# port_hold.tcl : hold slack at the ports, fast corner
# ============================================================================
# Run by sta with HOLD_TOP, HOLD_NETLIST and HOLD_SDC in the environment.
# Clocks are ideal, because the netlist has no clock tree before layout.

foreach name {FLOW_HOME HOLD_TOP HOLD_NETLIST HOLD_SDC} {
    if {![info exists ::env($name)] || $::env($name) eq ""} {
        puts stderr "port_hold.tcl: $name is not set"
        exit 2
    }
}

# ----------------------------------------------------------------------------
# Libraries: RVT cells at FF, then the RAM macros
# ----------------------------------------------------------------------------
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs [list \
    $lib_dir/asap7sc7p5t_AO_RVT_FF_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz \
    $lib_dir/asap7sc7p5t_OA_RVT_FF_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib \
    $lib_dir/fakeregfile_32x46.lib \
    $lib_dir/fakeregfile_64x64.lib \
    $lib_dir/fakeregfile_128x64.lib \
    $lib_dir/fakeram7_128x64.lib \
    $lib_dir/fakeram7_256x32.lib]

# A side without a timed path would report nothing, so it fails. The slack
# is read before the next search, which frees the paths of the one before.
proc side_figures {side endpoints} {
    set worst [find_timing_paths -path_delay min {*}$endpoints \
        -group_path_count 1 -endpoint_path_count 1]
    if {[llength $worst] == 0} {
        error "no timed hold path at the $side"
    }
    set worst_slack [format %.1f [get_property [lindex $worst 0] slack]]
    set timed [llength [find_timing_paths -path_delay min {*}$endpoints \
        -group_path_count 10000000 -endpoint_path_count 1]]
    set failing 0
    foreach path_end [find_timing_paths -path_delay min {*}$endpoints \
            -group_path_count 10000000 -endpoint_path_count 1 -slack_max 0] {
        if {[get_property $path_end slack] < 0} {
            incr failing
        }
    }
    return "${side}_worst_ps=$worst_slack ${side}_endpoints=$timed ${side}_failing=$failing"
}

set status [catch {
    foreach lib $libs {
        read_liberty $lib
    }
    read_verilog $::env(HOLD_NETLIST)
    link_design $::env(HOLD_TOP)
    read_sdc $::env(HOLD_SDC)

    report_checks -path_delay min -to [all_outputs] -digits 1
    report_checks -path_delay min -from [all_inputs -no_clocks] -digits 1

    set outputs [side_figures outputs [list -to [all_outputs]]]
    set inputs [side_figures inputs [list -from [all_inputs -no_clocks]]]
    puts "PORT_HOLD top=$::env(HOLD_TOP) corner=FF clocks=ideal $outputs $inputs"
} message]
if {$status != 0} {
    puts stderr "port_hold.tcl: $message"
    exit 1
}
exit 0
