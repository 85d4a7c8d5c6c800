// Job, handover and loop status probes for the end-to-end tests

`include "itz_defs.vh"

package e2e_probe_pkg;
  int fine_jobs = 0;
  int coarse_jobs = 0;
  int handovers = 0;
  int watch_channel = -1;
  longint probe_cycle = 0;
  int last_ho_ch = -1;
  longint last_ho_cycle = -1;
  longint dump_cycle[48];
  longint dump_sample[48];
  int dumps_taken = 0;
  int start_waiting = 0;
  int start_wait_last = -1;
  int start_wait_max = 0;
  int starts_waited = 0;
  int starts_taken = 0;
  longint start_taken_cycle = -1;
  int fine_starts_taken = 0;
  longint fine_start_cycle = -1;
  int fine_start_ch = -1;
  int fine_start_slot = -1;
  longint active_rise_cycle[48];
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
    input logic ho_ready,
    input logic [5:0] ho_ch
);
  always @(posedge clk) begin
    if (rst_n && ho_valid && ho_ready) begin
      e2e_probe_pkg::handovers++;
      e2e_probe_pkg::last_ho_ch = int'(ho_ch);
      e2e_probe_pkg::last_ho_cycle = e2e_probe_pkg::probe_cycle;
    end
  end
endmodule

bind itz_facq e2e_facq_probe u_e2e_probe (
    .clk     (clk),
    .rst_n   (rst_n),
    .ho_valid(ho_valid),
    .ho_ready(ho_ready),
    .ho_ch   (ho_ch)
);

// Dumps taken by the loop engine, and host starts held on the commit port
module e2e_dump_probe (
    input logic clk,
    input logic rst_n,
    input logic dump_valid,
    input logic dump_ready,
    input logic [5:0] dump_ch,
    input logic [47:0] dump_sample,
    input logic commit_valid,
    input logic commit_ready,
    input logic [1:0] commit_kind
);
  initial begin
    for (int ch = 0; ch < 48; ch++) begin
      e2e_probe_pkg::dump_cycle[ch] = -1;
      e2e_probe_pkg::dump_sample[ch] = -1;
    end
  end

  always @(posedge clk) begin
    e2e_probe_pkg::probe_cycle++;
    if (rst_n && dump_valid && dump_ready) e2e_probe_pkg::dumps_taken++;
    if (rst_n && dump_valid && dump_ready && dump_ch < 48) begin
      e2e_probe_pkg::dump_cycle[dump_ch] = e2e_probe_pkg::probe_cycle;
      e2e_probe_pkg::dump_sample[dump_ch] = longint'(dump_sample);
    end

    // Count the cycles a start spends on the port before the engine takes it
    if (rst_n && commit_valid && commit_kind == 2'd1) begin
      if (commit_ready) begin
        e2e_probe_pkg::starts_taken++;
        e2e_probe_pkg::start_taken_cycle = e2e_probe_pkg::probe_cycle;
        e2e_probe_pkg::start_wait_last = e2e_probe_pkg::start_waiting;
        if (e2e_probe_pkg::start_waiting > e2e_probe_pkg::start_wait_max)
          e2e_probe_pkg::start_wait_max = e2e_probe_pkg::start_waiting;
        if (e2e_probe_pkg::start_waiting > 0) e2e_probe_pkg::starts_waited++;
        e2e_probe_pkg::start_waiting = 0;
      end else e2e_probe_pkg::start_waiting++;
    end
  end
endmodule

bind itz_loop e2e_dump_probe u_e2e_dump_probe (
    .clk         (clk),
    .rst_n       (rst_n),
    .dump_valid  (dump_valid),
    .dump_ready  (dump_ready),
    .dump_ch     (dump_ch),
    .dump_sample (dump_sample),
    .commit_valid(commit_valid),
    .commit_ready(commit_ready),
    .commit_kind (commit_kind)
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

// Fine starts taken by the loop engine, and the cycle each channel last became active
module e2e_start_probe (
    input logic clk,
    input logic rst_n,
    input logic fst_valid,
    input logic fst_ready,
    input logic [5:0] fst_ch,
    input logic [5:0] fst_slot,
    input logic [`ITZ_NUM_CH*16-1:0] chan_status
);
  logic [47:0] active_last = '0;

  initial for (int ch = 0; ch < 48; ch++) e2e_probe_pkg::active_rise_cycle[ch] = -1;

  always @(posedge clk) begin
    if (rst_n && fst_valid && fst_ready) begin
      e2e_probe_pkg::fine_starts_taken++;
      e2e_probe_pkg::fine_start_cycle = e2e_probe_pkg::probe_cycle;
      e2e_probe_pkg::fine_start_ch = int'(fst_ch);
      e2e_probe_pkg::fine_start_slot = int'(fst_slot);
    end
    for (int ch = 0; ch < 48; ch++) begin
      if (rst_n && chan_status[16*ch+2] && !active_last[ch]) e2e_probe_pkg::active_rise_cycle[ch] = e2e_probe_pkg::probe_cycle;
      active_last[ch] <= rst_n && chan_status[16*ch+2];
    end
  end
endmodule

bind itz_loop e2e_start_probe u_e2e_start_probe (
    .clk        (clk),
    .rst_n      (rst_n),
    .fst_valid  (fst_valid),
    .fst_ready  (fst_ready),
    .fst_ch     (fst_ch),
    .fst_slot   (fst_slot),
    .chan_status(chan_status)
);
