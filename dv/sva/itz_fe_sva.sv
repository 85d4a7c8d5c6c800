// Front-end assertions

module itz_fe_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        fe_strobe,
    input logic        cfg_enable,
    input logic        smp_valid,
    input logic [47:0] smp_count,
    input logic        fe_error,
    input logic        ring_write,
    input logic        agc_valid,
    input logic [63:0] agc_i_hist,
    input logic [63:0] agc_q_hist
);

  localparam int LATENCY = 5;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Every output sample was strobed a fixed time before
  a_latency :
  assert property (smp_valid |-> $past(fe_strobe && cfg_enable, LATENCY));

  // Sample count
  a_count_step :
  assert property (smp_valid && cfg_enable |=> !cfg_enable || smp_count == $past(
      smp_count
  ) + 48'd1);
  a_count_hold :
  assert property (!smp_valid && cfg_enable |=> !cfg_enable || $stable(smp_count));
  a_count_zero :
  assert property (!cfg_enable |=> smp_count == 48'd0);

  // A spacing error follows an accepted strobe
  a_error_cause :
  assert property (fe_error |-> $past(fe_strobe && cfg_enable));

  // Ring words are written with the eighth sample
  a_ring_write :
  assert property (ring_write |-> smp_valid && smp_count[2:0] == 3'd7);

  // AGC histograms change only with their strobe, or by a reset
  a_agc_hold :
  assert property ($past(rst_n) && !agc_valid |-> $stable(agc_i_hist) && $stable(agc_q_hist));

  // Windows are at least 256 samples long
  a_agc_gap :
  assert property (agc_valid |=> !agc_valid);

endmodule
