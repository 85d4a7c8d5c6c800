// Scheduler dispatch bound, small configuration

module trk_sched_formal (
    input logic       clk,
    input logic       tick,
    input logic       cmd_valid,
    input logic [1:0] cmd_kind,
    input logic [1:0] cmd_ch,
    input logic [1:0] cmd_gen,
    input logic       cmd_null,
    input logic [11:0] cmd_start,
    input logic [1:0] finish,
    input logic [3:0] wb_next_offset,
    input logic       wb_near,
    input logic       wb_mode_changed,
    input logic [3:0] mailbox_clear,
    input logic       dump_push,
    input logic [1:0] dump_push_ch,
    input logic       latch_done,
    input logic [1:0] latch_done_ch,
    input logic       epoch_post_valid,
    input logic [11:0] epoch_post_sample,
    input logic [1:0] watch_ch
);

  localparam int NUM_CH = 4;
  localparam int LANES = 2;
  localparam int BLK_W = 9;

  // Reset for the first cycle
  logic started = 1'b0;
  logic rst_n;
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // Sample counter, never wrapping
  logic [11:0] smp_count = 12'd0;
  always_ff @(posedge clk) begin
    if (!rst_n) smp_count <= 12'd0;
    else if (tick && smp_count != 12'hFFF) smp_count <= smp_count + 12'd1;
  end

  // Lane model: busy from dispatch until its write-back is taken
  logic [LANES-1:0] lane_busy;
  logic [LANES-1:0] lane_done;
  logic [1:0] lane_ch[LANES];
  logic disp_valid;
  logic disp_lane;
  logic [1:0] disp_ch;
  logic wb_valid;
  logic wb_lane;
  assign wb_valid = |lane_done;
  assign wb_lane = lane_done[0] ? 1'b0 : 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_busy <= '0;
      lane_done <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (disp_valid && disp_lane == l) begin
          lane_busy[l] <= 1'b1;
          lane_ch[l] <= disp_ch;
          lane_done[l] <= 1'b0;
        end else if (wb_valid && wb_lane == l) begin
          lane_busy[l] <= 1'b0;
          lane_done[l] <= 1'b0;
        end else if (lane_busy[l] && finish[l]) begin
          lane_done[l] <= 1'b1;
        end
      end
    end
  end

  logic cmd_ready;
  logic [3:0] chan_active;
  logic [3:0] state_in_lane;
  logic [3:0] state_stop_req;
  logic [3:0] state_interlock;
  logic [NUM_CH*BLK_W-1:0] state_block;
  logic [BLK_W-1:0] state_ready_block;
  logic state_overrun_valid;
  logic [BLK_W-1:0] state_overrun_block;

  itz_trk_sched #(
      .NUM_CH     (NUM_CH),
      .CH_W       (2),
      .NUM_LANES  (LANES),
      .LANE_W     (1),
      .SIDX_W     (12),
      .BLK_LOG2   (3),
      .RING_BLOCKS(8),
      .MARGIN     (2),
      .GEN_W      (2),
      .OUT_W      (2)
  ) u_sched (
      .clk                (clk),
      .rst_n              (rst_n),
      .smp_count          (smp_count),
      .cmd_valid          (cmd_valid),
      .cmd_ready          (cmd_ready),
      .cmd_kind           (cmd_kind),
      .cmd_ch             (cmd_ch),
      .cmd_gen            (cmd_gen),
      .cmd_null           (cmd_null),
      .cmd_slot           (6'd0),
      .cmd_start          (cmd_start),
      .start_write        (),
      .mailbox_write      (),
      .lane_busy          (lane_busy),
      .disp_valid         (disp_valid),
      .disp_lane          (disp_lane),
      .disp_ch            (disp_ch),
      .disp_gen           (),
      .disp_block         (),
      .disp_offset        (),
      .disp_mailbox       (),
      .disp_epoch_arm     (),
      .disp_epoch_offset  (),
      .wb_valid           (wb_valid),
      .wb_ch              (lane_ch[wb_lane]),
      .wb_next_offset     (wb_next_offset),
      .wb_near            (wb_near),
      .wb_mode_changed    (wb_mode_changed),
      .wb_slot            (6'd0),
      .wb_pending         (wb_valid),
      .mailbox_clear      (mailbox_clear),
      .dump_push          (dump_push),
      .dump_push_ch       (dump_push_ch),
      .latch_done         (latch_done),
      .latch_done_ch      (latch_done_ch),
      .epoch_post_valid   (epoch_post_valid),
      .epoch_post_sample  (epoch_post_sample),
      .epoch_mask_valid   (),
      .epoch_mask         (),
      .stop_valid         (),
      .stop_ch            (),
      .stop_reason        (),
      .latch_fail         (),
      .chan_active        (chan_active),
      .slot_busy          (),
      .state_in_lane      (state_in_lane),
      .state_stop_req     (state_stop_req),
      .state_interlock    (state_interlock),
      .state_block        (state_block),
      .state_ready_block  (state_ready_block),
      .state_overrun_valid(state_overrun_valid),
      .state_overrun_block(state_overrun_block)
  );

  // Count the cycles since the last epoch post
  localparam int POST_SPACING = 6;
  logic [2:0] post_quiet = 3'(POST_SPACING);
  always_ff @(posedge clk) begin
    if (epoch_post_valid) post_quiet <= 3'd1;
    else if (post_quiet != 3'(POST_SPACING)) post_quiet <= post_quiet + 3'd1;
  end

  // Constrain the environment to the interface rules
  always_comb begin
    // Kind 0 is not a command
    if (cmd_valid) assume (cmd_kind != 2'd0);

    // Only a lane pushes dumps, so the channel is in a lane
    if (dump_push) assume (state_in_lane[dump_push_ch]);

    // S_e is never below smp_count in the cycle of the post
    if (epoch_post_valid) assume (epoch_post_sample >= smp_count);

    // Posts are one-cycle pulses at least POST_SPACING cycles apart. itz_meas posts one cycle
    // after an accepted tick and drops ticks until the epoch record is taken, which is at the
    // earliest two cycles after epoch_mask_valid, itself two cycles after the post.
    if (epoch_post_valid) assume (post_quiet == 3'(POST_SPACING));
  end

  // Watch one channel, chosen freely in the reset cycle
  logic [1:0] watch;
  always_ff @(posedge clk) begin
    if (!started) watch <= watch_ch;
  end

  wire [BLK_W-1:0] block = state_block[BLK_W*watch+:BLK_W];
  wire eligible = chan_active[watch] && !state_in_lane[watch] && !state_stop_req[watch] &&
      (block < state_ready_block) && !(state_overrun_valid && block <= state_overrun_block) &&
      !state_interlock[watch];
  wire free_lane = (lane_busy != '1);
  wire counted = eligible && free_lane;

  // Dispatch bound in cycles, with C = NUM_CH
  //
  // The wait counts the cycles in which the watched channel is eligible and a lane is free. A
  // lane becomes busy only by a dispatch, so while the pointer stays on one position its
  // counted cycles form one run, plus at most one cycle just after the previous dispatch. A
  // decision that holds costs a recheck of two cycles. On another channel at most three holds
  // come from that channel (a write-back or a start, then a stop, then a start), and posts hold
  // at most one decision in three, so the pointer moves by the sixth decision, after at most
  // 11 counted cycles (STAY_OTHER). On the watched channel only posts hold, so it is
  // dispatched by the second decision (STAY_WATCH). The pointer passes every other channel once
  // and the watched channel at most twice, because the check can miss it in the cycle it
  // becomes ready. With one counted cycle per move:
  //
  //   WAIT_BOUND = 12 (C - 1) + 2 (STAY_WATCH + 1) = 12 C - 2
  localparam int STAY_OTHER = 11;
  localparam int STAY_WATCH = 4;
  localparam int WAIT_BOUND = 12 * NUM_CH - 2;

  wire [1:0] ptr = u_sched.disp_ptr_reg;
  wire at_watch = (ptr == watch);
  wire moved = u_sched.disp_fire || u_sched.disp_advance;
  wire [1:0] ahead = watch - ptr;
  wire [1:0] past = ptr - watch - 2'd1;

  logic [7:0] wait_count = 8'd0;
  logic [3:0] stay_count = 4'd0;
  logic [2:0] other_moves = 3'd0;
  logic [1:0] watch_moves = 2'd0;
  always_ff @(posedge clk) begin
    if (!rst_n || !eligible) begin
      wait_count  <= 8'd0;
      stay_count  <= 4'd0;
      other_moves <= 3'd0;
      watch_moves <= 2'd0;
    end else begin
      if (counted && wait_count != 8'hFF) wait_count <= wait_count + 8'd1;
      if (moved) stay_count <= 4'd0;
      else if (counted && stay_count != 4'hF) stay_count <= stay_count + 4'd1;
      if (moved && !at_watch && other_moves != 3'd7) other_moves <= other_moves + 3'd1;
      if (moved && at_watch && watch_moves != 2'd3) watch_moves <= watch_moves + 2'd1;
    end
  end

  // Stay at one position and pointer walk, proved by the lemma task
  wire stay_ok = !eligible || stay_count <= (at_watch ? 4'(STAY_WATCH) : 4'(STAY_OTHER));
  wire walk_ok = !eligible || (watch_moves == 2'd0 ? 4'(ahead) + 4'(other_moves) <= 4'(NUM_CH - 1) :
      watch_moves == 2'd1 && other_moves == 3'(past));

`ifdef WAIT_ONLY
  // Check the wait alone to the depth of the task
  always_ff @(posedge clk) begin
    if (rst_n) assert (wait_count <= 8'(WAIT_BOUND));
  end
`elsif BOUND
  // Take the lemmas as proved
  always_ff @(posedge clk) begin
    if (rst_n) assume (stay_ok);
    if (rst_n) assume (walk_ok);
  end

  // Add up the stays of the positions left behind
  always_ff @(posedge clk) begin
    if (rst_n) assert (wait_count <= 8'd12 * 8'(other_moves) + 8'd5 * 8'(watch_moves) + 8'(stay_count));
    if (rst_n) assert (wait_count <= 8'(WAIT_BOUND));
  end
`else
  always_ff @(posedge clk) begin
    if (rst_n) assert (stay_ok);
    if (rst_n) assert (walk_ok);
  end
`endif

endmodule
