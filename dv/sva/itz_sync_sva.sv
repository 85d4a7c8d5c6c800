// Symbol sync assertions

module itz_sync_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         prompt_valid,
    input logic         rec_valid,
    input logic         rec_ready,
    input logic [255:0] rec_data,
    input logic         code_rd_req,
    input logic         code_rd_ack,
    input logic [  5:0] code_rd_slot,
    input logic         dropped,
    input logic [ 47:0] mask_pend_reg,
    input logic [ 47:0] mask_valid_reg
);

  // Prompts are never lost in the event queue
  assert property (@(posedge clk) disable iff (!rst_n) prompt_valid |-> u_events.in_ready);

  // Records hold until taken
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid && !rec_ready |=> rec_valid && $stable(rec_data));

  // Records carry one to eight symbols of the navigation type
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> rec_data[7:0] == 8'h04 &&
                   rec_data[19:16] >= 4'd1 && rec_data[19:16] <= 4'd8);

  // Code requests hold their slot until acknowledged
  assert property (@(posedge clk) disable iff (!rst_n) code_rd_req && !code_rd_ack |=> code_rd_req &&
                   $stable(code_rd_slot));

  // A channel waiting for its secondary code has no valid entry
  assert property (@(posedge clk) disable iff (!rst_n) (mask_pend_reg & mask_valid_reg) == '0);

  logic unused_dropped;
  assign unused_dropped = dropped;

endmodule

bind itz_sync itz_sync_sva u_sync_sva (.*);

// Navigation FIFO assertions

module itz_sync_fifo_sva (
    input logic         clk,
    input logic         rst_n,
    input logic [143:0] groups_reg,
    input logic [143:0] part_reg
);

  // Keep group counts within the FIFO
  genvar g;
  for (g = 0; g < 48; g++) begin : g_groups
    assert property (@(posedge clk) disable iff (!rst_n) groups_reg[3*g+:3] <= 3'd4);
    assert property (@(posedge clk) disable iff (!rst_n) groups_reg[3*g+:3] == 3'd4 |-> part_reg[3*g+:3] == 3'd0);
  end

endmodule

bind itz_sync_fifo itz_sync_fifo_sva u_sync_fifo_sva (.*);
