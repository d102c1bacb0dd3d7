# Synthesis of one top for the layout flow, at the parameters given, with the stages for eqcheck.
# gatesyn tools/synth_layout.tcl TOP FILE_LIST SDC_FILES OUT_DIR DONT_USE PARAMETERS THREADS LIBERTY...
# PARAMETERS is a list of names and values, as VERILOG_TOP_PARAMS of the flow gives them.

lassign $argv top file_list sdc_files out_dir dont_use parameters threads
set libraries [lrange $argv 7 end]

set_thread_count $threads

# Libraries: the standard cells first, since the first one sets the time unit
foreach library $libraries {
    read_liberty $library
}
set_dont_use $dont_use

# Sources from the flattened file list
set sources {}
set fd [open $file_list]
foreach word [split [read $fd]] {
    if {$word eq ""} {
        continue
    } elseif {[string match "+define+*" $word]} {
        foreach define [lrange [split $word +] 2 end] {
            read_rtl -define $define
        }
    } elseif {[string match "+incdir+*" $word]} {
        foreach folder [lrange [split $word +] 2 end] {
            read_rtl -include $folder
        }
    } elseif {[string index $word 0] ni {+ -}} {
        lappend sources $word
    }
}
close $fd

foreach {name value} $parameters {
    read_rtl -parameter $name=$value
}
read_rtl -top $top -define TBT_SYNTH_MACROS {*}$sources
set_reset_inputs rst_n

# Registers keep their polarity, so that eqcheck can pair them
set_design_rules -same_polarity
foreach sdc $sdc_files {
    read_sdc $sdc
}

synthesize -goal speed -stages $out_dir/stages
write_netlist $out_dir/$top.v

report_design_area
report_wns
report_tns
report_checks -path_count 10
report_cell_usage
