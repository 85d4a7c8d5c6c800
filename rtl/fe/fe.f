rtl/lib/itz_ram_1r1w.v
rtl/fe/itz_wipe_table.v
rtl/fe/itz_wipe_mix.v
rtl/fe/itz_fe_requant.v
rtl/fe/itz_fe_agc.v
rtl/fe/itz_fe.v
