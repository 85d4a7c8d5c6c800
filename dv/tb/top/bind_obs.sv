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
