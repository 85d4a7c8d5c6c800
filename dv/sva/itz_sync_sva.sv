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
    input logic [ 47:0] mask_valid_reg,
    input logic [ 31:0] cfg_sync,
    input logic [  2:0] state_reg,
    input logic         sec_mode,
    input logic [  6:0] sec_len_reg,
    input logic [ 99:0] sec_mask_reg,
    input logic [ 99:0] st_sec_hist,
    input logic [  6:0] st_sec_seen,
    input logic         st_sec_locked,
    input logic [  6:0] st_sec_round,
    input logic [  1:0] st_sec_hits
);

  // Sequencer states of itz_sync
  localparam logic [2:0] S_SYMBOL = 3'd3;
  localparam logic [2:0] S_DECIDE = 3'd4;
  localparam logic [2:0] S_WRITE = 3'd5;
  localparam logic [2:0] S_WIPE = 3'd7;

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

  // Take the search state as loaded, and the test of the prompt from its own history and the mask
  logic       locked_before;
  logic [6:0] round_before;
  logic [1:0] hits_before;
  logic       mode_held;
  logic       test_now;
  logic       hit_now;
  logic [6:0] mismatches;
  logic [6:0] limit;

  always_comb begin
    limit = cfg_sync[25:19];
    mismatches = '0;
    for (int b = 0; b < 100; b++) begin
      if (b < int'(sec_len_reg)) begin
        mismatches += 7'(st_sec_hist[b] ^ sec_mask_reg[b]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_reg == S_WIPE) begin
      locked_before <= st_sec_locked;
      round_before  <= st_sec_round;
      hits_before   <= st_sec_hits;
    end
    if (state_reg == S_SYMBOL) begin
      mode_held <= sec_mode;
    end
    if (state_reg == S_DECIDE) begin
      mode_held <= mode_held && sec_mode;
      test_now  <= !st_sec_locked && (st_sec_seen == sec_len_reg);
      hit_now   <= (mismatches <= limit) || ({1'b0, mismatches} + {1'b0, limit} >= {1'b0, sec_len_reg});
    end
  end

  wire search_done = (state_reg == S_WRITE) && mode_held && sec_mode;
  wire round_full = test_now && (round_before == sec_len_reg - 7'd1);
  wire one_hit = (hits_before == 2'd0 && hit_now) || (hits_before == 2'd1 && !hit_now);
  wire [1:0] hits_counted = (hit_now && hits_before != 2'd2) ? hits_before + 2'd1 : hits_before;

  // The round count stays below S and the hit count saturates at 2
  assert property (@(posedge clk) disable iff (!rst_n) search_done |-> st_sec_round < sec_len_reg &&
                   st_sec_hits != 2'd3);

  // A locked channel has no open round
  assert property (@(posedge clk) disable iff (!rst_n) search_done && st_sec_locked |->
                   st_sec_round == 7'd0 && st_sec_hits == 2'd0);

  // Every test counts one in the round and its hit, and the S-th test ends the round
  assert property (@(posedge clk) disable iff (!rst_n) search_done && test_now |->
                   st_sec_round == (round_full ? 7'd0 : round_before + 7'd1) &&
                   st_sec_hits == (round_full ? 2'd0 : hits_counted));

  // Lock comes exactly on the S-th test of a round with one hit
  assert property (@(posedge clk) disable iff (!rst_n) search_done && !locked_before |->
                   st_sec_locked == (round_full && one_hit));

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
