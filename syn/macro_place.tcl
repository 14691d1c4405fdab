# Register-file macro placement

# Set the register files apart in one row along the top of the core, pins
# facing left, with a channel between them. Placed as a tight group, their
# pin edges face each other and detailed routing leaves hundreds of spacing
# faults beside them. The cell-store macros, and register files in a core
# too narrow for the row, are left to the macro placer.
set block [ord::get_db_block]
set core [$block getCoreArea]
set core_left [ord::dbu_to_microns [$core xMin]]
set core_right [ord::dbu_to_microns [$core xMax]]
set core_top [ord::dbu_to_microns [$core yMax]]

# Put each pin edge midway between two ASAP7 M5 power stripe pairs (every
# 5.4 um from x = 0.3 um, 0.312 um wide), because a stripe over the pin
# column leaves the pins no room for their vias.
set stripe_pitch 5.4
set pin_gap_centre 3.156
set macro_pitch [expr {4 * $stripe_pitch}]

# Find the register files
set register_files {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] eq "fakeregfile_128x64"} {
    lappend register_files $inst
  }
}

# Place them in a row if it fits
set row_width [expr {[llength $register_files] * $macro_pitch + 20.0}]
if {$row_width <= $core_right - $core_left} {
  set column 0
  foreach inst $register_files {
    set height [ord::dbu_to_microns [[$inst getMaster] getHeight]]
    set x [expr {$core_right - 10.0 - ($column + 1) * $macro_pitch}]
    set x [expr {$pin_gap_centre + $stripe_pitch * floor(($x - $pin_gap_centre) / $stripe_pitch)}]
    set y [expr {$core_top - 10.0 - $height}]
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
    incr column
  }
} else {
  puts "macro_place: [llength $register_files] register files left to the macro placer"
}
