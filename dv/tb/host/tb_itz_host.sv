// itz_host unit testbench

`timescale 1ns / 1ps

`include "itz_defs.vh"

bind itz_host itz_apb_sva #(
    .ADDR_W  (16),
    .MAX_WAIT(16)
) u_apb_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (s_apb_psel),
    .penable(s_apb_penable),
    .pwrite (s_apb_pwrite),
    .paddr  (s_apb_paddr),
    .pwdata (s_apb_pwdata),
    .pstrb  (s_apb_pstrb),
    .prdata (s_apb_prdata),
    .pready (s_apb_pready),
    .pslverr(s_apb_pslverr)
);

bind itz_host itz_axi_wr_sva #(
    .ADDR_W (AXI_ADDR_W),
    .MAX_OUT(4)
) u_axi_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .awid   (m_axi_awid),
    .awaddr (m_axi_awaddr),
    .awlen  (m_axi_awlen),
    .awsize (m_axi_awsize),
    .awburst(m_axi_awburst),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .wdata  (m_axi_wdata),
    .wlast  (m_axi_wlast),
    .bvalid (m_axi_bvalid),
    .bready (m_axi_bready)
);

bind itz_host itz_host_sva u_host_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .commit_valid  (commit_valid),
    .commit_ready  (commit_ready),
    .commit_ch     (commit_ch),
    .commit_kind   (commit_kind),
    .commit_mask   (commit_mask),
    .claim_req     (claim_req),
    .claim_grant   (claim_grant),
    .claim_ch      (claim_ch),
    .return_valid  (return_valid),
    .return_ok     (return_ok),
    .revoke_valid  (revoke_valid),
    .revoke_ch     (revoke_ch),
    .owner         (owner),
    .irq_raw       (irq_raw),
    .irq_enable    (irq_enable),
    .irq           (irq),
    .outstanding   (u_dma.outstanding_reg),
    .meas_count    (u_dma.u_ring_meas.count_reg),
    .nav_count     (u_dma.u_ring_nav.count_reg),
    .acq_count     (u_dma.u_ring_acq.count_reg),
    .meas_full     (u_dma.u_ring_meas.mem_full),
    .meas_rec_ready(meas_rec_ready)
);

