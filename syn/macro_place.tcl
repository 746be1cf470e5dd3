# The group table sits at the lower left corner of the core, one halo in from each core edge,
# mirrored so that its pins, on the left edge of the macro, face the core. Other macros are left
# to the macro placer. Every macro is given the halo of MACRO_PLACE_HALO.
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set block [ord::get_db_block]
set core [$block getCoreArea]
set placed 0
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set_macro_halo -macro_name [$inst getName] -halo [list $halo_x $halo_y $halo_x $halo_y]
  if { [string match fakeram7_* $master] } {
    set x [expr { [ord::dbu_to_microns [$core xMin]] + $halo_x }]
    set y [expr { [ord::dbu_to_microns [$core yMin]] + $halo_y }]
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation MY
    incr placed
  }
}
if { $::env(DESIGN_NAME) == "ddb_hub" && $placed != 1 } {
  error "macro_place: found $placed group tables, expected one"
}
