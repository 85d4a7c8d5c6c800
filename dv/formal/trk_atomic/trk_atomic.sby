[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 16
bmc: timeout 2400
cover: timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. itz_trk_sincos.v itz_trk_nco.v itz_trk_corr.v itz_trk_lane.v itz_trk_atomic_sva.sv trk_atomic_formal.sv --top trk_atomic_formal
hierarchy -top trk_atomic_formal
cutpoint w:u_lane.corr_busy w:u_lane.corr_dump w:u_lane.corr_dump_acc w:u_lane.acc
prep -top trk_atomic_formal

[files]
../../../rtl/itz_defs.vh
trk/itz_trk_defs.vh ../../../rtl/trk/itz_trk_defs.vh
../../../rtl/trk/itz_trk_sincos.v
../../../rtl/trk/itz_trk_nco.v
../../../rtl/trk/itz_trk_corr.v
../../../rtl/trk/itz_trk_lane.v
../../../dv/sva/itz_trk_atomic_sva.sv
trk_atomic_formal.sv