module tb_itz_host;

  localparam int AW = 40;
  localparam int NUM_CH = 48;
  localparam longint WATCHDOG = 800000;

  // Register offsets
  localparam bit [15:0] R_ID = 16'h000, R_BUILD = 16'h004, R_CTRL = 16'h008, R_VERSION = 16'h00C;
  localparam bit [15:0] R_IRQ_RAW = 16'h010, R_IRQ_ENABLE = 16'h014, R_IRQ_STATUS = 16'h018;
  localparam bit [15:0] R_SAMPLE_LO = 16'h028, R_SAMPLE_HI = 16'h02C;
  localparam bit [15:0] R_SNAP_CTRL = 16'h040, R_SNAP_STATUS = 16'h044;
  localparam bit [15:0] R_SRCH_CTRL = 16'h094, R_SRCH_STATUS = 16'h098;
  localparam bit [15:0] R_MEAS_STATUS = 16'h0D0, R_EPOCH_COUNT = 16'h0D4;
  localparam bit [15:0] R_OVERRUN_LO = 16'h0E4, R_OVERRUN_HI = 16'h0E8;
  localparam bit [15:0] R_CODE_SLOT = 16'h200, R_CODE_DATA = 16'h204, R_CODE_LEN = 16'h208;
  localparam bit [15:0] R_CODE_GEN = 16'h20C, R_CODE_SEC_LEN = 16'h210, R_CODE_SEC0 = 16'h214;
  localparam bit [15:0] R_CODE_STATUS = 16'h224;
  localparam bit [15:0] R_CLAIM_LO = 16'hF00, R_CLAIM_HI = 16'hF04;
  localparam bit [15:0] R_RELEASE_LO = 16'hF08, R_RELEASE_HI = 16'hF0C;
  localparam bit [15:0] R_FREE_LO = 16'hF10, R_FINE_LO = 16'hF18, R_HOST_LO = 16'hF20;
  localparam bit [15:0] R_HOST_HI = 16'hF24;
  localparam bit [15:0] R_OVERRUN_COUNT = 16'h0D8, R_FE_ERROR_COUNT = 16'h0F8;
  localparam bit [15:0] R_AGC_CFG = 16'h240, R_AGC_STATUS = 16'h244;
  localparam bit [15:0] R_AGC_I_HIST0 = 16'h260, R_AGC_Q_HIST0 = 16'h280;

  // Clock, reset, watchdog
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  always #1 clk = ~clk;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "FAIL watchdog: %0d cycles", cycle);
  end

  // DUT signals
  logic psel = 0, penable = 0, pwrite = 0;
  logic [15:0] paddr = 0;
  logic [31:0] pwdata = 0;
  logic [ 3:0] pstrb = 0;
  logic [31:0] prdata;
  logic pready, pslverr;
  logic awvalid, awready = 0, wvalid, wready = 0, wlast, bvalid = 0, bready;
  logic [3:0] awid, awcache, awqos;
  logic [AW-1:0] awaddr;
  logic [7:0] awlen, wstrb;
  logic [2:0] awsize, awprot;
  logic [1:0] awburst, bresp = 0;
  logic awlock;
  logic [63:0] wdata;
  logic irq;
  logic [17:0] irq_events = 0;
  logic [4:0] cfg_agc_window;
  logic cfg_agc_restart;
  logic [167:0] agc_i_count = 0, agc_q_count = 0;
  logic cfg_fe_enable, cfg_fine_enable, cfg_meas_enable;
  logic [1:0] cfg_fe_bits;
  logic [3:0] cfg_fe_shift, cfg_rs_shift, cfg_fa_nf_log2;
  logic [31:0] cfg_fe_if_freq, cfg_rs_sb_freq, cfg_rs_rate, cfg_sync;
  logic [63:0] cfg_nom_code_freq;
  logic [63:0] cfg_hz_to_nco;
  logic [ 9:0] cfg_fa_t_ms;
  logic [ 4:0] cfg_fa_nb;
  logic [ 6:0] cfg_fa_nb0;
  logic [15:0] cfg_fa_rate_thr, cfg_fa_res_thr;
  logic [1023:0] cfg_loop_coef;
  logic [47:0] smp_count = 0;
  logic snap_cmd_valid;
  logic [13:0] snap_cmd_words;
  logic snap_busy = 0;
  logic [31:0] snap_tag_epoch = 0, snap_tag_phase = 0;
  logic [47:0] snap_tag_sample = 0;
  logic srch_cmd_valid, srch_abort;
  logic [5:0] srch_slot, srch_blocks;
  logic [3:0] srch_log2n, srch_dedup;
  logic [ 1:0] srch_sideband;
  logic [13:0] srch_sb_rot;
  logic [ 2:0] srch_mask_count;
  logic [55:0] srch_mask_lo, srch_mask_hi;
  logic [31:0] srch_dop_start, srch_dop_step, srch_dop_start_hz, srch_dop_step_hz;
  logic [ 7:0] srch_dop_count;
  logic [15:0] srch_threshold;
  logic [31:0] srch_code_inc;
  logic [47:0] srch_fine_start;
  logic srch_busy = 0, srch_done = 0, srch_aborted = 0, srch_refused = 0;
  logic [15:0] srch_id = 0;
  logic [7:0] srch_cand_count = 0;
  logic [31:0] srch_cycles = 0;
  logic code_wr_valid;
  logic [2:0] code_wr_kind;
  logic [5:0] code_wr_slot;
  logic [6:0] code_wr_index;
  logic [31:0] code_wr_data;
  logic code_wr_ack = 0, code_wr_err = 0, code_gen_busy = 0;
  logic claim_req = 0, claim_grant;
  logic [5:0] claim_ch;
  logic [7:0] claim_tag;
  logic return_valid = 0;
  logic [5:0] return_ch = 0;
  logic [7:0] return_tag = 0;
  logic return_ok, revoke_valid;
  logic [5:0] revoke_ch;
  logic commit_valid, commit_ready = 0;
  logic [ 5:0] commit_ch;
  logic [ 1:0] commit_kind;
  logic [11:0] commit_mask;
  logic [1:0] commit_mode, commit_loop_set;
  logic [ 5:0] commit_slot;
  logic [ 4:0] commit_int_len;
  logic [15:0] commit_spacing;
  logic [63:0] commit_carr_freq, commit_code_freq;
  logic [31:0] commit_carr_rate, commit_carr_jerk, commit_carr_phase, commit_code_frac;
  logic [11:0] commit_code_chip;
  logic [ 6:0] commit_sec_index;
  logic [47:0] commit_start;
  logic commit_done_valid = 0, commit_done_cancelled = 0;
  logic [5:0] commit_done_ch = 0;
  logic [47:0] commit_done_sample = 0;
  logic stop_valid = 0;
  logic [5:0] stop_ch = 0;
  logic [1:0] stop_reason = 0;
  logic [47:0] chan_active = 0;
  logic [767:0] chan_status = 0;
  logic [383:0] nav_drop_count = 0;
  logic [143:0] sync_status = 0;
  logic [31:0] lane_busy_count = 0;
  logic [7:0] meas_status = 0;
  logic [31:0] epoch_count = 0;
  logic rec_valid[3];
  logic rec_ready[3];
  logic [255:0] rec_data[3];

  initial begin
    for (int r = 0; r < 3; r++) begin
      rec_valid[r] = 0;
      rec_data[r]  = 0;
    end
  end

  itz_host #(
      .HIGH_DYNAMIC(1),
      .AXI_ADDR_W  (AW)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_apb_psel           (psel),
      .s_apb_penable        (penable),
      .s_apb_pwrite         (pwrite),
      .s_apb_paddr          (paddr),
      .s_apb_pwdata         (pwdata),
      .s_apb_pstrb          (pstrb),
      .s_apb_pprot          (3'd0),
      .s_apb_prdata         (prdata),
      .s_apb_pready         (pready),
      .s_apb_pslverr        (pslverr),
      .m_axi_awvalid        (awvalid),
      .m_axi_awready        (awready),
      .m_axi_awid           (awid),
      .m_axi_awaddr         (awaddr),
      .m_axi_awlen          (awlen),
      .m_axi_awsize         (awsize),
      .m_axi_awburst        (awburst),
      .m_axi_awlock         (awlock),
      .m_axi_awcache        (awcache),
      .m_axi_awprot         (awprot),
      .m_axi_awqos          (awqos),
      .m_axi_wvalid         (wvalid),
      .m_axi_wready         (wready),
      .m_axi_wdata          (wdata),
      .m_axi_wstrb          (wstrb),
      .m_axi_wlast          (wlast),
      .m_axi_bvalid         (bvalid),
      .m_axi_bready         (bready),
      .m_axi_bid            (4'd0),
      .m_axi_bresp          (bresp),
      .irq                  (irq),
      .irq_events           (irq_events),
      .cfg_fe_enable        (cfg_fe_enable),
      .cfg_fe_bits          (cfg_fe_bits),
      .cfg_fe_shift         (cfg_fe_shift),
      .cfg_fe_if_freq       (cfg_fe_if_freq),
      .cfg_rs_sb_freq       (cfg_rs_sb_freq),
      .cfg_rs_rate          (cfg_rs_rate),
      .cfg_rs_shift         (cfg_rs_shift),
      .cfg_fine_enable      (cfg_fine_enable),
      .cfg_meas_enable      (cfg_meas_enable),
      .cfg_nom_code_freq    (cfg_nom_code_freq),
      .cfg_hz_to_nco        (cfg_hz_to_nco),
      .cfg_fa_t_ms          (cfg_fa_t_ms),
      .cfg_fa_nb            (cfg_fa_nb),
      .cfg_fa_nb0           (cfg_fa_nb0),
      .cfg_fa_nf_log2       (cfg_fa_nf_log2),
      .cfg_fa_rate_thr      (cfg_fa_rate_thr),
      .cfg_fa_res_thr       (cfg_fa_res_thr),
      .cfg_loop_coef        (cfg_loop_coef),
      .cfg_sync             (cfg_sync),
      .cfg_agc_window       (cfg_agc_window),
      .cfg_agc_restart      (cfg_agc_restart),
      .smp_count            (smp_count),
      .agc_i_count          (agc_i_count),
      .agc_q_count          (agc_q_count),
      .snap_cmd_valid       (snap_cmd_valid),
      .snap_cmd_words       (snap_cmd_words),
      .snap_busy            (snap_busy),
      .snap_tag_epoch       (snap_tag_epoch),
      .snap_tag_sample      (snap_tag_sample),
      .snap_tag_phase       (snap_tag_phase),
      .srch_cmd_valid       (srch_cmd_valid),
      .srch_abort           (srch_abort),
      .srch_slot            (srch_slot),
      .srch_log2n           (srch_log2n),
      .srch_blocks          (srch_blocks),
      .srch_sideband        (srch_sideband),
      .srch_sb_rot          (srch_sb_rot),
      .srch_mask_count      (srch_mask_count),
      .srch_mask_lo         (srch_mask_lo),
      .srch_mask_hi         (srch_mask_hi),
      .srch_dop_start       (srch_dop_start),
      .srch_dop_step        (srch_dop_step),
      .srch_dop_start_hz    (srch_dop_start_hz),
      .srch_dop_step_hz     (srch_dop_step_hz),
      .srch_dop_count       (srch_dop_count),
      .srch_threshold       (srch_threshold),
      .srch_code_inc        (srch_code_inc),
      .srch_dedup           (srch_dedup),
      .srch_fine_start      (srch_fine_start),
      .srch_busy            (srch_busy),
      .srch_done            (srch_done),
      .srch_aborted         (srch_aborted),
      .srch_refused         (srch_refused),
      .srch_id              (srch_id),
      .srch_cand_count      (srch_cand_count),
      .srch_cycles          (srch_cycles),
      .code_wr_valid        (code_wr_valid),
      .code_wr_kind         (code_wr_kind),
      .code_wr_slot         (code_wr_slot),
      .code_wr_index        (code_wr_index),
      .code_wr_data         (code_wr_data),
      .code_wr_ack          (code_wr_ack),
      .code_wr_err          (code_wr_err),
      .code_gen_busy        (code_gen_busy),
      .claim_req            (claim_req),
      .claim_grant          (claim_grant),
      .claim_ch             (claim_ch),
      .claim_tag            (claim_tag),
      .return_valid         (return_valid),
      .return_ch            (return_ch),
      .return_tag           (return_tag),
      .return_ok            (return_ok),
      .revoke_valid         (revoke_valid),
      .revoke_ch            (revoke_ch),
      .commit_valid         (commit_valid),
      .commit_ready         (commit_ready),
      .commit_ch            (commit_ch),
      .commit_kind          (commit_kind),
      .commit_mask          (commit_mask),
      .commit_mode          (commit_mode),
      .commit_slot          (commit_slot),
      .commit_int_len       (commit_int_len),
      .commit_spacing       (commit_spacing),
      .commit_loop_set      (commit_loop_set),
      .commit_carr_freq     (commit_carr_freq),
      .commit_carr_rate     (commit_carr_rate),
      .commit_carr_jerk     (commit_carr_jerk),
      .commit_carr_phase    (commit_carr_phase),
      .commit_code_chip     (commit_code_chip),
      .commit_code_frac     (commit_code_frac),
      .commit_code_freq     (commit_code_freq),
      .commit_sec_index     (commit_sec_index),
      .commit_start         (commit_start),
      .commit_done_valid    (commit_done_valid),
      .commit_done_ch       (commit_done_ch),
      .commit_done_cancelled(commit_done_cancelled),
      .commit_done_sample   (commit_done_sample),
      .stop_valid           (stop_valid),
      .stop_ch              (stop_ch),
      .stop_reason          (stop_reason),
      .chan_active          (chan_active),
      .chan_status          (chan_status),
      .nav_drop_count       (nav_drop_count),
      .sync_status          (sync_status),
      .lane_busy_count      (lane_busy_count),
      .meas_status          (meas_status),
      .epoch_count          (epoch_count),
      .meas_rec_valid       (rec_valid[0]),
      .meas_rec_ready       (rec_ready[0]),
      .meas_rec_data        (rec_data[0]),
      .nav_rec_valid        (rec_valid[1]),
      .nav_rec_ready        (rec_ready[1]),
      .nav_rec_data         (rec_data[1]),
      .acq_rec_valid        (rec_valid[2]),
      .acq_rec_ready        (rec_ready[2]),
      .acq_rec_data         (rec_data[2])
  );

  int errors = 0;

  function automatic void check(bit ok, string what);
    if (!ok) $fatal(1, "FAIL %s (cycle %0d)", what, cycle);
  endfunction

  // ---------------------------------------------------------------- APB requester
  bit claim_at_setup = 0;

  task automatic apb(input bit wr, input bit [15:0] addr, input bit [31:0] data,
                     input bit [3:0] strb, output bit [31:0] rdata, output bit err);
    int waits;
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = wr;
    paddr = addr;
    pwdata = wr ? data : $urandom;
    pstrb = wr ? strb : 4'd0;
    if (claim_at_setup) claim_req = 1;
    @(negedge clk);
    penable = 1;
    claim_req = 0;
    waits = 0;
    do begin
      @(negedge clk);
      waits++;
      check(waits <= 16, $sformatf("APB access at %h waited %0d cycles", addr, waits));
    end while (!pready);
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    psel <= 0;
    penable <= 0;
  endtask

  task automatic wr32(input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb = 4'hF);
    bit [31:0] rd;
    bit err;
    apb(1, addr, data, strb, rd, err);
    check(!err, $sformatf("write %h = %h refused", addr, data));
  endtask

  task automatic wr_refused(input bit [15:0] addr, input bit [31:0] data);
    bit [31:0] rd;
    bit err;
    apb(1, addr, data, 4'hF, rd, err);
    check(err, $sformatf("write %h = %h not refused", addr, data));
  endtask

  task automatic rd32(input bit [15:0] addr, output bit [31:0] data);
    bit err;
    apb(0, addr, 0, 0, data, err);
    check(!err, $sformatf("read %h refused", addr));
  endtask

  task automatic rd_expect(input bit [15:0] addr, input bit [31:0] exp, input string what);
    bit [31:0] d;
    rd32(addr, d);
    check(d === exp, $sformatf("%s: read %h = %h, expected %h", what, addr, d, exp));
  endtask

  function automatic bit [15:0] ch_addr(int c, int off);
    return 16'h1000 + 16'(c * 64 + off);
  endfunction

  function automatic bit [31:0] byte_mask(bit [3:0] s);
    return {{8{s[3]}}, {8{s[2]}}, {8{s[1]}}, {8{s[0]}}};
  endfunction

  // ---------------------------------------------------------------- loop engine stub
  typedef struct {
    int ch;
    int kind;
    bit [11:0] mask;
    bit [1:0] mode;
    bit [5:0] slot;
    bit [4:0] int_len;
    bit [15:0] spacing;
    bit [1:0] loop_set;
    bit [63:0] carr_freq;
    bit [31:0] carr_rate;
    bit [31:0] carr_jerk;
    bit [31:0] carr_phase;
    bit [11:0] code_chip;
    bit [31:0] code_frac;
    bit [63:0] code_freq;
    bit [6:0] sec;
    bit [47:0] start;
  } commit_t;

  commit_t commits[$];
  bit commit_stall = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      commit_ready = 0;
    end else begin
      commit_ready = !commit_stall && (($urandom % 4) != 0);
      if (commit_valid && commit_ready) begin
        commit_t c;
        c.ch = commit_ch;
        c.kind = commit_kind;
        c.mask = commit_mask;
        c.mode = commit_mode;
        c.slot = commit_slot;
        c.int_len = commit_int_len;
        c.spacing = commit_spacing;
        c.loop_set = commit_loop_set;
        c.carr_freq = commit_carr_freq;
        c.carr_rate = commit_carr_rate;
        c.carr_jerk = commit_carr_jerk;
        c.carr_phase = commit_carr_phase;
        c.code_chip = commit_code_chip;
        c.code_frac = commit_code_frac;
        c.code_freq = commit_code_freq;
        c.sec = commit_sec_index;
        c.start = commit_start;
        commits.push_back(c);
      end
    end
  end

  task automatic commit_done(int ch, bit cancelled, bit [47:0] sample);
    @(negedge clk);
    commit_done_valid = 1;
    commit_done_ch = 6'(ch);
    commit_done_cancelled = cancelled;
    commit_done_sample = sample;
    @(negedge clk);
    commit_done_valid = 0;
  endtask

  // ---------------------------------------------------------------- code unit stub
  typedef struct {
    int kind;
    int slot;
    int index;
    bit [31:0] data;
    bit err;
  } code_t;

  code_t code_log[$];
  bit [63:0] slot_in_use = 0;
  int code_delay = 0;

  always @(negedge clk) begin
    code_wr_ack = 0;
    code_wr_err = 0;
    if (rst_n && code_wr_valid) begin
      if (code_delay == 0) begin
        code_t e;
        code_wr_ack = 1;
        code_wr_err = slot_in_use[code_wr_slot];
        e.kind = code_wr_kind;
        e.slot = code_wr_slot;
        e.index = code_wr_index;
        e.data = code_wr_data;
        e.err = code_wr_err;
        code_log.push_back(e);
        code_delay = $urandom % 9;
      end else begin
        code_delay--;
      end
    end
  end

  // ---------------------------------------------------------------- AXI memory model
  typedef struct {
    bit [AW-1:0] addr;
    int ring;
    bit [1:0] resp;
  } aw_t;

  typedef struct {
    bit [AW-1:0] addr;
    bit [1:0] resp;
    bit [63:0] beats[4];
    longint due;
    int ring;
  } burst_t;

  bit [63:0] mem[bit [AW-1:0]];
  aw_t aw_q[$];
  burst_t b_q[$];
  bit [63:0] w_beats[4];
  int w_beat = 0;
  int aw_ready_pct = 70;
  int w_ready_pct = 70;
  int b_delay_max = 12;
  longint last_due = 0;
  int nav_aw_count = 0;
  int fail_nav_aw = -1;
  int failures_sent = 0;
  bit b_taken = 0;
  bit b_hold = 0;
  int b_ring_sent = -1;
  int error_ring = -1;
  int later_at_error = 0;
  bit [AW-1:0] ring_base[3];
  int ring_log2[3];

  function automatic int ring_of(bit [AW-1:0] a);
    for (int r = 0; r < 3; r++) begin
      if (a >= ring_base[r] && a < ring_base[r] + (AW'(32) << ring_log2[r])) return r;
    end
    return -1;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      awready = 0;
      wready  = 0;
      bvalid  = 0;
      aw_q.delete();
      b_q.delete();
      w_beat   = 0;
      last_due = 0;
      b_taken  = 0;
    end else begin
      // Address channel
      awready = ($urandom % 100) < aw_ready_pct;
      if (awvalid && awready) begin
        aw_t a;
        a.addr = awaddr;
        a.ring = ring_of(awaddr);
        a.resp = a.ring == error_ring ? 2'b10 : 2'b00;
        check(a.ring >= 0, $sformatf("AW address %h outside every ring", awaddr));
        check(awlen == 3 && awsize == 3 && awburst == 1 && awid == 0, "AW burst shape");
        if (a.ring == 1) nav_aw_count++;
        aw_q.push_back(a);
      end

      // Data channel
      wready = ($urandom % 100) < w_ready_pct;
      if (wvalid && wready) begin
        check(aw_q.size() > 0, "W beat without an address");
        check(wstrb == 8'hFF, "partial write strobe");
        w_beats[w_beat] = wdata;
        check(wlast == (w_beat == 3), "wlast position");
        if (wlast) begin
          burst_t b;
          aw_t a;
          a = aw_q.pop_front();
          b.addr = a.addr;
          b.resp = a.resp;
          b.ring = a.ring;
          b.beats = w_beats;
          b.due = cycle + ($urandom % (b_delay_max + 1));
          if (b.due < last_due) b.due = last_due;
          last_due = b.due;
          b_q.push_back(b);
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end

      // Response channel, memory written only when the response is sent
      if (b_taken) begin
        bvalid  = 0;
        b_taken = 0;
      end
      if (!bvalid && !b_hold && b_q.size() > 0 && b_q[0].due <= cycle) begin
        // Fail one navigation record once at least two later ones are outstanding
        if (fail_nav_aw >= 0 && failures_sent == 0 && b_q[0].ring == 1 &&
            nav_aw_count >= fail_nav_aw) begin
          int later;
          later = 0;
          for (int k = 1; k < b_q.size(); k++) if (b_q[k].ring == 1) later++;
          foreach (aw_q[k]) if (aw_q[k].ring == 1) later++;
          if (later >= 2) b_q[0].resp = 2'b10;
        end
        bvalid = 1;
        bresp  = b_q[0].resp;
      end
      if (bvalid && bready) begin
        burst_t b;
        b = b_q.pop_front();
        b_ring_sent = b.ring;
        if (b.resp == 2'b00) begin
          for (int k = 0; k < 4; k++) mem[b.addr+AW'(8*k)] = b.beats[k];
        end else begin
          int later;
          later = 0;
          foreach (b_q[k]) if (b_q[k].ring == 1) later++;
          foreach (aw_q[k]) if (aw_q[k].ring == 1) later++;
          failures_sent++;
          later_at_error = later + ((wvalid && w_beat > 0) ? 1 : 0);
          $display("[%0d] error response sent, %0d later navigation records outstanding", cycle,
                   later_at_error);
        end
        b_taken = 1;
      end
    end
  end

  // ---------------------------------------------------------------- record sources
  bit [255:0] expected[3][int];
  int src_total[3];
  int src_sent[3];
  int src_gap[3];
  int phase_id = 0;

  function automatic bit [255:0] make_record(int r, int seq);
    bit [255:0] d;
    d[7:0]   = 8'h10 + 8'(r);
    d[15:8]  = 8'(phase_id);
    d[31:16] = 16'($urandom);
    d[63:32] = 32'(seq);
    for (int k = 64; k < 256; k += 32) d[k+:32] = $urandom;
    return d;
  endfunction

  task automatic source(int r);
    @(negedge clk);
    for (int s = 0; s < src_total[r]; s++) begin
      bit [255:0] d = make_record(r, s);
      int gap = $urandom % (src_gap[r] + 1);
      expected[r][s] = d;
      if (gap > 0) begin
        rec_valid[r] = 0;
        repeat (gap) @(negedge clk);
      end
      rec_valid[r] = 1;
      rec_data[r]  = d;
      while (!rec_ready[r]) @(negedge clk);
      src_sent[r]++;
      @(negedge clk);
    end
    rec_valid[r] = 0;
  endtask

  // ---------------------------------------------------------------- ring software
  int sw_rd[3];
  int next_seq[3];
  int gaps[3];
  bit seen_full[3];
  int halts_seen[3];
  int restarts[3];
  int recv[3];
  int dropped_seen[3];

  function automatic bit [15:0] ring_reg(int r, int off);
    return 16'h180 + 16'(32 * r + off);
  endfunction

  task automatic ring_setup(int r, bit [AW-1:0] base, int log2);
    ring_base[r] = base;
    ring_log2[r] = log2;
    wr32(ring_reg(r, 'h14), 0);
    wr32(ring_reg(r, 'h00), base[31:0]);
    wr32(ring_reg(r, 'h04), 32'(base[AW-1:32]));
    wr32(ring_reg(r, 'h08), log2);
    wr32(ring_reg(r, 'h10), 0);
    wr32(ring_reg(r, 'h14), 1);
    rd_expect(ring_reg(r, 'h0C), 0, "RING_WR after enable");
    sw_rd[r] = 0;
    next_seq[r] = 0;
    gaps[r] = 0;
    recv[r] = 0;
    dropped_seen[r] = 0;
  endtask

  task automatic ring_drain(int r);
    bit [31:0] wr_idx;
    bit [31:0] status;
    int size = 1 << ring_log2[r];
    int mask2 = 2 * size - 1;
    rd32(ring_reg(r, 'h18), status);
    dropped_seen[r] = int'(status[31:16]);
    if (status[1]) seen_full[r] = 1;
    if (status[0]) begin
      bit [31:0] raw;
      halts_seen[r]++;
      rd32(R_IRQ_RAW, raw);
      check(raw[9+r], $sformatf("ring %0d halted without IRQ_RAW bit %0d", r, 9 + r));
      wr32(R_IRQ_RAW, 32'(1) << (9 + r));
      $display("[%0d] ring %0d halted at write index %0d, restarting", cycle, r, sw_rd[r]);
      wr32(ring_reg(r, 'h14), 32'h3);
      restarts[r]++;
    end
    rd32(ring_reg(r, 'h0C), wr_idx);
    while (sw_rd[r] != int'(wr_idx)) begin
      bit [255:0] got;
      int seq;
      bit [AW-1:0] a = ring_base[r] + AW'(32 * (sw_rd[r] % size));
      for (int k = 0; k < 4; k++) begin
        check(mem.exists(a + AW'(8 * k)), $sformatf("ring %0d index %0d not written", r, sw_rd[r]));
        got[64*k+:64] = mem[a+AW'(8*k)];
      end
      seq = int'(got[63:32]);
      check(got[7:0] == 8'h10 + 8'(r) && got[15:8] == 8'(phase_id), $sformatf(
            "ring %0d index %0d holds a foreign record %h", r, sw_rd[r], got[15:0]));
      if (r == 0) begin
        check(seq >= next_seq[r], $sformatf("meas record %0d after %0d", seq, next_seq[r]));
        gaps[r] += seq - next_seq[r];
      end else begin
        check(seq == next_seq[r], $sformatf("ring %0d record %0d, expected %0d", r, seq, next_seq[r]
              ));
      end
      check(expected[r].exists(seq) && got == expected[r][seq], $sformatf(
            "ring %0d record %0d content", r, seq));
      next_seq[r] = seq + 1;
      recv[r]++;
      sw_rd[r] = (sw_rd[r] + 1) & mask2;
    end
    wr32(ring_reg(r, 'h10), 32'(sw_rd[r]));
  endtask

  task automatic run_dma(int n_meas, int n_nav, int n_acq, int slow_phases);
    bit [31:0] st;
    int dropped;
    src_total = '{n_meas, n_nav, n_acq};
    src_sent  = '{0, 0, 0};
    fork
      source(0);
      source(1);
      source(2);
      begin
        while (1) begin
          for (int r = 0; r < 3; r++) ring_drain(r);
          // Pause the software now and then so that every ring fills up
          if (slow_phases > 0 && ($urandom % 8) == 0) begin
            repeat (300 + $urandom % 300) @(negedge clk);
            slow_phases--;
          end else begin
            repeat ($urandom % 40) @(negedge clk);
          end
          if (src_sent[0] == n_meas && src_sent[1] == n_nav && src_sent[2] == n_acq &&
              next_seq[1] == n_nav && next_seq[2] == n_acq &&
              recv[0] + dropped_seen[0] == n_meas) begin
            break;
          end
        end
      end
    join
    rd32(ring_reg(0, 'h18), st);
    dropped = int'(st[31:16]);
    gaps[0] += n_meas - next_seq[0];
    $display("[%0d] DMA: meas %0d written %0d dropped, nav %0d, acq %0d, halts %0d/%0d/%0d", cycle,
             n_meas - gaps[0], dropped, next_seq[1], next_seq[2], halts_seen[0], halts_seen[1],
             halts_seen[2]);
    check(dropped == gaps[0], $sformatf(
          "meas dropped counter %0d, missing records %0d", dropped, gaps[0]));
  endtask

  // Disable a ring while its source offers a record every cycle
  int offered_at_disable;
  int outstanding_at_disable;

  always @(posedge clk) begin
    if (rst_n && (dut.u_dma.u_ring_meas.disable_now || dut.u_dma.u_ring_nav.disable_now) &&
        dut.u_dma.outstanding_reg != 0)
      outstanding_at_disable++;
    if (rst_n && dut.u_dma.u_ring_meas.disable_now && !dut.u_dma.u_ring_meas.took_reg &&
        rec_valid[0])
      offered_at_disable++;
    if (rst_n && dut.u_dma.u_ring_nav.disable_now && !dut.u_dma.u_ring_nav.took_reg &&
        rec_valid[1])
      offered_at_disable++;
  end

  task automatic test_ring_disable();
    $display("[%0d] ring disabled while records arrive", cycle);
    phase_id = 4;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    b_delay_max = 3;
    offered_at_disable = 0;
    outstanding_at_disable = 0;
    for (int trial = 0; trial < 16; trial++) begin
      int r = trial % 2;
      int accepted = 0;
      bit stop_source = 0;
      bit [31:0] wr_idx;
      bit [31:0] status;
      ring_setup(r, 40'h00_0007_0000 + 40'h1000 * r, 5);
      fork
        begin
          @(negedge clk);
          while (!stop_source) begin
            rec_valid[r] = 1;
            rec_data[r]  = make_record(r, accepted);
            if (rec_ready[r]) accepted++;
            @(negedge clk);
          end
          rec_valid[r] = 0;
        end
        begin
          repeat (12 + trial / 2 + $urandom % 4) @(negedge clk);
          wr32(ring_reg(r, 'h14), 0);
          repeat (4) @(posedge clk);
          stop_source = 1;
        end
      join
      while (dut.u_dma.outstanding_reg != 0) @(negedge clk);
      rd32(ring_reg(r, 'h0C), wr_idx);
      rd32(ring_reg(r, 'h18), status);
      check(accepted == int'(wr_idx) + int'(status[31:16]), $sformatf(
            "ring %0d: %0d records accepted, %0d written and %0d dropped", r, accepted, wr_idx,
            status[31:16]));
    end
    $display("[%0d] %0d disables met a record the ring could take, %0d with writes outstanding",
             cycle, offered_at_disable, outstanding_at_disable);
    check(offered_at_disable >= 4, "too few disables met a record the ring could take");
    aw_ready_pct = 70;
    w_ready_pct  = 70;
    b_delay_max  = 12;
  endtask

  // ---------------------------------------------------------------- register tests
  typedef struct {
    bit [15:0] addr;
    bit [31:0] mask;
  } rw_t;

  rw_t rw_list[$];
  bit [31:0] rw_model[bit [15:0]];

  task automatic build_rw_list();
    rw_t e;
    bit [15:0] a;
    bit [31:0] m;
    rw_list.delete();
    for (int k = 0; k < 200; k++) begin
      a = 16'hFFFF;
      case (k)
        0: begin
          a = 16'h008;
          m = 32'h7;
        end
        1: begin
          a = 16'h014;
          m = 32'h3_FFFF;
        end
        2: begin
          a = 16'h020;
          m = 32'hF3;
        end
        3: begin
          a = 16'h024;
          m = '1;
        end
        4: begin
          a = 16'h030;
          m = 32'hF;
        end
        5: begin
          a = 16'h034;
          m = '1;
        end
        6: begin
          a = 16'h038;
          m = '1;
        end
        7: begin
          a = 16'h060;
          m = 32'h0F1F_FFFF;
        end
        8: begin
          a = 16'h064;
          m = '1;
        end
        9: begin
          a = 16'h068;
          m = '1;
        end
        10: begin
          a = 16'h06C;
          m = 32'hFF;
        end
        11: begin
          a = 16'h070;
          m = 32'hFFFF;
        end
        12: begin
          a = 16'h074;
          m = '1;
        end
        13: begin
          a = 16'h078;
          m = 32'h3FFF;
        end
        14: begin
          a = 16'h07C;
          m = '1;
        end
        15: begin
          a = 16'h080;
          m = 32'hFFFF;
        end
        16, 17, 18, 19: begin
          a = 16'h084 + 16'(4 * (k - 16));
          m = 32'h3FFF_3FFF;
        end
        20: begin
          a = 16'h0A0;
          m = '1;
        end
        21: begin
          a = 16'h0A4;
          m = '1;
        end
        22: begin
          a = 16'h0B0;
          m = 32'h03FF_FFFF;
        end
        23: begin
          a = 16'h0B4;
          m = 32'hFFFF;
        end
        24: begin
          a = 16'h0B8;
          m = 32'hFFFF;
        end
        25: begin
          a = 16'h0BC;
          m = '1;
        end
        26: begin
          a = 16'h0C0;
          m = 32'hFFFF_FFFF;
        end
        27: begin
          a = 16'h0C4;
          m = '1;
        end
        28: begin
          a = 16'h0C8;
          m = '1;
        end
        29: begin
          a = 16'h0F0;
          m = 32'h1FFC_0F7F;
        end
        30: begin
          a = 16'h200;
          m = 32'h3F;
        end
        default: begin
          if (k >= 40 && k < 72) begin
            a = 16'h100 + 16'(4 * (k - 40));
            m = ((k - 40) % 8 < 3) ? 32'h3FFF_FFFF : '1;
          end else if (k >= 80 && k < 83) begin
            a = ring_reg(k - 80, 0);
            m = 32'hFFFF_FFE0;
          end else if (k >= 90 && k < 93) begin
            a = ring_reg(k - 90, 4);
            m = 32'hFF;
          end else if (k >= 100 && k < 103) begin
            a = ring_reg(k - 100, 8);
            m = 32'h1F;
          end else if (k >= 110 && k < 113) begin
            a = ring_reg(k - 110, 'h10);
            m = 32'h1_FFFF;
          end
        end
      endcase
      if (a != 16'hFFFF) begin
        e.addr = a;
        e.mask = m;
        rw_list.push_back(e);
      end
    end
  endtask

  task automatic test_reset_values();
    $display("[%0d] reset values", cycle);
    rd_expect(R_ID, 32'h495A_4731, "ID");
    rd_expect(R_BUILD, 32'h0008_3001, "BUILD");
    rd_expect(R_VERSION, 32'h0000_0100, "VERSION");
    foreach (rw_list[i]) rd_expect(rw_list[i].addr, 0, "reset value");
    rd_expect(R_IRQ_RAW, 0, "IRQ_RAW reset");
    rd_expect(R_AGC_CFG, 32'd16, "AGC_CFG reset");
    rd_expect(R_AGC_STATUS, 0, "AGC_STATUS reset");
    rd_expect(R_OVERRUN_COUNT, 0, "OVERRUN_COUNT reset");
    rd_expect(R_FE_ERROR_COUNT, 0, "FE_ERROR_COUNT reset");
    rd_expect(R_FREE_LO, 32'hFFFF_FFFF, "all channels free");
    rd_expect(R_HOST_LO, 0, "no host channels");
    rd_expect(ch_addr(7, 'h38), 0, "CH_STATUS reset");
    rd_expect(ch_addr(7, 'h3C), 0, "CH_COMMIT_AT reset");
    rd_expect(ch_addr(7, 'h04), 0, "CH_MODE reset");
    check(irq == 0 && !awvalid && !wvalid && !commit_valid && !code_wr_valid, "outputs idle");
  endtask

  task automatic test_rw();
    $display("[%0d] RW registers with strobes", cycle);
    foreach (rw_list[i]) rw_model[rw_list[i].addr] = 0;
    for (int pass = 0; pass < 3; pass++) begin
      foreach (rw_list[i]) begin
        bit [31:0] d = $urandom;
        bit [ 3:0] s = (pass == 0) ? 4'hF : 4'($urandom);
        bit [15:0] a = rw_list[i].addr;
        wr32(a, d, s);
        rw_model[a] = (rw_model[a] & ~byte_mask(s)) | (d & byte_mask(s) & rw_list[i].mask);
      end
      foreach (rw_list[i]) rd_expect(rw_list[i].addr, rw_model[rw_list[i].addr], "RW readback");
    end

    // Configuration outputs follow the registers
    check(cfg_fe_if_freq == rw_model[16'h024], "cfg_fe_if_freq");
    check({cfg_fe_shift, 2'b00, cfg_fe_bits} == rw_model[16'h020][7:0], "cfg_fe_bits/shift");
    check(cfg_rs_sb_freq == rw_model[16'h034] && cfg_rs_rate == rw_model[16'h038], "cfg_rs");
    check(cfg_nom_code_freq == {rw_model[16'h0C8], rw_model[16'h0C4]}, "cfg_nom_code_freq");
    check(cfg_hz_to_nco == {rw_model[16'h0C0], rw_model[16'h0BC]}, "cfg_hz_to_nco");
    check(srch_fine_start == {rw_model[16'h080][15:0], rw_model[16'h07C]}, "srch_fine_start");
    check({cfg_fa_nf_log2, cfg_fa_nb0, cfg_fa_nb, cfg_fa_t_ms} == rw_model[16'h0B0][25:0],
          "cfg_fa");
    check(srch_slot == rw_model[16'h060][5:0] && srch_dedup == rw_model[16'h060][27:24],
          "srch_cfg");
    for (int k = 0; k < 32; k++)
      check(cfg_loop_coef[32*k+:32] == rw_model[16'h100+16'(4*k)], $sformatf("cfg_loop_coef %0d", k
            ));
    for (int k = 0; k < 4; k++)
      check(
          srch_mask_lo[14*k+:14] == rw_model[16'h084+16'(4*k)][13:0] &&
            srch_mask_hi[14*k+:14] == rw_model[16'h084+16'(4*k)][29:16],
          "srch_mask");
    check({cfg_meas_enable, cfg_fine_enable, cfg_fe_enable} == rw_model[16'h008][2:0], "CTRL bits");
    check(cfg_sync == rw_model[16'h0F0], "cfg_sync");
  endtask

  task automatic test_decode();
    bit [15:0] unmapped[] = '{
        16'h01C,
        16'h058,
        16'h05C,
        16'h0AC,
        16'h0CC,
        16'h0F4,
        16'h0EC,
        16'h0FC,
        16'h19C,
        16'h1BC,
        16'h1DC,
        16'h1E0,
        16'h228,
        16'h300,
        16'hEFC,
        16'hF28,
        16'h0FFC,
        16'h1C00,
        16'h1FFC,
        16'h2000,
        16'h8000,
        16'hFFFC,
        16'h248,
        16'h25C,
        16'h2A0
    };
    bit [15:0] read_only[] = '{
        R_ID,
        R_BUILD,
        R_VERSION,
        R_SAMPLE_LO,
        R_SAMPLE_HI,
        R_SNAP_STATUS,
        16'h048,
        16'h04C,
        16'h050,
        16'h054,
        R_SRCH_STATUS,
        16'h09C,
        R_MEAS_STATUS,
        R_EPOCH_COUNT,
        16'h0E0,
        R_CODE_STATUS,
        R_FREE_LO,
        16'hF14,
        R_FINE_LO,
        16'hF1C,
        R_HOST_LO,
        R_HOST_HI,
        16'h18C,
        16'h198,
        16'h1AC,
        16'h1B8,
        16'h1CC,
        16'h1D8
    };
    bit [31:0] d;
    bit err;
    $display("[%0d] unmapped and read-only addresses", cycle);
    foreach (unmapped[i]) begin
      apb(0, unmapped[i], 0, 0, d, err);
      check(err, $sformatf("read of unmapped %h not refused", unmapped[i]));
      apb(1, unmapped[i], 32'hFFFF_FFFF, 4'hF, d, err);
      check(err, $sformatf("write of unmapped %h not refused", unmapped[i]));
    end
    foreach (read_only[i]) begin
      bit [31:0] value_before, value_after;
      rd32(read_only[i], value_before);
      wr_refused(read_only[i], ~value_before);
      rd32(read_only[i], value_after);
      check(value_before == value_after || read_only[i] == R_SAMPLE_LO, $sformatf(
            "RO %h changed", read_only[i]));
    end
    // A refused write changes nothing
    rd_expect(16'h024, rw_model[16'h024], "FE_IF_FREQ after refused writes");

    // Status inputs reach their registers
    smp_count = 48'hABCD_1234_5678;
    snap_tag_epoch = 32'h1111_2222;
    snap_tag_sample = 48'h3333_4444_5555;
    snap_tag_phase = 32'h6666_7777;
    meas_status = 8'h03;
    epoch_count = 32'd77;
    lane_busy_count = 32'h1234_5678;
    srch_id = 16'h00AB;
    srch_cand_count = 8'h05;
    srch_busy = 1;
    srch_cycles = 32'd123456;
    code_gen_busy = 1;
    rd_expect(R_SAMPLE_LO, 32'h1234_5678, "SAMPLE_LO");
    smp_count = 48'h0000_0000_0001;
    rd_expect(R_SAMPLE_HI, 32'h0000_ABCD, "SAMPLE_HI captured by the SAMPLE_LO read");
    rd_expect(16'h048, 32'h1111_2222, "SNAP_TAG_EPOCH");
    rd_expect(16'h04C, 32'h4444_5555, "SNAP_TAG_SAMPLE_LO");
    rd_expect(16'h050, 32'h0000_3333, "SNAP_TAG_SAMPLE_HI");
    rd_expect(16'h054, 32'h6666_7777, "SNAP_TAG_PHASE");
    rd_expect(R_MEAS_STATUS, 32'h3, "MEAS_STATUS");
    rd_expect(R_EPOCH_COUNT, 32'd77, "EPOCH_COUNT");
    rd_expect(16'h0E0, 32'h1234_5678, "LANE_BUSY");
    rd_expect(16'h09C, 32'd123456, "SRCH_CYCLES");
    rd_expect(R_SRCH_STATUS, 32'h00AB_0501, "SRCH_STATUS busy");
    rd_expect(R_CODE_STATUS, 32'h1, "CODE_STATUS");
    srch_busy = 0;
    code_gen_busy = 0;
    meas_status = 0;
  endtask

  // Watch one-cycle command pulses
  int srch_go_pulses = 0, srch_abort_pulses = 0, snap_go_pulses = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
    end else begin
      if (srch_cmd_valid) srch_go_pulses++;
      if (srch_abort) srch_abort_pulses++;
      if (snap_cmd_valid) snap_go_pulses++;
    end
  end

  task automatic test_commands_irq();
    bit [31:0] d;
    $display("[%0d] command pulses and interrupts", cycle);
    wr32(R_SRCH_CTRL, 32'h1, 4'h2);
    wr32(R_SNAP_CTRL, 32'h8000_0000, 4'h7);
    check(srch_go_pulses == 0 && snap_go_pulses == 0, "go without its byte strobe");
    wr32(R_SRCH_CTRL, 32'h1);
    wr32(R_SRCH_CTRL, 32'h2);
    wr32(R_SNAP_CTRL, 32'h8000_0123);
    repeat (2) @(negedge clk);
    check(srch_go_pulses == 1 && srch_abort_pulses == 1 && snap_go_pulses == 1, $sformatf(
          "one pulse per go: %0d %0d %0d", srch_go_pulses, srch_abort_pulses, snap_go_pulses));
    check(snap_cmd_words == 14'h123, "snap_cmd_words");
    rd_expect(R_SRCH_CTRL, 0, "SRCH_CTRL reads zero");

    // Sticky search and snapshot status
    @(negedge clk) srch_done = 1;
    irq_events[`ITZ_IRQ_SNAP_DONE] = 1;
    @(negedge clk) srch_done = 0;
    irq_events = 0;
    rd_expect(R_SRCH_STATUS, 32'h00AB_0502, "SRCH_STATUS done");
    rd_expect(R_SNAP_STATUS, 32'h2, "SNAP_STATUS valid");

    // A refused go keeps the status of the last search, the unit's aborted level included
    srch_aborted = 1;
    @(negedge clk) srch_done = 1;
    @(negedge clk) srch_done = 0;
    rd_expect(R_SRCH_STATUS, 32'h00AB_0506, "SRCH_STATUS done and aborted");
    wr32(R_SRCH_CTRL, 32'h1);
    @(negedge clk) srch_refused = 1;
    @(negedge clk) srch_refused = 0;
    rd_expect(R_SRCH_STATUS, 32'h00AB_050E, "SRCH_STATUS after a refused go");

    // An accepted go clears it when the search starts, as the unit drops its aborted level
    wr32(R_SRCH_CTRL, 32'h1);
    @(negedge clk);
    srch_busy = 1;
    srch_aborted = 0;
    rd_expect(R_SRCH_STATUS, 32'h00AB_0501, "SRCH_STATUS cleared by the search start");
    @(negedge clk) srch_done = 1;
    srch_busy = 0;
    @(negedge clk) srch_done = 0;
    rd_expect(R_SRCH_STATUS, 32'h00AB_0502, "SRCH_STATUS after a search that was not aborted");

    // The same for the snapshot valid flag
    wr32(R_SNAP_CTRL, 32'h8000_0010);
    rd_expect(R_SNAP_STATUS, 32'h2, "SNAP_STATUS after a refused go");
    wr32(R_SNAP_CTRL, 32'h8000_0010);
    @(negedge clk) snap_busy = 1;
    rd_expect(R_SNAP_STATUS, 32'h1, "SNAP_STATUS cleared by the capture start");
    snap_busy = 0;

    // Raw, enable, status, level
    wr32(R_IRQ_RAW, 32'hFFFF);
    wr32(R_IRQ_ENABLE, 32'h0);
    @(negedge clk) irq_events = 16'hFFFF;
    @(negedge clk) irq_events = 0;
    rd_expect(R_IRQ_RAW, 32'h0000_E1FF, "IRQ_RAW ignores the DMA source inputs");
    check(irq == 0, "irq with nothing enabled");
    wr32(R_IRQ_ENABLE, 32'h0000_0102);
    repeat (2) @(negedge clk);
    check(irq == 1, "irq level");
    rd_expect(R_IRQ_STATUS, 32'h0000_0102, "IRQ_STATUS");
    wr32(R_IRQ_STATUS, 32'h0000_0002);
    rd_expect(R_IRQ_RAW, 32'h0000_E1FD, "IRQ_STATUS clears the raw bit");
    check(irq == 1, "irq still pending");
    wr32(R_IRQ_RAW, 32'h0000_0100, 4'h1);
    rd_expect(R_IRQ_RAW, 32'h0000_E1FD, "W1C without the byte strobe");
    wr32(R_IRQ_RAW, 32'h0000_0100, 4'h2);
    repeat (2) @(negedge clk);
    check(irq == 0, "irq cleared");
    // An event in the clearing cycle wins
    fork
      wr32(R_IRQ_RAW, 32'h1);
      begin
        repeat (2) @(negedge clk);
        irq_events[0] = 1;
        @(negedge clk) irq_events[0] = 0;
      end
    join
    rd32(R_IRQ_RAW, d);
    check(d[0] == 1, "event in the clearing cycle lost");
    wr32(R_IRQ_RAW, 32'hFFFF);
    wr32(R_IRQ_ENABLE, 32'h0);
  endtask

  // Count restart pulses of the AGC window
  int agc_restarts = 0;
  always @(posedge clk) if (rst_n && cfg_agc_restart) agc_restarts++;

  task automatic pulse_events(int source, int cycles);
    @(negedge clk) irq_events[source] = 1;
    repeat (cycles) @(negedge clk);
    irq_events[source] = 0;
  endtask

  task automatic test_obs();
    bit [31:0] d;
    bit err;
    bit [4:0] window = 5'd16;
    bit [15:0] obs_read_only[] = '{
        R_AGC_STATUS,
        R_AGC_I_HIST0,
        16'h27C,
        R_AGC_Q_HIST0,
        16'h29C,
        R_OVERRUN_COUNT,
        R_FE_ERROR_COUNT
    };
    $display("[%0d] AGC and error count registers", cycle);
    rd_expect(R_AGC_CFG, 32'd16, "AGC_CFG reset value");
    rd_expect(R_AGC_STATUS, 0, "AGC_STATUS reset value");
    rd_expect(R_OVERRUN_COUNT, 1, "OVERRUN_COUNT after the all-source pulse");
    rd_expect(R_FE_ERROR_COUNT, 1, "FE_ERROR_COUNT after the all-source pulse");
    check(cfg_agc_window == 5'd16, "cfg_agc_window reset value");

    // Every W from 0 to 31, high bits set, only 8 to 20 accepted
    for (int w = 0; w < 32; w++) begin
      int restarts_before = agc_restarts;
      bit legal = (w >= 8 && w <= 20);
      apb(1, R_AGC_CFG, 32'hFFFF_FFE0 | 32'(w), 4'hF, d, err);
      repeat (2) @(negedge clk);
      check(err == !legal, $sformatf("AGC_CFG W %0d: pslverr %0b", w, err));
      if (legal) window = 5'(w);
      check(agc_restarts == restarts_before + int'(legal), $sformatf(
            "AGC_CFG W %0d: %0d restarts", w, agc_restarts - restarts_before));
      check(cfg_agc_window == window, $sformatf("cfg_agc_window %0d after W %0d", cfg_agc_window, w
            ));
      rd_expect(R_AGC_CFG, 32'(window), "AGC_CFG readback");
    end

    // A write without byte 0 keeps W and restarts the window
    wr32(R_AGC_CFG, 32'h0000_0300, 4'h2);
    repeat (2) @(negedge clk);
    check(agc_restarts == 14 && cfg_agc_window == window, "AGC_CFG write without byte 0");
    rd_expect(R_AGC_CFG, 32'(window), "AGC_CFG after a write without byte 0");

    // Count registers show the front-end counts of each level
    agc_i_count = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    agc_q_count = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    for (int k = 0; k < 8; k++) begin
      rd_expect(R_AGC_I_HIST0 + 16'(4 * k), {11'd0, agc_i_count[21*k+:21]}, "AGC_I_HIST");
      rd_expect(R_AGC_Q_HIST0 + 16'(4 * k), {11'd0, agc_q_count[21*k+:21]}, "AGC_Q_HIST");
    end
    foreach (obs_read_only[i]) wr_refused(obs_read_only[i], 32'h1);

    // Windows are counted and raise interrupt source 16, the count wraps
    wr32(R_IRQ_RAW, 32'h3_FFFF);
    pulse_events(`ITZ_IRQ_AGC_WINDOW, 3);
    rd_expect(R_AGC_STATUS, 32'd3, "AGC_STATUS after three windows");
    rd_expect(R_IRQ_RAW, 32'h1_0000, "IRQ_RAW source 16");
    pulse_events(`ITZ_IRQ_AGC_WINDOW, 65534);
    rd_expect(R_AGC_STATUS, 32'd1, "AGC_STATUS wraps at 2^16");

    // A clear meeting a new window leaves the bit set
    fork
      wr32(R_IRQ_RAW, 32'h1_0000);
      begin
        repeat (2) @(negedge clk);
        irq_events[`ITZ_IRQ_AGC_WINDOW] = 1;
        @(negedge clk) irq_events[`ITZ_IRQ_AGC_WINDOW] = 0;
      end
    join
    rd32(R_IRQ_RAW, d);
    check(d[16] == 1, "AGC window event in the clearing cycle lost");
    wr32(R_IRQ_RAW, 32'h1_0000);
    rd_expect(R_IRQ_RAW, 0, "IRQ_RAW source 16 cleared");

    // Overrun and front-end error counts, both saturating
    pulse_events(`ITZ_IRQ_OVERRUN, 5);
    pulse_events(`ITZ_IRQ_FE_ERROR, 9);
    rd_expect(R_OVERRUN_COUNT, 32'd6, "OVERRUN_COUNT");
    rd_expect(R_FE_ERROR_COUNT, 32'd10, "FE_ERROR_COUNT");
    fork
      pulse_events(`ITZ_IRQ_OVERRUN, 65540);
      pulse_events(`ITZ_IRQ_FE_ERROR, 65540);
    join
    rd_expect(R_OVERRUN_COUNT, 32'hFFFF, "OVERRUN_COUNT saturates");
    rd_expect(R_FE_ERROR_COUNT, 32'hFFFF, "FE_ERROR_COUNT saturates");
    wr32(R_IRQ_RAW, 32'h3_FFFF);
  endtask

  task automatic test_code();
    code_t e;
    $display("[%0d] code loading", cycle);
    code_log.delete();
    wr32(R_CODE_SLOT, 32'd3);
    for (int k = 0; k < 3; k++) wr32(R_CODE_DATA, 32'hC0DE_0000 + 32'(k));
    slot_in_use[3] = 1;
    wr_refused(R_CODE_DATA, 32'hBAD0_0000);
    wr_refused(R_CODE_LEN, 32'h0001_03FF);
    wr_refused(R_CODE_GEN, 32'h8000_0123);
    slot_in_use[3] = 0;
    wr32(R_CODE_DATA, 32'hC0DE_0003, 4'h3);
    wr32(R_CODE_LEN, 32'h0001_03FF);
    rd_expect(R_CODE_LEN, 32'h0001_03FF, "CODE_LEN readback");
    wr32(R_CODE_LEN, 32'h0000_0055, 4'h1);
    rd_expect(R_CODE_LEN, 32'h0001_0355, "CODE_LEN partial write");
    wr32(R_CODE_GEN, 32'h0000_0123);
    wr32(R_CODE_GEN, 32'h8000_0123);
    wr32(R_CODE_SEC_LEN, 32'd20);
    wr32(R_CODE_SEC0 + 12, 32'hFFFF_FFFF);
    rd_expect(R_CODE_SEC0 + 12, 32'hF, "CODE_SEC3 holds chips 96 to 99");
    wr32(R_CODE_SLOT, 32'd9);
    wr32(R_CODE_DATA, 32'h1234_5678);
    check(code_log.size() == 13, $sformatf("code writes forwarded: %0d", code_log.size()));
    for (int k = 0; k < 3; k++) begin
      e = code_log.pop_front();
      check(
          e.kind == 0 && e.slot == 3 && e.index == k && e.data == 32'hC0DE_0000 + 32'(k) && !e.err,
          "code data word");
    end
    e = code_log.pop_front();
    check(e.err && e.kind == 0 && e.index == 3, "refused data word");
    e = code_log.pop_front();
    check(e.err && e.kind == 1, "refused length");
    e = code_log.pop_front();
    check(e.err && e.kind == 2, "refused generate");
    e = code_log.pop_front();
    check(e.kind == 0 && e.index == 3 && e.data == 32'h0000_0003, "pointer held by refusal");
    e = code_log.pop_front();
    check(e.kind == 1 && e.data == 32'h0001_03FF, "length write");
    e = code_log.pop_front();
    check(e.kind == 1 && e.data == 32'h0001_0355, "partial length write");
    e = code_log.pop_front();
    check(e.kind == 2 && e.data[9:0] == 10'h123, "generate");
    e = code_log.pop_front();
    check(e.kind == 3 && e.data == 20, "secondary length");
    e = code_log.pop_front();
    check(e.kind == 4 && e.index == 3, "secondary word 3");
    e = code_log.pop_front();
    check(e.kind == 0 && e.slot == 9 && e.index == 0, "slot write resets the pointer");
  endtask

  // Claims and grants
  int grants[$];
  int grant_tags[$];
  int return_oks = 0;
  int revokes[$];
  always @(posedge clk) begin
    if (!rst_n) begin
    end else if (claim_grant) begin
      grants.push_back(claim_ch);
      grant_tags.push_back(claim_tag);
    end
    if (return_ok) return_oks++;
    if (revoke_valid) revokes.push_back(revoke_ch);
  end

  task automatic do_return(int ch, int tag, output bit ok);
    int value_before = return_oks;
    @(negedge clk);
    return_valid = 1;
    return_ch = 6'(ch);
    return_tag = 8'(tag);
    @(negedge clk);
    return_valid = 0;
    @(negedge clk);
    ok = (return_oks != value_before);
  endtask

  task automatic fine_claim(output int ch, output int tag);
    @(negedge clk) claim_req = 1;
    @(negedge clk) claim_req = 0;
    repeat (2) @(negedge clk);
    check(grants.size() == 1, "one grant per claim");
    ch  = grants.pop_front();
    tag = grant_tags.pop_front();
  endtask

  task automatic test_owner();
    int ch, tag, tag2;
    int oks_before;
    bit ok;
    commit_t c;
    bit [31:0] d;
    $display("[%0d] ownership", cycle);
    grants.delete();
    grant_tags.delete();

    // Host write and claim meet on channel 0, the host wins
    claim_at_setup = 1;
    wr32(R_CLAIM_LO, 32'h1);
    claim_at_setup = 0;
    repeat (2) @(negedge clk);
    check(grants.size() == 1 && grants[0] == 1, $sformatf(
          "claim meeting host write: granted %0d", grants.size() ? grants[0] : -1));
    ch  = grants.pop_front();
    tag = grant_tags.pop_front();
    rd_expect(R_HOST_LO, 32'h1, "host owns channel 0");
    rd_expect(R_FINE_LO, 32'h2, "fine owns channel 1");
    rd_expect(ch_addr(1, 'h38), 32'h1, "CH_STATUS owner fine");
    rd_expect(ch_addr(0, 'h38), 32'h2, "CH_STATUS owner host");

    // A claim write of a fine channel changes nothing
    wr32(R_CLAIM_LO, 32'h2);
    rd_expect(R_FINE_LO, 32'h2, "claim write leaves fine channel");

    // Valid return frees the channel
    do_return(ch, tag, ok);
    check(ok, "return with the current tag refused");
    rd_expect(R_FREE_LO, 32'hFFFF_FFFE, "channel 1 free after return");

    // Stale return value_after a host release
    fine_claim(ch, tag);
    check(ch == 1, "next claim takes channel 1");
    revokes.delete();
    chan_active[ch] = 1;
    wr32(R_RELEASE_LO, 32'h2);
    repeat (2) @(negedge clk);
    check(revokes.size() == 1 && revokes[0] == 1, "release of a fine channel revokes it");

    // Releasing a running fine channel stops it
    expect_commit(ch, 3, 12'h000, c);
    commit_done(ch, 0, 48'h3000);
    chan_active[ch] = 0;
    do_return(ch, tag, ok);
    check(!ok, "stale return accepted");
    fine_claim(ch, tag2);
    check(ch == 1 && tag2 != tag, "reclaim gets a new tag");
    do_return(ch, tag, ok);
    check(!ok, "return with an older tag accepted");
    do_return(ch, tag2, ok);
    check(ok, "return with the new tag refused");

    // Release and return in one cycle, the host wins
    fine_claim(ch, tag);
    revokes.delete();
    oks_before = return_oks;
    fork
      wr32(R_RELEASE_LO, 32'h2);
      begin
        repeat (2) @(negedge clk);
        return_valid = 1;
        return_ch = 6'(ch);
        return_tag = 8'(tag);
        @(negedge clk) return_valid = 0;
      end
    join
    repeat (2) @(negedge clk);
    rd_expect(R_FREE_LO, 32'hFFFF_FFFE, "channel 1 free after release");
    check(return_oks == oks_before, "return meeting a release accepted");
    check(revokes.size() == 1 && revokes[0] == ch, "release meeting a return sent no revoke");

    // Claim write and return in one cycle, the claim finds the channel fine
    fine_claim(ch, tag);
    oks_before = return_oks;
    fork
      wr32(R_CLAIM_LO, 32'h1 << ch);
      begin
        repeat (2) @(negedge clk);
        return_valid = 1;
        return_ch = 6'(ch);
        return_tag = 8'(tag);
        @(negedge clk) return_valid = 0;
      end
    join
    repeat (2) @(negedge clk);
    check(return_oks == oks_before + 1, "return meeting a claim write refused");
    rd_expect(R_FREE_LO, 32'hFFFF_FFFE, "channel 1 free after a claim write met its return");

    // No free channel gives 63
    wr32(R_CLAIM_LO, 32'hFFFF_FFFF);
    wr32(R_CLAIM_HI, 32'hFFFF_FFFF);
    rd_expect(R_HOST_HI, 32'h0000_FFFF, "host owns every channel");
    fine_claim(ch, tag);
    check(ch == 63, "claim with no free channel");
    wr32(R_RELEASE_HI, 32'h0000_8000);
    fine_claim(ch, tag);
    check(ch == 47, "claim of the only free channel");
    wr32(R_RELEASE_LO, 32'hFFFF_FFFF);
    wr32(R_RELEASE_HI, 32'hFFFF_FFFF);
    rd_expect(R_FREE_LO, 32'hFFFF_FFFF, "all free again");
    rd32(16'hF14, d);
    check(d == 32'hFFFF, "all free again (HI)");
  endtask

  task automatic expect_commit(int ch, int kind, bit [11:0] mask, output commit_t c);
    for (int k = 0; k < 40 && commits.size() == 0; k++) @(negedge clk);
    repeat (4) @(negedge clk);
    check(commits.size() == 1, $sformatf("%0d commits seen, expected one", commits.size()));
    c = commits.pop_front();
    check(
        c.ch == ch && c.kind == kind && c.mask == mask, $sformatf(
        "commit ch %0d kind %0d mask %h, expected %0d %0d %h", c.ch, c.kind, c.mask, ch, kind, mask
        ));
  endtask

  task automatic test_channel();
    commit_t c;
    bit [31:0] d;
    int c5 = 5;
    $display("[%0d] channel shadows and commits", cycle);
    commits.delete();
    wr32(R_CLAIM_LO, 32'h1 << c5);
    wr_refused(ch_addr(6, 'h04), 32'h1);
    rd_expect(ch_addr(6, 'h04), 0, "refused write to a free channel");

    // Shadow writes and readback
    wr32(ch_addr(c5, 'h04), 32'hFFFF_FFFF);
    rd_expect(ch_addr(c5, 'h04), 32'h0000_7FFF, "CH_MODE defined bits");
    wr32(ch_addr(c5, 'h04), 32'h0000_0A0E);
    wr32(ch_addr(c5, 'h0C), 32'h89AB_CDEF);
    wr32(ch_addr(c5, 'h10), 32'h0123_4567);
    wr32(ch_addr(c5, 'h20), 32'h0055_0ABC, 4'h4);
    rd_expect(ch_addr(c5, 'h20), 32'h0055_0000, "CH_CODE_CHIP byte 2 only");
    rd_expect(ch_addr(c5, 'h0C), 32'h89AB_CDEF, "CH_CARR_FREQ_LO");
    wr32(ch_addr(c5, 'h00), 32'h2);
    expect_commit(c5, 2, 12'h617, c);
    check(
        c.mode == 2 && c.slot == 3 && c.int_len == 10 && c.carr_freq == 64'h0123_4567_89AB_CDEF &&
          c.sec == 7'h55,
        "commit payload");
    rd_expect(ch_addr(c5, 'h38), 32'h0000_0006, "CH_STATUS pending");

    // Writes while pending are refused and leave the mask alone
    wr_refused(ch_addr(c5, 'h04), 32'h1);
    wr_refused(ch_addr(c5, 'h00), 32'h2);
    rd_expect(ch_addr(c5, 'h04), 32'h0000_0A0E, "shadow kept after refusal");
    commit_done(c5, 0, 48'h0000_1234_5678);
    rd_expect(ch_addr(c5, 'h38), 32'h0000_0002, "pending cleared");
    rd_expect(ch_addr(c5, 'h3C), 32'h1234_5678, "CH_COMMIT_AT");

    // Byte 1 of CH_MODE marks integration length and loop set only
    wr32(ch_addr(c5, 'h04), 32'h0000_6300, 4'h2);
    wr32(ch_addr(c5, 'h18), 32'h1);
    wr32(ch_addr(c5, 'h00), 32'h2);
    expect_commit(c5, 2, 12'h244, c);
    check(c.int_len == 3 && c.loop_set == 3 && c.mode == 2 && c.carr_jerk == 1,
          "partial mode commit");
    commit_done(c5, 1, 0);
    rd_expect(ch_addr(c5, 'h38), 32'h0000_000A, "cancelled commit");
    rd_expect(ch_addr(c5, 'h3C), 32'h1234_5678, "cancelled commit keeps CH_COMMIT_AT");

    // Commit with nothing written sends an empty mask
    wr32(ch_addr(c5, 'h00), 32'h2);
    expect_commit(c5, 2, 12'h000, c);
    commit_done(c5, 0, 48'h99);
    rd_expect(ch_addr(c5, 'h38), 32'h0000_0002, "cancelled bit cleared by a later commit");

    // Start needs an idle channel and sends every field
    chan_active[c5] = 1;
    wr_refused(ch_addr(c5, 'h00), 32'h1);
    chan_active[c5] = 0;
    wr32(ch_addr(c5, 'h28), 32'hAAAA_5555);
    wr32(ch_addr(c5, 'h2C), 32'h0000_0077);
    wr32(ch_addr(c5, 'h00), 32'h1);
    expect_commit(c5, 1, 12'hFFF, c);
    check(c.start == 48'h0077_AAAA_5555, "start sample");
    commit_done(c5, 0, 48'h0077_AAAA_5555);
    chan_active[c5] = 1;
    chan_status[c5*16+:16] = 16'h2A3E;
    nav_drop_count[c5*8+:8] = 8'h11;
    rd_expect(ch_addr(c5, 'h38), 32'h112A_07A2, "CH_STATUS from the loop engine");
    sync_status[c5*3+:3] = 3'b101;
    rd_expect(ch_addr(c5, 'h38), 32'h112A_2FA2, "CH_STATUS with bit sync held and a sync loss");
    sync_status[c5*3+:3] = 3'b010;
    rd_expect(ch_addr(c5, 'h38), 32'h112A_17A2, "CH_STATUS with secondary sync held");
    sync_status = 0;
    wr32(ch_addr(c5, 'h00), 32'h0, 4'h0);
    check(commits.size() == 0, "CH_CTRL without its byte strobe sent a command");

    // Overrun is sticky until OVERRUN_LO is written
    @(negedge clk);
    stop_valid = 1;
    stop_ch = 6'(c5);
    stop_reason = 1;
    @(negedge clk) stop_valid = 0;
    rd32(ch_addr(c5, 'h38), d);
    check(d[4], "overrun flag");
    rd_expect(R_OVERRUN_LO, 32'h1 << c5, "OVERRUN_LO");
    wr32(R_OVERRUN_LO, 32'h1 << c5);
    rd_expect(R_OVERRUN_LO, 0, "OVERRUN_LO cleared");

    // Stop command
    wr32(ch_addr(c5, 'h00), 32'h3);
    expect_commit(c5, 3, 12'h000, c);
    commit_done(c5, 0, 48'h1000);

    // Releasing an active host channel stops it
    wr32(R_RELEASE_LO, 32'h1 << c5);
    expect_commit(c5, 3, 12'h000, c);
    rd_expect(ch_addr(c5, 'h38), 32'h112A_07A4, "released channel waits for its stop");
    wr32(R_CLAIM_LO, 32'h1 << c5);
    wr_refused(ch_addr(c5, 'h04), 32'h1);
    commit_done(c5, 0, 48'h2000);
    chan_active[c5] = 0;
    chan_status[c5*16+:16] = 0;
    wr32(ch_addr(c5, 'h04), 32'h1);
    wr32(R_RELEASE_LO, 32'h1 << c5);
    repeat (8) @(negedge clk);
    check(commits.size() == 0, "release of an idle channel sent a stop");
    nav_drop_count = 0;
  endtask

  // A channel command finishes within the bound while the loop engine holds it back
  task automatic test_command_stall();
    commit_t c;
    int c9 = 9;
    $display("[%0d] channel command with the loop engine stalled", cycle);
    commits.delete();
    wr32(R_CLAIM_LO, 32'h1 << c9);
    wr32(ch_addr(c9, 'h0C), 32'h1);
    commit_stall = 1;
    wr32(ch_addr(c9, 'h00), 32'h2);
    rd_expect(ch_addr(c9, 'h38), 32'h0000_0006, "CH_STATUS pending while the loop engine holds the commit");
    wr_refused(ch_addr(c9, 'h0C), 32'h2);
    wr_refused(ch_addr(c9, 'h00), 32'h3);
    repeat (150) @(negedge clk);
    check(commits.size() == 0, "commit taken while the loop engine stalls");
    commit_stall = 0;
    expect_commit(c9, 2, 12'd1 << `ITZ_FLD_CARR_FREQ, c);
    check(c.carr_freq == 64'h1, "stalled commit payload");
    commit_done(c9, 0, 48'h3000);
    rd_expect(ch_addr(c9, 'h38), 32'h0000_0002, "pending cleared after the stalled commit");
    wr32(R_RELEASE_LO, 32'h1 << c9);
  endtask

  // ---------------------------------------------------------------- reset tests
  task automatic first_access_after_reset();
    bit [31:0] d;
    bit err;
    int waits;
    // Setup phase in the first cycle after reset
    @(negedge clk);
    rst_n = 1;
    psel = 1;
    penable = 0;
    pwrite = 0;
    paddr = R_ID;
    @(negedge clk) penable = 1;
    waits = 0;
    do begin
      @(negedge clk);
      waits++;
      check(waits <= 16, "first access after reset hangs");
    end while (!pready);
    check(prdata == 32'h495A_4731 && !pslverr, "first access after reset");
    @(posedge clk);
    psel <= 0;
    penable <= 0;
    wr32(16'h024, 32'h5A5A_A5A5);
    rd_expect(16'h024, 32'h5A5A_A5A5, "write after reset");
    wr32(16'h024, 32'h0);
  endtask

  task automatic reset_cycle(int cycles);
    rst_n = 0;
    psel = 0;
    penable = 0;
    for (int r = 0; r < 3; r++) rec_valid[r] = 0;
    repeat (cycles) begin
      @(negedge clk);
      check(!pready && !awvalid && !wvalid && !commit_valid && !code_wr_valid && !irq,
            "outputs idle in reset");
    end
  endtask

  // ---------------------------------------------------------------- clear meeting an event, every source
  // APB write that returns the number of the cycle whose ending edge completes it
  task automatic wr_at(input bit [15:0] addr, input bit [31:0] data, output longint done);
    int waits = 0;
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = addr;
    pwdata = data;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1;
    do begin
      @(negedge clk);
      waits++;
      check(waits <= 16, $sformatf("APB write at %h waited %0d cycles", addr, waits));
    end while (!pready);
    check(!pslverr, $sformatf("write %h = %h refused", addr, data));
    @(posedge clk);
    done = cycle;
    psel <= 0;
    penable <= 0;
  endtask

  task automatic irq_edge(input bit level, output longint at);
    at = -1;
    for (int k = 0; k < 200; k++) begin
      @(posedge clk);
      if (irq === level) begin
        at = cycle;
        return;
      end
    end
  endtask

  // Bring a source to one step before its cause: a ring with one record whose error response is held, or a
  // disabled measurement ring
  task automatic race_prepare(input int source);
    int r = source - 9;
    if (source >= 9 && source <= 11) begin
      b_hold = 1;
      error_ring = r;
      ring_setup(r, 40'h00_0007_0000 + 40'(r) * 40'h1000, 2);
      @(negedge clk);
      rec_valid[r] = 1;
      rec_data[r] = make_record(r, 0);
      while (!rec_ready[r]) @(negedge clk);
      @(negedge clk);
      rec_valid[r] = 0;
      for (int k = 0; k < 200 && b_q.size() == 0; k++) @(negedge clk);
      check(b_q.size() == 1, $sformatf("source %0d: %0d responses held, expected 1", source, b_q.size()));
      repeat (4) @(negedge clk);
    end else if (source == 12) begin
      wr32(ring_reg(0, 'h14), 0);
    end
  endtask

  // Cause of a source, returning the number of the cycle whose ending edge samples it
  task automatic race_cause(input int source, output longint at);
    if (source >= 9 && source <= 11) begin
      @(posedge clk);
      b_hold = 0;
      do @(posedge clk); while (!(bvalid && bready));
      at = cycle;
      check(bresp == 2'b10, $sformatf("source %0d: response %0d, expected an error", source, bresp));
    end else if (source == 12) begin
      bit taken;
      @(negedge clk);
      rec_valid[0] = 1;
      rec_data[0] = make_record(0, 0);
      @(posedge clk);
      at = cycle;
      taken = rec_ready[0];
      @(negedge clk);
      rec_valid[0] = 0;
      check(taken, "record to the disabled measurement ring not taken");
    end else begin
      @(negedge clk);
      irq_events[source] = 1;
      @(posedge clk);
      at = cycle;
      @(negedge clk);
      irq_events[source] = 0;
    end
  endtask

  // Measure the event and clear latencies on irq, then sweep the cause against the clear. The bit must stay
  // set exactly when the event reaches it in or after the clear cycle.
  task automatic race_source(input int source);
    longint cause_at, done, seen;
    longint set_latency, clear_latency, meet;
    bit [31:0] d;
    int met = 0;
    int met_status = 0;
    wr32(R_IRQ_ENABLE, 32'(1) << source);
    wr32(R_IRQ_RAW, 32'(1) << source);
    race_prepare(source);
    fork
      race_cause(source, cause_at);
      irq_edge(1, seen);
    join
    set_latency = seen - cause_at;
    fork
      wr_at(R_IRQ_RAW, 32'(1) << source, done);
      irq_edge(0, seen);
    join
    clear_latency = seen - done;
    check(seen > 0 && set_latency > 0 && clear_latency > 0, $sformatf(
          "source %0d: latencies %0d and %0d not measured", source, set_latency, clear_latency));
    for (int sweep = 0; sweep < 48; sweep++) begin
      int delay = sweep % 24 - 8;
      bit [15:0] clear_addr = sweep < 24 ? R_IRQ_RAW : R_IRQ_STATUS;
      race_prepare(source);
      race_cause(source, cause_at);
      repeat (4) @(negedge clk);
      race_prepare(source);
      fork
        begin
          repeat (delay > 0 ? delay : 0) @(negedge clk);
          wr_at(clear_addr, 32'(1) << source, done);
        end
        begin
          repeat (delay < 0 ? -delay : 0) @(negedge clk);
          race_cause(source, cause_at);
        end
      join
      repeat (6) @(negedge clk);
      meet = (cause_at + set_latency) - (done + clear_latency);
      if (meet == 0 && sweep < 24) met++;
      if (meet == 0 && sweep >= 24) met_status++;
      rd32(R_IRQ_RAW, d);
      check(d[source] == (meet >= 0), $sformatf(
            "source %0d: event %0d cycles after the clear through %h, raw bit %0d", source, meet,
            clear_addr, d[source]));
      wr32(R_IRQ_RAW, 32'(1) << source);
    end
    check(met > 0 && met_status > 0, $sformatf(
          "source %0d: no event met its clear (IRQ_RAW %0d, IRQ_STATUS %0d)", source, met,
          met_status));
    $display("[%0d] source %0d: event to irq %0d cycles, clear to irq %0d cycles, event kept in %0d and %0d meeting clears",
             cycle, source, set_latency, clear_latency, met, met_status);
  endtask

  task automatic test_clear_race();
    int saved_delay = b_delay_max;
    $display("[%0d] write-one-to-clear meeting an event, every source", cycle);
    b_delay_max = 0;
    wr32(R_IRQ_RAW, 32'h3_FFFF);
    for (int source = 0; source < 18; source++) race_source(source);
    b_hold = 0;
    error_ring = -1;
    b_delay_max = saved_delay;
    wr32(R_IRQ_ENABLE, 32'h0);
    wr32(R_IRQ_RAW, 32'h3_FFFF);
  endtask

  // Sweep an overrun of one channel against the clear of its OVERRUN_LO bit. The flag must stay set
  // exactly when the overrun arrives in the first access cycle of the clear or later.
  task automatic test_overrun_race();
    int c = 9;
    int met = 0;
    $display("[%0d] overrun clear meeting an overrun", cycle);
    for (int delay = -6; delay < 8; delay++) begin
      longint cause_at, done;
      bit [31:0] d;
      fork
        begin
          repeat (delay > 0 ? delay : 0) @(negedge clk);
          wr_at(R_OVERRUN_LO, 32'h1 << c, done);
        end
        begin
          repeat (delay < 0 ? -delay : 0) @(negedge clk);
          @(negedge clk);
          stop_valid = 1;
          stop_ch = 6'(c);
          stop_reason = 1;
          @(posedge clk);
          cause_at = cycle;
          @(negedge clk);
          stop_valid = 0;
        end
      join
      repeat (2) @(negedge clk);
      if (cause_at == done - 1) met++;
      rd32(R_OVERRUN_LO, d);
      check(d[c] == (cause_at >= done - 1), $sformatf(
            "overrun %0d cycles after the clear's last cycle, flag %0d", cause_at - done, d[c]));
      rd32(ch_addr(c, 'h38), d);
      check(d[4] == (cause_at >= done - 1), "CH_STATUS[4] differs from OVERRUN_LO");
      wr32(R_OVERRUN_LO, 32'h1 << c);
    end
    check(met > 0, "no overrun met its clear");
    $display("[%0d] overrun kept in %0d meeting clears", cycle, met);
  endtask

  // ---------------------------------------------------------------- requests that meet
  int rule_errors = 0;

  // Report a broken rule and go on with the sweep, the test fails at its end
  function automatic void check_rule(bit ok, string name, string what);
    if (!ok) begin
      $display("ERROR %s: %s (cycle %0d)", name, what, cycle);
      rule_errors++;
    end
  endfunction

  // Sample the first access cycle of every APB access and the handshakes of the measurement ring
  longint access_at = -1;
  bit [15:0] access_addr;
  bit access_prev = 0;
  longint meas_take_at[$];
  longint meas_b_at[$];
  int meas_aw_count = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (psel && penable && !access_prev) begin
        access_at   <= cycle;
        access_addr <= paddr;
      end
      access_prev <= psel && penable;
      if (rec_valid[0] && rec_ready[0]) meas_take_at.push_back(cycle);
      if (bvalid && bready && b_ring_sent == 0) meas_b_at.push_back(cycle);
      if (awvalid && awready && ring_of(awaddr) == 0) meas_aw_count++;
    end
  end

  // Sample count in the first access cycle of the last SAMPLE_LO read
  bit [47:0] sample_at_access;

  always @(posedge clk) begin
    if (rst_n && psel && penable && !access_prev && paddr == R_SAMPLE_LO) sample_at_access <= smp_count;
  end

  // Offer one measurement record and wait for its handshake
  task automatic offer_meas(int seq, output longint taken_at);
    int n = meas_take_at.size();
    rec_valid[0] = 1;
    rec_data[0]  = make_record(0, seq);
    expected[0][seq] = rec_data[0];
    for (int k = 0; k < 50 && meas_take_at.size() == n; k++) @(negedge clk);
    check(meas_take_at.size() == n + 1, $sformatf("measurement record %0d not taken", seq));
    rec_valid[0] = 0;
    taken_at = meas_take_at[n];
  endtask

  task automatic dma_idle();
    repeat (8) @(negedge clk);
    while (b_q.size() != 0 || aw_q.size() != 0 || bvalid || awvalid || wvalid) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  task automatic meas_ring_state(output int wr_idx, output int drops, output bit full);
    bit [31:0] d;
    rd32(ring_reg(0, 'h0C), d);
    wr_idx = int'(d);
    rd32(ring_reg(0, 'h18), d);
    drops = int'(d[31:16]);
    full = d[1];
  endtask

  // Fill a measurement ring of two records through its own handshakes
  task automatic meas_ring_fill(int seq_base);
    longint at;
    int wr_idx, drops;
    bit full;
    ring_setup(0, 40'h00_0009_0000, 1);
    meas_take_at.delete();
    for (int s = 0; s < 2; s++) begin
      @(negedge clk);
      offer_meas(seq_base + s, at);
      @(negedge clk);
    end
    dma_idle();
    meas_ring_state(wr_idx, drops, full);
    check(wr_idx == 2 && full, $sformatf(
          "ring of two after two records: RING_WR %0d, drops %0d, full %0d", wr_idx, drops, full));
  endtask

  // A RING_RD write that makes room in a full ring, swept against one record
  task automatic test_ring_room_race();
    int met_drop = 0, met_take = 0;
    $display("[%0d] RING_RD write making room in a full measurement ring as a record arrives", cycle);
    phase_id = 5;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    b_delay_max = 0;
    for (int trial = 0; trial < 8; trial++) begin
      longint done, taken_at, first;
      int wr0, drops0, wr1, drops1;
      bit full;
      bit taken;
      meas_ring_fill(100 * trial);
      meas_ring_state(wr0, drops0, full);
      fork
        wr_at(ring_reg(0, 'h10), 32'h1, done);
        begin
          repeat (1 + trial % 5) @(negedge clk);
          offer_meas(100 * trial + 2, taken_at);
        end
      join
      first = access_at;
      check(access_addr == ring_reg(0, 'h10), "access cycle sampled on RING_RD");
      dma_idle();
      meas_ring_state(wr1, drops1, full);

      // Take from the cycle after the write takes effect (first access cycle plus one)
      taken = taken_at >= first + 2;
      if (taken_at == first + 1) met_drop++;
      if (taken_at == first + 2) met_take++;
      $display("[%0d] record %0d cycles after the first access cycle: RING_WR %0d to %0d, drops %0d to %0d",
               cycle, taken_at - first, wr0, wr1, drops0, drops1);
      check_rule(wr1 == wr0 + (taken ? 1 : 0) && drops1 == drops0 + (taken ? 0 : 1),
                 "host_ring_room_race", $sformatf(
                 "record %0d cycles after the RING_RD access: expected %s, RING_WR %0d to %0d, drops %0d to %0d",
                 taken_at - first, taken ? "written" : "dropped", wr0, wr1, drops0, drops1));
    end
    check(met_drop > 0 && met_take > 0, $sformatf(
          "RING_RD write met no record in its effect cycle (%0d) or the cycle after (%0d)", met_drop,
          met_take));
    $display("[%0d] %0d records met the effect cycle, %0d the cycle after", cycle, met_drop, met_take);
  endtask

  // A disable of a full measurement ring, swept against one dropped record
  task automatic test_disable_drop_race();
    int met = 0;
    $display("[%0d] disable of a full measurement ring meeting a dropped record", cycle);
    for (int trial = 0; trial < 8; trial++) begin
      longint done, taken_at, first;
      int wr_idx, drops;
      bit full;
      int expect_drops;
      meas_ring_fill(100 * trial);
      fork
        wr_at(ring_reg(0, 'h14), 32'h0, done);
        begin
          repeat (1 + trial % 5) @(negedge clk);
          offer_meas(100 * trial + 2, taken_at);
        end
      join
      first = access_at;
      check(access_addr == ring_reg(0, 'h14), "access cycle sampled on RING_CTRL");
      dma_idle();
      meas_ring_state(wr_idx, drops, full);

      // Before the effect cycle the drop is in the old count, from it on in the new one
      expect_drops = taken_at >= first + 1 ? 1 : 0;
      if (taken_at == first + 1) met++;
      $display("[%0d] drop %0d cycles after the first access cycle of the disable: drops %0d, RING_WR %0d",
               cycle, taken_at - first, drops, wr_idx);
      check_rule(drops == expect_drops && wr_idx == 2, "host_disable_drop_race", $sformatf(
                 "drop %0d cycles after the disable access: expected drops %0d and RING_WR 2, read %0d and %0d",
                 taken_at - first, expect_drops, drops, wr_idx));
    end
    check(met > 0, "no disable met a dropped record in its effect cycle");
    $display("[%0d] %0d disables met a dropped record in their effect cycle", cycle, met);
  endtask

  // A restart written to a ring that is not halted, swept against responses and records
  task automatic test_restart_not_halted();
    int met_b = 0, met_take = 0;
    $display("[%0d] restart written to a measurement ring that is not halted", cycle);
    b_delay_max = 3;
    for (int trial = 0; trial < 24; trial++) begin
      longint done, first;
      int wr_idx, drops, drops0;
      bit full;
      int sent = 0;
      bit stop_source = 0;
      ring_setup(0, 40'h00_0009_0000, 3);
      meas_ring_state(wr_idx, drops0, full);
      meas_take_at.delete();
      meas_b_at.delete();
      meas_aw_count = 0;
      fork
        begin
          @(negedge clk);
          while (sent < 6) begin
            longint at;
            offer_meas(1000 * trial + sent, at);
            sent++;
            @(negedge clk);
          end
        end
        begin
          repeat (2 + trial % 16) @(negedge clk);
          wr_at(ring_reg(0, 'h14), 32'h3, done);
        end
      join
      first = access_at;
      check(access_addr == ring_reg(0, 'h14), "access cycle sampled on RING_CTRL");
      dma_idle();
      foreach (meas_b_at[k]) if (meas_b_at[k] == first + 1) met_b++;
      foreach (meas_take_at[k]) if (meas_take_at[k] == first + 1) met_take++;
      meas_ring_state(wr_idx, drops, full);

      // Expect every record written once at its own index
      check_rule(wr_idx == 6 && drops == drops0 && meas_aw_count == 6 && !full,
                 "host_restart_not_halted", $sformatf(
                 "restart while not halted: RING_WR %0d, drops %0d to %0d, %0d AW bursts for 6 records",
                 wr_idx, drops0, drops, meas_aw_count));
      for (int s = 0; s < 6; s++) begin
        bit [255:0] got;
        bit [AW-1:0] a = ring_base[0] + AW'(32 * s);
        for (int k = 0; k < 4; k++) got[64*k+:64] = mem.exists(a + AW'(8 * k)) ? mem[a+AW'(8*k)] : 64'hX;
        check_rule(got === expected[0][1000 * trial + s], "host_restart_not_halted", $sformatf(
                   "restart while not halted: index %0d holds the wrong record", s));
      end
    end
    check(met_b > 0 && met_take > 0, $sformatf(
          "restart met no response (%0d) or record (%0d) in its effect cycle", met_b, met_take));
    $display("[%0d] restarts met %0d responses and %0d records in their effect cycle", cycle, met_b,
             met_take);
    aw_ready_pct = 70;
    w_ready_pct  = 70;
    b_delay_max  = 12;
  endtask

  // A read of SAMPLE_LO and SAMPLE_HI while the sample count moves every cycle
  task automatic test_read_first_cycle();
    bit [47:0] at_access;
    bit [31:0] lo, hi;
    int carried = 0;
    $display("[%0d] reads of a sample count that moves during the access", cycle);
    for (int trial = 0; trial < 8; trial++) begin
      bit stop_count = 0;
      fork
        begin
          smp_count = 48'h0000_FFFF_FFFE - 48'(trial);
          while (!stop_count) begin
            @(negedge clk);
            smp_count = smp_count + 1;
          end
        end
        begin
          rd32(R_SAMPLE_LO, lo);
          at_access = sample_at_access;
          rd32(R_SAMPLE_HI, hi);
          stop_count = 1;
        end
      join
      check(access_addr == R_SAMPLE_HI, "access cycle sampled on SAMPLE_HI");
      if (at_access[31:0] == 32'hFFFF_FFFF) carried++;
      check_rule(lo == at_access[31:0] && hi == 32'(at_access[47:32]), "host_read_first_cycle",
                 $sformatf("SAMPLE_LO/HI read %h_%h, count in the first access cycle %h", hi[15:0], lo,
                           at_access));
    end
    check(carried > 0, "no read met a carry into SAMPLE_HI during its access");
    smp_count = 0;
  endtask

  task automatic test_meeting();
    test_ring_room_race();
    test_disable_drop_race();
    test_restart_not_halted();
    test_read_first_cycle();
    check(rule_errors == 0, $sformatf("requests that meet: %0d rule checks failed", rule_errors));
    $display("[%0d] requests that meet: every rule held", cycle);
  endtask

  // ---------------------------------------------------------------- main
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 7;
    void'($urandom(seed));
    $display("[0] itz_host test, seed %0d", seed);
    build_rw_list();
    repeat (5) @(negedge clk);
    first_access_after_reset();
    if ($test$plusargs("meet_only")) begin
      test_meeting();
      $display("TEST PASSED");
      $finish;
    end
    test_reset_values();
    test_rw();
    test_decode();
    test_commands_irq();
    test_obs();
    test_code();
    test_owner();
    test_channel();
    test_command_stall();

    // DMA with backpressure, full rings and an error in the middle of outstanding records
    $display("[%0d] DMA with an error response on the navigation ring", cycle);
    wr32(R_IRQ_RAW, 32'hFFFF);
    phase_id = 1;
    src_gap  = '{6, 10, 12};
    ring_setup(0, 40'h12_0000_1000, 3);
    ring_setup(1, 40'h12_0000_3FC0 - 40'h20 * 3, 2);
    ring_setup(2, 40'h00_8000_0000, 4);
    b_delay_max   = 30;
    fail_nav_aw   = 9;
    nav_aw_count  = 0;
    failures_sent = 0;
    run_dma(300, 120, 120, 6);
    check(failures_sent == 1 && halts_seen[1] == 1 && restarts[1] == 1, "one halt and restart");
    check(later_at_error >= 2, "error response without later records outstanding");
    check(halts_seen[0] == 0 && halts_seen[2] == 0, "other rings did not halt");
    for (int r = 0; r < 3; r++) check(seen_full[r], $sformatf("ring %0d never filled up", r));
    rd_expect(R_IRQ_RAW, 32'h0000_1000, "IRQ_RAW holds the measurement drop");
    fail_nav_aw = -1;

    // Reset in the middle of APB and DMA traffic
    $display("[%0d] reset in the middle of traffic", cycle);
    phase_id  = 2;
    src_total = '{1000, 1000, 1000};
    src_gap   = '{2, 2, 2};
    ring_setup(0, 40'h00_0004_0000, 5);
    ring_setup(1, 40'h00_0005_0000, 5);
    ring_setup(2, 40'h00_0006_0000, 5);
    fork
      begin
        fork
          source(0);
          source(1);
          source(2);
          begin
            while (1) begin
              for (int r = 0; r < 3; r++) ring_drain(r);
            end
          end
        join_none
        repeat (700) @(negedge clk);
        while (!(wvalid && psel && dut.u_dma.outstanding_reg >= 2)) @(negedge clk);
        $display("[%0d] reset with %0d records outstanding and an APB access open", cycle,
                 dut.u_dma.outstanding_reg);
        disable fork;
      end
    join
    reset_cycle(4);
    first_access_after_reset();
    test_reset_values();
    phase_id = 3;
    src_gap = '{3, 3, 3};
    b_delay_max = 6;
    ring_setup(0, 40'h00_0001_0000, 4);
    ring_setup(1, 40'h00_0002_0000, 4);
    ring_setup(2, 40'h00_0003_0000, 4);
    run_dma(40, 40, 40, 0);
    check(next_seq[1] == 40 && next_seq[2] == 40, "traffic after reset");
    test_ring_disable();
    test_clear_race();
    test_overrun_race();
    test_meeting();

    $display("[%0d] all checks done", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
