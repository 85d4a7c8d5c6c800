// Reset check harness

module itz_reset_tie #(
    parameter integer HIGH_DYNAMIC = 1
) (
    input  wire        clk,
    input  wire        rst_n,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    output wire        awvalid,
    output wire [39:0] awaddr,
    output wire        wvalid,
    output wire        wlast,
    output wire        irq,
    output wire        agc_valid,
    output wire [63:0] agc_i_hist,
    output wire [63:0] agc_q_hist
);

  // Hold every input idle
  itz_gnss #(
      .HIGH_DYNAMIC(HIGH_DYNAMIC),
      .AXI_ADDR_W  (40)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .fe_strobe    (1'b0),
      .fe_i         (4'd0),
      .fe_q         (4'd0),
      .s_apb_psel   (1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite (1'b0),
      .s_apb_paddr  (16'd0),
      .s_apb_pwdata (32'd0),
      .s_apb_pstrb  (4'd0),
      .s_apb_pprot  (3'd0),
      .s_apb_prdata (prdata),
      .s_apb_pready (pready),
      .s_apb_pslverr(pslverr),
      .epoch_tick   (1'b0),
      .time_mark    (1'b0),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(1'b0),
      .m_axi_awid   (),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (),
      .m_axi_awsize (),
      .m_axi_awburst(),
      .m_axi_awlock (),
      .m_axi_awcache(),
      .m_axi_awprot (),
      .m_axi_awqos  (),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (1'b0),
      .m_axi_wdata  (),
      .m_axi_wstrb  (),
      .m_axi_wlast  (wlast),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (),
      .m_axi_bid    (4'd0),
      .m_axi_bresp  (2'd0),
      .irq          (irq),
      .agc_valid    (agc_valid),
      .agc_i_hist   (agc_i_hist),
      .agc_q_hist   (agc_q_hist)
  );

endmodule
