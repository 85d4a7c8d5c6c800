// Resampler and snapshot

`include "itz_defs.vh"

module itz_rsmp (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   smp_valid,
    input  wire [            3:0] smp_i,
    input  wire [            3:0] smp_q,
    input  wire [`ITZ_SIDX_W-1:0] smp_count,
    input  wire [           31:0] cfg_sb_freq,
    input  wire [           31:0] cfg_rate,
    input  wire [            3:0] cfg_shift,
    input  wire [           31:0] epoch_count,
    input  wire                   snap_cmd_valid,
    input  wire [           13:0] snap_cmd_words,
    input  wire                   search_busy,
    output wire                   snap_busy,
    output wire                   snap_done,
    output wire                   snap_refused,
    output wire                   snap_valid,
    output wire [           13:0] snap_words,
    output wire [           31:0] snap_tag_epoch,
    output wire [`ITZ_SIDX_W-1:0] snap_tag_sample,
    output wire [           31:0] snap_tag_phase,
    input  wire                   snap_rd_en,
    input  wire [           12:0] snap_rd_addr,
    output wire [           63:0] snap_rd_data
);

  localparam integer SIDX_W = `ITZ_SIDX_W;
  localparam integer PHASE_W = `ITZ_PHASE_W;
  localparam integer SMP_W = `ITZ_SMP_W;
  localparam integer TABLE_W = 6;
  localparam integer SUM_W = SMP_W + TABLE_W + 1;
  localparam integer ACC_W = 18;
  localparam integer ROUND_W = 20;
  localparam integer WORD_W = `ITZ_RING_WORD_W;
  localparam integer ADDR_W = `ITZ_SNAP_WORDS_LOG2;
  localparam integer OUT_COUNT_W = ADDR_W + 4;
  localparam [13:0] MAX_WORDS = 14'd8192;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ARM = 3'd1;
  localparam [2:0] ST_START = 3'd2;
  localparam [2:0] ST_RUN = 3'd3;
  localparam [2:0] ST_DRAIN = 3'd4;

  // Restart both NCOs and the accumulator at index zero
  wire restart = smp_valid && (smp_count == {SIDX_W{1'b0}});

  // Step the sideband NCO
  reg [PHASE_W-1:0] sb_phase_reg;
  wire [PHASE_W-1:0] sb_base = restart ? {PHASE_W{1'b0}} : sb_phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sb_phase_reg <= {PHASE_W{1'b0}};
    end else if (smp_valid) begin
      sb_phase_reg <= sb_base + cfg_sb_freq;
    end
  end

  // Step the rate NCO, whose carry ends the output period
  reg  [PHASE_W-1:0] rate_phase_reg;
  wire [PHASE_W-1:0] rate_base = restart ? {PHASE_W{1'b0}} : rate_phase_reg;
  wire [  PHASE_W:0] rate_sum = {1'b0, rate_base} + {1'b0, cfg_rate};
  wire               dump = rate_sum[PHASE_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      rate_phase_reg <= {PHASE_W{1'b0}};
    end else if (smp_valid) begin
      rate_phase_reg <= rate_sum[PHASE_W-1:0];
    end
  end

  // Control the capture
  reg [2:0] state_reg;
  reg [OUT_COUNT_W-1:0] remaining_reg;
  reg refused_reg;
  reg done_reg;
  reg valid_reg;
  reg [13:0] words_reg;
  reg [31:0] tag_epoch_reg;
  reg [SIDX_W-1:0] tag_sample_reg;
  reg [PHASE_W-1:0] tag_phase_reg;
  wire write_last;

  wire capturing = (state_reg == ST_START) || (state_reg == ST_RUN);
  wire take_sample = smp_valid && capturing;
  wire last_dump = take_sample && dump && (remaining_reg == {{(OUT_COUNT_W - 1) {1'b0}}, 1'b1});
  wire command_refused = snap_cmd_valid && (search_busy || (state_reg != ST_IDLE));
  wire command_taken = snap_cmd_valid && !search_busy && (state_reg == ST_IDLE);

  // Clip the length to the snapshot, zero meaning all of it
  wire [13:0] command_words = ((snap_cmd_words == 14'd0) || (snap_cmd_words > MAX_WORDS)) ?
      MAX_WORDS : snap_cmd_words;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      remaining_reg  <= {OUT_COUNT_W{1'b0}};
      refused_reg    <= 1'b0;
      done_reg       <= 1'b0;
      valid_reg      <= 1'b0;
      words_reg      <= 14'd0;
      tag_epoch_reg  <= 32'd0;
      tag_sample_reg <= {SIDX_W{1'b0}};
      tag_phase_reg  <= {PHASE_W{1'b0}};
    end else begin
      refused_reg <= command_refused;
      done_reg    <= 1'b0;

      if (take_sample && dump) begin
        remaining_reg <= remaining_reg - 1'b1;
      end

      case (state_reg)
        ST_IDLE: begin
          if (command_taken) begin
            state_reg     <= ST_ARM;
            remaining_reg <= {command_words, 3'b000};
            valid_reg     <= 1'b0;
            words_reg     <= command_words;
          end
        end
        ST_ARM: begin
          if (smp_valid && dump) begin
            state_reg <= ST_START;
          end
        end
        ST_START: begin
          if (smp_valid) begin
            tag_epoch_reg  <= epoch_count;
            tag_sample_reg <= smp_count;
            tag_phase_reg  <= rate_base;
            state_reg      <= last_dump ? ST_DRAIN : ST_RUN;
          end
        end
        ST_RUN: begin
          if (last_dump) begin
            state_reg <= ST_DRAIN;
          end
        end
        default: begin
          if (write_last) begin
            state_reg <= ST_IDLE;
            done_reg  <= 1'b1;
            valid_reg <= 1'b1;
          end
        end
      endcase
    end
  end

  assign snap_busy       = (state_reg != ST_IDLE);
  assign snap_done       = done_reg;
  assign snap_refused    = refused_reg;
  assign snap_valid      = valid_reg;
  assign snap_words      = words_reg;
  assign snap_tag_epoch  = tag_epoch_reg;
  assign snap_tag_sample = tag_sample_reg;
  assign snap_tag_phase  = tag_phase_reg;

  // Register the sample, table index and period flags
  reg                    s0_valid_reg;
  reg                    s0_restart_reg;
  reg                    s0_dump_reg;
  reg                    s0_capture_reg;
  reg                    s0_last_reg;
  reg signed [SMP_W-1:0] s0_i_reg;
  reg signed [SMP_W-1:0] s0_q_reg;
  reg        [      5:0] s0_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s0_valid_reg <= 1'b0;
    end else begin
      s0_valid_reg <= smp_valid;
    end
  end

  always @(posedge clk) begin
    if (smp_valid) begin
      s0_restart_reg <= restart;
      s0_dump_reg    <= dump;
      s0_capture_reg <= capturing;
      s0_last_reg    <= last_dump;
      s0_i_reg       <= $signed(smp_i);
      s0_q_reg       <= $signed(smp_q);
      s0_index_reg   <= sb_base[PHASE_W-1-:6];
    end
  end

  // Wipe off the sideband carrier
  wire                    mix_valid;
  wire                    mix_restart;
  wire                    mix_dump;
  wire                    mix_capture;
  wire                    mix_last;
  wire signed [SUM_W-1:0] mix_i;
  wire signed [SUM_W-1:0] mix_q;

  itz_wipe_mix #(
      .VALUE_W(SMP_W),
      .TABLE_W(TABLE_W),
      .SIDE_W (4)
  ) u_mix (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (s0_valid_reg),
      .in_i     (s0_i_reg),
      .in_q     (s0_q_reg),
      .in_index (s0_index_reg),
      .in_side  ({s0_restart_reg, s0_dump_reg, s0_capture_reg, s0_last_reg}),
      .out_valid(mix_valid),
      .out_i    (mix_i),
      .out_q    (mix_q),
      .out_side ({mix_restart, mix_dump, mix_capture, mix_last})
  );

  // Accumulate and dump
  reg signed [ACC_W-1:0] acc_i_reg;
  reg signed [ACC_W-1:0] acc_q_reg;
  reg out_valid_reg;
  reg out_last_reg;
  reg signed [ACC_W-1:0] out_i_reg;
  reg signed [ACC_W-1:0] out_q_reg;

  wire signed [ACC_W-1:0] acc_i_base = mix_restart ? $signed({ACC_W{1'b0}}) : acc_i_reg;
  wire signed [ACC_W-1:0] acc_q_base = mix_restart ? $signed({ACC_W{1'b0}}) : acc_q_reg;
  wire signed [ACC_W-1:0] acc_i_sum = acc_i_base + $signed(
      {{(ACC_W - SUM_W) {mix_i[SUM_W-1]}}, mix_i}
  );
  wire signed [ACC_W-1:0] acc_q_sum = acc_q_base + $signed(
      {{(ACC_W - SUM_W) {mix_q[SUM_W-1]}}, mix_q}
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_i_reg     <= {ACC_W{1'b0}};
      acc_q_reg     <= {ACC_W{1'b0}};
      out_valid_reg <= 1'b0;
      out_last_reg  <= 1'b0;
    end else begin
      out_valid_reg <= mix_valid && mix_dump && mix_capture;
      out_last_reg  <= mix_valid && mix_last;
      if (mix_valid) begin
        acc_i_reg <= mix_dump ? $signed({ACC_W{1'b0}}) : acc_i_sum;
        acc_q_reg <= mix_dump ? $signed({ACC_W{1'b0}}) : acc_q_sum;
      end
    end
  end

  always @(posedge clk) begin
    if (mix_valid && mix_dump) begin
      out_i_reg <= acc_i_sum;
      out_q_reg <= acc_q_sum;
    end
  end

  // Requantize to 4+4 bits
  wire [3:0] requant_i;
  wire [3:0] requant_q;

  itz_fe_requant #(
      .IN_W   (ACC_W),
      .ROUND_W(ROUND_W)
  ) u_requant_i (
      .value (out_i_reg),
      .shift (cfg_shift),
      .result(requant_i)
  );

  itz_fe_requant #(
      .IN_W   (ACC_W),
      .ROUND_W(ROUND_W)
  ) u_requant_q (
      .value (out_q_reg),
      .shift (cfg_shift),
      .result(requant_q)
  );

  reg       rs_valid_reg;
  reg       rs_last_reg;
  reg [7:0] rs_sample_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rs_valid_reg <= 1'b0;
      rs_last_reg  <= 1'b0;
    end else begin
      rs_valid_reg <= out_valid_reg;
      rs_last_reg  <= out_last_reg;
    end
  end

  always @(posedge clk) begin
    if (out_valid_reg) begin
      rs_sample_reg <= {requant_i, requant_q};
    end
  end

  // Pack eight samples a word
  reg  [WORD_W-9:0] pack_reg;
  reg  [       2:0] lane_reg;
  reg  [ADDR_W-1:0] wr_addr_reg;
  wire [WORD_W-1:0] snap_word = {rs_sample_reg, pack_reg};
  wire              snap_write = rs_valid_reg && (lane_reg == 3'd7);

  assign write_last = rs_valid_reg && rs_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_reg    <= 3'd0;
      wr_addr_reg <= {ADDR_W{1'b0}};
    end else if (command_taken) begin
      lane_reg    <= 3'd0;
      wr_addr_reg <= {ADDR_W{1'b0}};
    end else if (rs_valid_reg) begin
      lane_reg <= lane_reg + 1'b1;
      if (snap_write) begin
        wr_addr_reg <= wr_addr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rs_valid_reg) begin
      pack_reg <= snap_word[WORD_W-1:8];
    end
  end

  // A capture write takes the single port, so a read in the same cycle is lost.
  // The coarse search reads only while no capture runs.
  itz_ram_1rw #(
      .WIDTH (WORD_W),
      .DEPTH (1 << ADDR_W),
      .ADDR_W(ADDR_W)
  ) u_snapshot (
      .clk  (clk),
      .en   (snap_write || snap_rd_en),
      .we   (snap_write),
      .addr (snap_write ? wr_addr_reg : snap_rd_addr),
      .wdata(snap_word),
      .rdata(snap_rd_data)
  );

endmodule
