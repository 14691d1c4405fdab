# Slack of a routed unit at each corner

set results $::env(PNR_RESULTS)
set corners {WC BC}

# Read both corners' libraries, then the routed design and its parasitics
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(PNR_LIBS_$corner) {
    read_liberty -corner $corner $lib
  }
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
foreach corner $corners {
  read_spef -corner $corner $results/6_final.spef
}

# Report the worst check of each kind at each corner. Recovery and removal
# are the checks of the reset release at the flops' asynchronous pins.
set kinds {setup max_delay hold min_delay recovery recovery removal removal}
foreach corner $corners {
  foreach {kind option} $kinds {
    puts "corner $corner $kind"
    report_check_types -$option -corner $corner -format slack_only -digits 1
    puts ""
  }
}

# Ports of the blocks pal_bridge, pal_flink and pal_tm, as they appear on
# each unit. The inputs among them are those of the constraints, and every
# other output of a unit drives a neighbouring unit.
set block_port_patterns {s_axis_* m_axis_* m_xoff die_credit_* phy_* psel penable pwrite paddr pwdata
  prdata pready pslverr irq xoff pause}
set unit_outputs {}
foreach port [all_outputs] {
  regsub {\[.*$} [get_name $port] {} base
  set to_block 0
  foreach pattern $block_port_patterns {
    if {[string match $pattern $base]} {
      set to_block 1
    }
  }
  if {!$to_block} {
    lappend unit_outputs $port
  }
}

# Report clock insertion delay and the earliest change of an output to a
# neighbouring unit at each corner. At the fast corner it bounds the
# minimum delay of the inputs that the output drives.
foreach corner $corners {
  puts "corner $corner clock latency"
  report_clock_latency -corner $corner -digits 1
  puts ""
  puts "corner $corner earliest unit output"
  if {[llength $unit_outputs] > 0} {
    report_checks -path_delay min -to $unit_outputs -corner $corner -format end -digits 1
  }
  puts ""
}
