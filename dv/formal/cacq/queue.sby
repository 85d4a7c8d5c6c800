[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang itz_cacq_queue_fv.sv itz_cacq_queue.v itz_ram_1r1w.v --top itz_cacq_queue_fv
prep -top itz_cacq_queue_fv

[files]
itz_cacq_queue_fv.sv
../../../rtl/cacq/itz_cacq_queue.v
../../../rtl/lib/itz_ram_1r1w.v
