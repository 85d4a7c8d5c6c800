// Epoch latch and commit atomicity checker

`include "itz_defs.vh"
`include "trk/itz_trk_defs.vh"

// The checker reads only the state fields of the wide context and dump words
/* verilator lint_off UNUSEDSIGNAL */
module itz_trk_atomic_sva #(
    parameter int HIGH_DYNAMIC = 1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   busy,
    input logic                                   disp_valid,
    input logic [`ITZ_SIDX_W-`ITZ_BLOCK_LOG2-1:0] disp_block,
    input logic [                            8:0] disp_offset,
    input logic                                   disp_mailbox,
    input logic                                   disp_epoch_arm,
    input logic [                            8:0] disp_epoch_offset,
    input logic [             `ITZ_TRK_CTX_W-1:0] ctx_rd_data,
    input logic [              `ITZ_TRK_MB_W-1:0] mb_rd_data,
    input logic                                   code_ack,
    input logic [                           12:0] code_len,
    input logic [                            6:0] code_sec_len,
    input logic                                   advance,
    input logic [                            9:0] offset_reg,
    input logic [                           95:0] carr_acc,
    input logic [                           63:0] carr_freq,
    input logic [                           63:0] carr_rate,
    input logic [                           31:0] carr_jerk,
    input logic [                           63:0] code_phase,
    input logic [                           63:0] code_freq,
    input logic [                           63:0] code_rate,
    input logic [                           31:0] code_jerk,
    input logic [                           11:0] chip,
    input logic [                            6:0] sec,
    input logic [                            4:0] period,
    input logic [                            4:0] int_len,
    input logic [                            1:0] mode_reg,
    input logic [                            5:0] slot_reg,
    input logic [                           15:0] spacing_reg,
    input logic                                   latch_req,
    input logic                                   latch_grant,
    input logic [           `ITZ_TRK_LATCH_W-1:0] latch_data,
    input logic                                   dump_req,
    input logic                                   dump_grant,
    input logic [            `ITZ_TRK_DUMP_W-1:0] dump_data,
    input logic                                   wb_req,
    input logic [             `ITZ_TRK_CTX_W-1:0] wb_ctx,
    input logic [                            9:0] wb_next_offset
);

  localparam int BLK_W = `ITZ_SIDX_W - `ITZ_BLOCK_LOG2;
  localparam bit JERK_ON = (HIGH_DYNAMIC != 0);
  localparam int STATE_W = 96 + 64 + 64 + 32 + 64 + 64 + 64 + 32 + 12 + 7 + 5 + 5;
  localparam int SET_W = 2 + 6 + 16;
  localparam int BOUNDARY_W = 64 + `ITZ_SIDX_W;

  // Reference channel state
  logic [95:0] ref_p;
  logic [63:0] ref_f;
  logic [63:0] ref_r;
  logic [31:0] ref_j;
  logic [63:0] ref_q;
  logic [63:0] ref_g;
  logic [63:0] ref_t;
  logic [31:0] ref_jc;
  logic [11:0] ref_k;
  logic [6:0] ref_sec;
  logic [4:0] ref_period;
  logic [4:0] ref_int_len;
  logic [1:0] ref_mode;
  logic [5:0] ref_slot;
  logic [15:0] ref_spacing;
  logic [12:0] ref_len;
  logic ref_len_valid;
  logic [6:0] ref_sec_len;

  // Reference dispatch state
  logic ref_loading;
  logic ref_len_fetch;
  logic ref_mailbox;
  logic ref_stopped;
  logic [`ITZ_TRK_MB_W-1:0] ref_mb;
  logic [BLK_W-1:0] ref_block;
  logic [9:0] ref_offset;
  logic ref_arm;
  logic [8:0] ref_epoch_offset;
  logic ref_latch_pending;
  logic [`ITZ_TRK_LATCH_W-1:0] ref_latch_word;
  logic ref_dump_pending;
  logic [BOUNDARY_W-1:0] ref_boundary_word;

  // Advance by one sample
  logic [95:0] adv_p;
  logic [63:0] adv_f;
  logic [63:0] adv_r;
  logic [64:0] adv_q_sum;
  logic [63:0] adv_g;
  logic [63:0] adv_t;
  logic adv_wrap;
  logic adv_last_period;
  logic [11:0] adv_k;
  logic [4:0] adv_period;
  logic [6:0] adv_sec;
  logic adv_boundary;

  assign adv_p = ref_p + {{32{ref_f[63]}}, ref_f};
  assign adv_f = ref_f + {{32{ref_r[63]}}, ref_r[63:32]};
  assign adv_r = JERK_ON ? ref_r + {{32{ref_j[31]}}, ref_j} : ref_r;
  assign adv_q_sum = {1'b0, ref_q} + {1'b0, ref_g};
  assign adv_g = ref_g + {{32{ref_t[63]}}, ref_t[63:32]};
  assign adv_t = JERK_ON ? ref_t + {{32{ref_jc[31]}}, ref_jc} : ref_t;
  assign adv_wrap = adv_q_sum[64] && ({1'b0, ref_k} == ref_len - 13'd1);
  // A count of 31 stands for -1, left by a step back across the period end, and is never the last
  assign adv_last_period = (ref_period != 5'd31) && ({1'b0, ref_period} + 6'd1 >= {1'b0, ref_int_len});
  assign adv_k = adv_q_sum[64] ? (adv_wrap ? 12'd0 : ref_k + 12'd1) : ref_k;
  assign adv_period = adv_wrap ? (adv_last_period ? 5'd0 : ref_period + 5'd1) : ref_period;
  assign adv_sec = (adv_wrap && ref_sec_len != 7'd0) ?
      (({1'b0, ref_sec} + 8'd1 >= {1'b0, ref_sec_len}) ? 7'd0 : ref_sec + 7'd1) : ref_sec;
  assign adv_boundary = adv_wrap && adv_last_period;

  // Apply the mailbox update on top of the advanced state
  logic [11:0] mask;
  logic commit;
  logic [32:0] frac_sum;
  logic signed [15:0] chip_total;
  logic signed [15:0] chip_wrapped;
  logic step_back;
  logic step_forward;
  logic [95:0] new_p;
  logic [63:0] new_f;
  logic [63:0] new_r;
  logic [31:0] new_j;
  logic [63:0] new_q;
  logic [63:0] new_g;
  logic [63:0] new_t;
  logic [31:0] new_jc;
  logic [11:0] new_k;
  logic [6:0] new_sec;
  logic [4:0] new_period;
  logic [4:0] new_int_len;
  logic [1:0] new_mode;
  logic [5:0] new_slot;
  logic [15:0] new_spacing;
  logic new_len_valid;

  assign mask = ref_mb[`ITZ_TRK_MB_MASK_LSB+:12];
  assign commit = ref_mailbox && adv_boundary;
  assign frac_sum = {1'b0, adv_q_sum[63:32]} + {1'b0, ref_mb[`ITZ_TRK_MB_CODE_FRAC_LSB+:32]};
  assign chip_total = $signed(
      {4'd0, adv_k}
  ) + $signed(
      {{4{ref_mb[`ITZ_TRK_MB_CODE_CHIP_LSB+11]}}, ref_mb[`ITZ_TRK_MB_CODE_CHIP_LSB+:12]}
  ) + $signed(
      {15'd0, frac_sum[32]}
  );
  assign chip_wrapped = (chip_total < 0) ? chip_total + $signed(
      {3'd0, ref_len}
  ) : (chip_total >= $signed(
      {3'd0, ref_len}
  )) ? chip_total - $signed(
      {3'd0, ref_len}
  ) : chip_total;

  assign step_back = mask[`ITZ_FLD_CODE_PHASE] && (chip_total < 0);
  assign step_forward = mask[`ITZ_FLD_CODE_PHASE] && (chip_total >= $signed({3'd0, ref_len}));

  always_comb begin
    new_p = adv_p;
    new_f = adv_f;
    new_r = adv_r;
    new_j = ref_j;
    new_q = adv_q_sum[63:0];
    new_g = adv_g;
    new_t = adv_t;
    new_jc = ref_jc;
    new_k = adv_k;
    new_sec = adv_sec;
    new_period = adv_period;
    new_int_len = ref_int_len;
    new_mode = ref_mode;
    new_slot = ref_slot;
    new_spacing = ref_spacing;
    new_len_valid = ref_len_valid;
    if (commit) begin
      if (mask[`ITZ_FLD_CARR_PHASE]) begin
        new_p[95:32] = adv_p[95:32] +
            {{32{ref_mb[`ITZ_TRK_MB_CARR_PHASE_LSB+31]}}, ref_mb[`ITZ_TRK_MB_CARR_PHASE_LSB+:32]};
      end
      if (mask[`ITZ_FLD_CARR_FREQ]) new_f = ref_mb[`ITZ_TRK_MB_CARR_FREQ_LSB+:64];
      if (mask[`ITZ_FLD_CARR_RATE]) new_r = {ref_mb[`ITZ_TRK_MB_CARR_RATE_LSB+:32], 32'd0};
      if (mask[`ITZ_FLD_CARR_JERK] && JERK_ON) new_j = ref_mb[`ITZ_TRK_MB_CARR_JERK_LSB+:32];
      if (mask[`ITZ_FLD_CODE_FREQ]) begin
        new_g  = ref_mb[`ITZ_TRK_MB_CODE_FREQ_LSB+:64];
        new_t  = {ref_mb[`ITZ_TRK_MB_CODE_RATE_LSB+:32], 32'd0};
        new_jc = JERK_ON ? ref_mb[`ITZ_TRK_MB_CODE_JERK_LSB+:32] : 32'd0;
      end
      if (mask[`ITZ_FLD_CODE_PHASE]) begin
        new_q[63:32] = frac_sum[31:0];
        new_k = chip_wrapped[11:0];
      end
      if (step_back && ref_sec_len != 7'd0)
        new_sec = (adv_sec == 7'd0) ? ref_sec_len - 7'd1 : adv_sec - 7'd1;
      if (step_forward && ref_sec_len != 7'd0)
        new_sec = ({1'b0, adv_sec} + 8'd1 >= {1'b0, ref_sec_len}) ? 7'd0 : adv_sec + 7'd1;
      if (mask[`ITZ_FLD_SEC_INDEX]) new_sec = ref_mb[`ITZ_TRK_MB_SEC_LSB+:7];
      if (mask[`ITZ_FLD_INT_LEN]) new_int_len = ref_mb[`ITZ_TRK_MB_INT_LEN_LSB+:5];
      new_period = step_back ? 5'd31 : step_forward ? 5'd1 : 5'd0;
      if (mask[`ITZ_FLD_MODE]) new_mode = ref_mb[`ITZ_TRK_MB_MODE_LSB+:2];
      if (mask[`ITZ_FLD_SLOT]) begin
        new_slot = ref_mb[`ITZ_TRK_MB_SLOT_LSB+:6];
        if (ref_mb[`ITZ_TRK_MB_SLOT_LSB+:6] != ref_slot) new_len_valid = 1'b0;
      end
      if (mask[`ITZ_FLD_SPACING]) new_spacing = ref_mb[`ITZ_TRK_MB_SPACING_LSB+:16];
    end
  end

  // Track dispatch, load, code service and samples
  wire dispatch = disp_valid && !busy;
  wire epoch_hit = advance && ref_arm && (offset_reg[8:0] == ref_epoch_offset);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_loading <= 1'b0;
      ref_len_fetch <= 1'b0;
      ref_mailbox <= 1'b0;
      ref_stopped <= 1'b0;
      ref_arm <= 1'b0;
      ref_latch_pending <= 1'b0;
      ref_dump_pending <= 1'b0;
    end else begin
      ref_loading <= dispatch;

      if (dispatch) begin
        ref_block <= disp_block;
        ref_offset <= {1'b0, disp_offset};
        ref_mailbox <= disp_mailbox;
        ref_arm <= disp_epoch_arm;
        ref_epoch_offset <= disp_epoch_offset;
        ref_stopped <= 1'b0;
      end

      if (ref_loading) begin
        ref_p <= ctx_rd_data[`ITZ_TRK_CTX_CARR_ACC_LSB+:96];
        ref_f <= ctx_rd_data[`ITZ_TRK_CTX_CARR_FREQ_LSB+:64];
        ref_r <= ctx_rd_data[`ITZ_TRK_CTX_CARR_RATE_LSB+:64];
        ref_j <= JERK_ON ? ctx_rd_data[`ITZ_TRK_CTX_CARR_JERK_LSB+:32] : 32'd0;
        ref_q <= ctx_rd_data[`ITZ_TRK_CTX_CODE_PHASE_LSB+:64];
        ref_g <= ctx_rd_data[`ITZ_TRK_CTX_CODE_FREQ_LSB+:64];
        ref_t <= ctx_rd_data[`ITZ_TRK_CTX_CODE_RATE_LSB+:64];
        ref_jc <= JERK_ON ? ctx_rd_data[`ITZ_TRK_CTX_CODE_JERK_LSB+:32] : 32'd0;
        ref_k <= ctx_rd_data[`ITZ_TRK_CTX_CODE_CHIP_LSB+:12];
        ref_sec <= ctx_rd_data[`ITZ_TRK_CTX_SEC_LSB+:7];
        ref_period <= ctx_rd_data[`ITZ_TRK_CTX_PERIOD_LSB+:5];
        ref_int_len <= ctx_rd_data[`ITZ_TRK_CTX_INT_LEN_LSB+:5];
        ref_mode <= ctx_rd_data[`ITZ_TRK_CTX_MODE_LSB+:2];
        ref_slot <= ctx_rd_data[`ITZ_TRK_CTX_SLOT_LSB+:6];
        ref_spacing <= ctx_rd_data[`ITZ_TRK_CTX_SPACING_LSB+:16];
        ref_len <= ctx_rd_data[`ITZ_TRK_CTX_LEN_LSB+:13];
        ref_len_valid <= ctx_rd_data[`ITZ_TRK_CTX_LEN_VALID];
        ref_len_fetch <= !ctx_rd_data[`ITZ_TRK_CTX_LEN_VALID];
        ref_mb <= mb_rd_data;
      end

      // The first answer is the length when it is not known, the next one the window
      if (code_ack) begin
        if (ref_len_fetch) begin
          ref_len <= code_len;
          ref_len_valid <= 1'b1;
          ref_len_fetch <= 1'b0;
        end else begin
          ref_sec_len <= code_sec_len;
        end
      end

      if (advance) begin
        ref_p <= new_p;
        ref_f <= new_f;
        ref_r <= new_r;
        ref_j <= new_j;
        ref_q <= new_q;
        ref_g <= new_g;
        ref_t <= new_t;
        ref_jc <= new_jc;
        ref_k <= new_k;
        ref_sec <= new_sec;
        ref_period <= new_period;
        ref_int_len <= new_int_len;
        ref_mode <= new_mode;
        ref_slot <= new_slot;
        ref_spacing <= new_spacing;
        ref_len_valid <= new_len_valid;
        ref_offset <= ref_offset + 10'd1;
        if (commit) begin
          ref_mailbox <= 1'b0;
          ref_stopped <= 1'b1;
        end
      end

      // Expect the latch of sample S_e
      if (epoch_hit) begin
        ref_arm <= 1'b0;
        ref_latch_pending <= 1'b1;
        ref_latch_word <= {ref_f, ref_p[95:64], ref_p[63:32], 11'd0, ref_mode, ref_sec, ref_k, ref_q[63:32]};
      end else if (latch_grant) begin
        ref_latch_pending <= 1'b0;
      end

      // Expect the dump state of the boundary, after the update
      if (advance && adv_boundary) begin
        ref_dump_pending <= 1'b1;
        ref_boundary_word <= {
          {ref_block, 9'd0} + {{(`ITZ_SIDX_W - 10) {1'b0}}, ref_offset} + `ITZ_SIDX_W'd1,
          new_q
        };
      end else if (dump_req && dump_grant) begin
        ref_dump_pending <= 1'b0;
      end
    end
  end

  // Compare the lane state with the reference
  wire [STATE_W-1:0] lane_state = {
    carr_acc,
    carr_freq,
    carr_rate,
    carr_jerk,
    code_phase,
    code_freq,
    code_rate,
    code_jerk,
    chip,
    sec,
    period,
    int_len
  };
  wire [STATE_W-1:0] ref_state = {
    ref_p, ref_f, ref_r, ref_j, ref_q, ref_g, ref_t, ref_jc, ref_k, ref_sec, ref_period, ref_int_len
  };
  wire [STATE_W-1:0] wb_state = {
    wb_ctx[`ITZ_TRK_CTX_CARR_ACC_LSB+:96],
    wb_ctx[`ITZ_TRK_CTX_CARR_FREQ_LSB+:64],
    wb_ctx[`ITZ_TRK_CTX_CARR_RATE_LSB+:64],
    wb_ctx[`ITZ_TRK_CTX_CARR_JERK_LSB+:32],
    wb_ctx[`ITZ_TRK_CTX_CODE_PHASE_LSB+:64],
    wb_ctx[`ITZ_TRK_CTX_CODE_FREQ_LSB+:64],
    wb_ctx[`ITZ_TRK_CTX_CODE_RATE_LSB+:64],
    wb_ctx[`ITZ_TRK_CTX_CODE_JERK_LSB+:32],
    wb_ctx[`ITZ_TRK_CTX_CODE_CHIP_LSB+:12],
    wb_ctx[`ITZ_TRK_CTX_SEC_LSB+:7],
    wb_ctx[`ITZ_TRK_CTX_PERIOD_LSB+:5],
    wb_ctx[`ITZ_TRK_CTX_INT_LEN_LSB+:5]
  };
  wire [SET_W-1:0] lane_settings = {mode_reg, slot_reg, spacing_reg};
  wire [SET_W-1:0] ref_settings = {ref_mode, ref_slot, ref_spacing};
  wire [SET_W-1:0] wb_settings = {
    wb_ctx[`ITZ_TRK_CTX_MODE_LSB+:2],
    wb_ctx[`ITZ_TRK_CTX_SLOT_LSB+:6],
    wb_ctx[`ITZ_TRK_CTX_SPACING_LSB+:16]
  };
  wire [BOUNDARY_W-1:0] dump_boundary = {
    dump_data[`ITZ_TRK_DUMP_SAMPLE_LSB+:`ITZ_SIDX_W],
    dump_data[`ITZ_TRK_DUMP_FRAC_LSB+:64]
  };

`ifdef FORMAL
  // Every processed sample sees the whole state of that sample
  assert property (@(posedge clk) !rst_n || !advance ||
      (lane_state == ref_state && lane_settings == ref_settings && offset_reg == ref_offset));

  // No sample is processed after the commit in the same dispatch
  assert property (@(posedge clk) !rst_n || !advance || !ref_stopped);

  // The latch holds every field of sample S_e
  assert property (@(posedge clk) !rst_n || latch_req == ref_latch_pending);

  assert property (@(posedge clk) !rst_n || !latch_req || latch_data == ref_latch_word);

  // The dump of a boundary carries the state after the whole update
  assert property (@(posedge clk) !rst_n || !dump_req ||
      (ref_dump_pending && dump_boundary == ref_boundary_word));

  // The write-back holds the whole committed state and resumes at the boundary
  assert property (@(posedge clk) !rst_n || !wb_req ||
      (wb_state == ref_state && wb_settings == ref_settings &&
      wb_ctx[`ITZ_TRK_CTX_LEN_VALID] == ref_len_valid && wb_next_offset == ref_offset));

  // Follow one dispatch from its start to its write-back
  logic disp_latched = 1'b0;
  logic disp_committed = 1'b0;
  logic disp_dumped = 1'b0;
  logic disp_split_after_latch = 1'b0;
  always_ff @(posedge clk) begin
    if (dispatch) begin
      disp_latched <= 1'b0;
      disp_committed <= 1'b0;
      disp_dumped <= 1'b0;
      disp_split_after_latch <= 1'b0;
    end else begin
      if (epoch_hit) disp_latched <= 1'b1;
      if (advance && commit) disp_committed <= 1'b1;
      if (advance && commit && disp_latched) disp_split_after_latch <= 1'b1;
      if (dump_req && disp_committed) disp_dumped <= 1'b1;
    end
  end

  // Reach a commit, then a dispatch that latches S_e, commits the update at a later boundary
  // sample, raises that dump and writes back at the end of its block
  cover property (@(posedge clk) rst_n && advance && commit);
  cover property (@(posedge clk) rst_n && advance && commit && disp_latched);
  cover property (@(posedge clk) rst_n && disp_latched && disp_committed && dump_req);
  cover property (@(posedge clk) rst_n && disp_latched && disp_dumped && wb_req);
  cover property (@(posedge clk) rst_n && disp_latched && disp_dumped && wb_req && wb_next_offset[9]);
  cover property (@(posedge clk) rst_n && disp_split_after_latch && disp_dumped && wb_req &&
      wb_next_offset[9]);

`else
  // Every processed sample sees the whole state of that sample
  assert property (@(posedge clk) disable iff (!rst_n)
      advance |-> lane_state == ref_state && lane_settings == ref_settings &&
      offset_reg == ref_offset)
  else $error("lane state differs from the reference at sample offset %0d", ref_offset);

  // No sample is processed after the commit in the same dispatch
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> !ref_stopped)
  else $error("sample processed after the commit boundary");

  // The latch holds every field of sample S_e
  assert property (@(posedge clk) disable iff (!rst_n) latch_req == ref_latch_pending)
  else $error("epoch latch raised at the wrong sample");

  assert property (@(posedge clk) disable iff (!rst_n) latch_req |-> latch_data == ref_latch_word)
  else $error("epoch latch fields not all from sample S_e");

  // The dump of a boundary carries the state after the whole update
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_req |-> ref_dump_pending && dump_boundary == ref_boundary_word)
  else $error("dump state differs from the boundary state after the update");

  // The write-back holds the whole committed state and resumes at the boundary
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_req |-> wb_state == ref_state && wb_settings == ref_settings &&
      wb_ctx[`ITZ_TRK_CTX_LEN_VALID] == ref_len_valid && wb_next_offset == ref_offset)
  else $error("write-back state differs from the reference");

`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind itz_trk_lane itz_trk_atomic_sva #(
    .HIGH_DYNAMIC(HIGH_DYNAMIC)
) u_atomic_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .busy             (busy),
    .disp_valid       (disp_valid),
    .disp_block       (disp_block),
    .disp_offset      (disp_offset),
    .disp_mailbox     (disp_mailbox),
    .disp_epoch_arm   (disp_epoch_arm),
    .disp_epoch_offset(disp_epoch_offset),
    .ctx_rd_data      (ctx_rd_data),
    .mb_rd_data       (mb_rd_data),
    .code_ack         (code_ack),
    .code_len         (code_len),
    .code_sec_len     (code_sec_len),
    .advance          (advance),
    .offset_reg       (offset_reg),
    .carr_acc         (carr_acc),
    .carr_freq        (carr_freq),
    .carr_rate        (carr_rate),
    .carr_jerk        (carr_jerk),
    .code_phase       (code_phase),
    .code_freq        (code_freq),
    .code_rate        (code_rate),
    .code_jerk        (code_jerk),
    .chip             (chip),
    .sec              (sec),
    .period           (period),
    .int_len          (int_len),
    .mode_reg         (mode_reg),
    .slot_reg         (slot_reg),
    .spacing_reg      (spacing_reg),
    .latch_req        (latch_req),
    .latch_grant      (latch_grant),
    .latch_data       (latch_data),
    .dump_req         (dump_req),
    .dump_grant       (dump_grant),
    .dump_data        (dump_data),
    .wb_req           (wb_req),
    .wb_ctx           (wb_ctx),
    .wb_next_offset   (wb_next_offset)
);
