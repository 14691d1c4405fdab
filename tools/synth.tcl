# Synthesis of one top

# Arguments
if {[llength $argv] < 7} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR THREADS DONT_USE LIBERTY..."
  exit 2
}
lassign $argv top file_list sdc_file out_dir threads dont_use
set liberty_files [lrange $argv 6 end]

# Expand a file list with nested -f and +incdir+ lines
proc expand_list {path sources_var includes_var} {
  upvar $sources_var sources
  upvar $includes_var includes
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "+incdir+*" $line]} {
      foreach dir [split [string range $line 8 end] "+"] {
        if {$dir ne ""} {
          lappend includes $dir
        }
      }
    } elseif {[string match "-f *" $line] || [string match "-F *" $line]} {
      expand_list [string trim [string range $line 3 end]] sources includes
    } else {
      lappend sources $line
    }
  }
}

set sources {}
set includes {}
expand_list $file_list sources includes
if {[lsearch -exact $includes rtl/include] < 0} {
  lappend includes rtl/include
}
puts "synth: $top from $file_list, [llength $sources] files"

# Read cells and macros. The first Liberty file sets the time unit, so the
# standard cells must come before the macros.
foreach lib $liberty_files {
  read_liberty $lib
}
set_dont_use $dont_use
set_thread_count $threads

# Read the design
set include_args {}
foreach dir [lsort -unique $includes] {
  lappend include_args -include $dir
}
read_rtl -top $top -ignore_assertions {*}$include_args {*}$sources

# Registers keep the polarity of the source, for the equivalence check
set_design_rules -same_polarity -keep_macros
set_reset_inputs rst_n

read_sdc $sdc_file

puts "synth: synthesizing $top"
synthesize -stages $out_dir/stages

# Netlist and reports
write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_worst_slack -max > $out_dir/wns.txt
report_tns -max > $out_dir/tns.txt
report_checks -path_count 10 > $out_dir/paths.txt
report_cell_usage > $out_dir/cells.txt
report_design_area > $out_dir/area.txt
report_estimate -path_count 4 > $out_dir/estimate.txt

# Count macros by kind
set macro_out [open $out_dir/macros.txt w]
set macro_total 0
set macro_kinds {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_macro]} {
    dict incr macro_kinds [get_property $cell ref_name]
    incr macro_total
  }
}
foreach kind [lsort [dict keys $macro_kinds]] {
  puts $macro_out "macro $kind [dict get $macro_kinds $kind]"
}
puts $macro_out "macro_total $macro_total"
close $macro_out

# Worst setup slack and its path by top-level instance
set unit_slack {}
set unit_pin {}
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    continue
  }
  set dot [string first "." $name]
  set slash [string first "/" $name]
  if {$dot > 0 && ($slash < 0 || $dot < $slash)} {
    set unit [string range $name 0 [expr {$dot - 1}]]
  } else {
    set unit "(top)"
  }
  if {![dict exists $unit_slack $unit] || $slack < [dict get $unit_slack $unit]} {
    dict set unit_slack $unit $slack
    dict set unit_pin $unit $pin
  }
}
set unit_out [open $out_dir/unit_slack.txt w]
foreach unit [lsort [dict keys $unit_slack]] {
  puts $unit_out [format "unit_slack %s %.1f" $unit [dict get $unit_slack $unit]]
}
close $unit_out
set first 1
foreach unit [lsort [dict keys $unit_pin]] {
  if {$first} {
    report_checks -to [dict get $unit_pin $unit] > $out_dir/unit_paths.txt
    set first 0
  } else {
    report_checks -to [dict get $unit_pin $unit] >> $out_dir/unit_paths.txt
  }
}

puts "synth: $top done, reports in $out_dir"
