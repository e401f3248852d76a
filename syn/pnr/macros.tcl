# macro sites, lower left corner in microns
switch $::env(DESIGN_NAME) {
  rfdr_scan_report {
    place_macro -macro_name u_list.u_macro -location {38.0 38.9} -orientation MX
  }
}
