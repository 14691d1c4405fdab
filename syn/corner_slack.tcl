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

# Report worst setup and hold slack of each corner
foreach corner $corners {
  puts "corner $corner setup"
  report_checks -path_delay max -corner $corner -format slack_only -digits 1
  puts "corner $corner hold"
  report_checks -path_delay min -corner $corner -format slack_only -digits 1
}
