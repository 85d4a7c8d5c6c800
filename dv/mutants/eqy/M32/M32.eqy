# Mutant M32, upper index of the square slice in itz_facq_sign

# Read the product RTL
[gold]
read_verilog -Irtl rtl/facq/itz_facq_sincos.v rtl/facq/itz_facq_sign.v
prep -top itz_facq_sign
flatten
memory_map

# Read the faulty copy
[gate]
read_verilog -Irtl rtl/facq/itz_facq_sincos.v build/surv/eqy/M32/itz_facq_sign.v
prep -top itz_facq_sign
flatten
memory_map

[strategy sby]
use sby
depth 2
engine smtbmc
