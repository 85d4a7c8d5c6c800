// Candidate monitor of the search variant tests

module itz_obs_cand_mon (
    input logic         clk,
    input logic         rst_n,
    input logic         cand_valid,
    input logic         cand_ready,
    input logic [319:0] cand_data
);

  // Log every candidate that leaves the queue
  always @(posedge clk) begin
    if (rst_n && cand_valid && cand_ready) begin
      if (tb_itz_gnss.obs_cand_count < tb_itz_gnss.OBS_CAND_MAX)
        tb_itz_gnss.obs_cand_log[tb_itz_gnss.obs_cand_count] = cand_data;
      tb_itz_gnss.obs_cand_count = tb_itz_gnss.obs_cand_count + 1;
    end
  end

endmodule

bind itz_cacq itz_obs_cand_mon u_obs_cand_mon (
    .clk       (clk),
    .rst_n     (rst_n),
    .cand_valid(cand_valid),
    .cand_ready(cand_ready),
    .cand_data (cand_data)
);

// Search FFT jobs accepted and not yet done, for the reset cases
module itz_obs_fft_mon (
    input logic clk,
    input logic rst_n,
    input logic a_job_valid,
    input logic a_job_ready,
    input logic a_done
);

  logic rst_prev = 1'b0;

  // Keep the count seen at the first edge of each reset
  always @(posedge clk) begin
    if (!rst_n && rst_prev) tb_itz_gnss.obs_fft_at_reset = tb_itz_gnss.obs_fft_open;
    if (!rst_n) tb_itz_gnss.obs_fft_open = 0;
    else tb_itz_gnss.obs_fft_open = tb_itz_gnss.obs_fft_open + int'(a_job_valid && a_job_ready) - int'(a_done);
    rst_prev <= rst_n;
  end

endmodule

bind itz_fft itz_obs_fft_mon u_obs_fft_mon (
    .clk        (clk),
    .rst_n      (rst_n),
    .a_job_valid(a_job_valid),
    .a_job_ready(a_job_ready),
    .a_done     (a_done)
);
