// top: tb_itz_cacq
// args:
-f rtl/cacq/cacq.f
-f rtl/fft/fft.f
dv/tb/cacq/tb_itz_cacq.sv
dv/sva/itz_cacq_sva.sv
dv/sva/itz_fft_sva.sv
dv/tb/fft/tb_fft_bind.sv
