`verilator_config

// line and branch counts are read for rtl/ only, so the testbench and the bound checks go uncounted
coverage_off -file "dv/tb/*"
coverage_off -file "dv/unit/*"
coverage_off -file "dv/formal/*"
