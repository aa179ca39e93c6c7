# Macro placement hook

# Give every macro its whole halo on all sides. The placer narrows halos
# between macros otherwise, and left register files 0.3 um apart with their
# pins facing.
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set ::env(RTLMP_ARGS) [list -halo_width $halo_x -halo_height $halo_y -use_full_halo \
  -target_util $::env(PLACE_DENSITY)]
