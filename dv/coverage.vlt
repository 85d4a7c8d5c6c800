`verilator_config
// Count line coverage in the RTL only, and keep the cover points of itz_cover.sv
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/sva/itz_*_sva.sv"
