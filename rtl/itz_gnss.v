// Itzehoe-GNSS baseband top level

`include "itz_defs.vh"

module itz_gnss #(
    parameter integer HIGH_DYNAMIC = 1,
    parameter integer AXI_ADDR_W   = 40
) (
    input wire clk,
    input wire rst_n,

    // Front end
    input wire       fe_strobe,
    input wire [3:0] fe_i,
    input wire [3:0] fe_q,

    // Register port
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [15:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    // Time inputs
    input wire epoch_tick,
    input wire time_mark,

    // Record master
    output wire                  m_axi_awvalid,
    input  wire                  m_axi_awready,
    output wire [           3:0] m_axi_awid,
    output wire [AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [           7:0] m_axi_awlen,
    output wire [           2:0] m_axi_awsize,
    output wire [           1:0] m_axi_awburst,
    output wire                  m_axi_awlock,
    output wire [           3:0] m_axi_awcache,
    output wire [           2:0] m_axi_awprot,
    output wire [           3:0] m_axi_awqos,
    output wire                  m_axi_wvalid,
    input  wire                  m_axi_wready,
    output wire [          63:0] m_axi_wdata,
    output wire [           7:0] m_axi_wstrb,
    output wire                  m_axi_wlast,
    input  wire                  m_axi_bvalid,
    output wire                  m_axi_bready,
    input  wire [           3:0] m_axi_bid,
    input  wire [           1:0] m_axi_bresp,

    // Interrupt
    output wire irq,

    // AGC statistics
    output wire        agc_valid,
    output wire [63:0] agc_i_hist,
    output wire [63:0] agc_q_hist
);

  localparam integer CH_W = `ITZ_CH_W;
  localparam integer NUM_CH = `ITZ_NUM_CH;
  localparam integer SIDX_W = `ITZ_SIDX_W;
  localparam integer NUM_CLIENTS = `ITZ_NUM_LANES + 2;

  // ------------------------------------------------------------------
  // Configuration from the register file
  // ------------------------------------------------------------------
  wire                                  cfg_fe_enable;
  wire [                           1:0] cfg_fe_bits;
  wire [                           3:0] cfg_fe_shift;
  wire [                          31:0] cfg_fe_if_freq;
  wire [                          31:0] cfg_rs_sb_freq;
  wire [                          31:0] cfg_rs_rate;
  wire [                           3:0] cfg_rs_shift;
  wire                                  cfg_fine_enable;
  wire                                  cfg_meas_enable;
  wire [                          63:0] cfg_nom_code_freq;
  wire [                          63:0] cfg_hz_to_nco;
  wire [                           9:0] cfg_fa_t_ms;
  wire [                           4:0] cfg_fa_nb;
  wire [                           6:0] cfg_fa_nb0;
  wire [                           3:0] cfg_fa_nf_log2;
  wire [                          15:0] cfg_fa_rate_thr;
  wire [                          15:0] cfg_fa_res_thr;
  wire [                    4*8*32-1:0] cfg_loop_coef;
  wire [                          31:0] cfg_sync;

  // Snapshot command and tag
  wire                                  snap_cmd_valid;
  wire [                          13:0] snap_cmd_words;
  wire                                  snap_busy;
  wire                                  snap_done;
  wire                                  snap_refused;
  wire                                  snap_valid;
  wire [                          13:0] snap_words;
  wire [                          31:0] snap_tag_epoch;
  wire [                    SIDX_W-1:0] snap_tag_sample;
  wire [                          31:0] snap_tag_phase;

  // Search command
  wire                                  srch_cmd_valid;
  wire                                  srch_abort;
  wire [                           5:0] srch_slot;
  wire [                           3:0] srch_log2n;
  wire [                           5:0] srch_blocks;
  wire [                           1:0] srch_sideband;
  wire [                          13:0] srch_sb_rot;
  wire [                           2:0] srch_mask_count;
  wire [                      4*14-1:0] srch_mask_lo;
  wire [                      4*14-1:0] srch_mask_hi;
  wire [                          31:0] srch_dop_start;
  wire [                          31:0] srch_dop_step;
  wire [                          31:0] srch_dop_start_hz;
  wire [                          31:0] srch_dop_step_hz;
  wire [                           7:0] srch_dop_count;
  wire [                          15:0] srch_threshold;
  wire [                          31:0] srch_code_inc;
  wire [                           3:0] srch_dedup;
  wire [                    SIDX_W-1:0] srch_fine_start;
  wire                                  srch_busy;
  wire                                  srch_done;
  wire                                  srch_aborted;
  wire                                  srch_refused;
  wire [                          15:0] srch_id;
  wire [                           7:0] srch_cand_count;
  wire [                          31:0] srch_cycles;

  // Code loading
  wire                                  code_wr_valid;
  wire [                           2:0] code_wr_kind;
  wire [                           5:0] code_wr_slot;
  wire [                           6:0] code_wr_index;
  wire [                          31:0] code_wr_data;
  wire                                  code_wr_ack;
  wire                                  code_wr_err;
  wire                                  code_gen_busy;

  // ------------------------------------------------------------------
  // Sample path
  // ------------------------------------------------------------------
  wire                                  smp_valid;
  wire [                           3:0] smp_i;
  wire [                           3:0] smp_q;
  wire [                    SIDX_W-1:0] smp_count;
  wire                                  ring_rd_en;
  wire [                           8:0] ring_rd_addr;
  wire [                          63:0] ring_rd_data;

  // Snapshot read port
  wire                                  snap_rd_en;
  wire [                          12:0] snap_rd_addr;
  wire [                          63:0] snap_rd_data;

  // Epoch count from the time base
  wire [                          31:0] epoch_count;

  // ------------------------------------------------------------------
  // Code read service (lanes 0..7, coarse search 8, symbol sync 9)
  // ------------------------------------------------------------------
  wire [               NUM_CLIENTS-1:0] code_rd_req;
  wire [             NUM_CLIENTS*6-1:0] code_rd_slot;
  wire [            NUM_CLIENTS*12-1:0] code_rd_chip;
  wire [               NUM_CLIENTS-1:0] code_rd_ack;
  wire [                         127:0] code_rd_window;
  wire [                          12:0] code_rd_len;
  wire                                  code_rd_boc;
  wire [                           6:0] code_rd_sec_len;
  wire [                          99:0] code_rd_sec_mask;
  wire [                          63:0] slot_busy_trk;

  // ------------------------------------------------------------------
  // FFT clients
  // ------------------------------------------------------------------
  wire                                  fa_job_valid;
  wire                                  fa_job_ready;
  wire [                           3:0] fa_job_log2n;
  wire [                           8:0] fa_job_batch;
  wire                                  fa_job_inverse;
  wire                                  fa_job_abort;
  wire                                  fa_in_valid;
  wire                                  fa_in_ready;
  wire [                         143:0] fa_in_data;
  wire                                  fa_out_valid;
  wire                                  fa_out_ready;
  wire [                         143:0] fa_out_data;
  wire [                          55:0] fa_out_index;
  wire                                  fa_out_last;
  wire [                           4:0] fa_out_exp;
  wire                                  fa_done;

  wire                                  ff_job_valid;
  wire                                  ff_job_ready;
  wire [                           3:0] ff_job_log2n;
  wire [                           8:0] ff_job_batch;
  wire                                  ff_job_inverse;
  wire                                  ff_job_abort;
  wire                                  ff_in_valid;
  wire                                  ff_in_ready;
  wire [                         143:0] ff_in_data;
  wire                                  ff_out_valid;
  wire                                  ff_out_ready;
  wire [                         143:0] ff_out_data;
  wire [                          55:0] ff_out_index;
  wire                                  ff_out_last;
  wire [                           4:0] ff_out_exp;
  wire                                  ff_done;

  // ------------------------------------------------------------------
  // Candidates
  // ------------------------------------------------------------------
  wire                                  cand_valid;
  wire                                  cand_ready;
  wire [               `ITZ_CAND_W-1:0] cand_data;

  // ------------------------------------------------------------------
  // Channel ownership
  // ------------------------------------------------------------------
  wire                                  claim_req;
  wire                                  claim_grant;
  wire [                      CH_W-1:0] claim_ch;
  wire [                           7:0] claim_tag;
  wire                                  return_valid;
  wire [                      CH_W-1:0] return_ch;
  wire [                           7:0] return_tag;
  wire                                  return_ok;
  wire                                  revoke_valid;
  wire [                      CH_W-1:0] revoke_ch;

  // ------------------------------------------------------------------
  // Host commits to the loop engine
  // ------------------------------------------------------------------
  wire                                  commit_valid;
  wire                                  commit_ready;
  wire [                      CH_W-1:0] commit_ch;
  wire [                           1:0] commit_kind;
  wire [                `ITZ_FLD_W-1:0] commit_mask;
  wire [                           1:0] commit_mode;
  wire [                           5:0] commit_slot;
  wire [                           4:0] commit_int_len;
  wire [                          15:0] commit_spacing;
  wire [                           1:0] commit_loop_set;
  wire [                          63:0] commit_carr_freq;
  wire [                          31:0] commit_carr_rate;
  wire [                          31:0] commit_carr_jerk;
  wire [                          31:0] commit_carr_phase;
  wire [                          11:0] commit_code_chip;
  wire [                          31:0] commit_code_frac;
  wire [                          63:0] commit_code_freq;
  wire [                           6:0] commit_sec_index;
  wire [                    SIDX_W-1:0] commit_start;
  wire                                  commit_done_valid;
  wire [                      CH_W-1:0] commit_done_ch;
  wire                                  commit_done_cancelled;
  wire [                    SIDX_W-1:0] commit_done_sample;

  // ------------------------------------------------------------------
  // Loop engine to lanes
  // ------------------------------------------------------------------
  wire                                  lcmd_valid;
  wire                                  lcmd_ready;
  wire [                           1:0] lcmd_kind;
  wire [                      CH_W-1:0] lcmd_ch;
  wire [                `ITZ_GEN_W-1:0] lcmd_gen;
  wire                                  lcmd_null;
  wire [                `ITZ_FLD_W-1:0] lcmd_mask;
  wire [                           1:0] lcmd_mode;
  wire [                           5:0] lcmd_slot;
  wire [                           4:0] lcmd_int_len;
  wire [                          15:0] lcmd_spacing;
  wire [                          63:0] lcmd_carr_freq;
  wire [                          31:0] lcmd_carr_rate;
  wire [                          31:0] lcmd_carr_jerk;
  wire [                          31:0] lcmd_carr_phase;
  wire [                          11:0] lcmd_code_chip;
  wire [                          31:0] lcmd_code_frac;
  wire [                          63:0] lcmd_code_freq;
  wire [                          31:0] lcmd_code_rate;
  wire [                          31:0] lcmd_code_jerk;
  wire [                           6:0] lcmd_sec_index;
  wire [                    SIDX_W-1:0] lcmd_start;

  // Dumps from lanes
  wire                                  dump_valid;
  wire                                  dump_ready;
  wire [                      CH_W-1:0] dump_ch;
  wire [                `ITZ_GEN_W-1:0] dump_gen;
  wire [                           1:0] dump_mode;
  wire [                    SIDX_W-1:0] dump_sample;
  wire [`ITZ_NUM_TAPS*2*`ITZ_ACC_W-1:0] dump_acc;
  wire [                          63:0] dump_code_frac;
  wire                                  dump_boc;
  wire                                  dump_epoch_next;

  // Channel stop events from lanes
  wire                                  stop_valid;
  wire [                      CH_W-1:0] stop_ch;
  wire [                           1:0] stop_reason;
  wire [                    NUM_CH-1:0] chan_active;
  wire [                          31:0] lane_busy_count;

  // ------------------------------------------------------------------
  // Fine acquisition and loop engine
  // ------------------------------------------------------------------
  wire                                  fst_valid;
  wire                                  fst_ready;
  wire [                      CH_W-1:0] fst_ch;
  wire [                           5:0] fst_slot;
  wire [                    SIDX_W-1:0] fst_start;
  wire [                          11:0] fst_code_chip;
  wire [                          31:0] fst_code_frac;
  wire [                          63:0] fst_carr_freq;

  wire                                  fdump_valid;
  wire [                      CH_W-1:0] fdump_ch;
  wire [                    SIDX_W-1:0] fdump_sample;
  wire [            3*2*`ITZ_ACC_W-1:0] fdump_acc;

  wire                                  ho_valid;
  wire                                  ho_ready;
  wire [                      CH_W-1:0] ho_ch;
  wire                                  ho_pass;
  wire [                    SIDX_W-1:0] ho_ref_sample;
  wire [                          63:0] ho_carr_freq;
  wire [                          31:0] ho_carr_rate;
  wire [                          31:0] ho_carr_phase;
  wire [                          31:0] ho_code_step;
  wire [                           4:0] ho_bit_edge;

  wire                                  acq_rec_valid;
  wire                                  acq_rec_ready;
  wire [                         255:0] acq_rec_data;

  // ------------------------------------------------------------------
  // Prompt outputs to symbol sync
  // ------------------------------------------------------------------
  wire                                  prompt_valid;
  wire [                      CH_W-1:0] prompt_ch;
  wire [                           5:0] prompt_slot;
  wire [                    SIDX_W-1:0] prompt_sample;
  wire [                `ITZ_ACC_W-1:0] prompt_i;
  wire [                `ITZ_ACC_W-1:0] prompt_q;
  wire [                           4:0] prompt_int_len;
  wire                                  prompt_locked;
  wire                                  bitsync_valid;
  wire [                      CH_W-1:0] bitsync_ch;
  wire [                           4:0] bitsync_edge;
  wire [                 NUM_CH*16-1:0] chan_status;

  // ------------------------------------------------------------------
  // Epoch latch
  // ------------------------------------------------------------------
  wire                                  epoch_post_valid;
  wire [                    SIDX_W-1:0] epoch_post_sample;
  wire                                  epoch_mask_valid;
  wire [                    NUM_CH-1:0] epoch_mask;
  wire                                  latch_valid;
  wire [                      CH_W-1:0] latch_ch;
  wire                                  latch_ok;
  wire                                  latch_rd_en;
  wire [                      CH_W-1:0] latch_rd_ch;
  wire [                         191:0] latch_rd_data;
  wire [                           7:0] meas_status;

  // Records
  wire                                  meas_rec_valid;
  wire                                  meas_rec_ready;
  wire [                         255:0] meas_rec_data;
  wire                                  nav_rec_valid;
  wire                                  nav_rec_ready;
  wire [                         255:0] nav_rec_data;
  wire [                  NUM_CH*8-1:0] nav_drop_count;
  wire [                  NUM_CH*3-1:0] sync_status;
  wire                                  sync_lost;

  // Interrupt events
  wire [                `ITZ_IRQ_W-1:0] irq_events;
  wire                                  fe_error;
  wire [                           4:0] cfg_agc_window;
  wire                                  cfg_agc_restart;
  wire [            `ITZ_AGC_BUS_W-1:0] agc_i_count;
  wire [            `ITZ_AGC_BUS_W-1:0] agc_q_count;
  wire                                  fine_error;
  wire                                  meas_epoch_done;
  wire                                  meas_time_mark;
  wire                                  meas_tick_dropped;
  wire                                  nav_dropped;

  assign irq_events[`ITZ_IRQ_EPOCH]       = meas_epoch_done;
  assign irq_events[`ITZ_IRQ_TIME_MARK]   = meas_time_mark;
  assign irq_events[`ITZ_IRQ_TICK_DROP]   = meas_tick_dropped;
  assign irq_events[`ITZ_IRQ_SNAP_DONE]   = snap_done;
  assign irq_events[`ITZ_IRQ_SNAP_REFUSE] = snap_refused;
  assign irq_events[`ITZ_IRQ_SEARCH_DONE] = srch_done;
  assign irq_events[`ITZ_IRQ_HANDOVER]    = acq_rec_valid && acq_rec_ready;
  assign irq_events[`ITZ_IRQ_OVERRUN]     = stop_valid && (stop_reason == `ITZ_STOP_OVERRUN);
  assign irq_events[`ITZ_IRQ_COMMIT]      = commit_done_valid;
  assign irq_events[`ITZ_IRQ_DMA_MEAS]    = 1'b0;
  assign irq_events[`ITZ_IRQ_DMA_NAV]     = 1'b0;
  assign irq_events[`ITZ_IRQ_DMA_ACQ]     = 1'b0;
  assign irq_events[`ITZ_IRQ_MEAS_DROP]   = 1'b0;
  assign irq_events[`ITZ_IRQ_NAV_DROP]    = nav_dropped;
  assign irq_events[`ITZ_IRQ_FE_ERROR]    = fe_error;
  assign irq_events[`ITZ_IRQ_FINE_ERROR]  = fine_error;
  assign irq_events[`ITZ_IRQ_AGC_WINDOW]  = agc_valid;
  assign irq_events[`ITZ_IRQ_SYNC_LOST]   = sync_lost;

  // ------------------------------------------------------------------
  // Register file, interrupts, ownership and record DMA
  // ------------------------------------------------------------------
  itz_host #(
      .HIGH_DYNAMIC(HIGH_DYNAMIC),
      .AXI_ADDR_W  (AXI_ADDR_W)
  ) u_host (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_apb_psel           (s_apb_psel),
      .s_apb_penable        (s_apb_penable),
      .s_apb_pwrite         (s_apb_pwrite),
      .s_apb_paddr          (s_apb_paddr),
      .s_apb_pwdata         (s_apb_pwdata),
      .s_apb_pstrb          (s_apb_pstrb),
      .s_apb_pprot          (s_apb_pprot),
      .s_apb_prdata         (s_apb_prdata),
      .s_apb_pready         (s_apb_pready),
      .s_apb_pslverr        (s_apb_pslverr),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awlock         (m_axi_awlock),
      .m_axi_awcache        (m_axi_awcache),
      .m_axi_awprot         (m_axi_awprot),
      .m_axi_awqos          (m_axi_awqos),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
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
      .meas_rec_valid       (meas_rec_valid),
      .meas_rec_ready       (meas_rec_ready),
      .meas_rec_data        (meas_rec_data),
      .nav_rec_valid        (nav_rec_valid),
      .nav_rec_ready        (nav_rec_ready),
      .nav_rec_data         (nav_rec_data),
      .acq_rec_valid        (acq_rec_valid),
      .acq_rec_ready        (acq_rec_ready),
      .acq_rec_data         (acq_rec_data)
  );

  // ------------------------------------------------------------------
  // Front end
  // ------------------------------------------------------------------
  itz_fe u_fe (
      .clk            (clk),
      .rst_n          (rst_n),
      .fe_strobe      (fe_strobe),
      .fe_i           (fe_i),
      .fe_q           (fe_q),
      .cfg_enable     (cfg_fe_enable),
      .cfg_bits       (cfg_fe_bits),
      .cfg_shift      (cfg_fe_shift),
      .cfg_if_freq    (cfg_fe_if_freq),
      .cfg_agc_window (cfg_agc_window),
      .cfg_agc_restart(cfg_agc_restart),
      .smp_valid      (smp_valid),
      .smp_i          (smp_i),
      .smp_q          (smp_q),
      .smp_count      (smp_count),
      .ring_rd_en     (ring_rd_en),
      .ring_rd_addr   (ring_rd_addr),
      .ring_rd_data   (ring_rd_data),
      .fe_error       (fe_error),
      .agc_i_count    (agc_i_count),
      .agc_q_count    (agc_q_count),
      .agc_valid      (agc_valid),
      .agc_i_hist     (agc_i_hist),
      .agc_q_hist     (agc_q_hist)
  );

  // ------------------------------------------------------------------
  // Resampler and snapshot
  // ------------------------------------------------------------------
  itz_rsmp u_rsmp (
      .clk            (clk),
      .rst_n          (rst_n),
      .smp_valid      (smp_valid),
      .smp_i          (smp_i),
      .smp_q          (smp_q),
      .smp_count      (smp_count),
      .cfg_sb_freq    (cfg_rs_sb_freq),
      .cfg_rate       (cfg_rs_rate),
      .cfg_shift      (cfg_rs_shift),
      .epoch_count    (epoch_count),
      .snap_cmd_valid (snap_cmd_valid),
      .snap_cmd_words (snap_cmd_words),
      .search_busy    (srch_busy),
      .snap_busy      (snap_busy),
      .snap_done      (snap_done),
      .snap_refused   (snap_refused),
      .snap_valid     (snap_valid),
      .snap_words     (snap_words),
      .snap_tag_epoch (snap_tag_epoch),
      .snap_tag_sample(snap_tag_sample),
      .snap_tag_phase (snap_tag_phase),
      .snap_rd_en     (snap_rd_en),
      .snap_rd_addr   (snap_rd_addr),
      .snap_rd_data   (snap_rd_data)
  );

  // ------------------------------------------------------------------
  // Code memory and generator
  // ------------------------------------------------------------------
  itz_code #(
      .NUM_CLIENTS(NUM_CLIENTS)
  ) u_code (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (code_wr_valid),
      .wr_kind      (code_wr_kind),
      .wr_slot      (code_wr_slot),
      .wr_index     (code_wr_index),
      .wr_data      (code_wr_data),
      .wr_ack       (code_wr_ack),
      .wr_err       (code_wr_err),
      .gen_busy     (code_gen_busy),
      .slot_busy_trk(slot_busy_trk),
      .search_busy  (srch_busy),
      .search_slot  (srch_slot),
      .rd_req       (code_rd_req),
      .rd_slot      (code_rd_slot),
      .rd_chip      (code_rd_chip),
      .rd_ack       (code_rd_ack),
      .rd_window    (code_rd_window),
      .rd_len       (code_rd_len),
      .rd_boc       (code_rd_boc),
      .rd_sec_len   (code_rd_sec_len),
      .rd_sec_mask  (code_rd_sec_mask)
  );

  // ------------------------------------------------------------------
  // Shared FFT engine
  // ------------------------------------------------------------------
  itz_fft u_fft (
      .clk          (clk),
      .rst_n        (rst_n),
      .a_job_valid  (fa_job_valid),
      .a_job_ready  (fa_job_ready),
      .a_job_log2n  (fa_job_log2n),
      .a_job_batch  (fa_job_batch),
      .a_job_inverse(fa_job_inverse),
      .a_job_abort  (fa_job_abort),
      .a_in_valid   (fa_in_valid),
      .a_in_ready   (fa_in_ready),
      .a_in_data    (fa_in_data),
      .a_out_valid  (fa_out_valid),
      .a_out_ready  (fa_out_ready),
      .a_out_data   (fa_out_data),
      .a_out_index  (fa_out_index),
      .a_out_last   (fa_out_last),
      .a_out_exp    (fa_out_exp),
      .a_done       (fa_done),
      .f_job_valid  (ff_job_valid),
      .f_job_ready  (ff_job_ready),
      .f_job_log2n  (ff_job_log2n),
      .f_job_batch  (ff_job_batch),
      .f_job_inverse(ff_job_inverse),
      .f_job_abort  (ff_job_abort),
      .f_in_valid   (ff_in_valid),
      .f_in_ready   (ff_in_ready),
      .f_in_data    (ff_in_data),
      .f_out_valid  (ff_out_valid),
      .f_out_ready  (ff_out_ready),
      .f_out_data   (ff_out_data),
      .f_out_index  (ff_out_index),
      .f_out_last   (ff_out_last),
      .f_out_exp    (ff_out_exp),
      .f_done       (ff_done)
  );

  // ------------------------------------------------------------------
  // Coarse search
  // ------------------------------------------------------------------
  itz_cacq u_cacq (
      .clk             (clk),
      .rst_n           (rst_n),
      .cmd_valid       (srch_cmd_valid),
      .cmd_abort       (srch_abort),
      .cmd_slot        (srch_slot),
      .cmd_log2n       (srch_log2n),
      .cmd_blocks      (srch_blocks),
      .cmd_sideband    (srch_sideband),
      .cmd_sb_rot      (srch_sb_rot),
      .cmd_mask_count  (srch_mask_count),
      .cmd_mask_lo     (srch_mask_lo),
      .cmd_mask_hi     (srch_mask_hi),
      .cmd_dop_start   (srch_dop_start),
      .cmd_dop_step    (srch_dop_step),
      .cmd_dop_start_hz(srch_dop_start_hz),
      .cmd_dop_step_hz (srch_dop_step_hz),
      .cmd_dop_count   (srch_dop_count),
      .cmd_threshold   (srch_threshold),
      .cmd_code_inc    (srch_code_inc),
      .cmd_dedup       (srch_dedup),
      .cmd_fine_start  (srch_fine_start),
      .snap_busy       (snap_busy),
      .snap_valid      (snap_valid),
      .snap_words      (snap_words),
      .snap_tag_epoch  (snap_tag_epoch),
      .snap_tag_sample (snap_tag_sample),
      .snap_tag_phase  (snap_tag_phase),
      .busy            (srch_busy),
      .done            (srch_done),
      .aborted         (srch_aborted),
      .refused         (srch_refused),
      .search_id       (srch_id),
      .cand_count      (srch_cand_count),
      .cycles          (srch_cycles),
      .snap_rd_en      (snap_rd_en),
      .snap_rd_addr    (snap_rd_addr),
      .snap_rd_data    (snap_rd_data),
      .code_rd_req     (code_rd_req[8]),
      .code_rd_slot    (code_rd_slot[8*6+:6]),
      .code_rd_chip    (code_rd_chip[8*12+:12]),
      .code_rd_ack     (code_rd_ack[8]),
      .code_rd_window  (code_rd_window),
      .code_rd_len     (code_rd_len),
      .code_rd_boc     (code_rd_boc),
      .fft_job_valid   (fa_job_valid),
      .fft_job_ready   (fa_job_ready),
      .fft_job_log2n   (fa_job_log2n),
      .fft_job_batch   (fa_job_batch),
      .fft_job_inverse (fa_job_inverse),
      .fft_job_abort   (fa_job_abort),
      .fft_in_valid    (fa_in_valid),
      .fft_in_ready    (fa_in_ready),
      .fft_in_data     (fa_in_data),
      .fft_out_valid   (fa_out_valid),
      .fft_out_ready   (fa_out_ready),
      .fft_out_data    (fa_out_data),
      .fft_out_index   (fa_out_index),
      .fft_out_last    (fa_out_last),
      .fft_out_exp     (fa_out_exp),
      .fft_done        (fa_done),
      .cand_valid      (cand_valid),
      .cand_ready      (cand_ready),
      .cand_data       (cand_data)
  );

  // ------------------------------------------------------------------
  // Fine acquisition
  // ------------------------------------------------------------------
  itz_facq #(
      .HIGH_DYNAMIC(HIGH_DYNAMIC)
  ) u_facq (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enable       (cfg_fine_enable),
      .cfg_t_ms         (cfg_fa_t_ms),
      .cfg_nb           (cfg_fa_nb),
      .cfg_nb0          (cfg_fa_nb0),
      .cfg_nf_log2      (cfg_fa_nf_log2),
      .cfg_rate_thr     (cfg_fa_rate_thr),
      .cfg_res_thr      (cfg_fa_res_thr),
      .cfg_hz_to_nco    (cfg_hz_to_nco),
      .cfg_nom_code_freq(cfg_nom_code_freq),
      .smp_count        (smp_count),
      .cand_valid       (cand_valid),
      .cand_ready       (cand_ready),
      .cand_data        (cand_data),
      .claim_req        (claim_req),
      .claim_grant      (claim_grant),
      .claim_ch         (claim_ch),
      .claim_tag        (claim_tag),
      .return_valid     (return_valid),
      .return_ch        (return_ch),
      .return_tag       (return_tag),
      .return_ok        (return_ok),
      .revoke_valid     (revoke_valid),
      .revoke_ch        (revoke_ch),
      .fst_valid        (fst_valid),
      .fst_ready        (fst_ready),
      .fst_ch           (fst_ch),
      .fst_slot         (fst_slot),
      .fst_start        (fst_start),
      .fst_code_chip    (fst_code_chip),
      .fst_code_frac    (fst_code_frac),
      .fst_carr_freq    (fst_carr_freq),
      .fdump_valid      (fdump_valid),
      .fdump_ch         (fdump_ch),
      .fdump_sample     (fdump_sample),
      .fdump_acc        (fdump_acc),
      .stop_valid       (stop_valid),
      .stop_ch          (stop_ch),
      .chan_active      (chan_active),
      .ho_valid         (ho_valid),
      .ho_ready         (ho_ready),
      .ho_ch            (ho_ch),
      .ho_pass          (ho_pass),
      .ho_ref_sample    (ho_ref_sample),
      .ho_carr_freq     (ho_carr_freq),
      .ho_carr_rate     (ho_carr_rate),
      .ho_carr_phase    (ho_carr_phase),
      .ho_code_step     (ho_code_step),
      .ho_bit_edge      (ho_bit_edge),
      .fft_job_valid    (ff_job_valid),
      .fft_job_ready    (ff_job_ready),
      .fft_job_log2n    (ff_job_log2n),
      .fft_job_batch    (ff_job_batch),
      .fft_job_inverse  (ff_job_inverse),
      .fft_job_abort    (ff_job_abort),
      .fft_in_valid     (ff_in_valid),
      .fft_in_ready     (ff_in_ready),
      .fft_in_data      (ff_in_data),
      .fft_out_valid    (ff_out_valid),
      .fft_out_ready    (ff_out_ready),
      .fft_out_data     (ff_out_data),
      .fft_out_index    (ff_out_index),
      .fft_out_last     (ff_out_last),
      .fft_out_exp      (ff_out_exp),
      .fft_done         (ff_done),
      .rec_valid        (acq_rec_valid),
      .rec_ready        (acq_rec_ready),
      .rec_data         (acq_rec_data),
      .fine_error       (fine_error)
  );

  // ------------------------------------------------------------------
  // Tracking lanes
  // ------------------------------------------------------------------
  itz_trk #(
      .HIGH_DYNAMIC(HIGH_DYNAMIC)
  ) u_trk (
      .clk              (clk),
      .rst_n            (rst_n),
      .smp_count        (smp_count),
      .ring_rd_en       (ring_rd_en),
      .ring_rd_addr     (ring_rd_addr),
      .ring_rd_data     (ring_rd_data),
      .code_rd_req      (code_rd_req[7:0]),
      .code_rd_slot     (code_rd_slot[8*6-1:0]),
      .code_rd_chip     (code_rd_chip[8*12-1:0]),
      .code_rd_ack      (code_rd_ack[7:0]),
      .code_rd_window   (code_rd_window),
      .code_rd_len      (code_rd_len),
      .code_rd_boc      (code_rd_boc),
      .code_rd_sec_len  (code_rd_sec_len),
      .slot_busy        (slot_busy_trk),
      .cmd_valid        (lcmd_valid),
      .cmd_ready        (lcmd_ready),
      .cmd_kind         (lcmd_kind),
      .cmd_ch           (lcmd_ch),
      .cmd_gen          (lcmd_gen),
      .cmd_null         (lcmd_null),
      .cmd_mask         (lcmd_mask),
      .cmd_mode         (lcmd_mode),
      .cmd_slot         (lcmd_slot),
      .cmd_int_len      (lcmd_int_len),
      .cmd_spacing      (lcmd_spacing),
      .cmd_carr_freq    (lcmd_carr_freq),
      .cmd_carr_rate    (lcmd_carr_rate),
      .cmd_carr_jerk    (lcmd_carr_jerk),
      .cmd_carr_phase   (lcmd_carr_phase),
      .cmd_code_chip    (lcmd_code_chip),
      .cmd_code_frac    (lcmd_code_frac),
      .cmd_code_freq    (lcmd_code_freq),
      .cmd_code_rate    (lcmd_code_rate),
      .cmd_code_jerk    (lcmd_code_jerk),
      .cmd_sec_index    (lcmd_sec_index),
      .cmd_start        (lcmd_start),
      .dump_valid       (dump_valid),
      .dump_ready       (dump_ready),
      .dump_ch          (dump_ch),
      .dump_gen         (dump_gen),
      .dump_mode        (dump_mode),
      .dump_sample      (dump_sample),
      .dump_acc         (dump_acc),
      .dump_code_frac   (dump_code_frac),
      .dump_boc         (dump_boc),
      .dump_epoch_next  (dump_epoch_next),
      .stop_valid       (stop_valid),
      .stop_ch          (stop_ch),
      .stop_reason      (stop_reason),
      .chan_active      (chan_active),
      .lane_busy_count  (lane_busy_count),
      .epoch_post_valid (epoch_post_valid),
      .epoch_post_sample(epoch_post_sample),
      .epoch_mask_valid (epoch_mask_valid),
      .epoch_mask       (epoch_mask),
      .latch_valid      (latch_valid),
      .latch_ch         (latch_ch),
      .latch_ok         (latch_ok),
      .latch_rd_en      (latch_rd_en),
      .latch_rd_ch      (latch_rd_ch),
      .latch_rd_data    (latch_rd_data)
  );

  // ------------------------------------------------------------------
  // Loop engine
  // ------------------------------------------------------------------
  itz_loop #(
      .HIGH_DYNAMIC(HIGH_DYNAMIC)
  ) u_loop (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_loop_coef        (cfg_loop_coef),
      .cfg_nom_code_freq    (cfg_nom_code_freq),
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
      .fst_valid            (fst_valid),
      .fst_ready            (fst_ready),
      .fst_ch               (fst_ch),
      .fst_slot             (fst_slot),
      .fst_start            (fst_start),
      .fst_code_chip        (fst_code_chip),
      .fst_code_frac        (fst_code_frac),
      .fst_carr_freq        (fst_carr_freq),
      .ho_valid             (ho_valid),
      .ho_ready             (ho_ready),
      .ho_ch                (ho_ch),
      .ho_pass              (ho_pass),
      .ho_ref_sample        (ho_ref_sample),
      .ho_carr_freq         (ho_carr_freq),
      .ho_carr_rate         (ho_carr_rate),
      .ho_carr_phase        (ho_carr_phase),
      .ho_code_step         (ho_code_step),
      .ho_bit_edge          (ho_bit_edge),
      .dump_valid           (dump_valid),
      .dump_ready           (dump_ready),
      .dump_ch              (dump_ch),
      .dump_gen             (dump_gen),
      .dump_mode            (dump_mode),
      .dump_sample          (dump_sample),
      .dump_acc             (dump_acc),
      .dump_code_frac       (dump_code_frac),
      .dump_boc             (dump_boc),
      .dump_epoch_next      (dump_epoch_next),
      .stop_valid           (stop_valid),
      .stop_ch              (stop_ch),
      .cmd_valid            (lcmd_valid),
      .cmd_ready            (lcmd_ready),
      .cmd_kind             (lcmd_kind),
      .cmd_ch               (lcmd_ch),
      .cmd_gen              (lcmd_gen),
      .cmd_null             (lcmd_null),
      .cmd_mask             (lcmd_mask),
      .cmd_mode             (lcmd_mode),
      .cmd_slot             (lcmd_slot),
      .cmd_int_len          (lcmd_int_len),
      .cmd_spacing          (lcmd_spacing),
      .cmd_carr_freq        (lcmd_carr_freq),
      .cmd_carr_rate        (lcmd_carr_rate),
      .cmd_carr_jerk        (lcmd_carr_jerk),
      .cmd_carr_phase       (lcmd_carr_phase),
      .cmd_code_chip        (lcmd_code_chip),
      .cmd_code_frac        (lcmd_code_frac),
      .cmd_code_freq        (lcmd_code_freq),
      .cmd_code_rate        (lcmd_code_rate),
      .cmd_code_jerk        (lcmd_code_jerk),
      .cmd_sec_index        (lcmd_sec_index),
      .cmd_start            (lcmd_start),
      .fdump_valid          (fdump_valid),
      .fdump_ch             (fdump_ch),
      .fdump_sample         (fdump_sample),
      .fdump_acc            (fdump_acc),
      .prompt_valid         (prompt_valid),
      .prompt_ch            (prompt_ch),
      .prompt_slot          (prompt_slot),
      .prompt_sample        (prompt_sample),
      .prompt_i             (prompt_i),
      .prompt_q             (prompt_q),
      .prompt_int_len       (prompt_int_len),
      .prompt_locked        (prompt_locked),
      .bitsync_valid        (bitsync_valid),
      .bitsync_ch           (bitsync_ch),
      .bitsync_edge         (bitsync_edge),
      .chan_status          (chan_status)
  );

  // ------------------------------------------------------------------
  // Bit and secondary-code sync, symbol FIFOs
  // ------------------------------------------------------------------
  itz_sync u_sync (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_sync        (cfg_sync),
      .prompt_valid    (prompt_valid),
      .prompt_ch       (prompt_ch),
      .prompt_slot     (prompt_slot),
      .prompt_sample   (prompt_sample),
      .prompt_i        (prompt_i),
      .prompt_q        (prompt_q),
      .prompt_int_len  (prompt_int_len),
      .prompt_locked   (prompt_locked),
      .bitsync_valid   (bitsync_valid),
      .bitsync_ch      (bitsync_ch),
      .bitsync_edge    (bitsync_edge),
      .stop_valid      (stop_valid),
      .stop_ch         (stop_ch),
      .code_rd_req     (code_rd_req[9]),
      .code_rd_slot    (code_rd_slot[9*6+:6]),
      .code_rd_chip    (code_rd_chip[9*12+:12]),
      .code_rd_ack     (code_rd_ack[9]),
      .code_rd_sec_len (code_rd_sec_len),
      .code_rd_sec_mask(code_rd_sec_mask),
      .chan_status     (chan_status),
      .rec_valid       (nav_rec_valid),
      .rec_ready       (nav_rec_ready),
      .rec_data        (nav_rec_data),
      .drop_count      (nav_drop_count),
      .dropped         (nav_dropped),
      .sync_status     (sync_status),
      .sync_lost       (sync_lost)
  );

  // ------------------------------------------------------------------
  // Time base, epoch latch and time marks
  // ------------------------------------------------------------------
  itz_meas u_meas (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enable       (cfg_meas_enable),
      .fe_enable        (cfg_fe_enable),
      .fe_strobe        (fe_strobe),
      .smp_count        (smp_count),
      .epoch_tick       (epoch_tick),
      .time_mark        (time_mark),
      .epoch_count      (epoch_count),
      .epoch_post_valid (epoch_post_valid),
      .epoch_post_sample(epoch_post_sample),
      .epoch_mask_valid (epoch_mask_valid),
      .epoch_mask       (epoch_mask),
      .latch_valid      (latch_valid),
      .latch_ch         (latch_ch),
      .latch_ok         (latch_ok),
      .latch_rd_en      (latch_rd_en),
      .latch_rd_ch      (latch_rd_ch),
      .latch_rd_data    (latch_rd_data),
      .chan_status      (chan_status),
      .rec_valid        (meas_rec_valid),
      .rec_ready        (meas_rec_ready),
      .rec_data         (meas_rec_data),
      .status           (meas_status),
      .epoch_done       (meas_epoch_done),
      .mark_done        (meas_time_mark),
      .tick_dropped     (meas_tick_dropped)
  );

endmodule
