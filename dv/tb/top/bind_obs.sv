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

// Ticks dropped in the cycle in which an epoch record enters the output register, for the drop sweep
module itz_obs_drop_mon (
    input logic         clk,
    input logic         rst_n,
    input logic         tick_dropped,
    input logic         rec_valid,
    input logic         rec_ready,
    input logic [255:0] rec_data
);

  logic out_free = 1'b1;

  // Count a drop whose tick met a load into a free output register
  always @(posedge clk) begin
    if (rst_n && tick_dropped && rec_valid && out_free && rec_data[7:0] == 8'h01)
      tb_itz_gnss.obs_drop_at_load = tb_itz_gnss.obs_drop_at_load + 1;
    out_free <= !rec_valid || rec_ready;
  end

endmodule

bind itz_meas itz_obs_drop_mon u_obs_drop_mon (
    .clk         (clk),
    .rst_n       (rst_n),
    .tick_dropped(tick_dropped),
    .rec_valid   (rec_valid),
    .rec_ready   (rec_ready),
    .rec_data    (rec_data)
);
