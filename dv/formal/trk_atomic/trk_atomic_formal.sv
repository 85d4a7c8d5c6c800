// Epoch latch and commit atomicity, one lane

`include "itz_defs.vh"
`include "trk/itz_trk_defs.vh"

module trk_atomic_formal (
    input logic                                   clk,
    input logic                                   disp_valid,
    input logic [`ITZ_SIDX_W-`ITZ_BLOCK_LOG2-1:0] disp_block,
    input logic [                            8:0] disp_offset,
    input logic                                   disp_mailbox,
    input logic                                   disp_epoch_arm,
    input logic [                            8:0] disp_epoch_offset,
    input logic [             `ITZ_TRK_CTX_W-1:0] ctx_first,
    input logic [              `ITZ_TRK_MB_W-1:0] mb_rd_data,
    input logic                                   code_ack,
    input logic [                          127:0] code_window,
    input logic                                   code_boc,
    input logic [                           63:0] ring_data,
    input logic                                   dump_grant,
    input logic                                   latch_grant,
    input logic                                   wb_grant,
    input logic [                           12:0] len_choice,
    input logic [                            6:0] sec_len_choice,
    input logic [                            2:0] ring_phase_choice
);

  localparam int BLK_W = `ITZ_SIDX_W - `ITZ_BLOCK_LOG2;

  // Reset for the first cycle
  logic started = 1'b0;
  logic rst_n;
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // Hold the code length, secondary length and ring slot phase for the whole trace
  logic [12:0] len_const;
  logic [ 6:0] sec_len_const;
  logic [ 2:0] ring_phase;
  always_ff @(posedge clk) begin
    if (!started) begin
      len_const <= len_choice;
      sec_len_const <= sec_len_choice;
      ring_phase <= ring_phase_choice;
    end
  end

  logic busy;
  logic ring_req;
  logic [8:0] ring_addr;
  logic code_req;
  logic [5:0] code_slot;
  logic [11:0] code_chip;
  logic dump_req;
  logic [`ITZ_TRK_DUMP_W-1:0] dump_data;
  logic latch_req;
  logic [`ITZ_CH_W-1:0] latch_ch;
  logic [`ITZ_TRK_LATCH_W-1:0] latch_data;
  logic mb_clear;
  logic [`ITZ_CH_W-1:0] lane_ch;
  logic wb_req;
  logic [`ITZ_TRK_CTX_W-1:0] wb_ctx;
  logic [9:0] wb_next_offset;
  logic wb_near;
  logic wb_mode_changed;
  logic [5:0] wb_slot;

  // Give the lane one ring slot in eight and the data one cycle after the read
  logic [2:0] slot_count = 3'd0;
  logic ring_valid = 1'b0;
  always_ff @(posedge clk) begin
    slot_count <= slot_count + 3'd1;
    ring_valid <= ring_req;
  end

  // Keep the context written back by the lane for its next dispatch
  logic resumed = 1'b0;
  logic [`ITZ_TRK_CTX_W-1:0] ctx_store;
  logic [BLK_W-1:0] block_now;
  logic [BLK_W-1:0] next_block;
  logic [8:0] next_offset;
  always_ff @(posedge clk) begin
    if (rst_n && disp_valid && !busy) block_now <= disp_block;
    if (rst_n && wb_req && wb_grant) begin
      resumed <= 1'b1;
      ctx_store <= wb_ctx;
      next_block <= wb_next_offset[9] ? block_now + 1'b1 : block_now;
      next_offset <= wb_next_offset[9] ? 9'd0 : wb_next_offset[8:0];
    end
  end

  // Free only the top byte of each NCO word and update value. With full-width data the
  // solver spends its time on adder equivalence and slows down sharply after step 12.
  logic [`ITZ_TRK_CTX_W-1:0] ctx_narrow;
  logic [ `ITZ_TRK_MB_W-1:0] mb_narrow;
  always_comb begin
    ctx_narrow = ctx_first;
    ctx_narrow[`ITZ_TRK_CTX_CARR_ACC_LSB+:96] = {
      ctx_first[`ITZ_TRK_CTX_CARR_ACC_LSB+88+:8],
      24'd0,
      ctx_first[`ITZ_TRK_CTX_CARR_ACC_LSB+56+:8],
      56'd0
    };
    ctx_narrow[`ITZ_TRK_CTX_CARR_FREQ_LSB+:64] = {
      ctx_first[`ITZ_TRK_CTX_CARR_FREQ_LSB+56+:8], 56'd0
    };
    ctx_narrow[`ITZ_TRK_CTX_CARR_RATE_LSB+:64] = {
      ctx_first[`ITZ_TRK_CTX_CARR_RATE_LSB+56+:8], 56'd0
    };
    ctx_narrow[`ITZ_TRK_CTX_CARR_JERK_LSB+:32] = {
      ctx_first[`ITZ_TRK_CTX_CARR_JERK_LSB+24+:8], 24'd0
    };
    ctx_narrow[`ITZ_TRK_CTX_CODE_PHASE_LSB+:64] = {
      ctx_first[`ITZ_TRK_CTX_CODE_PHASE_LSB+56+:8], 56'd0
    };
    ctx_narrow[`ITZ_TRK_CTX_CODE_FREQ_LSB+:64] = {
      ctx_first[`ITZ_TRK_CTX_CODE_FREQ_LSB+56+:8], 56'd0
    };
    ctx_narrow[`ITZ_TRK_CTX_CODE_RATE_LSB+:64] = {
      ctx_first[`ITZ_TRK_CTX_CODE_RATE_LSB+56+:8], 56'd0
    };
    ctx_narrow[`ITZ_TRK_CTX_CODE_JERK_LSB+:32] = {
      ctx_first[`ITZ_TRK_CTX_CODE_JERK_LSB+24+:8], 24'd0
    };
    mb_narrow = mb_rd_data;
    mb_narrow[`ITZ_TRK_MB_CARR_FREQ_LSB+:64] = {mb_rd_data[`ITZ_TRK_MB_CARR_FREQ_LSB+56+:8], 56'd0};
    mb_narrow[`ITZ_TRK_MB_CARR_RATE_LSB+:32] = {mb_rd_data[`ITZ_TRK_MB_CARR_RATE_LSB+24+:8], 24'd0};
    mb_narrow[`ITZ_TRK_MB_CARR_JERK_LSB+:32] = {mb_rd_data[`ITZ_TRK_MB_CARR_JERK_LSB+24+:8], 24'd0};
    mb_narrow[`ITZ_TRK_MB_CARR_PHASE_LSB+:32] = {
      mb_rd_data[`ITZ_TRK_MB_CARR_PHASE_LSB+24+:8], 24'd0
    };
    mb_narrow[`ITZ_TRK_MB_CODE_FRAC_LSB+:32] = {mb_rd_data[`ITZ_TRK_MB_CODE_FRAC_LSB+24+:8], 24'd0};
    mb_narrow[`ITZ_TRK_MB_CODE_FREQ_LSB+:64] = {mb_rd_data[`ITZ_TRK_MB_CODE_FREQ_LSB+56+:8], 56'd0};
    mb_narrow[`ITZ_TRK_MB_CODE_RATE_LSB+:32] = {mb_rd_data[`ITZ_TRK_MB_CODE_RATE_LSB+24+:8], 24'd0};
    mb_narrow[`ITZ_TRK_MB_CODE_JERK_LSB+:32] = {mb_rd_data[`ITZ_TRK_MB_CODE_JERK_LSB+24+:8], 24'd0};
  end

  wire [`ITZ_TRK_CTX_W-1:0] ctx_rd_data = resumed ? ctx_store : ctx_narrow;

  itz_trk_lane #(
      .HIGH_DYNAMIC(1)
  ) u_lane (
      .clk              (clk),
      .rst_n            (rst_n),
      .disp_valid       (disp_valid),
      .disp_ch          (6'd5),
      .disp_gen         (4'd1),
      .disp_block       (disp_block),
      .disp_offset      (disp_offset),
      .disp_mailbox     (disp_mailbox),
      .disp_epoch_arm   (disp_epoch_arm),
      .disp_epoch_offset(disp_epoch_offset),
      .ctx_rd_data      (ctx_rd_data),
      .mb_rd_data       (mb_narrow),
      .busy             (busy),
      .ring_slot        (slot_count == ring_phase),
      .ring_req         (ring_req),
      .ring_addr        (ring_addr),
      .ring_data_valid  (ring_valid),
      .ring_data        (ring_data),
      .code_req         (code_req),
      .code_slot        (code_slot),
      .code_chip        (code_chip),
      .code_ack         (code_ack),
      .code_window      (code_window),
      .code_len         (len_const),
      .code_boc         (code_boc),
      .code_sec_len     (sec_len_const),
      .dump_req         (dump_req),
      .dump_grant       (dump_grant),
      .dump_data        (dump_data),
      .latch_req        (latch_req),
      .latch_grant      (latch_grant),
      .latch_ch         (latch_ch),
      .latch_data       (latch_data),
      .mb_clear         (mb_clear),
      .lane_ch          (lane_ch),
      .wb_req           (wb_req),
      .wb_grant         (wb_grant),
      .wb_ctx           (wb_ctx),
      .wb_next_offset   (wb_next_offset),
      .wb_near          (wb_near),
      .wb_mode_changed  (wb_mode_changed),
      .wb_slot          (wb_slot)
  );

  // Code lengths of 128 chips and more keep a code period above 512 samples
  assume property (@(posedge clk) len_const >= 13'd128 && len_const <= 13'd4092);
  assume property (@(posedge clk) sec_len_const <= 7'd100);

  // Answer only open requests
  assume property (@(posedge clk) !code_ack || code_req);
  assume property (@(posedge clk) !dump_grant || dump_req);
  assume property (@(posedge clk) !latch_grant || latch_req);
  assume property (@(posedge clk) !wb_grant || wb_req);

  // Resume the channel where its last write-back left it
  assume property (@(posedge clk) !(resumed && disp_valid && !busy) ||
      (disp_block == next_block && disp_offset == next_offset));

  // Start from a context inside the specified limits
  wire [11:0] first_chip = ctx_first[`ITZ_TRK_CTX_CODE_CHIP_LSB+:12];
  wire [ 4:0] first_int_len = ctx_first[`ITZ_TRK_CTX_INT_LEN_LSB+:5];
  wire [ 4:0] first_period = ctx_first[`ITZ_TRK_CTX_PERIOD_LSB+:5];
  wire [ 6:0] first_sec = ctx_first[`ITZ_TRK_CTX_SEC_LSB+:7];
  assume property (@(posedge clk) ctx_first[`ITZ_TRK_CTX_LEN_LSB+:13] == len_const);
  assume property (@(posedge clk) {1'b0, first_chip} < len_const);
  assume property (@(posedge clk) first_int_len >= 5'd1 && first_int_len <= 5'd20);
  assume property (@(posedge clk) first_period < first_int_len);
  assume property (@(posedge clk) sec_len_const == 7'd0 || first_sec < sec_len_const);
  assume property (@(posedge clk) ctx_first[`ITZ_TRK_CTX_CODE_FREQ_LSB+56+:8] <= 8'd60);

  // Keep every update inside the specified limits
  wire [11:0] upd_mask = mb_rd_data[`ITZ_TRK_MB_MASK_LSB+:12];
  wire signed [13:0] upd_chip = $signed(
      {{2{mb_rd_data[`ITZ_TRK_MB_CODE_CHIP_LSB+11]}}, mb_rd_data[`ITZ_TRK_MB_CODE_CHIP_LSB+:12]}
  );
  wire [4:0] upd_int_len = mb_rd_data[`ITZ_TRK_MB_INT_LEN_LSB+:5];
  assume property (@(posedge clk) !upd_mask[`ITZ_FLD_CODE_PHASE] || (upd_chip > -$signed(
      {1'b0, len_const}
  ) && upd_chip < $signed(
      {1'b0, len_const}
  )));
  assume property (@(posedge clk) !upd_mask[`ITZ_FLD_INT_LEN] ||
      (upd_int_len >= 5'd1 && upd_int_len <= 5'd20));
  assume property (@(posedge clk) !upd_mask[`ITZ_FLD_CODE_FREQ] ||
      mb_rd_data[`ITZ_TRK_MB_CODE_FREQ_LSB+56+:8] <= 8'd60);
  assume property (@(posedge clk) !upd_mask[`ITZ_FLD_SEC_INDEX] || sec_len_const == 7'd0 ||
      mb_rd_data[`ITZ_TRK_MB_SEC_LSB+:7] < sec_len_const);

endmodule
