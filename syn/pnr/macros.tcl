# macro sites, lower left corner in microns
switch $::env(DESIGN_NAME) {
  rfdr_scan_report {
    place_macro -macro_name u_list.u_macro -location {38.0 38.9} -orientation MX
  }
  rfdr_staging {
    foreach {row column x y orientation} {
      1 3 38.16 38.9 MX
      0 3 38.16 415.36 MX
      0 1 38.16 1224.42 R0
      1 1 38.16 1600.88 R0
      0 0 38.16 1977.34 R0
      1 0 38.16 2353.8 R0
      1 2 862.62 38.9 MX
      0 2 862.62 415.36 MX
    } {
      place_macro -macro_name "g_row\\\[$row\\\].g_column\\\[$column\\\].u_ram.u_macro" \
        -location [list $x $y] -orientation $orientation
    }
  }
}
