// Read-before-write checker on the RAM wrappers

bind itz_ram_1rw itz_ram_rbw_sva #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_rbw_sva (
    .clk    (clk),
    .wr     (en && we),
    .wr_addr(addr),
    .rd     (en && !we),
    .rd_addr(addr)
);

bind itz_ram_1r1w itz_ram_rbw_sva #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_rbw_sva (
    .clk    (clk),
    .wr     (wr_en),
    .wr_addr(wr_addr),
    .rd     (rd_en),
    .rd_addr(rd_addr)
);

bind itz_gnss itz_ram_rbw_watch u_ram_rbw_watch (
    .clk  (clk),
    .rst_n(rst_n)
);
