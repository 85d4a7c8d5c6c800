# Mutant M21, reset value of disp_overrun_reg in itz_trk_sched
# This proof does not close. Induction fails on partitions disp_fire and disp_advance because
# the gold and gate copies of disp_phase_reg may start out of step. The waiver rests on the argument
# in waivers.tsv instead.

# Read the product RTL
[gold]
read_verilog -Irtl rtl/trk/itz_trk_sched.v
prep -top itz_trk_sched
flatten
setattr -set init 1'b0 w:disp_overrun_reg w:disp_phase_reg
memory_map

# Read the faulty copy
[gate]
read_verilog -Irtl build/surv/eqy/M21/itz_trk_sched.v
prep -top itz_trk_sched
flatten
setattr -set init 1'b0 w:disp_phase_reg
setattr -set init 1'b1 w:disp_overrun_reg
memory_map

# Keep the overrun flag with the phase that masks it
[match itz_trk_sched]
gold-nomatch disp_overrun_reg
gate-nomatch disp_overrun_reg
gold-nomatch disp_phase_reg
gate-nomatch disp_phase_reg
gold-nomatch eligible
gate-nomatch eligible

[strategy sby]
use sby
depth 6
engine smtbmc
