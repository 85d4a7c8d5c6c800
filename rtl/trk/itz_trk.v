// Tracking channels and correlator lanes

`include "itz_defs.vh"
`include "trk/itz_trk_defs.vh"

module itz_trk #(
    parameter integer HIGH_DYNAMIC = 1
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire [               `ITZ_SIDX_W-1:0] smp_count,
    output wire                                  ring_rd_en,
    output wire [                           8:0] ring_rd_addr,
    input  wire [                          63:0] ring_rd_data,
    output wire [                           7:0] code_rd_req,
    output wire [                       8*6-1:0] code_rd_slot,
    output wire [                      8*12-1:0] code_rd_chip,
    input  wire [                           7:0] code_rd_ack,
    input  wire [                         127:0] code_rd_window,
    input  wire [                          12:0] code_rd_len,
    input  wire                                  code_rd_boc,
    input  wire [                           6:0] code_rd_sec_len,
    output wire [                          63:0] slot_busy,
    input  wire                                  cmd_valid,
    output wire                                  cmd_ready,
    input  wire [                           1:0] cmd_kind,
    input  wire [                 `ITZ_CH_W-1:0] cmd_ch,
    input  wire [                `ITZ_GEN_W-1:0] cmd_gen,
    input  wire                                  cmd_null,
    input  wire [                `ITZ_FLD_W-1:0] cmd_mask,
    input  wire [                           1:0] cmd_mode,
    input  wire [                           5:0] cmd_slot,
    input  wire [                           4:0] cmd_int_len,
    input  wire [                          15:0] cmd_spacing,
    input  wire [                          63:0] cmd_carr_freq,
    input  wire [                          31:0] cmd_carr_rate,
    input  wire [                          31:0] cmd_carr_jerk,
    input  wire [                          31:0] cmd_carr_phase,
    input  wire [                          11:0] cmd_code_chip,
    input  wire [                          31:0] cmd_code_frac,
    input  wire [                          63:0] cmd_code_freq,
    input  wire [                          31:0] cmd_code_rate,
    input  wire [                          31:0] cmd_code_jerk,
    input  wire [                           6:0] cmd_sec_index,
    input  wire [               `ITZ_SIDX_W-1:0] cmd_start,
    output wire                                  dump_valid,
    input  wire                                  dump_ready,
    output wire [                 `ITZ_CH_W-1:0] dump_ch,
    output wire [                `ITZ_GEN_W-1:0] dump_gen,
    output wire [                           1:0] dump_mode,
    output wire [               `ITZ_SIDX_W-1:0] dump_sample,
    output wire [`ITZ_NUM_TAPS*2*`ITZ_ACC_W-1:0] dump_acc,
    output wire [                          63:0] dump_code_frac,
    output wire                                  dump_boc,
    output wire                                  dump_epoch_next,
    output wire                                  stop_valid,
    output wire [                 `ITZ_CH_W-1:0] stop_ch,
    output wire [                           1:0] stop_reason,
    output wire [               `ITZ_NUM_CH-1:0] chan_active,
    output wire [                          31:0] lane_busy_count,
    input  wire                                  epoch_post_valid,
    input  wire [               `ITZ_SIDX_W-1:0] epoch_post_sample,
    output wire                                  epoch_mask_valid,
    output wire [               `ITZ_NUM_CH-1:0] epoch_mask,
    output wire                                  latch_valid,
    output wire [                 `ITZ_CH_W-1:0] latch_ch,
    output wire                                  latch_ok,
    input  wire                                  latch_rd_en,
    input  wire [                 `ITZ_CH_W-1:0] latch_rd_ch,
    output wire [                         191:0] latch_rd_data
);

  localparam integer LANES = `ITZ_NUM_LANES;
  localparam integer LANE_W = `ITZ_LANE_W;
  localparam integer NUM_CH = `ITZ_NUM_CH;
  localparam integer CH_W = `ITZ_CH_W;
  localparam integer BLK_W = `ITZ_SIDX_W - `ITZ_BLOCK_LOG2;
  localparam integer CTX_W = `ITZ_TRK_CTX_W;
  localparam integer MB_W = `ITZ_TRK_MB_W;
  localparam integer DUMP_W = `ITZ_TRK_DUMP_W;
  localparam integer LATCH_W = `ITZ_TRK_LATCH_W;
  localparam integer ACC_BITS = `ITZ_NUM_TAPS * 2 * `ITZ_ACC_W;
  localparam [0:0] JERK_ON = (HIGH_DYNAMIC != 0);

  // Scheduler
  wire start_write;
  wire mailbox_write;
  wire [LANES-1:0] lane_busy;
  wire disp_valid;
  wire [LANE_W-1:0] disp_lane;
  wire [CH_W-1:0] disp_ch;
  wire [`ITZ_GEN_W-1:0] disp_gen;
  wire [BLK_W-1:0] disp_block;
  wire [8:0] disp_offset;
  wire disp_mailbox;
  wire disp_epoch_arm;
  wire [8:0] disp_epoch_offset;
  wire wb_valid;
  wire [LANE_W-1:0] wb_lane;
  wire [LANES-1:0] wb_grant;
  wire [LANES-1:0] wb_req;
  wire [NUM_CH-1:0] mailbox_clear;
  wire dump_push;
  wire [CH_W-1:0] dump_push_ch;
  wire latch_done;
  wire [CH_W-1:0] latch_done_ch;
  wire latch_fail;

  // Observation only, used by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_CH-1:0] state_in_lane;
  wire [NUM_CH-1:0] state_stop_req;
  wire [NUM_CH-1:0] state_interlock;
  wire [NUM_CH*BLK_W-1:0] state_block;
  wire [BLK_W-1:0] state_ready_block;
  wire state_overrun_valid;
  wire [BLK_W-1:0] state_overrun_block;
  /* verilator lint_on UNUSEDSIGNAL */

  // Lane signals
  wire [LANES-1:0] lane_ring_req;
  wire [9*LANES-1:0] lane_ring_addr;
  wire [LANES-1:0] lane_dump_req;
  wire [DUMP_W*LANES-1:0] lane_dump_data;
  wire [LANES-1:0] lane_latch_req;
  wire [CH_W*LANES-1:0] lane_latch_ch;
  wire [LATCH_W*LANES-1:0] lane_latch_data;
  wire [LANES-1:0] lane_mb_clear;
  wire [CH_W*LANES-1:0] lane_ch;
  wire [CTX_W*LANES-1:0] lane_wb_ctx;
  wire [10*LANES-1:0] lane_wb_next_offset;
  wire [LANES-1:0] lane_wb_near;
  wire [LANES-1:0] lane_wb_mode_changed;
  wire [6*LANES-1:0] lane_wb_slot;
  wire [LANES-1:0] dump_grant;
  wire [LANES-1:0] latch_grant;

  // Per-lane views for the arbiters
  wire [CH_W-1:0] lane_ch_of[0:LANES-1];
  wire [9:0] lane_next_offset_of[0:LANES-1];
  wire [5:0] lane_slot_of[0:LANES-1];
  wire [CTX_W-1:0] lane_ctx_of[0:LANES-1];
  wire [8:0] lane_ring_addr_of[0:LANES-1];
  wire [DUMP_W-1:0] lane_dump_of[0:LANES-1];
  wire [CH_W-1:0] lane_latch_ch_of[0:LANES-1];
  wire [LATCH_W-1:0] lane_latch_data_of[0:LANES-1];

  itz_trk_sched #(
      .NUM_CH     (NUM_CH),
      .CH_W       (CH_W),
      .NUM_LANES  (LANES),
      .LANE_W     (LANE_W),
      .SIDX_W     (`ITZ_SIDX_W),
      .BLK_LOG2   (`ITZ_BLOCK_LOG2),
      .RING_BLOCKS(`ITZ_TRK_RING_BLOCKS),
      .MARGIN     (`ITZ_TRK_MARGIN),
      .GEN_W      (`ITZ_GEN_W),
      .OUT_W      (`ITZ_TRK_OUT_W)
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
      .cmd_slot           (cmd_slot),
      .cmd_start          (cmd_start),
      .start_write        (start_write),
      .mailbox_write      (mailbox_write),
      .lane_busy          (lane_busy),
      .disp_valid         (disp_valid),
      .disp_lane          (disp_lane),
      .disp_ch            (disp_ch),
      .disp_gen           (disp_gen),
      .disp_block         (disp_block),
      .disp_offset        (disp_offset),
      .disp_mailbox       (disp_mailbox),
      .disp_epoch_arm     (disp_epoch_arm),
      .disp_epoch_offset  (disp_epoch_offset),
      .wb_valid           (wb_valid),
      .wb_ch              (lane_ch_of[wb_lane]),
      .wb_next_offset     (lane_next_offset_of[wb_lane]),
      .wb_near            (lane_wb_near[wb_lane]),
      .wb_mode_changed    (lane_wb_mode_changed[wb_lane]),
      .wb_slot            (lane_slot_of[wb_lane]),
      .wb_pending         (|wb_req),
      .mailbox_clear      (mailbox_clear),
      .dump_push          (dump_push),
      .dump_push_ch       (dump_push_ch),
      .latch_done         (latch_done),
      .latch_done_ch      (latch_done_ch),
      .epoch_post_valid   (epoch_post_valid),
      .epoch_post_sample  (epoch_post_sample),
      .epoch_mask_valid   (epoch_mask_valid),
      .epoch_mask         (epoch_mask),
      .stop_valid         (stop_valid),
      .stop_ch            (stop_ch),
      .stop_reason        (stop_reason),
      .latch_fail         (latch_fail),
      .chan_active        (chan_active),
      .slot_busy          (slot_busy),
      .state_in_lane      (state_in_lane),
      .state_stop_req     (state_stop_req),
      .state_interlock    (state_interlock),
      .state_block        (state_block),
      .state_ready_block  (state_ready_block),
      .state_overrun_valid(state_overrun_valid),
      .state_overrun_block(state_overrun_block)
  );

  // Build the start context
  wire [CTX_W-1:0] start_ctx = {
    1'b0,
    13'd0,
    cmd_mode,
    cmd_slot,
    cmd_spacing,
    cmd_int_len,
    5'd0,
    cmd_sec_index,
    cmd_code_chip,
    JERK_ON ? cmd_code_jerk : 32'd0,
    cmd_code_rate,
    32'd0,
    cmd_code_freq,
    cmd_code_frac,
    32'd0,
    JERK_ON ? cmd_carr_jerk : 32'd0,
    cmd_carr_rate,
    32'd0,
    cmd_carr_freq,
    32'd0,
    cmd_carr_phase,
    32'd0,
    {ACC_BITS{1'b0}}
  };

  // Pack the mailbox word
  wire [MB_W-1:0] mailbox_word = {
    cmd_sec_index,
    cmd_code_jerk,
    cmd_code_rate,
    cmd_code_freq,
    cmd_code_frac,
    cmd_code_chip,
    cmd_carr_phase,
    cmd_carr_jerk,
    cmd_carr_rate,
    cmd_carr_freq,
    cmd_spacing,
    cmd_int_len,
    cmd_slot,
    cmd_mode,
    cmd_mask
  };

  // Context and mailbox RAMs
  wire [CTX_W-1:0] ctx_rd_data;
  wire [MB_W-1:0] mb_rd_data;

  itz_ram_1r1w #(
      .WIDTH (CTX_W),
      .DEPTH (NUM_CH),
      .ADDR_W(CH_W)
  ) u_ctx_ram (
      .clk    (clk),
      .wr_en  (wb_valid || start_write),
      .wr_addr(wb_valid ? lane_ch_of[wb_lane] : cmd_ch),
      .wr_data(wb_valid ? lane_ctx_of[wb_lane] : start_ctx),
      .rd_en  (disp_valid),
      .rd_addr(disp_ch),
      .rd_data(ctx_rd_data)
  );

  itz_ram_1r1w #(
      .WIDTH (MB_W),
      .DEPTH (NUM_CH),
      .ADDR_W(CH_W)
  ) u_mailbox_ram (
      .clk    (clk),
      .wr_en  (mailbox_write),
      .wr_addr(cmd_ch),
      .wr_data(mailbox_word),
      .rd_en  (disp_valid && disp_mailbox),
      .rd_addr(disp_ch),
      .rd_data(mb_rd_data)
  );

  // Give the lanes the ring slots in turn
  // The count wraps at the last lane, because a single lane still has a 1-bit lane number.
  localparam integer LAST_LANE_INDEX = LANES - 1;
  localparam [LANE_W-1:0] LAST_LANE = LAST_LANE_INDEX[LANE_W-1:0];
  reg [LANE_W-1:0] ring_slot_reg;
  reg [LANE_W-1:0] ring_return_reg;
  reg ring_return_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_slot_reg <= {LANE_W{1'b0}};
      ring_return_reg <= {LANE_W{1'b0}};
      ring_return_valid_reg <= 1'b0;
    end else begin
      ring_slot_reg <= (ring_slot_reg == LAST_LANE) ? {LANE_W{1'b0}} : ring_slot_reg + 1'b1;
      ring_return_reg <= ring_slot_reg;
      ring_return_valid_reg <= lane_ring_req[ring_slot_reg];
    end
  end

  assign ring_rd_en   = lane_ring_req[ring_slot_reg];
  assign ring_rd_addr = lane_ring_addr_of[ring_slot_reg];

  // Lanes
  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      itz_trk_lane #(
          .HIGH_DYNAMIC(HIGH_DYNAMIC)
      ) u_lane (
          .clk              (clk),
          .rst_n            (rst_n),
          .disp_valid       (disp_valid && disp_lane == l),
          .disp_ch          (disp_ch),
          .disp_gen         (disp_gen),
          .disp_block       (disp_block),
          .disp_offset      (disp_offset),
          .disp_mailbox     (disp_mailbox),
          .disp_epoch_arm   (disp_epoch_arm),
          .disp_epoch_offset(disp_epoch_offset),
          .ctx_rd_data      (ctx_rd_data),
          .mb_rd_data       (mb_rd_data),
          .busy             (lane_busy[l]),
          .ring_slot        (ring_slot_reg == l),
          .ring_req         (lane_ring_req[l]),
          .ring_addr        (lane_ring_addr[9*l+:9]),
          .ring_data_valid  (ring_return_valid_reg && ring_return_reg == l),
          .ring_data        (ring_rd_data),
          .code_req         (code_rd_req[l]),
          .code_slot        (code_rd_slot[6*l+:6]),
          .code_chip        (code_rd_chip[12*l+:12]),
          .code_ack         (code_rd_ack[l]),
          .code_window      (code_rd_window),
          .code_len         (code_rd_len),
          .code_boc         (code_rd_boc),
          .code_sec_len     (code_rd_sec_len),
          .dump_req         (lane_dump_req[l]),
          .dump_grant       (dump_grant[l]),
          .dump_data        (lane_dump_data[DUMP_W*l+:DUMP_W]),
          .latch_req        (lane_latch_req[l]),
          .latch_grant      (latch_grant[l]),
          .latch_ch         (lane_latch_ch[CH_W*l+:CH_W]),
          .latch_data       (lane_latch_data[LATCH_W*l+:LATCH_W]),
          .mb_clear         (lane_mb_clear[l]),
          .lane_ch          (lane_ch[CH_W*l+:CH_W]),
          .wb_req           (wb_req[l]),
          .wb_grant         (wb_grant[l]),
          .wb_ctx           (lane_wb_ctx[CTX_W*l+:CTX_W]),
          .wb_next_offset   (lane_wb_next_offset[10*l+:10]),
          .wb_near          (lane_wb_near[l]),
          .wb_mode_changed  (lane_wb_mode_changed[l]),
          .wb_slot          (lane_wb_slot[6*l+:6])
      );

      assign lane_ch_of[l] = lane_ch[CH_W*l+:CH_W];
      assign lane_next_offset_of[l] = lane_wb_next_offset[10*l+:10];
      assign lane_slot_of[l] = lane_wb_slot[6*l+:6];
      assign lane_ctx_of[l] = lane_wb_ctx[CTX_W*l+:CTX_W];
      assign lane_ring_addr_of[l] = lane_ring_addr[9*l+:9];
      assign lane_dump_of[l] = lane_dump_data[DUMP_W*l+:DUMP_W];
      assign lane_latch_ch_of[l] = lane_latch_ch[CH_W*l+:CH_W];
      assign lane_latch_data_of[l] = lane_latch_data[LATCH_W*l+:LATCH_W];
    end

    // Tie off the code ports of absent lanes
    for (l = LANES; l < 8; l = l + 1) begin : g_no_lane
      assign code_rd_req[l] = 1'b0;
      assign code_rd_slot[6*l+:6] = 6'd0;
      assign code_rd_chip[12*l+:12] = 12'd0;
    end
  endgenerate

  // Collect mailbox clears by channel
  reg [NUM_CH-1:0] clear_vector;
  integer lane;
  always @(*) begin
    clear_vector = {NUM_CH{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane_mb_clear[lane]) begin
        clear_vector[lane_ch[CH_W*lane+:CH_W]] = 1'b1;
      end
    end
  end
  assign mailbox_clear = clear_vector;

  // Arbitrate write-backs
  itz_trk_arb #(
      .NUM  (LANES),
      .IDX_W(LANE_W)
  ) u_wb_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (wb_req),
      .enable     (1'b1),
      .grant      (wb_grant),
      .grant_index(wb_lane),
      .grant_valid(wb_valid)
  );

  // Queue dumps from the lanes
  wire fifo_in_ready;
  wire [LANE_W-1:0] dump_lane;
  wire [DUMP_W-1:0] fifo_out;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`ITZ_TRK_DUMP_DEPTH_LOG2:0] fifo_level;
  /* verilator lint_on UNUSEDSIGNAL */

  itz_trk_arb #(
      .NUM  (LANES),
      .IDX_W(LANE_W)
  ) u_dump_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (lane_dump_req),
      .enable     (fifo_in_ready),
      .grant      (dump_grant),
      .grant_index(dump_lane),
      .grant_valid(dump_push)
  );

  assign dump_push_ch = lane_dump_of[dump_lane][`ITZ_TRK_DUMP_CH_LSB+:CH_W];

  itz_fifo #(
      .WIDTH     (DUMP_W),
      .DEPTH_LOG2(`ITZ_TRK_DUMP_DEPTH_LOG2)
  ) u_dump_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dump_push),
      .in_ready (fifo_in_ready),
      .in_data  (lane_dump_of[dump_lane]),
      .out_valid(dump_valid),
      .out_ready(dump_ready),
      .out_data (fifo_out),
      .level    (fifo_level)
  );

  assign dump_acc = fifo_out[`ITZ_TRK_DUMP_ACC_LSB+:ACC_BITS];
  assign dump_code_frac = fifo_out[`ITZ_TRK_DUMP_FRAC_LSB+:64];
  assign dump_boc = fifo_out[`ITZ_TRK_DUMP_BOC_LSB];
  assign dump_epoch_next = fifo_out[`ITZ_TRK_DUMP_EPOCH_LSB];
  assign dump_sample = fifo_out[`ITZ_TRK_DUMP_SAMPLE_LSB+:`ITZ_SIDX_W];
  assign dump_mode = fifo_out[`ITZ_TRK_DUMP_MODE_LSB+:2];
  assign dump_gen = fifo_out[`ITZ_TRK_DUMP_GEN_LSB+:`ITZ_GEN_W];
  assign dump_ch = fifo_out[`ITZ_TRK_DUMP_CH_LSB+:CH_W];

  // Arbitrate latches, failed latches from stops first
  wire [LANE_W-1:0] latch_lane;
  wire latch_take;

  itz_trk_arb #(
      .NUM  (LANES),
      .IDX_W(LANE_W)
  ) u_latch_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (lane_latch_req),
      .enable     (!latch_fail),
      .grant      (latch_grant),
      .grant_index(latch_lane),
      .grant_valid(latch_take)
  );

  assign latch_done = latch_take;
  assign latch_done_ch = lane_latch_ch_of[latch_lane];

  reg latch_valid_reg;
  reg [CH_W-1:0] latch_ch_reg;
  reg latch_ok_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      latch_valid_reg <= 1'b0;
      latch_ok_reg <= 1'b0;
      latch_ch_reg <= {CH_W{1'b0}};
    end else begin
      latch_valid_reg <= latch_fail || latch_take;
      latch_ok_reg <= !latch_fail;
      latch_ch_reg <= latch_fail ? stop_ch : latch_done_ch;
    end
  end

  assign latch_valid = latch_valid_reg;
  assign latch_ch = latch_ch_reg;
  assign latch_ok = latch_ok_reg;

  itz_ram_1r1w #(
      .WIDTH (LATCH_W),
      .DEPTH (NUM_CH),
      .ADDR_W(CH_W)
  ) u_latch_ram (
      .clk    (clk),
      .wr_en  (latch_take),
      .wr_addr(latch_done_ch),
      .wr_data(lane_latch_data_of[latch_lane]),
      .rd_en  (latch_rd_en),
      .rd_addr(latch_rd_ch),
      .rd_data(latch_rd_data)
  );

  // Count busy lane cycles
  reg [31:0] busy_count_reg;
  reg [3:0] busy_lanes;
  integer index;
  always @(*) begin
    busy_lanes = 4'd0;
    for (index = 0; index < LANES; index = index + 1) begin
      busy_lanes = busy_lanes + {3'd0, lane_busy[index]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_count_reg <= 32'd0;
    end else begin
      busy_count_reg <= busy_count_reg + {28'd0, busy_lanes};
    end
  end

  assign lane_busy_count = busy_count_reg;

endmodule
