// Tracking correlator lane

`include "itz_defs.vh"
`include "trk/itz_trk_defs.vh"

module itz_trk_lane #(
    parameter integer HIGH_DYNAMIC = 1
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   disp_valid,
    input  wire [                  `ITZ_CH_W-1:0] disp_ch,
    input  wire [                 `ITZ_GEN_W-1:0] disp_gen,
    input  wire [`ITZ_SIDX_W-`ITZ_BLOCK_LOG2-1:0] disp_block,
    input  wire [                            8:0] disp_offset,
    input  wire                                   disp_mailbox,
    input  wire                                   disp_epoch_arm,
    input  wire [                            8:0] disp_epoch_offset,
    input  wire [             `ITZ_TRK_CTX_W-1:0] ctx_rd_data,
    input  wire [              `ITZ_TRK_MB_W-1:0] mb_rd_data,
    output wire                                   busy,
    input  wire                                   ring_slot,
    output wire                                   ring_req,
    output wire [                            8:0] ring_addr,
    input  wire                                   ring_data_valid,
    input  wire [                           63:0] ring_data,
    output wire                                   code_req,
    output wire [                            5:0] code_slot,
    output wire [                           11:0] code_chip,
    input  wire                                   code_ack,
    input  wire [                          127:0] code_window,
    input  wire [                           12:0] code_len,
    input  wire                                   code_boc,
    input  wire [                            6:0] code_sec_len,
    output wire                                   dump_req,
    input  wire                                   dump_grant,
    output wire [            `ITZ_TRK_DUMP_W-1:0] dump_data,
    output wire                                   latch_req,
    input  wire                                   latch_grant,
    output wire [                  `ITZ_CH_W-1:0] latch_ch,
    output wire [           `ITZ_TRK_LATCH_W-1:0] latch_data,
    output wire                                   mb_clear,
    output wire [                  `ITZ_CH_W-1:0] lane_ch,
    output wire                                   wb_req,
    input  wire                                   wb_grant,
    output wire [             `ITZ_TRK_CTX_W-1:0] wb_ctx,
    output wire [                            9:0] wb_next_offset,
    output wire                                   wb_near,
    output wire                                   wb_mode_changed,
    output wire [                            5:0] wb_slot
);

  localparam integer BLK_W = `ITZ_SIDX_W - `ITZ_BLOCK_LOG2;
  localparam integer ACC_BITS = `ITZ_NUM_TAPS * 2 * `ITZ_ACC_W;
  localparam [12:0] QUARTER_LENGTH = 13'd4092;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_LOAD = 4'd1;
  localparam [3:0] ST_LEN = 4'd2;
  localparam [3:0] ST_WINDOW = 4'd3;
  localparam [3:0] ST_RUN = 4'd4;
  localparam [3:0] ST_APPLY1 = 4'd5;
  localparam [3:0] ST_APPLY2 = 4'd6;
  localparam [3:0] ST_DRAIN = 4'd7;
  localparam [3:0] ST_NEAR = 4'd8;
  localparam [3:0] ST_WB = 4'd9;

  reg [3:0] state_reg;

  // Dispatch record
  reg [`ITZ_CH_W-1:0] ch_reg;
  reg [`ITZ_GEN_W-1:0] gen_reg;
  reg [BLK_W-1:0] block_reg;
  reg mailbox_reg;
  reg epoch_arm_reg;
  reg [8:0] epoch_offset_reg;

  // Channel settings
  reg [1:0] mode_reg;
  reg [5:0] slot_reg;
  reg [15:0] spacing_reg;
  reg [12:0] len_reg;
  reg len_valid_reg;
  reg mode_changed_reg;
  reg [`ITZ_TRK_MB_W-1:0] mb_reg;

  // Code window
  reg [127:0] window_reg;
  reg boc_reg;
  reg [6:0] sec_len_reg;

  // Sample buffer, two ring words
  reg [63:0] word_reg[0:1];
  reg [1:0] word_count_reg;
  reg word_head_reg;
  reg [2:0] sample_index_reg;
  reg read_pending_reg;
  reg [6:0] read_word_reg;
  reg [9:0] offset_reg;
  reg run_done_reg;

  // Boundary and dump
  reg capture_pending_reg;
  reg boundary_valid_reg;
  reg [63:0] boundary_frac_reg;
  reg [`ITZ_SIDX_W-1:0] boundary_sample_reg;
  reg [1:0] boundary_mode_reg;
  reg boundary_epoch_reg;
  reg acc_done_reg;
  reg [ACC_BITS-1:0] acc_done_value_reg;
  reg dump_valid_reg;
  reg [`ITZ_TRK_DUMP_W-1:0] dump_reg;

  // Channel field of the dump record
  // The field keeps the width of the full channel count, so the record keeps its layout when
  // the channel number is narrower.
  localparam integer DUMP_CH_W = `ITZ_TRK_DUMP_BOC_LSB - `ITZ_TRK_DUMP_CH_LSB;
  reg [DUMP_CH_W-1:0] dump_ch_field;

  always @(*) begin
    dump_ch_field = {DUMP_CH_W{1'b0}};
    dump_ch_field[`ITZ_CH_W-1:0] = ch_reg;
  end

  // Epoch latch
  reg latch_valid_reg;
  reg [`ITZ_TRK_LATCH_W-1:0] latch_reg;

  reg near_reg;
  reg [2:0] drain_count_reg;

  wire [95:0] carr_acc;
  wire [63:0] carr_freq;
  wire [63:0] carr_rate;
  wire [31:0] carr_jerk;
  wire [63:0] code_phase;
  wire [63:0] code_freq;
  wire [63:0] code_rate;
  wire [31:0] code_jerk;
  wire [11:0] chip;
  wire [6:0] sec;
  wire [4:0] period;
  wire [4:0] int_len;
  wire [6:0] window_offset;
  wire end_of_integration;
  wire [ACC_BITS-1:0] acc;
  wire corr_dump;
  wire [ACC_BITS-1:0] corr_dump_acc;
  wire corr_busy;

  // Feed samples from the head word
  wire have_sample = (word_count_reg != 2'd0);
  wire [63:0] head_word = word_reg[word_head_reg];
  wire [7:0] head_bytes[0:7];
  wire [7:0] head_sample = head_bytes[sample_index_reg];
  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < 8; byte_index = byte_index + 1) begin : g_byte
      assign head_bytes[byte_index] = head_word[8*byte_index+:8];
    end
  endgenerate

  wire advance = (state_reg == ST_RUN) && have_sample && !run_done_reg;
  wire split = advance && end_of_integration && mailbox_reg;
  wire last_sample = advance && (offset_reg == 10'd511);
  wire pop_word = advance && (sample_index_reg == 3'd7);
  wire [2:0] words_held = {1'b0, word_count_reg} + {2'd0, read_pending_reg} - {2'd0, pop_word};

  // A read issued in the cycle of a split is dropped. This keeps the code NCO
  // carry off the ring read path.
  wire issue_read = (state_reg == ST_RUN) && ring_slot && !run_done_reg &&
      (read_word_reg < 7'd64) && (words_held <= 3'd1);

  assign ring_req  = issue_read;
  assign ring_addr = {block_reg[2:0], read_word_reg[5:0]};

  // Load the context and run the NCOs
  wire load = (state_reg == ST_LOAD);
  wire quarter_mode = (mode_reg == `ITZ_MODE_FINE) && (len_reg == QUARTER_LENGTH);

  itz_trk_nco #(
      .HIGH_DYNAMIC(HIGH_DYNAMIC)
  ) u_nco (
      .clk               (clk),
      .load              (load),
      .load_carr_acc     (ctx_rd_data[`ITZ_TRK_CTX_CARR_ACC_LSB+:96]),
      .load_carr_freq    (ctx_rd_data[`ITZ_TRK_CTX_CARR_FREQ_LSB+:64]),
      .load_carr_rate    (ctx_rd_data[`ITZ_TRK_CTX_CARR_RATE_LSB+:64]),
      .load_carr_jerk    (ctx_rd_data[`ITZ_TRK_CTX_CARR_JERK_LSB+:32]),
      .load_code_phase   (ctx_rd_data[`ITZ_TRK_CTX_CODE_PHASE_LSB+:64]),
      .load_code_freq    (ctx_rd_data[`ITZ_TRK_CTX_CODE_FREQ_LSB+:64]),
      .load_code_rate    (ctx_rd_data[`ITZ_TRK_CTX_CODE_RATE_LSB+:64]),
      .load_code_jerk    (ctx_rd_data[`ITZ_TRK_CTX_CODE_JERK_LSB+:32]),
      .load_code_chip    (ctx_rd_data[`ITZ_TRK_CTX_CODE_CHIP_LSB+:12]),
      .load_sec          (ctx_rd_data[`ITZ_TRK_CTX_SEC_LSB+:7]),
      .load_period       (ctx_rd_data[`ITZ_TRK_CTX_PERIOD_LSB+:5]),
      .load_int_len      (ctx_rd_data[`ITZ_TRK_CTX_INT_LEN_LSB+:5]),
      .window_load       (state_reg == ST_WINDOW),
      .advance           (advance),
      .code_len          (len_reg),
      .sec_len           (sec_len_reg),
      .quarter_mode      (quarter_mode),
      .apply_first       (state_reg == ST_APPLY1),
      .apply_second      (state_reg == ST_APPLY2),
      .upd_mask          (mb_reg[`ITZ_TRK_MB_MASK_LSB+:12]),
      .upd_int_len       (mb_reg[`ITZ_TRK_MB_INT_LEN_LSB+:5]),
      .upd_carr_freq     (mb_reg[`ITZ_TRK_MB_CARR_FREQ_LSB+:64]),
      .upd_carr_rate     (mb_reg[`ITZ_TRK_MB_CARR_RATE_LSB+:32]),
      .upd_carr_jerk     (mb_reg[`ITZ_TRK_MB_CARR_JERK_LSB+:32]),
      .upd_carr_phase    (mb_reg[`ITZ_TRK_MB_CARR_PHASE_LSB+:32]),
      .upd_code_chip     (mb_reg[`ITZ_TRK_MB_CODE_CHIP_LSB+:12]),
      .upd_code_frac     (mb_reg[`ITZ_TRK_MB_CODE_FRAC_LSB+:32]),
      .upd_code_freq     (mb_reg[`ITZ_TRK_MB_CODE_FREQ_LSB+:64]),
      .upd_code_rate     (mb_reg[`ITZ_TRK_MB_CODE_RATE_LSB+:32]),
      .upd_code_jerk     (mb_reg[`ITZ_TRK_MB_CODE_JERK_LSB+:32]),
      .upd_sec           (mb_reg[`ITZ_TRK_MB_SEC_LSB+:7]),
      .carr_acc_reg      (carr_acc),
      .carr_freq_reg     (carr_freq),
      .carr_rate_reg     (carr_rate),
      .carr_jerk_reg     (carr_jerk),
      .code_phase_reg    (code_phase),
      .code_freq_reg     (code_freq),
      .code_rate_reg     (code_rate),
      .code_jerk_reg     (code_jerk),
      .code_chip_reg     (chip),
      .sec_reg           (sec),
      .period_reg        (period),
      .int_len_reg       (int_len),
      .window_offset_reg (window_offset),
      .end_of_integration(end_of_integration)
  );

  itz_trk_corr u_corr (
      .clk          (clk),
      .rst_n        (rst_n),
      .acc_load     (load),
      .acc_init     (ctx_rd_data[`ITZ_TRK_CTX_ACC_LSB+:ACC_BITS]),
      .in_valid     (advance),
      .in_i         (head_sample[7:4]),
      .in_q         (head_sample[3:0]),
      .in_carr_index(carr_acc[63:58]),
      .in_tap_base  ({window_offset, code_phase[63:57]}),
      .in_last      (end_of_integration),
      .spacing      (spacing_reg),
      .window       (window_reg),
      .boc          (boc_reg),
      .acc          (acc),
      .dump_strobe  (corr_dump),
      .dump_acc     (corr_dump_acc),
      .busy         (corr_busy)
  );

  // Request the code window
  wire [12:0] chip_back = {1'b0, chip} - 13'd2;
  wire [11:0] window_start = chip_back[12] ? chip_back[11:0] + len_reg[11:0] : chip_back[11:0];
  assign code_req  = (state_reg == ST_LEN) || (state_reg == ST_WINDOW);
  assign code_slot = slot_reg;
  assign code_chip = (state_reg == ST_LEN) ? 12'd0 : window_start;

  // Compare the chips left to the next count end with the reach of one block
  wire [12:0] count_last = !quarter_mode ? len_reg - 13'd1 : (chip < 12'd1023) ? 13'd1022 :
      (chip < 12'd2046) ? 13'd2045 : (chip < 12'd3069) ? 13'd3068 : 13'd4091;
  wire [12:0] chips_left = count_last - {1'b0, chip};
  wire [12:0] block_chips = {4'd0, code_freq[63:55]} + 13'd2;
  wire [4:0] period_next = period + 5'd1;
  wire last_period = (period_next >= int_len);

  // Step the lane
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      run_done_reg <= 1'b0;
      word_count_reg <= 2'd0;
      read_pending_reg <= 1'b0;
      capture_pending_reg <= 1'b0;
      boundary_valid_reg <= 1'b0;
      acc_done_reg <= 1'b0;
      dump_valid_reg <= 1'b0;
      latch_valid_reg <= 1'b0;
      epoch_arm_reg <= 1'b0;
      mailbox_reg <= 1'b0;
      mode_changed_reg <= 1'b0;
      len_valid_reg <= 1'b0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (disp_valid) begin
            state_reg <= ST_LOAD;
          end
        end
        ST_LOAD: begin
          state_reg <= ctx_rd_data[`ITZ_TRK_CTX_LEN_VALID] ? ST_WINDOW : ST_LEN;
          len_valid_reg <= ctx_rd_data[`ITZ_TRK_CTX_LEN_VALID];
          mode_changed_reg <= 1'b0;
        end
        ST_LEN: begin
          if (code_ack) begin
            state_reg <= ST_WINDOW;
            len_valid_reg <= 1'b1;
          end
        end
        ST_WINDOW: begin
          if (code_ack) begin
            state_reg <= ST_RUN;
            run_done_reg <= 1'b0;
            word_count_reg <= 2'd0;
            read_pending_reg <= 1'b0;
          end
        end
        ST_RUN: begin
          if (split) begin
            state_reg <= ST_APPLY1;
            run_done_reg <= 1'b1;
          end else if (last_sample) begin
            state_reg <= ST_DRAIN;
            run_done_reg <= 1'b1;
          end
        end
        ST_APPLY1: begin
          state_reg   <= ST_APPLY2;
          mailbox_reg <= 1'b0;
          if (mb_reg[`ITZ_FLD_MODE] && (mb_reg[`ITZ_TRK_MB_MODE_LSB+:2] != mode_reg)) begin
            mode_changed_reg <= 1'b1;
          end
          if (mb_reg[`ITZ_FLD_SLOT] && (mb_reg[`ITZ_TRK_MB_SLOT_LSB+:6] != slot_reg)) begin
            len_valid_reg <= 1'b0;
          end
        end
        ST_APPLY2: begin
          state_reg <= ST_DRAIN;
        end
        ST_DRAIN: begin
          if (!corr_busy && !capture_pending_reg && drain_count_reg == 3'd0) begin
            state_reg <= ST_NEAR;
          end
        end
        ST_NEAR: begin
          state_reg <= ST_WB;
        end
        ST_WB: begin
          if (wb_grant) begin
            state_reg <= ST_IDLE;
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase

      // Track the sample buffer
      if (state_reg == ST_RUN) begin
        word_count_reg <= word_count_reg + {1'b0, read_pending_reg && ring_data_valid} -
            {1'b0, pop_word};
        if (issue_read) begin
          read_pending_reg <= 1'b1;
        end else if (ring_data_valid) begin
          read_pending_reg <= 1'b0;
        end
      end

      // Latch the dispatch flags
      if (state_reg == ST_IDLE && disp_valid) begin
        epoch_arm_reg <= disp_epoch_arm;
        mailbox_reg   <= disp_mailbox;
      end else if (advance && epoch_arm_reg && offset_reg[8:0] == epoch_offset_reg) begin
        epoch_arm_reg <= 1'b0;
      end

      // Capture the boundary state one cycle after the last sample
      if (advance && end_of_integration && !split) begin
        capture_pending_reg <= 1'b1;
      end else if (state_reg == ST_APPLY2) begin
        capture_pending_reg <= 1'b1;
      end else if (capture_pending_reg) begin
        capture_pending_reg <= 1'b0;
        boundary_valid_reg  <= 1'b1;
      end

      // Collect the dump from its two halves
      if (corr_dump) begin
        acc_done_reg <= 1'b1;
      end
      if (acc_done_reg && boundary_valid_reg && !dump_valid_reg) begin
        acc_done_reg <= 1'b0;
        boundary_valid_reg <= 1'b0;
        dump_valid_reg <= 1'b1;
      end else if (dump_valid_reg && dump_grant) begin
        dump_valid_reg <= 1'b0;
      end

      // Hold the epoch latch until granted
      if (advance && epoch_arm_reg && offset_reg[8:0] == epoch_offset_reg) begin
        latch_valid_reg <= 1'b1;
      end else if (latch_grant) begin
        latch_valid_reg <= 1'b0;
      end
    end
  end

  // Take the dispatch and walk the block
  always @(posedge clk) begin
    if (state_reg == ST_IDLE && disp_valid) begin
      ch_reg <= disp_ch;
      gen_reg <= disp_gen;
      block_reg <= disp_block;
      epoch_offset_reg <= disp_epoch_offset;
      offset_reg <= {1'b0, disp_offset};
      read_word_reg <= {1'b0, disp_offset[8:3]};
      sample_index_reg <= disp_offset[2:0];
      word_head_reg <= 1'b0;
    end else if (state_reg == ST_RUN) begin
      if (issue_read) begin
        read_word_reg <= read_word_reg + 7'd1;
      end
      if (advance) begin
        offset_reg <= offset_reg + 10'd1;
        sample_index_reg <= sample_index_reg + 3'd1;
        if (pop_word) begin
          word_head_reg <= ~word_head_reg;
        end
      end
    end
  end

  // Store returning ring words behind the head
  wire word_tail = word_head_reg ^ word_count_reg[0];
  always @(posedge clk) begin
    if (state_reg == ST_RUN && read_pending_reg && ring_data_valid) begin
      word_reg[word_tail] <= ring_data;
    end
  end

  // Load settings from the context, the mailbox and the code service
  always @(posedge clk) begin
    if (load) begin
      mode_reg <= ctx_rd_data[`ITZ_TRK_CTX_MODE_LSB+:2];
      slot_reg <= ctx_rd_data[`ITZ_TRK_CTX_SLOT_LSB+:6];
      spacing_reg <= ctx_rd_data[`ITZ_TRK_CTX_SPACING_LSB+:16];
      len_reg <= ctx_rd_data[`ITZ_TRK_CTX_LEN_LSB+:13];
      mb_reg <= mb_rd_data;
    end else if (state_reg == ST_APPLY1) begin
      if (mb_reg[`ITZ_FLD_MODE]) begin
        mode_reg <= mb_reg[`ITZ_TRK_MB_MODE_LSB+:2];
      end
      if (mb_reg[`ITZ_FLD_SLOT]) begin
        slot_reg <= mb_reg[`ITZ_TRK_MB_SLOT_LSB+:6];
      end
      if (mb_reg[`ITZ_FLD_SPACING]) begin
        spacing_reg <= mb_reg[`ITZ_TRK_MB_SPACING_LSB+:16];
      end
    end
    if (code_ack && state_reg == ST_LEN) begin
      len_reg <= code_len;
    end
    if (code_ack && state_reg == ST_WINDOW) begin
      window_reg <= code_window;
      boc_reg <= code_boc;
      sec_len_reg <= code_sec_len;
    end
  end

  // Capture the boundary state and build the dump
  always @(posedge clk) begin
    if (advance && end_of_integration) begin
      boundary_sample_reg <= {block_reg, 9'd0} + {{(`ITZ_SIDX_W - 10) {1'b0}}, offset_reg} +
          {{(`ITZ_SIDX_W - 1) {1'b0}}, 1'b1};
      boundary_mode_reg <= mode_reg;
    end
    if (capture_pending_reg) begin
      boundary_frac_reg  <= code_phase;
      boundary_epoch_reg <= !quarter_mode || (chip == 12'd3069);
    end
    if (corr_dump) begin
      acc_done_value_reg <= corr_dump_acc;
    end
    if (acc_done_reg && boundary_valid_reg && !dump_valid_reg) begin
      dump_reg <= {
        boundary_epoch_reg,
        boc_reg,
        dump_ch_field,
        gen_reg,
        boundary_mode_reg,
        boundary_sample_reg,
        boundary_frac_reg,
        acc_done_value_reg
      };
    end
  end

  // Capture the epoch latch
  always @(posedge clk) begin
    if (advance && epoch_arm_reg && offset_reg[8:0] == epoch_offset_reg) begin
      latch_reg <= {
        carr_freq, carr_acc[95:64], carr_acc[63:32], 11'd0, mode_reg, sec, chip, code_phase[63:32]
      };
    end
  end

  // Compute the near flag and wait for the drain
  always @(posedge clk) begin
    if (state_reg == ST_NEAR) begin
      near_reg <= last_period && (chips_left < block_chips);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_count_reg <= 3'd0;
    end else if (state_reg == ST_APPLY2 || last_sample) begin
      drain_count_reg <= 3'd2;
    end else if (drain_count_reg != 3'd0) begin
      drain_count_reg <= drain_count_reg - 3'd1;
    end
  end

  assign busy = (state_reg != ST_IDLE);
  assign dump_req = dump_valid_reg;
  assign dump_data = dump_reg;
  assign latch_req = latch_valid_reg;
  assign latch_ch = ch_reg;
  assign latch_data = latch_reg;
  assign mb_clear = (state_reg == ST_APPLY1);
  assign lane_ch = ch_reg;

  // Write back once the dump and the latch have left
  assign wb_req = (state_reg == ST_WB) && !dump_valid_reg && !acc_done_reg && !latch_valid_reg;
  assign wb_ctx = {
    len_valid_reg,
    len_reg,
    mode_reg,
    slot_reg,
    spacing_reg,
    int_len,
    period,
    sec,
    chip,
    code_jerk,
    code_rate,
    code_freq,
    code_phase,
    carr_jerk,
    carr_rate,
    carr_freq,
    carr_acc,
    acc
  };
  assign wb_next_offset = offset_reg;
  assign wb_near = near_reg;
  assign wb_mode_changed = mode_changed_reg;
  assign wb_slot = slot_reg;

endmodule
