`verilator_config
// Count line coverage in the RTL only, and keep the cover points of itz_cover.sv
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/sva/itz_*_sva.sv"
// Drop the line counters of the cover point file, its cover points stay in the data
coverage_off -file "*dv/sva/itz_cover.sv"
