[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 18
timeout 300

[engines]
smtbmc yices

[script]
read_verilog -sv -formal -I. itz_sync2.v itz_fifo.v itz_meas.v itz_meas_formal.sv
prep -top itz_meas_formal

[files]
../../../rtl/itz_defs.vh
../../../rtl/lib/itz_sync2.v
../../../rtl/lib/itz_fifo.v
../../../rtl/meas/itz_meas.v
itz_meas_formal.sv
