// Test plan cover points

module itz_cover_top (
    input logic        clk,
    input logic        rst_n,
    input logic        fe_strobe,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [15:0] s_apb_paddr,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic        epoch_tick,
    input logic        time_mark,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic        m_axi_wvalid,
    input logic        m_axi_wready,
    input logic [63:0] m_axi_wdata,
    input logic        m_axi_wlast,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready,
    input logic [ 1:0] m_axi_bresp,
    input logic        irq,
    input logic        agc_valid
);

  // Track cycles since the last strobe and since the last counted time-mark edge
  int unsigned strobe_gap = 0;
  bit strobe_seen = 0;
  int unsigned mark_gap = 0;
  bit mark_seen = 0;
  logic mark_prev = 0;
  logic rst_prev = 0;

  // An edge is a high sample after a low one taken with rst_n high. It is counted unless it comes less than
  // four cycles after the last counted edge since reset.
  wire mark_edge = rst_n && rst_prev && time_mark && !mark_prev;
  wire mark_close = mark_seen && mark_gap < 4;

  always @(posedge clk) begin
    rst_prev <= rst_n;
    strobe_gap <= fe_strobe ? 1 : strobe_gap + 1;
    if (fe_strobe) strobe_seen <= 1;
    mark_prev <= time_mark;
    if (!rst_n) begin
      mark_seen <= 0;
      mark_gap <= 0;
    end else if (mark_edge && !mark_close) begin
      mark_seen <= 1;
      mark_gap <= 1;
    end else if (mark_gap < 8) begin
      mark_gap <= mark_gap + 1;
    end
  end

  // Count AXI bursts addressed and not yet answered
  int outstanding = 0;
  always @(posedge clk) begin
    if (!rst_n) outstanding <= 0;
    else outstanding <= outstanding + int'(m_axi_awvalid && m_axi_awready) - int'(m_axi_bvalid && m_axi_bready);
  end

  // Mark the first beat of every burst and the rings that saw an error response
  bit first_beat = 1;
  logic [2:0] error_rings = '0;
  int unsigned burst_rings[$];

  wire rec_beat = m_axi_wvalid && m_axi_wready && first_beat;
  wire [7:0] rec_type = m_axi_wdata[7:0];

  function automatic int unsigned ring_of(input logic [7:0] kind);
    return (kind == 8'h04) ? 1 : (kind == 8'h05) ? 2 : 0;
  endfunction

  always @(posedge clk) begin
    // Restart at reset, because values before the first reset edge are random
    if (!rst_n) first_beat <= 1;
    else if (m_axi_wvalid && m_axi_wready) first_beat <= m_axi_wlast;
    if (rec_beat) burst_rings.push_back(ring_of(rec_type));
    if (!rst_n) begin
      error_rings <= '0;
      burst_rings.delete();
    end else if (m_axi_bvalid && m_axi_bready && burst_rings.size() != 0) begin
      if (m_axi_bresp[1]) error_rings[burst_rings[0]] <= 1'b1;
      void'(burst_rings.pop_front());
    end
  end
  wire apb_done = s_apb_psel && s_apb_penable && s_apb_pready;
  wire ch_ctrl_write = s_apb_pwrite && (s_apb_paddr[15:12] == 4'h1) && (s_apb_paddr[5:0] == 6'h00);

  // Reset and the first cycle after it
  cov_apb_after_reset: cover property (@(posedge clk) rst_n && !rst_prev && s_apb_psel);
  cov_reset_apb_access: cover property (@(posedge clk) !rst_n && s_apb_psel && s_apb_penable);
  cov_reset_axi_outstanding: cover property (@(posedge clk) !rst_n && outstanding != 0);
  cov_epoch_tick_in_reset: cover property (@(posedge clk) !rst_n && epoch_tick);

  // Sample strobes and time marks
  cov_strobe_gap_12: cover property (@(posedge clk) rst_n && fe_strobe && strobe_seen && strobe_gap == 12);
  cov_strobe_gap_short: cover property (@(posedge clk) rst_n && fe_strobe && strobe_seen && strobe_gap < 12);
  cov_time_mark_close: cover property (@(posedge clk) mark_edge && mark_close);

  // AXI stalls, delays and errors
  cov_axi_aw_stall: cover property (@(posedge clk) rst_n && m_axi_awvalid && !m_axi_awready);
  cov_axi_w_stall: cover property (@(posedge clk) rst_n && m_axi_wvalid && !m_axi_wready);
  cov_axi_b_wait: cover property (@(posedge clk) rst_n && outstanding != 0 && !m_axi_bvalid);
  cov_axi_error: cover property (@(posedge clk) rst_n && m_axi_bvalid && m_axi_bready && m_axi_bresp[1]);
  cov_axi_write_other_ring_after_error: cover property (@(posedge clk)
      rst_n && rec_beat && error_rings != '0 && !error_rings[ring_of(rec_type)]);

  // Records reaching memory
  cov_rec_epoch: cover property (@(posedge clk) rst_n && rec_beat && rec_type == 8'h01);
  cov_rec_measurement: cover property (@(posedge clk) rst_n && rec_beat && rec_type == 8'h02);
  cov_rec_measurement_pll_lock: cover property (@(posedge clk)
      rst_n && rec_beat && rec_type == 8'h02 && m_axi_wdata[16] && m_axi_wdata[17]);
  cov_rec_time_mark: cover property (@(posedge clk) rst_n && rec_beat && rec_type == 8'h03);
  cov_rec_navigation: cover property (@(posedge clk) rst_n && rec_beat && rec_type == 8'h04);
  cov_rec_handover_pass: cover property (@(posedge clk)
      rst_n && rec_beat && rec_type == 8'h05 && m_axi_wdata[10:8] == 3'd0);
  cov_rec_handover_fail: cover property (@(posedge clk)
      rst_n && rec_beat && rec_type == 8'h05 && m_axi_wdata[10:8] == 3'd1);
  cov_rec_handover_late: cover property (@(posedge clk)
      rst_n && rec_beat && rec_type == 8'h05 && m_axi_wdata[10:8] == 3'd2);
  cov_rec_handover_aborted: cover property (@(posedge clk)
      rst_n && rec_beat && rec_type == 8'h05 && m_axi_wdata[10:8] == 3'd3);
  cov_rec_handover_not_handed_over: cover property (@(posedge clk)
      rst_n && rec_beat && rec_type == 8'h05 && m_axi_wdata[10:8] == 3'd5);

  // Host accesses and outputs
  cov_ch_ctrl_refused: cover property (@(posedge clk) rst_n && apb_done && ch_ctrl_write && s_apb_pslverr);
  cov_irq: cover property (@(posedge clk) rst_n && irq);
  cov_agc_window: cover property (@(posedge clk) rst_n && agc_valid);

endmodule

// Candidate queue fill
module itz_cover_queue #(
    parameter integer DEPTH_LOG2 = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic [DEPTH_LOG2:0] level
);

  cov_queue_15: cover property (@(posedge clk) rst_n && DEPTH_LOG2 == `ITZ_CAND_DEPTH_LOG2 && level >= 15);

endmodule

// Channel activity and fine-acquisition errors
module itz_cover_chan (
    input logic                   clk,
    input logic                   rst_n,
    input logic [`ITZ_NUM_CH-1:0] chan_active,
    input logic                   stop_valid
);

  cov_all_channels_active: cover property (@(posedge clk) rst_n && &chan_active);
  cov_channel_stop: cover property (@(posedge clk) rst_n && stop_valid);

endmodule

module itz_cover_facq (
    input logic clk,
    input logic rst_n,
    input logic fine_error
);

  cov_candidate_late: cover property (@(posedge clk) rst_n && fine_error);

endmodule

bind itz_gnss itz_cover_top u_cover_top (.*);
bind itz_cacq_queue itz_cover_queue #(.DEPTH_LOG2(DEPTH_LOG2)) u_cover_queue (.*);
bind itz_trk itz_cover_chan u_cover_chan (.*);
bind itz_facq itz_cover_facq u_cover_facq (.*);
