`verilator_config
// Waivers for Verilator -Wall, each with its reason


// The front end carries no sideband through the wipe-off mixer
lint_off -rule PINCONNECTEMPTY -file "*rtl/fe/itz_fe.v" -match "*out_side*"
