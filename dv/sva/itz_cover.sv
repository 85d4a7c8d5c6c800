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
  logic rst_prev2 = 0;

  // An edge is a high sample after a low one taken with rst_n high. It is counted unless it comes less than
  // four cycles after the last counted edge since reset.
  wire mark_edge = rst_n && rst_prev && time_mark && !mark_prev;
  wire mark_close = mark_seen && mark_gap < 4;

  always @(posedge clk) begin
    rst_prev <= rst_n;
    rst_prev2 <= rst_prev;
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
  cov_reset_one_cycle: cover property (@(posedge clk) rst_n && !rst_prev && rst_prev2);
  cov_reset_mid_burst: cover property (@(posedge clk) !rst_n && rst_prev && !first_beat);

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

// Stops and commits against the dumps seen by the loop engine
module itz_cover_loop #(
    parameter integer RACE_CYCLES = 16
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 commit_valid,
    input logic                 commit_ready,
    input logic [`ITZ_CH_W-1:0] commit_ch,
    input logic [          1:0] commit_kind,
    input logic                 dump_valid,
    input logic                 dump_ready,
    input logic [`ITZ_CH_W-1:0] dump_ch,
    input logic                 stop_valid,
    input logic [`ITZ_CH_W-1:0] stop_ch,
    input logic                 cmd_valid,
    input logic                 cmd_ready,
    input logic [          1:0] cmd_kind
);

  wire commit_take = commit_valid && commit_ready;
  wire dump_take = dump_valid && dump_ready;
  wire update_sent = cmd_valid && cmd_ready && cmd_kind == `ITZ_CMD_UPDATE;

  // Count dumps taken by the engine and not yet answered
  int held = 0;
  always @(posedge clk) begin
    if (!rst_n) held <= 0;
    else held <= held + int'(dump_take) - int'(update_sent);
  end

  // Mark channels between their stop commit and their stop
  logic [`ITZ_NUM_CH-1:0] stopping = '0;
  always @(posedge clk) begin
    if (!rst_n) stopping <= '0;
    else begin
      if (commit_take && commit_kind == `ITZ_CMD_STOP) stopping[commit_ch] <= 1'b1;
      if (stop_valid) stopping[stop_ch] <= 1'b0;
    end
  end

  // Count cycles since each channel's last dump and last update commit
  int unsigned since_dump[`ITZ_NUM_CH];
  int unsigned since_commit[`ITZ_NUM_CH];
  bit commit_open[`ITZ_NUM_CH];
  always @(posedge clk) begin
    for (int ch = 0; ch < `ITZ_NUM_CH; ch++) begin
      if (!rst_n) begin
        since_dump[ch] <= RACE_CYCLES + 1;
        since_commit[ch] <= RACE_CYCLES + 1;
        commit_open[ch] <= 0;
      end else begin
        if (since_dump[ch] <= RACE_CYCLES) since_dump[ch] <= since_dump[ch] + 1;
        if (since_commit[ch] <= RACE_CYCLES) since_commit[ch] <= since_commit[ch] + 1;
      end
    end
    if (rst_n && dump_take) begin
      since_dump[dump_ch] <= 1;
      commit_open[dump_ch] <= 0;
    end
    if (rst_n && commit_take && commit_kind == `ITZ_CMD_UPDATE) begin
      since_commit[commit_ch] <= 1;
      commit_open[commit_ch] <= 1;
    end
  end

  // Stop or release arriving with one dump in the engine and another waiting in the FIFO
  cov_stop_dump_engine_fifo: cover property (@(posedge clk)
      rst_n && commit_take && commit_kind == `ITZ_CMD_STOP && held > 0 && dump_valid);

  // Dump of a stopping channel reaching the engine after its stop commit
  cov_stop_dump_in_flight: cover property (@(posedge clk) rst_n && dump_take && stopping[dump_ch]);

  // Update commit taken a few cycles before or after a dump of its channel
  cov_commit_before_dump: cover property (@(posedge clk)
      rst_n && dump_take && commit_open[dump_ch] && since_commit[dump_ch] <= RACE_CYCLES);
  cov_commit_after_dump: cover property (@(posedge clk)
      rst_n && commit_take && commit_kind == `ITZ_CMD_UPDATE && since_dump[commit_ch] <= RACE_CYCLES);

endmodule

// Epochs next to a code period end inside a 20-period integration
module itz_cover_epoch (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   cmd_valid,
    input logic                   cmd_ready,
    input logic [            1:0] cmd_kind,
    input logic [  `ITZ_CH_W-1:0] cmd_ch,
    input logic [            5:0] cmd_slot,
    input logic [            4:0] cmd_int_len,
    input logic [           63:0] cmd_code_freq,
    input logic [            7:0] code_rd_ack,
    input logic [        8*6-1:0] code_rd_slot,
    input logic [           12:0] code_rd_len,
    input logic                   dump_valid,
    input logic                   dump_ready,
    input logic [  `ITZ_CH_W-1:0] dump_ch,
    input logic [`ITZ_SIDX_W-1:0] dump_sample,
    input logic                   epoch_post_valid,
    input logic [`ITZ_SIDX_W-1:0] epoch_post_sample,
    input logic                   latch_rd_en,
    input logic [  `ITZ_CH_W-1:0] latch_rd_ch,
    input logic [          191:0] latch_rd_data
);

  typedef enum int {
    WrapNone,
    WrapBefore,
    WrapAt,
    WrapAfter
  } wrap_t;

  // Keep each slot's length, each channel's slot, code rate and integration from the start commands
  logic [12:0] slot_len[64];
  logic [5:0] chan_slot[`ITZ_NUM_CH];
  logic [31:0] chan_rate[`ITZ_NUM_CH];
  logic [4:0] chan_int_len[`ITZ_NUM_CH];
  always @(posedge clk) begin
    for (int k = 0; k < 8; k++) if (code_rd_ack[k]) slot_len[code_rd_slot[6*k+:6]] <= code_rd_len;
    if (cmd_valid && cmd_ready && cmd_kind == `ITZ_CMD_START) begin
      chan_slot[cmd_ch] <= cmd_slot;
      chan_rate[cmd_ch] <= cmd_code_freq[63:32];
      chan_int_len[cmd_ch] <= cmd_int_len;
    end
  end

  // Classify each latched code phase against the period end at S_e
  logic [`ITZ_SIDX_W-1:0] epoch_sample = '0;
  logic read_valid = 0;
  logic [`ITZ_CH_W-1:0] read_ch = '0;
  always @(posedge clk) begin
    if (epoch_post_valid) epoch_sample <= epoch_post_sample;
    read_valid <= rst_n && latch_rd_en;
    read_ch <= latch_rd_ch;
  end

  function automatic wrap_t classify(input logic [11:0] chip, input logic [31:0] frac, input logic [31:0] rate,
                                     input logic [12:0] len);
    if (chip == 0 && 33'(frac) <= 33'(rate)) return WrapAt;
    if (chip == 0 && 33'(frac) <= 33'(rate) * 2 + 1) return WrapAfter;
    if (13'(chip) == len - 1 && 33'(frac) + 33'(rate) + 1 >= 33'h1_0000_0000) return WrapBefore;
    return WrapNone;
  endfunction

  // Hold each candidate until the channel's next dump shows whether S_e was an integration boundary
  wrap_t pending[`ITZ_NUM_CH];
  logic [`ITZ_SIDX_W-1:0] pending_sample[`ITZ_NUM_CH];
  wrap_t wrap_hit = WrapNone;
  wrap_t kind;
  always @(posedge clk) begin
    wrap_hit <= WrapNone;
    if (!rst_n) begin
      for (int ch = 0; ch < `ITZ_NUM_CH; ch++) pending[ch] <= WrapNone;
    end else begin
      // A dump within two samples of S_e ends the integration there, and an earlier one decides nothing
      if (dump_valid && dump_ready && pending[dump_ch] != WrapNone && dump_sample + 2 >= pending_sample[dump_ch]) begin
        if (dump_sample > pending_sample[dump_ch] + 2) wrap_hit <= pending[dump_ch];
        pending[dump_ch] <= WrapNone;
      end
      if (read_valid && chan_int_len[read_ch] == 5'd20) begin
        // Assign apart from the declaration, which a static block would evaluate only once
        kind = classify(latch_rd_data[43:32], latch_rd_data[31:0], chan_rate[read_ch], slot_len[chan_slot[read_ch]]);
        if (kind != WrapNone) begin
          pending[read_ch] <= kind;
          pending_sample[read_ch] <= epoch_sample;
        end
      end
    end
  end

  cov_epoch_before_code_end: cover property (@(posedge clk) rst_n && wrap_hit == WrapBefore);
  cov_epoch_at_code_end: cover property (@(posedge clk) rst_n && wrap_hit == WrapAt);
  cov_epoch_after_code_end: cover property (@(posedge clk) rst_n && wrap_hit == WrapAfter);

endmodule

bind itz_gnss itz_cover_top u_cover_top (.*);
bind itz_cacq_queue itz_cover_queue #(.DEPTH_LOG2(DEPTH_LOG2)) u_cover_queue (.*);
bind itz_trk itz_cover_chan u_cover_chan (.*);
bind itz_facq itz_cover_facq u_cover_facq (.*);
bind itz_loop itz_cover_loop u_cover_loop (.*);
bind itz_trk itz_cover_epoch u_cover_epoch (.*);
