rtl/lib/itz_ram_1rw.v
rtl/lib/itz_ram_1r1w.v
rtl/loop/itz_loop_atan_rom.v
rtl/loop/itz_loop_cordic.v
rtl/loop/itz_loop_div.v
rtl/loop/itz_loop_sqrt.v
rtl/loop/itz_loop_mul.v
rtl/loop/itz_loop_datapath.v
rtl/loop/itz_loop_filter.v
rtl/loop/itz_loop_command.v
rtl/loop/itz_loop_context.v
rtl/loop/itz_loop_update.v
rtl/loop/itz_loop_engine.v
rtl/loop/itz_loop.v
