// Resampler and snapshot assertions

module itz_rsmp_sva (
    input logic clk,
    input logic rst_n,
    input logic snap_cmd_valid,
    input logic search_busy,
    input logic snap_busy,
    input logic snap_done,
    input logic snap_refused,
    input logic snap_rd_en,
    input logic snap_write
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Capture starts only on an accepted command and ends with done
  a_busy_start :
  assert property ($rose(snap_busy) |-> $past(snap_cmd_valid && !search_busy));
  a_busy_end :
  assert property ($past(rst_n) && $fell(snap_busy) |-> snap_done);
  a_done_idle :
  assert property (snap_done |-> !snap_busy);
  a_done_pulse :
  assert property (snap_done |=> !snap_done);

  // Refusals answer a command met by a search or a capture
  a_refused_cause :
  assert property (snap_refused |-> $past(snap_cmd_valid && (search_busy || snap_busy)));
  a_refused_answer :
  assert property (snap_cmd_valid && (search_busy || snap_busy) |=> snap_refused);

  // The read port is not used during a capture
  a_no_read_in_capture :
  assert property (snap_rd_en |-> !snap_busy);
  a_write_in_capture :
  assert property (snap_write |-> snap_busy);

endmodule
