// top: tb_itz_facq
-f rtl/facq/facq.f
-f rtl/fft/fft.f
dv/sva/itz_facq_sva.sv
dv/sva/itz_facq_sign_sva.sv
dv/tb/facq/tb_facq_pair.sv
dv/tb/facq/tb_itz_facq.sv
