// Both builds of the unit behind one set of ports

module tb_facq_pair (
    input logic clk,
    input logic rst_n,
    input logic terrestrial,
    input logic cfg_enable,
    input logic [9:0] cfg_t_ms,
    input logic [4:0] cfg_nb,
    input logic [6:0] cfg_nb0,
    input logic [3:0] cfg_nf_log2,
    input logic [15:0] cfg_rate_thr,
    input logic [15:0] cfg_res_thr,
    input logic [63:0] cfg_hz_to_nco,
    input logic [63:0] cfg_nom_code_freq,
    input logic [47:0] smp_count,
    input logic [383:0] cand_data,
    input logic [5:0] claim_ch,
    input logic [7:0] claim_tag,
    input logic revoke_valid,
    input logic [5:0] revoke_ch,
    input logic fdump_valid,
    input logic [5:0] fdump_ch,
    input logic [47:0] fdump_sample,
    input logic [167:0] fdump_acc,
    input logic stop_valid,
    input logic [5:0] stop_ch,
    input logic [47:0] chan_active,
    input logic [143:0] fft_out_data,
    input logic [55:0] fft_out_index,
    input logic fft_out_last,
    input logic [4:0] fft_out_exp,
    input logic cand_valid,
    input logic claim_grant,
    input logic return_ok,
    input logic fst_ready,
    input logic ho_ready,
    input logic fft_job_ready,
    input logic fft_in_ready,
    input logic fft_out_valid,
    input logic fft_done,
    input logic rec_ready,
    output logic cand_ready,
    output logic claim_req,
    output logic return_valid,
    output logic [5:0] return_ch,
    output logic [7:0] return_tag,
    output logic fst_valid,
    output logic [5:0] fst_ch,
    output logic [5:0] fst_slot,
    output logic [47:0] fst_start,
    output logic [11:0] fst_code_chip,
    output logic [31:0] fst_code_frac,
    output logic [63:0] fst_carr_freq,
    output logic ho_valid,
    output logic [5:0] ho_ch,
    output logic ho_pass,
    output logic [47:0] ho_ref_sample,
    output logic [63:0] ho_carr_freq,
    output logic [31:0] ho_carr_rate,
    output logic [31:0] ho_carr_phase,
    output logic [31:0] ho_code_step,
    output logic [4:0] ho_bit_edge,
    output logic fft_job_valid,
    output logic [3:0] fft_job_log2n,
    output logic [8:0] fft_job_batch,
    output logic fft_job_inverse,
    output logic fft_job_abort,
    output logic fft_in_valid,
    output logic [143:0] fft_in_data,
    output logic fft_out_ready,
    output logic rec_valid,
    output logic [255:0] rec_data,
    output logic fine_error
);

  logic hd_cand_ready;
  logic hd_claim_req;
  logic hd_return_valid;
  logic [5:0] hd_return_ch;
  logic [7:0] hd_return_tag;
  logic hd_fst_valid;
  logic [5:0] hd_fst_ch;
  logic [5:0] hd_fst_slot;
  logic [47:0] hd_fst_start;
  logic [11:0] hd_fst_code_chip;
  logic [31:0] hd_fst_code_frac;
  logic [63:0] hd_fst_carr_freq;
  logic hd_ho_valid;
  logic [5:0] hd_ho_ch;
  logic hd_ho_pass;
  logic [47:0] hd_ho_ref_sample;
  logic [63:0] hd_ho_carr_freq;
  logic [31:0] hd_ho_carr_rate;
  logic [31:0] hd_ho_carr_phase;
  logic [31:0] hd_ho_code_step;
  logic [4:0] hd_ho_bit_edge;
  logic hd_fft_job_valid;
  logic [3:0] hd_fft_job_log2n;
  logic [8:0] hd_fft_job_batch;
  logic hd_fft_job_inverse;
  logic hd_fft_job_abort;
  logic hd_fft_in_valid;
  logic [143:0] hd_fft_in_data;
  logic hd_fft_out_ready;
  logic hd_rec_valid;
  logic [255:0] hd_rec_data;
  logic hd_fine_error;
  logic tr_cand_ready;
  logic tr_claim_req;
  logic tr_return_valid;
  logic [5:0] tr_return_ch;
  logic [7:0] tr_return_tag;
  logic tr_fst_valid;
  logic [5:0] tr_fst_ch;
  logic [5:0] tr_fst_slot;
  logic [47:0] tr_fst_start;
  logic [11:0] tr_fst_code_chip;
  logic [31:0] tr_fst_code_frac;
  logic [63:0] tr_fst_carr_freq;
  logic tr_ho_valid;
  logic [5:0] tr_ho_ch;
  logic tr_ho_pass;
  logic [47:0] tr_ho_ref_sample;
  logic [63:0] tr_ho_carr_freq;
  logic [31:0] tr_ho_carr_rate;
  logic [31:0] tr_ho_carr_phase;
  logic [31:0] tr_ho_code_step;
  logic [4:0] tr_ho_bit_edge;
  logic tr_fft_job_valid;
  logic [3:0] tr_fft_job_log2n;
  logic [8:0] tr_fft_job_batch;
  logic tr_fft_job_inverse;
  logic tr_fft_job_abort;
  logic tr_fft_in_valid;
  logic [143:0] tr_fft_in_data;
  logic tr_fft_out_ready;
  logic tr_rec_valid;
  logic [255:0] tr_rec_data;
  logic tr_fine_error;

  // Drive the selected build and hold the other one idle
  assign cand_ready = terrestrial ? tr_cand_ready : hd_cand_ready;
  assign claim_req = terrestrial ? tr_claim_req : hd_claim_req;
  assign return_valid = terrestrial ? tr_return_valid : hd_return_valid;
  assign return_ch = terrestrial ? tr_return_ch : hd_return_ch;
  assign return_tag = terrestrial ? tr_return_tag : hd_return_tag;
  assign fst_valid = terrestrial ? tr_fst_valid : hd_fst_valid;
  assign fst_ch = terrestrial ? tr_fst_ch : hd_fst_ch;
  assign fst_slot = terrestrial ? tr_fst_slot : hd_fst_slot;
  assign fst_start = terrestrial ? tr_fst_start : hd_fst_start;
  assign fst_code_chip = terrestrial ? tr_fst_code_chip : hd_fst_code_chip;
  assign fst_code_frac = terrestrial ? tr_fst_code_frac : hd_fst_code_frac;
  assign fst_carr_freq = terrestrial ? tr_fst_carr_freq : hd_fst_carr_freq;
  assign ho_valid = terrestrial ? tr_ho_valid : hd_ho_valid;
  assign ho_ch = terrestrial ? tr_ho_ch : hd_ho_ch;
  assign ho_pass = terrestrial ? tr_ho_pass : hd_ho_pass;
  assign ho_ref_sample = terrestrial ? tr_ho_ref_sample : hd_ho_ref_sample;
  assign ho_carr_freq = terrestrial ? tr_ho_carr_freq : hd_ho_carr_freq;
  assign ho_carr_rate = terrestrial ? tr_ho_carr_rate : hd_ho_carr_rate;
  assign ho_carr_phase = terrestrial ? tr_ho_carr_phase : hd_ho_carr_phase;
  assign ho_code_step = terrestrial ? tr_ho_code_step : hd_ho_code_step;
  assign ho_bit_edge = terrestrial ? tr_ho_bit_edge : hd_ho_bit_edge;
  assign fft_job_valid = terrestrial ? tr_fft_job_valid : hd_fft_job_valid;
  assign fft_job_log2n = terrestrial ? tr_fft_job_log2n : hd_fft_job_log2n;
  assign fft_job_batch = terrestrial ? tr_fft_job_batch : hd_fft_job_batch;
  assign fft_job_inverse = terrestrial ? tr_fft_job_inverse : hd_fft_job_inverse;
  assign fft_job_abort = terrestrial ? tr_fft_job_abort : hd_fft_job_abort;
  assign fft_in_valid = terrestrial ? tr_fft_in_valid : hd_fft_in_valid;
  assign fft_in_data = terrestrial ? tr_fft_in_data : hd_fft_in_data;
  assign fft_out_ready = terrestrial ? tr_fft_out_ready : hd_fft_out_ready;
  assign rec_valid = terrestrial ? tr_rec_valid : hd_rec_valid;
  assign rec_data = terrestrial ? tr_rec_data : hd_rec_data;
  assign fine_error = terrestrial ? tr_fine_error : hd_fine_error;

  itz_facq #(
      .HIGH_DYNAMIC(1)
  ) u_high_dynamic (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_enable(cfg_enable),
      .cfg_t_ms(cfg_t_ms),
      .cfg_nb(cfg_nb),
      .cfg_nb0(cfg_nb0),
      .cfg_nf_log2(cfg_nf_log2),
      .cfg_rate_thr(cfg_rate_thr),
      .cfg_res_thr(cfg_res_thr),
      .cfg_hz_to_nco(cfg_hz_to_nco),
      .cfg_nom_code_freq(cfg_nom_code_freq),
      .smp_count(smp_count),
      .cand_data(cand_data),
      .claim_ch(claim_ch),
      .claim_tag(claim_tag),
      .revoke_valid(revoke_valid),
      .revoke_ch(revoke_ch),
      .fdump_valid(fdump_valid),
      .fdump_ch(fdump_ch),
      .fdump_sample(fdump_sample),
      .fdump_acc(fdump_acc),
      .stop_valid(stop_valid),
      .stop_ch(stop_ch),
      .chan_active(chan_active),
      .fft_out_data(fft_out_data),
      .fft_out_index(fft_out_index),
      .fft_out_last(fft_out_last),
      .fft_out_exp(fft_out_exp),
      .cand_valid(cand_valid && !terrestrial),
      .claim_grant(claim_grant && !terrestrial),
      .return_ok(return_ok && !terrestrial),
      .fst_ready(fst_ready && !terrestrial),
      .ho_ready(ho_ready && !terrestrial),
      .fft_job_ready(fft_job_ready && !terrestrial),
      .fft_in_ready(fft_in_ready && !terrestrial),
      .fft_out_valid(fft_out_valid && !terrestrial),
      .fft_done(fft_done && !terrestrial),
      .rec_ready(rec_ready && !terrestrial),
      .cand_ready(hd_cand_ready),
      .claim_req(hd_claim_req),
      .return_valid(hd_return_valid),
      .return_ch(hd_return_ch),
      .return_tag(hd_return_tag),
      .fst_valid(hd_fst_valid),
      .fst_ch(hd_fst_ch),
      .fst_slot(hd_fst_slot),
      .fst_start(hd_fst_start),
      .fst_code_chip(hd_fst_code_chip),
      .fst_code_frac(hd_fst_code_frac),
      .fst_carr_freq(hd_fst_carr_freq),
      .ho_valid(hd_ho_valid),
      .ho_ch(hd_ho_ch),
      .ho_pass(hd_ho_pass),
      .ho_ref_sample(hd_ho_ref_sample),
      .ho_carr_freq(hd_ho_carr_freq),
      .ho_carr_rate(hd_ho_carr_rate),
      .ho_carr_phase(hd_ho_carr_phase),
      .ho_code_step(hd_ho_code_step),
      .ho_bit_edge(hd_ho_bit_edge),
      .fft_job_valid(hd_fft_job_valid),
      .fft_job_log2n(hd_fft_job_log2n),
      .fft_job_batch(hd_fft_job_batch),
      .fft_job_inverse(hd_fft_job_inverse),
      .fft_job_abort(hd_fft_job_abort),
      .fft_in_valid(hd_fft_in_valid),
      .fft_in_data(hd_fft_in_data),
      .fft_out_ready(hd_fft_out_ready),
      .rec_valid(hd_rec_valid),
      .rec_data(hd_rec_data),
      .fine_error(hd_fine_error)
  );

  itz_facq #(
      .HIGH_DYNAMIC(0)
  ) u_terrestrial (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_enable(cfg_enable),
      .cfg_t_ms(cfg_t_ms),
      .cfg_nb(cfg_nb),
      .cfg_nb0(cfg_nb0),
      .cfg_nf_log2(cfg_nf_log2),
      .cfg_rate_thr(cfg_rate_thr),
      .cfg_res_thr(cfg_res_thr),
      .cfg_hz_to_nco(cfg_hz_to_nco),
      .cfg_nom_code_freq(cfg_nom_code_freq),
      .smp_count(smp_count),
      .cand_data(cand_data),
      .claim_ch(claim_ch),
      .claim_tag(claim_tag),
      .revoke_valid(revoke_valid),
      .revoke_ch(revoke_ch),
      .fdump_valid(fdump_valid),
      .fdump_ch(fdump_ch),
      .fdump_sample(fdump_sample),
      .fdump_acc(fdump_acc),
      .stop_valid(stop_valid),
      .stop_ch(stop_ch),
      .chan_active(chan_active),
      .fft_out_data(fft_out_data),
      .fft_out_index(fft_out_index),
      .fft_out_last(fft_out_last),
      .fft_out_exp(fft_out_exp),
      .cand_valid(cand_valid && terrestrial),
      .claim_grant(claim_grant && terrestrial),
      .return_ok(return_ok && terrestrial),
      .fst_ready(fst_ready && terrestrial),
      .ho_ready(ho_ready && terrestrial),
      .fft_job_ready(fft_job_ready && terrestrial),
      .fft_in_ready(fft_in_ready && terrestrial),
      .fft_out_valid(fft_out_valid && terrestrial),
      .fft_done(fft_done && terrestrial),
      .rec_ready(rec_ready && terrestrial),
      .cand_ready(tr_cand_ready),
      .claim_req(tr_claim_req),
      .return_valid(tr_return_valid),
      .return_ch(tr_return_ch),
      .return_tag(tr_return_tag),
      .fst_valid(tr_fst_valid),
      .fst_ch(tr_fst_ch),
      .fst_slot(tr_fst_slot),
      .fst_start(tr_fst_start),
      .fst_code_chip(tr_fst_code_chip),
      .fst_code_frac(tr_fst_code_frac),
      .fst_carr_freq(tr_fst_carr_freq),
      .ho_valid(tr_ho_valid),
      .ho_ch(tr_ho_ch),
      .ho_pass(tr_ho_pass),
      .ho_ref_sample(tr_ho_ref_sample),
      .ho_carr_freq(tr_ho_carr_freq),
      .ho_carr_rate(tr_ho_carr_rate),
      .ho_carr_phase(tr_ho_carr_phase),
      .ho_code_step(tr_ho_code_step),
      .ho_bit_edge(tr_ho_bit_edge),
      .fft_job_valid(tr_fft_job_valid),
      .fft_job_log2n(tr_fft_job_log2n),
      .fft_job_batch(tr_fft_job_batch),
      .fft_job_inverse(tr_fft_job_inverse),
      .fft_job_abort(tr_fft_job_abort),
      .fft_in_valid(tr_fft_in_valid),
      .fft_in_data(tr_fft_in_data),
      .fft_out_ready(tr_fft_out_ready),
      .rec_valid(tr_rec_valid),
      .rec_data(tr_rec_data),
      .fine_error(tr_fine_error)
  );

endmodule
