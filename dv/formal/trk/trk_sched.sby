[tasks]
lemma default
bound default
wait

[options]
lemma: mode prove
bound: mode prove
bound: depth 4
wait: mode bmc
wait: depth 64
timeout 300

[engines]
lemma: abc pdr
bound: smtbmc yices
wait: abc bmc3

[script]
lemma: read_slang -DFORMAL itz_trk_sched.v trk_sched_formal.sv --top trk_sched_formal
bound: read_slang -DFORMAL -DBOUND itz_trk_sched.v trk_sched_formal.sv --top trk_sched_formal
wait: read_slang -DFORMAL -DWAIT_ONLY itz_trk_sched.v trk_sched_formal.sv --top trk_sched_formal
prep -top trk_sched_formal

[files]
../../../rtl/trk/itz_trk_sched.v
trk_sched_formal.sv
