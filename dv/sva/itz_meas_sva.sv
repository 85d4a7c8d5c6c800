// itz_meas invariants

module itz_meas_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         cfg_enable,
    input logic         epoch_tick,
    input logic [ 31:0] epoch_count,
    input logic         epoch_post_valid,
    input logic [ 47:0] epoch_post_sample,
    input logic         latch_rd_en,
    input logic         rec_valid,
    input logic         rec_ready,
    input logic [255:0] rec_data,
    input logic [  7:0] status,
    input logic         epoch_done,
    input logic         mark_done,
    input logic         tick_dropped
);

  localparam logic [7:0] REC_EPOCH = 8'h01;

  // Record port holds until taken
  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !rec_ready |=> rec_valid && $stable(rec_data))
  else $error("meas: record changed before rec_ready");

  a_rec_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid |-> rec_data[7:0] inside {8'h01, 8'h02, 8'h03})
  else $error("meas: unknown record type %h", rec_data[7:0]);

  // One post per accepted tick, none while an epoch is open
  a_post_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      epoch_post_valid |-> $past(epoch_tick && cfg_enable && !status[0]))
  else $error("meas: post without an accepted tick");

  a_tick_post :
  assert property (@(posedge clk) disable iff (!rst_n)
      epoch_tick && cfg_enable && !status[0] |=> epoch_post_valid)
  else $error("meas: accepted tick not posted");

  a_post_open :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_post_valid |-> !$past(status[0]))
  else $error("meas: post inside an open epoch");

  // S_e holds while the epoch stays open
  a_se_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(status[0]) && status[0] |-> $stable(epoch_post_sample))
  else $error("meas: S_e changed inside an open epoch");

  // The epoch count steps exactly with epoch_done
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> epoch_count == $past(epoch_count) + 32'(epoch_done))
  else $error("meas: epoch_count moved without epoch_done");

  a_drop_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      tick_dropped |-> $past(epoch_tick && cfg_enable && status[0]))
  else $error("meas: tick_dropped without a tick in an open epoch");

  // A tick dropped in the cycle in which an epoch record is loaded goes into bit 8 of that record, and
  // the same load clears status[1]
  a_drop_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      tick_dropped |-> status[1] || (rec_valid && $past(!rec_valid || rec_ready) &&
      (rec_data[7:0] == REC_EPOCH) && rec_data[8]))
  else $error("meas: dropped tick neither flagged in status nor carried by the epoch record loaded with it");

  // Completion pulses follow a record handshake
  a_epoch_done :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_done |-> $past(rec_valid && rec_ready))
  else $error("meas: epoch_done without a record");

  a_mark_done :
  assert property (@(posedge clk) disable iff (!rst_n) mark_done |-> $past(rec_valid && rec_ready))
  else $error("meas: mark_done without a record");

  a_read_open :
  assert property (@(posedge clk) disable iff (!rst_n) latch_rd_en |-> status[0])
  else $error("meas: latch read outside an epoch");

endmodule
