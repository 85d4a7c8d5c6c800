rtl/lib/itz_ram_1rw.v
rtl/lib/itz_ram_1r1w.v
rtl/lib/itz_fifo.v
rtl/host/itz_host_own.v
rtl/host/itz_host_irq.v
rtl/host/itz_host_chan.v
rtl/host/itz_host_ring.v
rtl/host/itz_host_dma.v
rtl/host/itz_host_glob.v
rtl/host/itz_host_obs.v
rtl/host/itz_host.v
