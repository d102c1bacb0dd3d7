# Synthesis of one top at the slow corner, with the RAM wrappers mapped to macros.
# gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR DONT_USE THREADS LIBERTY...

lassign $argv top file_list sdc out_dir dont_use threads
set libraries [lrange $argv 6 end]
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

read_rtl -top $top -define TBT_SYNTH_MACROS {*}$sources
set_reset_inputs rst_n
read_sdc $sdc

# Speed first: area is not the limit of this block, the 2.56 ns period is
synthesize -goal speed
write_netlist $out_dir/$top.v

report_design_area
report_wns
report_tns
report_checks -path_count 10
report_cell_usage
