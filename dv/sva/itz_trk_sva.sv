// Tracking unit checker

module itz_trk_sva #(
    parameter int NUM_CH = `ITZ_NUM_CH,
    parameter int BLK_W = 39,
    parameter int LANES = `ITZ_NUM_LANES
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    cmd_valid,
    input logic                    cmd_ready,
    input logic [1:0]              cmd_kind,
    input logic [`ITZ_CH_W-1:0]    cmd_ch,
    input logic                    dump_valid,
    input logic                    dump_ready,
    input logic [454:0]            fifo_out,
    input logic                    dump_push,
    input logic                    fifo_in_ready,
    input logic                    disp_valid,
    input logic [`ITZ_LANE_W-1:0]  disp_lane,
    input logic [`ITZ_CH_W-1:0]    disp_ch,
    input logic [LANES-1:0]        lane_busy,
    input logic                    wb_valid,
    input logic [NUM_CH-1:0]       chan_active,
    input logic [NUM_CH-1:0]       state_in_lane,
    input logic [NUM_CH-1:0]       state_stop_req,
    input logic [NUM_CH-1:0]       state_interlock,
    input logic [NUM_CH*BLK_W-1:0] state_block,
    input logic [BLK_W-1:0]        state_ready_block,
    input logic                    state_overrun_valid,
    input logic [BLK_W-1:0]        state_overrun_block,
    input logic                    stop_valid,
    input logic [`ITZ_CH_W-1:0]    stop_ch,
    input logic                    latch_valid,
    input logic                    ring_rd_en,
    input logic                    epoch_post_valid
);

  // Dump handshake holds its payload
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_valid && !dump_ready |=> dump_valid && $stable(fifo_out))
  else $error("dump payload changed while waiting");

  // Dump FIFO is never pushed when full
  assert property (@(posedge clk) disable iff (!rst_n) dump_push |-> fifo_in_ready)
  else $error("dump FIFO overflow");

  // Dispatch only to a free lane and only an idle running channel
  assert property (@(posedge clk) disable iff (!rst_n) disp_valid |-> !lane_busy[disp_lane])
  else $error("dispatch to a busy lane");

  assert property (@(posedge clk) disable iff (!rst_n)
      disp_valid |-> state_in_lane[disp_ch] && chan_active[disp_ch])
  else $error("dispatch of a channel not marked in a lane");

  // A stopped channel is not in a lane
  assert property (@(posedge clk) disable iff (!rst_n)
      stop_valid |-> !chan_active[stop_ch] && !state_in_lane[stop_ch])
  else $error("stop of a channel still running");

  // Commands hold until accepted
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(cmd_kind) && $stable(cmd_ch))
  else $error("command changed while waiting");

  // Epoch posts keep the spacing that the dispatch bound relies on
  localparam int POST_SPACING = 6;
  int post_quiet;
  always @(posedge clk) begin
    if (!rst_n) post_quiet <= POST_SPACING;
    else if (epoch_post_valid) post_quiet <= 1;
    else if (post_quiet < POST_SPACING) post_quiet <= post_quiet + 1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) epoch_post_valid |-> post_quiet == POST_SPACING)
  else $error("epoch posts closer than %0d cycles", POST_SPACING);

  // Dispatch bound: an eligible channel is dispatched within WAIT_BOUND cycles with a free
  // lane (derivation in dv/formal/trk/trk_sched_formal.sv)
  localparam int WAIT_BOUND = 12 * NUM_CH - 2;
  logic [NUM_CH-1:0] eligible;
  wire free_lane = (lane_busy != {LANES{1'b1}});
  int wait_count[NUM_CH];
  genvar c;
  generate
    for (c = 0; c < NUM_CH; c++) begin : g_bound
      wire [BLK_W-1:0] block = state_block[BLK_W*c+:BLK_W];
      assign eligible[c] = chan_active[c] && !state_in_lane[c] && !state_stop_req[c] &&
          (block < state_ready_block) && !(state_overrun_valid && block <= state_overrun_block) &&
          !state_interlock[c];

      always @(posedge clk) begin
        if (!rst_n || !eligible[c]) begin
          wait_count[c] <= 0;
        end else if (free_lane) begin
          wait_count[c] <= wait_count[c] + 1;
        end
      end

      assert property (@(posedge clk) disable iff (!rst_n) wait_count[c] <= WAIT_BOUND)
      else $error("channel %0d eligible with a free lane for more than %0d cycles", c, WAIT_BOUND);
    end
  endgenerate

  // Coverage of the interesting scheduler cases
  cover property (@(posedge clk) disable iff (!rst_n) |state_interlock && disp_valid);
  cover property (@(posedge clk) disable iff (!rst_n) dump_valid && !dump_ready && !fifo_in_ready);
  cover property (@(posedge clk) disable iff (!rst_n) latch_valid && stop_valid);
  cover property (@(posedge clk) disable iff (!rst_n) wb_valid && ring_rd_en);

endmodule

bind itz_trk itz_trk_sva u_trk_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmd_valid          (cmd_valid),
    .cmd_ready          (cmd_ready),
    .cmd_kind           (cmd_kind),
    .cmd_ch             (cmd_ch),
    .dump_valid         (dump_valid),
    .dump_ready         (dump_ready),
    .fifo_out           (fifo_out),
    .dump_push          (dump_push),
    .fifo_in_ready      (fifo_in_ready),
    .disp_valid         (disp_valid),
    .disp_lane          (disp_lane),
    .disp_ch            (disp_ch),
    .lane_busy          (lane_busy),
    .wb_valid           (wb_valid),
    .chan_active        (chan_active),
    .state_in_lane      (state_in_lane),
    .state_stop_req     (state_stop_req),
    .state_interlock    (state_interlock),
    .state_block        (state_block),
    .state_ready_block  (state_ready_block),
    .state_overrun_valid(state_overrun_valid),
    .state_overrun_block(state_overrun_block),
    .stop_valid         (stop_valid),
    .stop_ch            (stop_ch),
    .latch_valid        (latch_valid),
    .ring_rd_en         (ring_rd_en),
    .epoch_post_valid   (epoch_post_valid)
);

// Lane checker: window reach and one boundary per dispatch
module itz_trk_lane_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] state_reg,
    input logic       advance,
    input logic [6:0] window_offset,
    input logic       end_of_integration
);

  localparam logic [3:0] ST_LOAD = 4'd1;

  // The very late tap must stay inside the 128-chip window
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> window_offset <= 7'd125)
  else $error("code window exceeded, code rate above the lane limit");

  int boundaries;
  always @(posedge clk) begin
    if (!rst_n || state_reg == ST_LOAD) boundaries <= 0;
    else if (end_of_integration) boundaries <= boundaries + 1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) boundaries <= 1)
  else $error("two dump boundaries in one dispatch, code period too short");

endmodule

bind itz_trk_lane itz_trk_lane_sva u_lane_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .state_reg         (state_reg),
    .advance           (advance),
    .window_offset     (window_offset),
    .end_of_integration(end_of_integration)
);
