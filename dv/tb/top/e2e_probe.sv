// Job, handover and loop status probes for the end-to-end tests

`include "itz_defs.vh"

package e2e_probe_pkg;
  int fine_jobs = 0;
  int coarse_jobs = 0;
  int handovers = 0;
  int watch_channel = -1;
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

// Print lock, slip and C/N0 changes of one channel's loop status
module e2e_loop_probe (
    input logic clk,
    input logic rst_n,
    input logic [`ITZ_NUM_CH*16-1:0] chan_status
);
  logic [15:0] last = '0;
  always @(posedge clk) begin
    if (rst_n && e2e_probe_pkg::watch_channel >= 0) begin
      logic [15:0] now;
      now = chan_status[16*e2e_probe_pkg::watch_channel+:16];
      if (now[15:3] != last[15:3])
        $display("[%0t] loop status of channel %0d: mode %0d, PLL lock %0d, code lock %0d, slip %0d, C/N0 %0d dB-Hz",
                 $time, e2e_probe_pkg::watch_channel, now[1:0], now[3], now[4], now[5], now[15:8]);
      last <= now;
    end
  end
endmodule

bind itz_loop e2e_loop_probe u_e2e_loop_probe (
    .clk        (clk),
    .rst_n      (rst_n),
    .chan_status(chan_status)
);
