source [file join [file dirname [info script]] reset_untimed.tcl]

# PIN-LIMITED CORE
# A unit with wide ports on little logic gets a core whose edge gives every pin
# KD_PIN_SPACING tracks of the pin layers and a quarter more to spare. Pins packed
# at the placer's minimum on a small core leave the router no way out of the edge.
set block [ord::get_db_block]
set pin_count [llength [$block getBTerms]]
set dbu [$block getDbUnitsPerMicron]

# The pin layers come from the KD_ variables because the flow clears the placement
# variables before the floorplan step. Each layer adds one pin per KD_PIN_SPACING tracks
# to the two edges its wires leave by.
proc pins_per_micron { layer_names } {
  set tech [ord::get_db_tech]
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  set density 0.0
  foreach layer_name $layer_names {
    set pitch [expr { double([[$tech findLayer $layer_name] getPitch]) / $dbu }]
    set density [expr { $density + 1.0 / ($::env(KD_PIN_SPACING) * $pitch) }]
  }
  return $density
}
set edge_density [expr { [pins_per_micron $::env(KD_PIN_LAYERS_HOR)] \
  + [pins_per_micron $::env(KD_PIN_LAYERS_VER)] }]

set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set cell_area [expr { $cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}

set utilization $::env(CORE_UTILIZATION)
set margin 1.0
if { [info exists ::env(CORE_MARGIN)] } {
  set margin [lindex $::env(CORE_MARGIN) 0]
}
set side [expr { sqrt($cell_area * 100.0 / $utilization) }]
set capacity [expr { 2.0 * ($side + 2.0 * $margin) * $edge_density }]
set needed [expr { 1.25 * $pin_count }]

if { $capacity < $needed } {
  set side [expr { $needed / (2.0 * $edge_density) - 2.0 * $margin }]
  set ::env(CORE_UTILIZATION) [format "%.2f" [expr { 100.0 * $cell_area / ($side * $side) }]]
}
puts [format "kd pins %d, cell area %.0f um2, core side %.1f um, utilization %s" \
  $pin_count $cell_area $side $::env(CORE_UTILIZATION)]
