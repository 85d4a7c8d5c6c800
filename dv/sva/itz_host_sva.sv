// itz_host invariants

module itz_host_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         commit_valid,
    input logic         commit_ready,
    input logic [  5:0] commit_ch,
    input logic [  1:0] commit_kind,
    input logic [ 11:0] commit_mask,
    input logic         claim_req,
    input logic         claim_grant,
    input logic [  5:0] claim_ch,
    input logic         return_valid,
    input logic         return_ok,
    input logic         revoke_valid,
    input logic [  5:0] revoke_ch,
    input logic [ 95:0] owner,
    input logic [ 17:0] irq_raw,
    input logic [ 17:0] irq_enable,
    input logic         irq,
    input logic [  2:0] outstanding,
    input logic [  2:0] meas_count,
    input logic [  2:0] nav_count,
    input logic [  2:0] acq_count,
    input logic         meas_full,
    input logic         meas_rec_ready
);

  // Commit port holds its payload until taken
  a_commit_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && !commit_ready |=> commit_valid && $stable(commit_ch) &&
      $stable(commit_kind) && $stable(commit_mask))
  else $error("host: commit changed before commit_ready");

  // Grant exactly two cycles after each claim
  a_grant_timing :
  assert property (@(posedge clk) disable iff (!rst_n) claim_req |-> ##2 claim_grant)
  else $error("host: claim not granted two cycles later");

  a_grant_cause :
  assert property (@(posedge clk) disable iff (!rst_n) claim_grant |-> $past(claim_req, 2))
  else $error("host: grant without a claim");

  // A granted channel is owned by fine acquisition
  a_grant_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      claim_grant && claim_ch != 6'd63 |-> owner[claim_ch*2+:2] == 2'd1)
  else $error("host: granted channel %0d not in the fine state", claim_ch);

  a_return_cause :
  assert property (@(posedge clk) disable iff (!rst_n) return_ok |-> $past(return_valid))
  else $error("host: return_ok without a return");

  a_revoke_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      revoke_valid |-> owner[revoke_ch*2+:2] != 2'd1)
  else $error("host: revoked channel still in the fine state");

  // Level interrupt follows enabled status
  // A past value taken at a reset edge is the state before reset, so the check starts a cycle after reset.
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> irq == $past(|(irq_raw & irq_enable)))
  else $error("host: irq does not follow IRQ_STATUS");

  // DMA occupancy limits
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 3'd4)
  else $error("host: more than four records outstanding");

  a_buffers :
  assert property (@(posedge clk) disable iff (!rst_n)
      meas_count <= 3'd4 && nav_count <= 3'd4 && acq_count <= 3'd4)
  else $error("host: replay buffer overfilled");

  // A full measurement ring drops instead of stalling
  a_meas_drop :
  assert property (@(posedge clk) disable iff (!rst_n) meas_full |-> meas_rec_ready)
  else $error("host: full measurement ring stalls its source");

endmodule
