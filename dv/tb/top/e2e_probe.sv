// Job and handover counters for the end-to-end tests

package e2e_probe_pkg;
  int fine_jobs = 0;
  int coarse_jobs = 0;
  int handovers = 0;
endpackage

module e2e_fft_probe (
    input logic clk,
    input logic rst_n,
    input logic a_job_valid,
    input logic a_job_ready,
    input logic f_job_valid,
    input logic f_job_ready
);
  always @(posedge clk) begin
    if (rst_n && a_job_valid && a_job_ready) e2e_probe_pkg::coarse_jobs++;
    if (rst_n && f_job_valid && f_job_ready) e2e_probe_pkg::fine_jobs++;
  end
endmodule

bind itz_fft e2e_fft_probe u_e2e_probe (
    .clk        (clk),
    .rst_n      (rst_n),
    .a_job_valid(a_job_valid),
    .a_job_ready(a_job_ready),
    .f_job_valid(f_job_valid),
    .f_job_ready(f_job_ready)
);

module e2e_facq_probe (
    input logic clk,
    input logic rst_n,
    input logic ho_valid,
    input logic ho_ready
);
  always @(posedge clk) if (rst_n && ho_valid && ho_ready) e2e_probe_pkg::handovers++;
endmodule

bind itz_facq e2e_facq_probe u_e2e_probe (
    .clk     (clk),
    .rst_n   (rst_n),
    .ho_valid(ho_valid),
    .ho_ready(ho_ready)
);
