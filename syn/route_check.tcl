# markers of the routed design while the memories' blockages are still in
# place, also those the router leaves out of its own count
drt::check_drc -output_file $::env(REPORTS_DIR)/5_route_markers.rpt
