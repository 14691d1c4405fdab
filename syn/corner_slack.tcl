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

# Report clock insertion delay and the earliest change of any output at
# each corner. The earliest output at the fast corner bounds the minimum
# input delay of the units that it drives.
foreach corner $corners {
  puts "corner $corner clock latency"
  report_clock_latency -corner $corner -digits 1
  puts ""
  puts "corner $corner earliest output"
  report_checks -path_delay min -to [all_outputs] -corner $corner -format end -digits 1
  puts ""
}
