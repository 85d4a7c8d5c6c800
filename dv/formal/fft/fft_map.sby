[options]
mode prove
depth 1
timeout 300

[engines]
smtbmc yices

[script]
read_verilog itz_fft_addr.v
read_verilog -formal -sv itz_fft_addr_fv.sv
prep -top itz_fft_addr_fv

[files]
../../../rtl/fft/itz_fft_addr.v
itz_fft_addr_fv.sv
