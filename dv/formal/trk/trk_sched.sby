[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -DFORMAL itz_trk_sched.v trk_sched_formal.sv --top trk_sched_formal
prep -top trk_sched_formal

[files]
../../../rtl/trk/itz_trk_sched.v
trk_sched_formal.sv
