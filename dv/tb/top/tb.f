// top: tb_itz_gnss
// args:
-f rtl/itz_gnss.f
dv/sva/itz_apb_sva.sv
dv/sva/itz_axi_wr_sva.sv
dv/sva/itz_fe_sva.sv
dv/sva/itz_rsmp_sva.sv
dv/sva/itz_code_sva.sv
dv/sva/itz_fft_sva.sv
dv/sva/itz_cacq_sva.sv
dv/sva/itz_facq_sva.sv
dv/sva/itz_facq_sign_sva.sv
dv/sva/itz_trk_sva.sv
dv/sva/itz_loop_sva.sv
dv/sva/itz_sync_sva.sv
dv/sva/itz_meas_sva.sv
dv/sva/itz_host_sva.sv
dv/sva/itz_ram_rbw_sva.sv
dv/sva/itz_cover.sv
dv/tb/fe/bind_itz_fe.sv
dv/tb/rsmp/bind_itz_rsmp.sv
dv/tb/code/bind_itz_code.sv
dv/tb/fft/tb_fft_bind.sv
dv/tb/top/bind_top.sv
dv/tb/top/e2e_probe.sv
dv/tb/top/bind_ram_rbw.sv
dv/tb/top/bind_obs.sv
dv/tb/top/itz_axi_mem.sv
dv/tb/top/track_probe.sv
dv/tb/top/boc_probe.sv
dv/tb/top/tb_itz_gnss.sv
