// Loop engine sequencer

`include "itz_defs.vh"
`include "loop/itz_loop_defs.vh"

module itz_loop_engine #(
    parameter integer HIGH_DYNAMIC = 1
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire [                    4*8*32-1:0] cfg_loop_coef,
    input  wire [                          63:0] cfg_nom_code_freq,
    // job
    input  wire                                  job_valid,
    input  wire [                           1:0] job_kind,
    input  wire [                 `ITZ_CH_W-1:0] job_ch,
    output wire                                  idle,
    output wire                                  busy_valid,
    output wire [                 `ITZ_CH_W-1:0] busy_ch,
    // job payloads
    input  wire [                           1:0] commit_mode,
    input  wire [                           5:0] commit_slot,
    input  wire [                           4:0] commit_int_len,
    input  wire [                          15:0] commit_spacing,
    input  wire [                           1:0] commit_loop_set,
    input  wire [                          63:0] commit_carr_freq,
    input  wire [                          31:0] commit_carr_rate,
    input  wire [                          31:0] commit_carr_jerk,
    input  wire [                          31:0] commit_carr_phase,
    input  wire [                          11:0] commit_code_chip,
    input  wire [                          31:0] commit_code_frac,
    input  wire [                          63:0] commit_code_freq,
    input  wire [                           6:0] commit_sec_index,
    input  wire [               `ITZ_SIDX_W-1:0] commit_start,
    input  wire [                           5:0] fst_slot,
    input  wire [               `ITZ_SIDX_W-1:0] fst_start,
    input  wire [                          11:0] fst_code_chip,
    input  wire [                          31:0] fst_code_frac,
    input  wire [                          63:0] fst_carr_freq,
    input  wire [                `ITZ_GEN_W-1:0] dump_gen,
    input  wire [               `ITZ_SIDX_W-1:0] dump_sample,
    input  wire [`ITZ_NUM_TAPS*2*`ITZ_ACC_W-1:0] dump_acc,
    input  wire [                          63:0] dump_code_frac,
    input  wire                                  dump_boc,
    input  wire                                  dump_epoch_next,
    // channel flags seen at job start
    input  wire                                  chan_active,
    input  wire                                  chan_stopping,
    input  wire [                           1:0] chan_commit_state,
    input  wire                                  chan_ho_pend,
    // pending request RAM read ports
    output wire                                  req_rd_en,
    output wire [                 `ITZ_CH_W-1:0] req_rd_addr,
    input  wire [            `ITZ_LOOP_CM_W-1:0] cm_rd_data,
    input  wire [            `ITZ_LOOP_HO_W-1:0] ho_rd_data,
    // events
    output reg                                   ev_valid,
    output reg  [                           1:0] ev_kind,
    output reg  [                 `ITZ_CH_W-1:0] ev_ch,
    output reg                                   ev_commit_sent,
    output reg                                   ev_commit_done,
    output reg  [               `ITZ_SIDX_W-1:0] ev_sample,
    output reg                                   ev_ho_used,
    output reg                                   ev_status,
    output reg  [                           1:0] ev_mode,
    output reg                                   ev_pll_lock,
    output reg                                   ev_code_lock,
    output reg                                   ev_slip,
    output reg  [                           7:0] ev_cn0,
    // lane command
    output wire                                  cmd_valid,
    input  wire                                  cmd_ready,
    output wire [                           1:0] cmd_kind,
    output wire [                 `ITZ_CH_W-1:0] cmd_ch,
    output wire [                `ITZ_GEN_W-1:0] cmd_gen,
    output wire                                  cmd_null,
    output wire [                `ITZ_FLD_W-1:0] cmd_mask,
    output wire [                           1:0] cmd_mode,
    output wire [                           5:0] cmd_slot,
    output wire [                           4:0] cmd_int_len,
    output wire [                          15:0] cmd_spacing,
    output wire [                          63:0] cmd_carr_freq,
    output wire [                          31:0] cmd_carr_rate,
    output wire [                          31:0] cmd_carr_jerk,
    output wire [                          31:0] cmd_carr_phase,
    output wire [                          11:0] cmd_code_chip,
    output wire [                          31:0] cmd_code_frac,
    output wire [                          63:0] cmd_code_freq,
    output wire [                          31:0] cmd_code_rate,
    output wire [                          31:0] cmd_code_jerk,
    output wire [                           6:0] cmd_sec_index,
    output wire [               `ITZ_SIDX_W-1:0] cmd_start,
    // dump forwarding
    output reg                                   fdump_valid,
    output reg  [                 `ITZ_CH_W-1:0] fdump_ch,
    output reg  [               `ITZ_SIDX_W-1:0] fdump_sample,
    output reg  [            3*2*`ITZ_ACC_W-1:0] fdump_acc,
    output reg                                   prompt_valid,
    output reg  [                 `ITZ_CH_W-1:0] prompt_ch,
    output reg  [                           5:0] prompt_slot,
    output reg  [               `ITZ_SIDX_W-1:0] prompt_sample,
    output reg  [                `ITZ_ACC_W-1:0] prompt_i,
    output reg  [                `ITZ_ACC_W-1:0] prompt_q,
    output reg  [                           4:0] prompt_int_len,
    output reg                                   prompt_locked,
    output reg                                   bitsync_valid,
    output reg  [                 `ITZ_CH_W-1:0] bitsync_ch,
    output reg  [                           4:0] bitsync_edge
);

  localparam integer AW = `ITZ_ACC_W;
  localparam integer SW = `ITZ_SIDX_W;
  localparam integer STW = `ITZ_LOOP_ST_W;

  // Sequencer states
  localparam [5:0] S_IDLE = `ITZ_LOOP_S_IDLE;
  localparam [5:0] S_READ = `ITZ_LOOP_S_READ;
  localparam [5:0] S_LOAD = `ITZ_LOOP_S_LOAD;
  localparam [5:0] S_CLASS = `ITZ_LOOP_S_CLASS;
  localparam [5:0] S_T_SCALE = `ITZ_LOOP_S_T_SCALE;
  localparam [5:0] S_T_MUL = `ITZ_LOOP_S_T_MUL;
  localparam [5:0] S_T_SUMS = `ITZ_LOOP_S_T_SUMS;
  localparam [5:0] S_T_FLL = `ITZ_LOOP_S_T_FLL;
  localparam [5:0] S_T_DLL = `ITZ_LOOP_S_T_DLL;
  localparam [5:0] S_T_LOCK = `ITZ_LOOP_S_T_LOCK;
  localparam [5:0] S_T_COEF = `ITZ_LOOP_S_T_COEF;
  localparam [5:0] S_T_ACC3A = `ITZ_LOOP_S_T_ACC3A;
  localparam [5:0] S_T_ACC3B = `ITZ_LOOP_S_T_ACC3B;
  localparam [5:0] S_T_RATE = `ITZ_LOOP_S_T_RATE;
  localparam [5:0] S_T_ACC2A = `ITZ_LOOP_S_T_ACC2A;
  localparam [5:0] S_T_ACC2B = `ITZ_LOOP_S_T_ACC2B;
  localparam [5:0] S_T_ACC2C = `ITZ_LOOP_S_T_ACC2C;
  localparam [5:0] S_T_JERK = `ITZ_LOOP_S_T_JERK;
  localparam [5:0] S_T_CN0A = `ITZ_LOOP_S_T_CN0A;
  localparam [5:0] S_T_CN0B = `ITZ_LOOP_S_T_CN0B;
  localparam [5:0] S_T_CN0C = `ITZ_LOOP_S_T_CN0C;
  localparam [5:0] S_T_CN0P = `ITZ_LOOP_S_T_CN0P;
  localparam [5:0] S_T_CN0S = `ITZ_LOOP_S_T_CN0S;
  localparam [5:0] S_T_CN0L = `ITZ_LOOP_S_T_CN0L;
  localparam [5:0] S_T_OUT = `ITZ_LOOP_S_T_OUT;
  localparam [5:0] S_H_EDGE = `ITZ_LOOP_S_H_EDGE;
  localparam [5:0] S_H_MUL0 = `ITZ_LOOP_S_H_MUL0;
  localparam [5:0] S_H_MUL1 = `ITZ_LOOP_S_H_MUL1;
  localparam [5:0] S_H_MUL2 = `ITZ_LOOP_S_H_MUL2;
  localparam [5:0] S_H_SET = `ITZ_LOOP_S_H_SET;
  localparam [5:0] S_MERGE = `ITZ_LOOP_S_MERGE;
  localparam [5:0] S_CODE_MUL = `ITZ_LOOP_S_CODE_MUL;
  localparam [5:0] S_CODE_SUM = `ITZ_LOOP_S_CODE_SUM;
  localparam [5:0] S_CODE_OUT = `ITZ_LOOP_S_CODE_OUT;
  localparam [5:0] S_START = `ITZ_LOOP_S_START;
  localparam [5:0] S_START_SET = `ITZ_LOOP_S_START_SET;
  localparam [5:0] S_CMD = `ITZ_LOOP_S_CMD;
  localparam [5:0] S_WRITE = `ITZ_LOOP_S_WRITE;
  localparam [5:0] S_WAIT = `ITZ_LOOP_S_WAIT;

  localparam [1:0] MODE_FINE = `ITZ_MODE_FINE;
  localparam [1:0] MODE_TRACK = `ITZ_MODE_TRACK;
  localparam [1:0] MODE_HOLD = `ITZ_MODE_HOLD;

  reg        [               5:0] state_reg;
  reg        [               5:0] after_wait_reg;
  reg        [               4:0] issue_reg;
  reg        [               1:0] kind_reg;
  reg        [     `ITZ_CH_W-1:0] ch_reg;

  // Captured dump
  reg        [    `ITZ_GEN_W-1:0] d_gen_reg;
  reg        [            SW-1:0] d_sample_reg;
  reg signed [            AW-1:0] ei_reg;
  reg signed [            AW-1:0] eq_reg;
  reg signed [            AW-1:0] pi_reg;
  reg signed [            AW-1:0] pq_reg;
  reg signed [            AW-1:0] li_reg;
  reg signed [            AW-1:0] lq_reg;
  reg signed [            AW-1:0] vei_reg;
  reg signed [            AW-1:0] veq_reg;
  reg signed [            AW-1:0] vli_reg;
  reg signed [            AW-1:0] vlq_reg;
  reg        [              63:0] d_frac_reg;
  reg                             d_boc_reg;
  reg                             d_epoch_reg;

  // Channel context
  wire                            is_current;
  wire       [`ITZ_LOOP_CM_W-1:0] cm_reg;
  wire       [`ITZ_LOOP_HO_W-1:0] ho_reg;
  wire       [               1:0] f_cstate_reg;
  wire                            f_ho_reg;
  wire                            have_prev_reg;
  wire       [               1:0] mode_reg;
  wire       [               1:0] loop_set_reg;
  wire       [            SW-1:0] first_reg;
  wire       [              63:0] fine_freq_reg;
  wire       [              63:0] prev_frac_reg;
  wire       [              63:0] code_freq_reg;
  wire                            current_reg;
  wire                            forward_reg;
  wire       [               1:0] dump_mode_reg;
  wire                            commit_used_reg;
  wire                            ho_used_reg;
  wire                            done_due_reg;
  wire       [            SW-1:0] span_reg;
  wire       [               4:0] dump_int_reg;
  wire       [               5:0] dump_slot_reg;
  wire                            bitsync_now_reg;
  wire       [               4:0] bitsync_at_reg;
  reg        [               2:0] sub_reg;

  // Command under construction
  wire       [               1:0] c_kind_reg;
  wire       [    `ITZ_GEN_W-1:0] c_gen_reg;
  wire       [    `ITZ_FLD_W-1:0] c_mask_reg;
  wire       [               1:0] c_mode_reg;
  wire       [               5:0] c_slot_reg;
  wire       [               4:0] c_int_len_reg;
  wire       [              15:0] c_spacing_reg;
  wire       [              63:0] c_carr_freq_reg;
  wire       [              31:0] c_carr_rate_reg;
  wire       [              31:0] c_carr_jerk_reg;
  wire       [              31:0] c_carr_phase_reg;
  wire       [              11:0] c_code_chip_reg;
  wire       [              31:0] c_code_frac_reg;
  wire       [              63:0] c_code_freq_reg;
  wire       [              31:0] c_code_rate_reg;
  wire       [              31:0] c_code_jerk_reg;
  wire       [               6:0] c_sec_reg;
  wire       [            SW-1:0] c_start_reg;
  wire       [    `ITZ_FLD_W-1:0] cm_mask;
  wire                            cm_apply;
  wire       [    `ITZ_FLD_W-1:0] cm_fields;
  wire       [               1:0] cm_mode;
  wire                            need_code;
  wire       [               4:0] edge_ref;

  // Shared unit flags
  wire                            mul_busy;
  wire                            div_done;
  wire                            sqrt_done;

  wire       [           STW-1:0] st_rd_data;

  // Loop filter outputs
  wire       [              63:0] acc2;
  wire       [              63:0] acc3;
  wire       [              63:0] acc4;
  wire       [               3:0] bump_early;
  wire       [               3:0] bump_late;
  wire       [              31:0] rate;
  wire       [              31:0] jerk;
  wire       [            AW-1:0] prev_i;
  wire       [            AW-1:0] prev_q;
  wire       [              31:0] prev_phase;
  wire       [              15:0] lock_filt;
  wire       [               8:0] cn0_count;
  wire       [              39:0] cn0_sum2;
  wire       [              63:0] cn0_sum4;
  wire       [               5:0] cn0_shift;
  wire                            prev_ok;
  wire                            pll_lock;
  wire                            code_lock;
  wire       [               7:0] cn0;
  wire                            slip;
  wire                            pll_done;
  wire                            fll_done;
  wire                            window_end;

  // Coefficient set of the channel
  wire       [          8*32-1:0] coef_set = cfg_loop_coef[loop_set_reg*256+:256];

  // Set taken by a handover, by the code of the slot
  wire       [               1:0] ho_set = d_boc_reg ? coef_set[5*32+30+:2] : coef_set[4*32+30+:2];

  assign req_rd_en = (state_reg == S_READ);
  assign req_rd_addr = ch_reg;
  assign idle = (state_reg == S_IDLE);
  assign busy_valid = (state_reg != S_IDLE);
  assign busy_ch = ch_reg;


  itz_loop_context u_context (
      .clk              (clk),
      .state            (state_reg),
      .kind             (kind_reg),
      .ch               (ch_reg),
      .job_take         (state_reg == S_IDLE && job_valid),
      .job_kind         (job_kind),
      .commit_loop_set  (commit_loop_set),
      .ho_set           (ho_set),
      .ho_boc           (d_boc_reg),
      .dump_gen         (d_gen_reg),
      .dump_sample      (d_sample_reg),
      .dump_frac        (d_frac_reg),
      .chan_active      (chan_active),
      .chan_stopping    (chan_stopping),
      .chan_commit_state(chan_commit_state),
      .chan_ho_pend     (chan_ho_pend),
      .cm_rd_data       (cm_rd_data),
      .ho_rd_data       (ho_rd_data),
      .cm_mask          (cm_mask),
      .cm_apply         (cm_apply),
      .cm_fields        (cm_fields),
      .cm_mode          (cm_mode),
      .edge_ref         (edge_ref),
      .cmd_mask         (c_mask_reg),
      .cmd_mode         (c_mode_reg),
      .cmd_slot         (c_slot_reg),
      .cmd_int_len      (c_int_len_reg),
      .cmd_carr_freq    (c_carr_freq_reg),
      .cmd_code_freq    (c_code_freq_reg),
      .cmd_start        (c_start_reg),
      .acc2             (acc2),
      .acc3             (acc3),
      .acc4             (acc4),
      .rate             (rate),
      .jerk             (jerk),
      .prev_i           (prev_i),
      .prev_q           (prev_q),
      .prev_phase       (prev_phase),
      .lock_filt        (lock_filt),
      .cn0_count        (cn0_count),
      .cn0_sum2         (cn0_sum2),
      .cn0_sum4         (cn0_sum4),
      .cn0_shift        (cn0_shift),
      .prev_ok          (prev_ok),
      .pll_lock         (pll_lock),
      .code_lock        (code_lock),
      .cn0              (cn0),
      .bump_early       (bump_early),
      .bump_late        (bump_late),
      .st_rd_data       (st_rd_data),
      .is_current       (is_current),
      .cm_reg           (cm_reg),
      .ho_reg           (ho_reg),
      .f_cstate_reg     (f_cstate_reg),
      .f_ho_reg         (f_ho_reg),
      .have_prev_reg    (have_prev_reg),
      .mode_reg         (mode_reg),
      .loop_set_reg     (loop_set_reg),
      .first_reg        (first_reg),
      .fine_freq_reg    (fine_freq_reg),
      .prev_frac_reg    (prev_frac_reg),
      .code_freq_reg    (code_freq_reg),
      .current_reg      (current_reg),
      .forward_reg      (forward_reg),
      .dump_mode_reg    (dump_mode_reg),
      .commit_used_reg  (commit_used_reg),
      .ho_used_reg      (ho_used_reg),
      .done_due_reg     (done_due_reg),
      .span_reg         (span_reg),
      .dump_int_reg     (dump_int_reg),
      .dump_slot_reg    (dump_slot_reg),
      .bitsync_now_reg  (bitsync_now_reg),
      .bitsync_at_reg   (bitsync_at_reg)
  );




  itz_loop_update #(
      .HIGH_DYNAMIC(HIGH_DYNAMIC)
  ) u_update (
      .clk              (clk),
      .rst_n            (rst_n),
      .state            (state_reg),
      .issue            (issue_reg),
      .sub              (sub_reg),
      .coef_set         (coef_set),
      .cfg_nom_code_freq(cfg_nom_code_freq),
      .job_take         (state_reg == S_IDLE && job_valid),
      .job_kind         (job_kind),
      .kind             (kind_reg),
      .commit_mode      (commit_mode),
      .commit_slot      (commit_slot),
      .commit_int_len   (commit_int_len),
      .commit_spacing   (commit_spacing),
      .commit_carr_freq (commit_carr_freq),
      .commit_carr_rate (commit_carr_rate),
      .commit_carr_jerk (commit_carr_jerk),
      .commit_carr_phase(commit_carr_phase),
      .commit_code_chip (commit_code_chip),
      .commit_code_frac (commit_code_frac),
      .commit_code_freq (commit_code_freq),
      .commit_sec_index (commit_sec_index),
      .commit_start     (commit_start),
      .fst_slot         (fst_slot),
      .fst_start        (fst_start),
      .fst_code_chip    (fst_code_chip),
      .fst_code_frac    (fst_code_frac),
      .fst_carr_freq    (fst_carr_freq),
      .dump_gen         (dump_gen),
      .vei              (vei_reg),
      .veq              (veq_reg),
      .ei               (ei_reg),
      .eq               (eq_reg),
      .pi               (pi_reg),
      .pq               (pq_reg),
      .li               (li_reg),
      .lq               (lq_reg),
      .vli              (vli_reg),
      .vlq              (vlq_reg),
      .st_rd_data       (st_rd_data),
      .cm_word          (cm_reg),
      .ho_word          (ho_reg),
      .commit_state     (f_cstate_reg),
      .current          (current_reg),
      .mode             (mode_reg),
      .dump_sample      (d_sample_reg),
      .span             (span_reg),
      .dump_int         (dump_int_reg),
      .first_sample     (first_reg),
      .dump_frac        (d_frac_reg),
      .prev_frac        (prev_frac_reg),
      .code_freq        (code_freq_reg),
      .fine_freq        (fine_freq_reg),
      .acc2             (acc2),
      .acc3             (acc3),
      .acc4             (acc4),
      .rate             (rate),
      .jerk             (jerk),
      .bump_early       (bump_early),
      .bump_late        (bump_late),
      .prev_i           (prev_i),
      .prev_q           (prev_q),
      .prev_phase       (prev_phase),
      .lock_filt        (lock_filt),
      .cn0_count        (cn0_count),
      .cn0_sum2         (cn0_sum2),
      .cn0_sum4         (cn0_sum4),
      .cn0_shift        (cn0_shift),
      .prev_ok          (prev_ok),
      .pll_lock         (pll_lock),
      .code_lock        (code_lock),
      .cn0              (cn0),
      .slip             (slip),
      .pll_done         (pll_done),
      .fll_done         (fll_done),
      .div_done         (div_done),
      .sqrt_done        (sqrt_done),
      .mul_busy         (mul_busy),
      .window_end       (window_end),
      .cm_mask          (cm_mask),
      .cm_apply         (cm_apply),
      .cm_fields        (cm_fields),
      .cm_mode          (cm_mode),
      .need_code        (need_code),
      .edge_ref         (edge_ref),
      .c_kind_reg       (c_kind_reg),
      .c_gen_reg        (c_gen_reg),
      .c_mask_reg       (c_mask_reg),
      .c_mode_reg       (c_mode_reg),
      .c_slot_reg       (c_slot_reg),
      .c_int_len_reg    (c_int_len_reg),
      .c_spacing_reg    (c_spacing_reg),
      .c_carr_freq_reg  (c_carr_freq_reg),
      .c_carr_rate_reg  (c_carr_rate_reg),
      .c_carr_jerk_reg  (c_carr_jerk_reg),
      .c_carr_phase_reg (c_carr_phase_reg),
      .c_code_chip_reg  (c_code_chip_reg),
      .c_code_frac_reg  (c_code_frac_reg),
      .c_code_freq_reg  (c_code_freq_reg),
      .c_code_rate_reg  (c_code_rate_reg),
      .c_code_jerk_reg  (c_code_jerk_reg),
      .c_sec_reg        (c_sec_reg),
      .c_start_reg      (c_start_reg)
  );

  // Sequencer
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= S_IDLE;
      after_wait_reg <= S_IDLE;
      issue_reg      <= 5'd0;
      sub_reg        <= 3'd0;
      kind_reg       <= `ITZ_LOOP_JOB_DUMP;
      ch_reg         <= {`ITZ_CH_W{1'b0}};
      ev_valid       <= 1'b0;
      fdump_valid    <= 1'b0;
      prompt_valid   <= 1'b0;
      bitsync_valid  <= 1'b0;
    end else begin
      ev_valid      <= 1'b0;
      fdump_valid   <= 1'b0;
      prompt_valid  <= 1'b0;
      bitsync_valid <= 1'b0;

      case (state_reg)
        S_IDLE: begin
          if (job_valid) begin
            kind_reg     <= job_kind;
            ch_reg       <= job_ch;
            issue_reg    <= 5'd0;
            sub_reg      <= 3'd0;
            d_gen_reg    <= dump_gen;
            d_sample_reg <= dump_sample;
            d_frac_reg   <= dump_code_frac;
            d_boc_reg    <= dump_boc;
            d_epoch_reg  <= dump_epoch_next;
            vei_reg      <= dump_acc[0*2*AW+:AW];
            veq_reg      <= dump_acc[0*2*AW+AW+:AW];
            ei_reg       <= dump_acc[1*2*AW+:AW];
            eq_reg       <= dump_acc[1*2*AW+AW+:AW];
            pi_reg       <= dump_acc[2*2*AW+:AW];
            pq_reg       <= dump_acc[2*2*AW+AW+:AW];
            li_reg       <= dump_acc[3*2*AW+:AW];
            lq_reg       <= dump_acc[3*2*AW+AW+:AW];
            vli_reg      <= dump_acc[4*2*AW+:AW];
            vlq_reg      <= dump_acc[4*2*AW+AW+:AW];
            fdump_acc    <= dump_acc[1*2*AW+:3*2*AW];
            case (job_kind)
              `ITZ_LOOP_JOB_START, `ITZ_LOOP_JOB_FINE: begin
                state_reg <= S_START;
              end
              `ITZ_LOOP_JOB_STOP: begin
                state_reg <= S_CMD;
              end
              default: begin
                state_reg <= S_READ;
              end
            endcase
          end
        end

        S_READ: begin
          state_reg <= S_LOAD;
        end

        // Load the channel state, then classify the dump
        S_LOAD: begin
          state_reg <= S_CLASS;
        end

        S_CLASS: begin
          if (!is_current) begin
            state_reg <= S_CMD;
          end else if (mode_reg == MODE_FINE) begin
            // A 4,092-chip code switches only at the boundary that starts a code period
            state_reg <= (f_ho_reg && have_prev_reg && d_epoch_reg) ? S_H_EDGE : S_MERGE;
          end else if (mode_reg == MODE_TRACK || mode_reg == MODE_HOLD) begin
            state_reg <= S_T_SCALE;
          end else begin
            state_reg <= S_MERGE;
          end
        end

        // Track-mode loop filter, register updates in itz_loop_filter
        S_T_SCALE: begin
          issue_reg <= 5'd0;
          state_reg <= S_T_MUL;
        end

        S_T_MUL: begin
          issue_reg <= issue_reg + 5'd1;
          if (issue_reg == 5'd13) begin
            sub_reg        <= 3'd0;
            after_wait_reg <= S_T_SUMS;
            state_reg      <= S_WAIT;
          end
        end

        S_T_SUMS: begin
          sub_reg <= sub_reg + 3'd1;
          if (sub_reg != 3'd0) begin
            sub_reg   <= 3'd0;
            state_reg <= S_T_FLL;
          end
        end

        S_T_FLL: begin
          if (pll_done) begin
            state_reg <= S_T_DLL;
          end
        end

        S_T_DLL: begin
          if (div_done) begin
            state_reg <= S_T_LOCK;
          end
        end

        S_T_LOCK: begin
          if (div_done) begin
            sub_reg <= 3'd1;
          end
          if (sub_reg == 3'd1 && fll_done) begin
            issue_reg <= 5'd0;
            sub_reg   <= 3'd0;
            state_reg <= S_T_COEF;
          end
        end

        S_T_COEF: begin
          issue_reg <= issue_reg + 5'd1;
          if (issue_reg == 5'd7) begin
            sub_reg        <= 3'd0;
            after_wait_reg <= (mode_reg == MODE_HOLD) ? S_T_CN0A : S_T_ACC3A;
            state_reg      <= S_WAIT;
          end
        end

        S_T_ACC3A: begin
          state_reg <= S_T_ACC3B;
        end

        S_T_ACC3B: begin
          sub_reg   <= 3'd0;
          state_reg <= S_T_RATE;
        end

        // Jerk integrator, rate, then the rate times the span
        S_T_RATE: begin
          sub_reg <= sub_reg + 3'd1;
          if (sub_reg == 3'd2) begin
            sub_reg        <= 3'd0;
            after_wait_reg <= S_T_ACC2A;
            state_reg      <= S_WAIT;
          end
        end

        S_T_ACC2A: begin
          state_reg <= S_T_ACC2B;
        end

        S_T_ACC2B: begin
          state_reg <= S_T_ACC2C;
        end

        S_T_ACC2C: begin
          sub_reg   <= 3'd0;
          state_reg <= S_T_JERK;
        end

        S_T_JERK: begin
          sub_reg   <= 3'd0;
          state_reg <= S_T_CN0A;
        end

        S_T_CN0A: begin
          sub_reg <= sub_reg + 3'd1;
          case (sub_reg)
            3'd0: begin
              if (!window_end) begin
                sub_reg   <= 3'd0;
                state_reg <= S_T_OUT;
              end
            end
            3'd1: begin
            end
            default: begin
              sub_reg   <= 3'd0;
              state_reg <= S_T_CN0P;
            end
          endcase
        end

        // Square of the window mean, square root of the signal term, then the log ratio
        S_T_CN0P: begin
          sub_reg        <= 3'd0;
          after_wait_reg <= S_T_CN0S;
          state_reg      <= S_WAIT;
        end

        S_T_CN0S: begin
          if (sub_reg != 3'd2) begin
            sub_reg <= sub_reg + 3'd1;
          end else if (sqrt_done) begin
            sub_reg   <= 3'd0;
            state_reg <= S_T_CN0L;
          end
        end

        S_T_CN0L: begin
          sub_reg <= sub_reg + 3'd1;
          if (sub_reg == 3'd2) begin
            sub_reg   <= 3'd0;
            state_reg <= S_T_CN0B;
          end
        end

        S_T_CN0B: begin
          after_wait_reg <= S_T_CN0C;
          state_reg      <= S_WAIT;
        end

        S_T_CN0C: begin
          state_reg <= S_T_OUT;
        end

        S_T_OUT: begin
          state_reg <= S_MERGE;
        end

        // Switch boundary, then the handover extrapolated to it
        S_H_EDGE: begin
          sub_reg <= sub_reg + 3'd1;
          if (sub_reg != 3'd0) begin
            sub_reg   <= 3'd0;
            issue_reg <= 5'd0;
            state_reg <= S_H_MUL0;
          end
        end

        S_H_MUL0: begin
          issue_reg <= issue_reg + 5'd1;
          if (issue_reg == 5'd2) begin
            after_wait_reg <= S_H_MUL1;
            state_reg      <= S_WAIT;
          end
        end

        S_H_MUL1: begin
          sub_reg        <= 3'd0;
          after_wait_reg <= S_H_MUL2;
          state_reg      <= S_WAIT;
        end

        S_H_MUL2: begin
          sub_reg <= sub_reg + 3'd1;
          if (sub_reg != 3'd0) begin
            after_wait_reg <= S_H_SET;
            state_reg      <= S_WAIT;
          end
        end

        S_H_SET: begin
          state_reg <= S_MERGE;
        end

        // Host commit fields take precedence over handover and loop values
        S_MERGE: begin
          issue_reg <= 5'd0;
          state_reg <= need_code ? S_CODE_MUL : S_CMD;
        end

        // Carrier-aided code rate
        S_CODE_MUL, S_START: begin
          issue_reg <= issue_reg + 5'd1;
          if (issue_reg == 5'd2) begin
            after_wait_reg <= (state_reg == S_START) ? S_START_SET : S_CODE_SUM;
            state_reg      <= S_WAIT;
          end
        end

        S_CODE_SUM: begin
          state_reg <= S_CODE_OUT;
        end

        S_CODE_OUT: begin
          state_reg <= S_CMD;
        end

        S_START_SET: begin
          state_reg <= S_CMD;
        end

        // Drain the multiplier
        S_WAIT: begin
          if (!mul_busy) begin
            issue_reg <= 5'd0;
            sub_reg   <= 3'd0;
            state_reg <= after_wait_reg;
          end
        end

        // Hand the command to the lanes
        S_CMD: begin
          if (cmd_ready) begin
            state_reg <= S_WRITE;
          end
        end

        // Store the state and report
        S_WRITE: begin
          ev_valid <= 1'b1;
          ev_kind <= kind_reg;
          ev_ch <= ch_reg;
          ev_commit_sent <= (kind_reg == `ITZ_LOOP_JOB_DUMP) && commit_used_reg;
          ev_commit_done <= (kind_reg == `ITZ_LOOP_JOB_DUMP) && done_due_reg;
          ev_sample <= (kind_reg == `ITZ_LOOP_JOB_DUMP) ? d_sample_reg : c_start_reg;
          ev_ho_used <= (kind_reg == `ITZ_LOOP_JOB_DUMP) && ho_used_reg;
          ev_status      <= (kind_reg != `ITZ_LOOP_JOB_STOP) &&
              ((kind_reg != `ITZ_LOOP_JOB_DUMP) || current_reg);
          ev_mode <= mode_reg;
          ev_pll_lock <= pll_lock;
          ev_code_lock <= code_lock;
          ev_slip <= slip;
          ev_cn0 <= cn0;
          if (kind_reg == `ITZ_LOOP_JOB_DUMP && forward_reg) begin
            if (dump_mode_reg == MODE_FINE) begin
              fdump_valid  <= 1'b1;
              fdump_ch     <= ch_reg;
              fdump_sample <= d_sample_reg;
            end else if (dump_mode_reg == MODE_TRACK || dump_mode_reg == MODE_HOLD) begin
              prompt_valid   <= 1'b1;
              prompt_ch      <= ch_reg;
              prompt_slot    <= dump_slot_reg;
              prompt_sample  <= d_sample_reg;
              prompt_i       <= pi_reg;
              prompt_q       <= pq_reg;
              prompt_int_len <= dump_int_reg;
              prompt_locked  <= pll_lock;
              bitsync_valid  <= bitsync_now_reg;
              bitsync_ch     <= ch_reg;
              bitsync_edge   <= bitsync_at_reg;
            end
          end
          state_reg <= S_IDLE;
        end

        default: begin
          state_reg <= S_IDLE;
        end
      endcase
    end
  end

  // Lane command
  assign cmd_valid      = (state_reg == S_CMD);
  assign cmd_kind       = c_kind_reg;
  assign cmd_ch         = ch_reg;
  assign cmd_gen        = c_gen_reg;
  assign cmd_null       = (c_kind_reg == `ITZ_CMD_UPDATE) && (c_mask_reg == {`ITZ_FLD_W{1'b0}});
  assign cmd_mask       = c_mask_reg;
  assign cmd_mode       = c_mode_reg;
  assign cmd_slot       = c_slot_reg;
  assign cmd_int_len    = c_int_len_reg;
  assign cmd_spacing    = c_spacing_reg;
  assign cmd_carr_freq  = c_carr_freq_reg;
  assign cmd_carr_rate  = c_carr_rate_reg;
  assign cmd_carr_jerk  = c_carr_jerk_reg;
  assign cmd_carr_phase = c_carr_phase_reg;
  assign cmd_code_chip  = c_code_chip_reg;
  assign cmd_code_frac  = c_code_frac_reg;
  assign cmd_code_freq  = c_code_freq_reg;
  assign cmd_code_rate  = c_code_rate_reg;
  assign cmd_code_jerk  = c_code_jerk_reg;
  assign cmd_sec_index  = c_sec_reg;
  assign cmd_start      = c_start_reg;

endmodule
