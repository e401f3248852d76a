# macro sites, lower left corner in microns
switch $::env(DESIGN_NAME) {
  rfdr_scan_report {
    place_macro -macro_name u_list.u_macro -location {38.0 38.9} -orientation MX
  }
  rfdr_staging {
    # The two rows of a column share their data and address nets, so they are placed as a pair
    # with their pin edges facing one channel of 180 um, and back to back with a 40 um gap
    # between pairs. Pins facing a 40 um gap left global routing with an overflow of 99 at the
    # channel's exit.
    foreach {row column x y orientation} {
      1 3 38.16 38.9 MX
      0 3 38.16 555.36 R0
      0 1 38.16 931.82 MX
      1 1 38.16 1448.28 R0
      0 0 38.16 1824.74 MX
      1 0 38.16 2341.2 R0
      1 2 862.62 38.9 MX
      0 2 862.62 555.36 R0
    } {
      place_macro -macro_name "g_row\\\[$row\\\].g_column\\\[$column\\\].u_ram.u_macro" \
        -location [list $x $y] -orientation $orientation
    }
  }
}
