// Loop engine update arithmetic

`include "itz_defs.vh"
`include "loop/itz_loop_defs.vh"

module itz_loop_update #(
    parameter integer HIGH_DYNAMIC = 1
) (
    input wire clk,
    input wire rst_n,
    input wire [5:0] state,
    input wire [4:0] issue,
    input wire [2:0] sub,
    input wire [8*32-1:0] coef_set,
    input wire [63:0] cfg_nom_code_freq,
    // job
    input wire job_take,
    input wire [1:0] job_kind,
    input wire [1:0] kind,
    input wire [1:0] commit_mode,
    input wire [5:0] commit_slot,
    input wire [4:0] commit_int_len,
    input wire [15:0] commit_spacing,
    input wire [63:0] commit_carr_freq,
    input wire [31:0] commit_carr_rate,
    input wire [31:0] commit_carr_jerk,
    input wire [31:0] commit_carr_phase,
    input wire [11:0] commit_code_chip,
    input wire [31:0] commit_code_frac,
    input wire [63:0] commit_code_freq,
    input wire [6:0] commit_sec_index,
    input wire [`ITZ_SIDX_W-1:0] commit_start,
    input wire [5:0] fst_slot,
    input wire [`ITZ_SIDX_W-1:0] fst_start,
    input wire [11:0] fst_code_chip,
    input wire [31:0] fst_code_frac,
    input wire [63:0] fst_carr_freq,
    input wire [`ITZ_GEN_W-1:0] dump_gen,
    // captured taps
    input wire [`ITZ_ACC_W-1:0] vei,
    input wire [`ITZ_ACC_W-1:0] veq,
    input wire [`ITZ_ACC_W-1:0] ei,
    input wire [`ITZ_ACC_W-1:0] eq,
    input wire [`ITZ_ACC_W-1:0] pi,
    input wire [`ITZ_ACC_W-1:0] pq,
    input wire [`ITZ_ACC_W-1:0] li,
    input wire [`ITZ_ACC_W-1:0] lq,
    input wire [`ITZ_ACC_W-1:0] vli,
    input wire [`ITZ_ACC_W-1:0] vlq,
    // channel context
    input wire [`ITZ_LOOP_ST_W-1:0] st_rd_data,
    input wire [`ITZ_LOOP_CM_W-1:0] cm_word,
    input wire [`ITZ_LOOP_HO_W-1:0] ho_word,
    input wire [1:0] commit_state,
    input wire current,
    input wire [1:0] mode,
    input wire [`ITZ_SIDX_W-1:0] dump_sample,
    input wire [`ITZ_SIDX_W-1:0] span,
    input wire [4:0] dump_int,
    input wire [`ITZ_SIDX_W-1:0] first_sample,
    input wire [63:0] dump_frac,
    input wire [63:0] prev_frac,
    input wire [63:0] code_freq,
    input wire [63:0] fine_freq,
    // loop state
    output wire [63:0] acc2,
    output wire [63:0] acc3,
    output wire [63:0] acc4,
    output wire [31:0] rate,
    output wire [31:0] jerk,
    output wire [3:0] bump_early,
    output wire [3:0] bump_late,
    output wire [`ITZ_ACC_W-1:0] prev_i,
    output wire [`ITZ_ACC_W-1:0] prev_q,
    output wire [31:0] prev_phase,
    output wire [15:0] lock_filt,
    output wire [8:0] cn0_count,
    output wire [39:0] cn0_sum2,
    output wire [63:0] cn0_sum4,
    output wire [5:0] cn0_shift,
    output wire prev_ok,
    output wire pll_lock,
    output wire code_lock,
    output wire [7:0] cn0,
    output wire slip,
    // sequencing flags
    output wire pll_done,
    output wire fll_done,
    output wire div_done,
    output wire sqrt_done,
    output wire mul_busy,
    output wire window_end,
    // merge views
    output wire [`ITZ_FLD_W-1:0] cm_mask,
    output wire cm_apply,
    output wire [`ITZ_FLD_W-1:0] cm_fields,
    output wire [1:0] cm_mode,
    output wire need_code,
    output wire [4:0] edge_ref,
    // command
    output wire [1:0] c_kind_reg,
    output wire [`ITZ_GEN_W-1:0] c_gen_reg,
    output wire [`ITZ_FLD_W-1:0] c_mask_reg,
    output wire [1:0] c_mode_reg,
    output wire [5:0] c_slot_reg,
    output wire [4:0] c_int_len_reg,
    output wire [15:0] c_spacing_reg,
    output wire [63:0] c_carr_freq_reg,
    output wire [31:0] c_carr_rate_reg,
    output wire [31:0] c_carr_jerk_reg,
    output wire [31:0] c_carr_phase_reg,
    output wire [11:0] c_code_chip_reg,
    output wire [31:0] c_code_frac_reg,
    output wire [63:0] c_code_freq_reg,
    output wire [31:0] c_code_rate_reg,
    output wire [31:0] c_code_jerk_reg,
    output wire [6:0] c_sec_reg,
    output wire [`ITZ_SIDX_W-1:0] c_start_reg
);

  localparam integer SW = `ITZ_SIDX_W;

  // Coefficient views of the channel's set
  wire [31:0] coef_pll1 = coef_set[0*32+:32];
  wire [31:0] coef_pll2 = coef_set[1*32+:32];
  wire [31:0] coef_pll3 = coef_set[2*32+:32];
  wire [31:0] coef_fll2 = coef_set[3*32+:32];
  wire [31:0] coef_fll3 = coef_set[4*32+:32];
  wire [31:0] coef_dll = coef_set[5*32+:32];
  wire [31:0] coef_thr = coef_set[6*32+:32];
  wire [31:0] coef_win = coef_set[7*32+:32];

  // Shared units
  wire [16*64-1:0] results;
  wire cordic_done;
  wire [31:0] cordic_angle;
  wire [31:0] div_quot;

  // Discriminator operands
  wire jump_early;
  wire jump_late;
  wire [15:0] sp_i;
  wire [15:0] sp_q;
  wire [15:0] sv_i;
  wire [15:0] sv_q;
  wire [15:0] se_i;
  wire [15:0] se_q;
  wire [15:0] sl_i;
  wire [15:0] sl_q;
  wire [33:0] dot_sum;
  wire [33:0] cross_sum;
  wire [32:0] dll_num;
  wire [32:0] dll_den;
  wire [32:0] nb_num;
  wire [32:0] nb_den;
  wire [31:0] phase_err;
  wire [31:0] freq_err;
  wire [16:0] dll_disc;
  wire [31:0] cn0_change;
  wire [30:0] cn0_mean2;
  wire [63:0] cn0_spread;
  wire [31:0] sqrt_root;
  wire [11:0] cn0_log;

  // Commit and handover operands
  wire [63:0] cm_carr_freq;
  wire [31:0] cm_carr_rate;
  wire [31:0] cm_carr_jerk;
  wire [31:0] ho_rate;
  wire [SW-1:0] ho_elapsed;
  wire [47:0] ho_dfreq_high;
  wire [47:0] drift;

  itz_loop_filter #(
      .HIGH_DYNAMIC(HIGH_DYNAMIC)
  ) u_filter (
      .clk(clk),
      .rst_n(rst_n),
      .state(state),
      .issue(issue),
      .sub(sub),
      .pi(pi),
      .pq(pq),
      .ei(ei),
      .eq(eq),
      .li(li),
      .lq(lq),
      .vei(vei),
      .veq(veq),
      .vli(vli),
      .vlq(vlq),
      .track(mode == `ITZ_MODE_TRACK),
      .st_rd_data(st_rd_data),
      .results(results),
      .cordic_done(cordic_done),
      .cordic_angle(cordic_angle),
      .div_done(div_done),
      .div_quot(div_quot),
      .sqrt_done(sqrt_done),
      .sqrt_root(sqrt_root),
      .coef_thr(coef_thr),
      .coef_win(coef_win[15:0]),
      .cn0_period(coef_fll2[31:30]),
      .dump_int(dump_int),
      .cm_set_freq(cm_fields[`ITZ_FLD_CARR_FREQ]),
      .cm_carr_freq(cm_carr_freq),
      .cm_set_rate(cm_fields[`ITZ_FLD_CARR_RATE]),
      .cm_carr_rate(cm_carr_rate),
      .cm_set_jerk(cm_fields[`ITZ_FLD_CARR_JERK]),
      .cm_carr_jerk(cm_carr_jerk),
      .cmd_carr_freq(c_carr_freq_reg),
      .cmd_carr_rate(c_carr_rate_reg),
      .cmd_carr_jerk(c_carr_jerk_reg),
      .ho_rate(ho_rate),
      .acc2(acc2),
      .acc3(acc3),
      .acc4(acc4),
      .rate(rate),
      .jerk(jerk),
      .bump_early(bump_early),
      .bump_late(bump_late),
      .jump_early(jump_early),
      .jump_late(jump_late),
      .prev_i(prev_i),
      .prev_q(prev_q),
      .prev_phase(prev_phase),
      .lock_filt(lock_filt),
      .cn0_count(cn0_count),
      .cn0_sum2(cn0_sum2),
      .cn0_sum4(cn0_sum4),
      .cn0_shift(cn0_shift),
      .prev_ok(prev_ok),
      .pll_lock(pll_lock),
      .code_lock(code_lock),
      .cn0(cn0),
      .slip(slip),
      .sp_i(sp_i),
      .sp_q(sp_q),
      .sv_i(sv_i),
      .sv_q(sv_q),
      .se_i(se_i),
      .se_q(se_q),
      .sl_i(sl_i),
      .sl_q(sl_q),
      .dot_sum(dot_sum),
      .cross_sum(cross_sum),
      .dll_num(dll_num),
      .dll_den(dll_den),
      .nb_num(nb_num),
      .nb_den(nb_den),
      .phase_err(phase_err),
      .freq_err(freq_err),
      .dll_disc(dll_disc),
      .cn0_change(cn0_change),
      .cn0_mean2(cn0_mean2),
      .cn0_spread(cn0_spread),
      .cn0_log(cn0_log),
      .pll_done(pll_done),
      .fll_done(fll_done),
      .window_end(window_end)
  );

  itz_loop_datapath u_datapath (
      .clk(clk),
      .rst_n(rst_n),
      .state(state),
      .issue(issue),
      .sub(sub),
      .pi(pi),
      .pq(pq),
      .prev_i(prev_i),
      .prev_q(prev_q),
      .sp_i(sp_i),
      .sp_q(sp_q),
      .sv_i(sv_i),
      .sv_q(sv_q),
      .se_i(se_i),
      .se_q(se_q),
      .sl_i(sl_i),
      .sl_q(sl_q),
      .dot_sum(dot_sum),
      .cross_sum(cross_sum),
      .dll_num(dll_num),
      .dll_den(dll_den[31:0]),
      .nb_num(nb_num),
      .nb_den(nb_den[31:0]),
      .phase_err(phase_err),
      .freq_err(freq_err),
      .dll_disc(dll_disc),
      .coef_pll1(coef_pll1[29:0]),
      .coef_pll2(coef_pll2[29:0]),
      .coef_pll3(coef_pll3[29:0]),
      .coef_fll2(coef_fll2[29:0]),
      .coef_fll3(coef_fll3[29:0]),
      .coef_dll(coef_dll[29:0]),
      .cn0_change(cn0_change),
      .cn0_mean2(cn0_mean2),
      .cn0_spread(cn0_spread),
      .rate(rate),
      .jerk(jerk),
      .span(span[31:0]),
      .cn0_log(cn0_log),
      .ho_elapsed(ho_elapsed),
      .ho_dfreq_high(ho_dfreq_high),
      .ho_rate(ho_rate),
      .drift(drift),
      .carr_freq_high(c_carr_freq_reg[63:24]),
      .carr_rate(c_carr_rate_reg),
      .carr_jerk(c_carr_jerk_reg),
      .pll_done(pll_done),
      .prev_ok(prev_ok),
      .results(results),
      .mul_busy(mul_busy),
      .cordic_done(cordic_done),
      .cordic_angle(cordic_angle),
      .div_done(div_done),
      .div_quot(div_quot),
      .sqrt_done(sqrt_done),
      .sqrt_root(sqrt_root)
  );

  itz_loop_command #(
      .HIGH_DYNAMIC(HIGH_DYNAMIC)
  ) u_command (
      .clk              (clk),
      .state            (state),
      .sub              (sub),
      .cfg_nom_code_freq(cfg_nom_code_freq),
      .job_take         (job_take),
      .job_kind         (job_kind),
      .kind             (kind),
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
      .cm_word          (cm_word),
      .ho_word          (ho_word),
      .commit_state     (commit_state),
      .current          (current),
      .mode             (mode),
      .dump_sample      (dump_sample),
      .span             (span),
      .first_sample     (first_sample),
      .dump_frac        (dump_frac),
      .prev_frac        (prev_frac),
      .code_freq        (code_freq),
      .fine_freq        (fine_freq),
      .ho_spacing       (coef_win[31:16]),
      .results          (results),
      .acc2             (acc2),
      .rate             (rate),
      .jerk             (jerk),
      .jump_early       (jump_early),
      .jump_late        (jump_late),
      .cm_mask          (cm_mask),
      .cm_apply         (cm_apply),
      .cm_fields        (cm_fields),
      .cm_mode          (cm_mode),
      .cm_carr_freq     (cm_carr_freq),
      .cm_carr_rate     (cm_carr_rate),
      .cm_carr_jerk     (cm_carr_jerk),
      .need_code        (need_code),
      .ho_rate          (ho_rate),
      .edge_ref         (edge_ref),
      .ho_elapsed       (ho_elapsed),
      .ho_dfreq_high    (ho_dfreq_high),
      .drift            (drift),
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

  // Bits that the arithmetic never reads
  wire unused_bits = ^{dll_den[32], nb_den[32], coef_pll1[31:30], coef_pll2[31:30], coef_pll3[31:30],
                       coef_fll2[31:30], coef_fll3[31:30], coef_dll[31:30], ho_elapsed[SW-1:32]};

endmodule
