rtl/lib/itz_ram_1rw.v
rtl/fe/itz_wipe_table.v
rtl/fe/itz_wipe_mix.v
rtl/fe/itz_fe_requant.v
rtl/rsmp/itz_rsmp.v
