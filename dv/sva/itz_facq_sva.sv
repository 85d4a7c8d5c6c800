// Fine acquisition assertions

module itz_facq_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         cand_valid,
    input logic         cand_ready,
    input logic         claim_req,
    input logic         fst_valid,
    input logic         fst_ready,
    input logic [  5:0] fst_ch,
    input logic [ 47:0] fst_start,
    input logic [ 11:0] fst_code_chip,
    input logic [ 31:0] fst_code_frac,
    input logic         ho_valid,
    input logic         ho_ready,
    input logic [  5:0] ho_ch,
    input logic         ho_pass,
    input logic [ 47:0] ho_ref_sample,
    input logic [ 63:0] ho_carr_freq,
    input logic [ 31:0] ho_carr_rate,
    input logic [ 31:0] ho_code_step,
    input logic [  4:0] ho_bit_edge,
    input logic         rec_valid,
    input logic         rec_ready,
    input logic [255:0] rec_data,
    input logic         fft_job_valid,
    input logic         fft_job_ready,
    input logic [  3:0] fft_job_log2n,
    input logic [  8:0] fft_job_batch,
    input logic         fft_job_inverse,
    input logic         fft_in_valid,
    input logic         fft_in_ready,
    input logic [143:0] fft_in_data,
    input logic         fft_job_abort,
    input logic         return_valid,
    input logic         fine_error,
    input logic [  3:0] fifo_level
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Handshakes hold until accepted
  fst_hold :
  assert property (fst_valid && !fst_ready |=> fst_valid && $stable(
      {fst_ch, fst_start, fst_code_chip, fst_code_frac}
  ));
  ho_hold :
  assert property (ho_valid && !ho_ready |=> ho_valid && $stable(
      {ho_ch, ho_pass, ho_ref_sample, ho_carr_freq, ho_carr_rate, ho_code_step, ho_bit_edge}
  ));
  rec_hold :
  assert property (rec_valid && !rec_ready |=> rec_valid && $stable(rec_data));
  job_hold :
  assert property (fft_job_valid && !fft_job_ready |=> fft_job_valid && $stable(
      {fft_job_log2n, fft_job_batch, fft_job_inverse}
  ));
  in_hold :
  assert property (fft_in_valid && !fft_in_ready |=> fft_in_valid && $stable(fft_in_data));

  // Pulses
  claim_pulse :
  assert property (claim_req |=> !claim_req);
  return_pulse :
  assert property (return_valid |=> !return_valid);
  abort_pulse :
  assert property (fft_job_abort |=> !fft_job_abort);

  // Abort only a granted job, never one that waits or is granted in this cycle
  abort_after_grant :
  assert property (fft_job_valid |-> !fft_job_abort);
  error_pulse :
  assert property (fine_error |=> !fine_error);

  // Queue depth
  queue_depth :
  assert property (fifo_level <= 4'd8);

  // Handover records only
  record_type :
  assert property (rec_valid |-> rec_data[7:0] == 8'h05 && rec_data[10:8] <= 3'd5);

  // Handover fields
  ho_fail_zero :
  assert property (ho_valid && !ho_pass |-> ho_ref_sample == 48'd0 && ho_carr_freq == 64'd0 &&
                   ho_carr_rate == 32'd0 && ho_code_step == 32'd0 && ho_bit_edge == 5'd0);
  ho_step_value :
  assert property (ho_valid && ho_pass |-> ho_code_step == 32'h0080_0000 ||
                   ho_code_step == 32'd0 || ho_code_step == 32'hff80_0000);
  fst_chip_range :
  assert property (fst_valid |-> fst_code_chip < 12'd4092);

  // No candidate is taken while a claim is outstanding
  pop_idle :
  assert property (cand_valid && cand_ready |-> !fst_valid);

endmodule

bind itz_facq itz_facq_sva u_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .cand_valid   (cand_valid),
    .cand_ready   (cand_ready),
    .claim_req    (claim_req),
    .fst_valid    (fst_valid),
    .fst_ready    (fst_ready),
    .fst_ch       (fst_ch),
    .fst_start    (fst_start),
    .fst_code_chip(fst_code_chip),
    .fst_code_frac(fst_code_frac),
    .ho_valid     (ho_valid),
    .ho_ready     (ho_ready),
    .ho_ch        (ho_ch),
    .ho_pass      (ho_pass),
    .ho_ref_sample(ho_ref_sample),
    .ho_carr_freq (ho_carr_freq),
    .ho_carr_rate (ho_carr_rate),
    .ho_code_step (ho_code_step),
    .ho_bit_edge  (ho_bit_edge),
    .rec_valid    (rec_valid),
    .rec_ready    (rec_ready),
    .rec_data     (rec_data),
    .fft_job_valid(fft_job_valid),
    .fft_job_ready(fft_job_ready),
    .fft_job_log2n(fft_job_log2n),
    .fft_job_batch(fft_job_batch),
    .fft_job_inverse(fft_job_inverse),
    .fft_in_valid (fft_in_valid),
    .fft_in_ready (fft_in_ready),
    .fft_in_data  (fft_in_data),
    .fft_job_abort(fft_job_abort),
    .return_valid (return_valid),
    .fine_error   (fine_error),
    .fifo_level   (fifo_level)
);
