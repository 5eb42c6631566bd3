# Unit synthesis script

# Read the options
set top ""
set file_list ""
set out_dir ""
set sdc_file ""
set rc_file ""
set reset_port ""
set memory_bits ""
set stages_dir ""
set threads 1
set group_paths 12
set max_endpoints 1000000
set params {}
set libs {}
set lefs {}
set dont_use {}
set keep {}
set words $argv
while {[llength $words] > 0} {
    set words [lassign $words option value]
    switch -- $option {
        -top         { set top $value }
        -files       { set file_list $value }
        -out         { set out_dir $value }
        -sdc         { set sdc_file $value }
        -rc          { set rc_file $value }
        -reset       { set reset_port $value }
        -memory_bits { set memory_bits $value }
        -stages      { set stages_dir $value }
        -threads     { set threads $value }
        -param       { lappend params $value }
        -lib         { lappend libs $value }
        -lef         { lappend lefs $value }
        -dont_use    { lappend dont_use $value }
        -keep        { lappend keep $value }
        default      { error "unknown option $option" }
    }
}
foreach {name value} [list -top $top -files $file_list -out $out_dir -sdc $sdc_file -lib $libs] {
    if {$value eq ""} {
        error "option $name is missing"
    }
}
foreach path [concat $libs $lefs [list $file_list $sdc_file] $rc_file] {
    if {![file isfile $path]} {
        error "file not found: $path"
    }
}
file mkdir $out_dir

# Read the file list
set sources {}
set channel [open $file_list r]
foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
        continue
    }
    lappend sources $line
}
close $channel
puts "synth: $top from [llength $sources] sources, parameters {$params}"

# Read the cells and the wire model
foreach lib $libs {
    read_liberty $lib
}
foreach lef $lefs {
    read_lef $lef
}
if {$rc_file ne ""} {
    flow_source $rc_file
}
if {[llength $dont_use] > 0} {
    set_dont_use $dont_use
}

# Read the design
set rtl_options [list -top $top]
foreach param $params {
    lappend rtl_options -parameter $param
}
read_rtl {*}$rtl_options $sources

# Build each kept module once, for all its places
if {[llength $keep] > 0} {
    set_keep_hierarchy -ports $keep
}

# Keep stored values in the polarity of the source for equivalence checks
set_design_rules -same_polarity
if {$reset_port ne ""} {
    set_reset_inputs $reset_port
}
if {$memory_bits ne ""} {
    set_memory_limit $memory_bits
}
set_thread_count $threads

# Read the constraints
read_sdc $sdc_file

# Synthesize
puts "synth: synthesizing $top with $threads threads"
if {$stages_dir ne ""} {
    synthesize -stages $stages_dir
} else {
    synthesize
}
write_netlist $out_dir/$top.v

# Write the reports
puts "synth: writing reports to $out_dir"
report_results > $out_dir/results.rpt
report_worst_slack -max -digits 1 > $out_dir/worst_slack.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage -flat > $out_dir/cell_usage.rpt
report_checks -path_count 1 -digits 1 > $out_dir/critical_path.rpt
report_checks -path_count $max_endpoints -slack_max -0.01 -format end -digits 1 > $out_dir/violations.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_memories > $out_dir/memories.rpt
report_check_types > $out_dir/design_rules.rpt
report_self_check > $out_dir/self_check.rpt

# Name a signal group by its bus, without bit indexes, register tag or pin
proc signal_group {name} {
    regsub {/[A-Za-z0-9_]+$} $name {} name
    regsub {\$.*$} $name {} name
    regsub -all {\[[0-9]+\]} $name {[*]} name
    return $name
}

# Group the violations by start and end, worst first
set groups [dict create]
set channel [open $out_dir/violations.rpt r]
foreach line [split [read $channel] "\n"] {
    if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> end_pin slack start_pin]} {
        continue
    }
    set key "[signal_group $start_pin] -> [signal_group $end_pin]"
    if {[dict exists $groups $key]} {
        lassign [dict get $groups $key] count worst worst_end
        incr count
        if {$slack < $worst} {
            set worst $slack
            set worst_end $end_pin
        }
        dict set groups $key [list $count $worst $worst_end]
    } else {
        dict set groups $key [list 1 $slack $end_pin]
    }
}
close $channel
set rows {}
dict for {key value} $groups {
    lappend rows [concat $value [list $key]]
}
set rows [lsort -real -index 1 $rows]
set channel [open $out_dir/violation_groups.rpt w]
puts $channel "endpoints worst_slack worst_endpoint group"
foreach row $rows {
    lassign $row count worst worst_end key
    puts $channel "$count $worst $worst_end $key"
}
close $channel

# Write the worst path of each leading group
set channel [open $out_dir/group_paths.rpt w]
close $channel
foreach row [lrange $rows 0 [expr {$group_paths - 1}]] {
    lassign $row count worst worst_end key
    set channel [open $out_dir/group_paths.rpt a]
    puts $channel "Group $key: $count endpoints"
    close $channel
    report_checks -to [list $worst_end] -path_count 1 -digits 1 >> $out_dir/group_paths.rpt
}
puts "synth: [llength $rows] groups of failing endpoints"
puts "synth: done"
