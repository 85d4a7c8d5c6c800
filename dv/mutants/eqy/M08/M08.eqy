# Mutant M08, reset value of out_last_reg in itz_rsmp

# Read the product RTL
[gold]
read_verilog -Irtl rtl/lib/itz_ram_1rw.v rtl/fe/itz_wipe_table.v rtl/fe/itz_wipe_mix.v rtl/fe/itz_fe_requant.v rtl/rsmp/itz_rsmp.v
blackbox itz_ram_1rw
prep -top itz_rsmp
flatten
setattr -set init 1'b0 w:out_valid_reg w:out_last_reg w:rs_valid_reg w:rs_last_reg
memory_map

# Read the faulty copy
[gate]
read_verilog -Irtl rtl/lib/itz_ram_1rw.v rtl/fe/itz_wipe_table.v rtl/fe/itz_wipe_mix.v rtl/fe/itz_fe_requant.v build/surv/eqy/M08/itz_rsmp.v
blackbox itz_ram_1rw
prep -top itz_rsmp
flatten
setattr -set init 1'b0 w:out_valid_reg w:rs_valid_reg w:rs_last_reg
setattr -set init 1'b1 w:out_last_reg
memory_map

# Keep the flags of the output stage inside one partition
[match itz_rsmp]
gold-nomatch out_valid_reg
gate-nomatch out_valid_reg
gold-nomatch out_last_reg
gate-nomatch out_last_reg
gold-nomatch rs_valid_reg
gate-nomatch rs_valid_reg
gold-nomatch rs_last_reg
gate-nomatch rs_last_reg

[strategy sby]
use sby
depth 6
engine smtbmc
