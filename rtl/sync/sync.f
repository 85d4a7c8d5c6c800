rtl/lib/itz_fifo.v
rtl/lib/itz_ram_1rw.v
rtl/lib/itz_ram_1r1w.v
rtl/sync/itz_sync_fifo.v
rtl/sync/itz_sync.v
