// top: tb_itz_loop
-f rtl/loop/loop.f
dv/sva/itz_loop_sva.sv
dv/sva/itz_loop_filter_sva.sv
dv/tb/loop/tb_itz_loop.sv
