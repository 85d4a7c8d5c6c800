// Residual Doppler transform client

module itz_facq_resid (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         start,
    input  wire         cancel,
    input  wire [  3:0] nf_log2,
    input  wire [  4:0] nb,
    input  wire [  9:0] length,
    input  wire [  4:0] edge_b0,
    input  wire [  1:0] tap,
    input  wire [ 31:0] phase_step,
    input  wire         polarity,
    input  wire [511:0] data_bits,
    output wire         rd_en,
    output wire [  9:0] rd_addr,
    input  wire [ 95:0] rd_data,
    output wire         fft_job_valid,
    input  wire         fft_job_ready,
    output wire [  3:0] fft_job_log2n,
    output wire [  8:0] fft_job_batch,
    output wire         fft_job_inverse,
    output wire         fft_job_abort,
    output wire         fft_in_valid,
    input  wire         fft_in_ready,
    output wire [143:0] fft_in_data,
    input  wire         fft_out_valid,
    output wire         fft_out_ready,
    input  wire [143:0] fft_out_data,
    // Only the ten low bits of each lane index are used, because a job holds one transform
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 55:0] fft_out_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         fft_out_last,
    input  wire [  4:0] fft_out_exp,
    input  wire         fft_done,
    output wire         busy,
    output reg          done,
    output reg          aborted,
    output reg  [ 63:0] peak_power,
    output reg  [  9:0] peak_bin,
    output reg  [  1:0] peak_step,
    output reg  [ 39:0] energy
);

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_INIT = 4'd1;
  localparam [3:0] ST_JOB = 4'd2;
  localparam [3:0] ST_ISSUE = 4'd3;
  localparam [3:0] ST_WAIT = 4'd4;
  localparam [3:0] ST_SEND = 4'd5;
  localparam [3:0] ST_COLLECT = 4'd6;
  localparam [3:0] ST_NEIGH = 4'd7;
  localparam [3:0] ST_FINISH = 4'd8;
  localparam [3:0] ST_DRAIN = 4'd9;

  localparam integer DEPTH = 10;
  localparam integer SAMPLE_W = 15;
  localparam integer POWER_W = 36;
  localparam [SAMPLE_W-1:0] SAMPLE_MAX = 15'sd16383;
  localparam [SAMPLE_W-1:0] SAMPLE_MIN = -15'sd16383;

  reg [3:0] state_reg;
  reg [9:0] mask_reg;
  reg [9:0] quarter_reg;
  reg [9:0] lane_offset_reg[0:3];
  reg [10:0] window_reg;
  reg [9:0] count_reg;
  reg [4:0] count_rem_reg;
  reg [9:0] count_bit_reg;
  reg [9:0] lane_bit_reg[0:3];
  reg [4:0] lane_rem_reg[0:3];
  reg [7:0] beat_reg;
  reg [1:0] lane_reg;
  reg [2:0] filled_reg;
  reg [143:0] beat_data_reg;
  reg job_live_reg;
  reg done_seen_reg;
  reg abort_pulse_reg;
  reg last_seen_reg;

  // Sample pipeline registers
  /* verilator lint_off UNUSEDSIGNAL */
  reg [DEPTH-1:0] pipe_valid_reg;
  reg [1:0] pipe_lane_reg[0:DEPTH-1];
  reg [DEPTH-1:0] pipe_active_reg;
  reg [DEPTH-1:0] pipe_negate_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [12:0] v_reg;
  reg [19:0] v_square_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] psi_reg;
  reg [34:0] psi_low_reg;
  reg [24:0] psi_high_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [15:0] r_i_reg;
  reg signed [15:0] r_q_reg;
  reg signed [15:0] r3_i_reg;
  reg signed [15:0] r3_q_reg;
  reg signed [15:0] r4_i_reg;
  reg signed [15:0] r4_q_reg;
  reg signed [15:0] cos_reg;
  reg signed [15:0] sin_reg;
  reg signed [31:0] prod_ic_reg;
  reg signed [31:0] prod_qs_reg;
  reg signed [31:0] prod_qc_reg;
  reg signed [31:0] prod_is_reg;
  reg signed [32:0] y_i_reg;
  reg signed [32:0] y_q_reg;
  reg signed [SAMPLE_W-1:0] x_i_reg;
  reg signed [SAMPLE_W-1:0] x_q_reg;
  reg signed [SAMPLE_W-1:0] x2_i_reg;
  reg signed [SAMPLE_W-1:0] x2_q_reg;
  reg signed [SAMPLE_W-1:0] x3_i_reg;
  reg signed [SAMPLE_W-1:0] x3_q_reg;
  reg [29:0] x_square_i_reg;
  reg [29:0] x_square_q_reg;
  reg [29:0] x_energy_reg;

  // Output serializer registers
  reg [143:0] out_data_reg;
  reg [39:0] out_index_reg;
  reg [4:0] out_exp_reg;
  reg [2:0] out_left_reg;
  reg power_valid_reg;
  reg signed [35:0] square_i_reg;
  reg signed [35:0] square_q_reg;
  reg [9:0] power_bin_reg;
  reg [4:0] power_exp_reg;
  reg align_valid_reg;
  reg [POWER_W-1:0] power_reg;
  reg [9:0] align_bin_reg;
  reg [4:0] align_exp_reg;
  reg have_peak_reg;
  reg [2:0] neigh_reg;
  reg [POWER_W-1:0] upper_power_reg;

  wire [1:0] issue_lane = lane_reg;
  wire [9:0] issue_m = {2'b00, beat_reg} + lane_offset_reg[issue_lane];
  wire issue_active = {1'b0, issue_m} < window_reg;
  wire [9:0] issue_bit = lane_bit_reg[issue_lane];
  wire [4:0] issue_rem = lane_rem_reg[issue_lane];
  wire issue_fire = (state_reg == ST_ISSUE);
  wire signed [12:0] issue_v = $signed({2'b00, issue_m, 1'b1}) - $signed({3'b000, length});

  wire [15:0] table_cos;
  wire [15:0] table_sin;
  wire [31:0] tap_word = rd_data[32*tap+:32];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [34:0] psi_low_full = {{3{phase_step[31]}}, phase_step} * {25'd0, v_square_reg[9:0]};
  wire [24:0] psi_high_full = phase_step[24:0] * {15'd0, v_square_reg[19:10]};
  wire [34:0] psi_full = psi_low_reg + {psi_high_reg, 10'd0};
  wire signed [32:0] y_i_round = y_i_reg + 33'sd65536;
  wire signed [32:0] y_q_round = y_q_reg + 33'sd65536;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [15:0] y_i_shift = y_i_round[32:17];
  wire signed [15:0] y_q_shift = y_q_round[32:17];

  wire [35:0] lane_word = out_data_reg[35:0];
  wire signed [17:0] out_i = lane_word[35:18];
  wire signed [17:0] out_q = lane_word[17:0];
  wire [99:0] power_shifted = {64'd0, power_reg} << {align_exp_reg, 1'b0};
  wire [63:0] power_aligned = (|power_shifted[99:64]) ? {64{1'b1}} : power_shifted[63:0];
  wire                 peak_better = !have_peak_reg || (power_aligned > peak_power) ||
      ((power_aligned == peak_power) && (align_bin_reg < peak_bin));

  wire power_we = align_valid_reg;
  wire [          9:0] power_rd_addr = (neigh_reg == 3'd0) ? ((peak_bin + 10'd1) & mask_reg) :
      ((peak_bin - 10'd1) & mask_reg);
  wire power_rd_en = (state_reg == ST_NEIGH) && (neigh_reg < 3'd2);
  wire [POWER_W-1:0] power_rd_data;

  integer i;

  assign busy = (state_reg != ST_IDLE);
  assign rd_en = issue_fire && issue_active;
  assign rd_addr = {5'd0, edge_b0} + issue_m;
  assign fft_job_valid = (state_reg == ST_JOB);
  assign fft_job_log2n = nf_log2;
  assign fft_job_batch = 9'd1;
  assign fft_job_inverse = 1'b0;
  assign fft_job_abort = abort_pulse_reg;
  assign fft_in_valid = (state_reg == ST_SEND);
  assign fft_in_data = beat_data_reg;
  assign fft_out_ready = (state_reg == ST_COLLECT) && (out_left_reg == 3'd0) && !last_seen_reg;

  itz_facq_sincos u_sincos (
      .index    (psi_reg[31:24]),
      .cos_value(table_cos),
      .sin_value(table_sin)
  );

  itz_ram_1r1w #(
      .WIDTH (POWER_W),
      .DEPTH (1024),
      .ADDR_W(10)
  ) u_power_ram (
      .clk    (clk),
      .wr_en  (power_we),
      .wr_addr(align_bin_reg),
      .wr_data(power_reg),
      .rd_en  (power_rd_en),
      .rd_addr(power_rd_addr),
      .rd_data(power_rd_data)
  );

  // Sequence the job
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      mask_reg <= 10'd0;
      quarter_reg <= 10'd0;
      window_reg <= 11'd0;
      count_reg <= 10'd0;
      count_rem_reg <= 5'd0;
      count_bit_reg <= 10'd0;
      beat_reg <= 8'd0;
      lane_reg <= 2'd0;
      filled_reg <= 3'd0;
      beat_data_reg <= 144'd0;
      job_live_reg <= 1'b0;
      done_seen_reg <= 1'b0;
      abort_pulse_reg <= 1'b0;
      last_seen_reg <= 1'b0;
      done <= 1'b0;
      aborted <= 1'b0;
      energy <= 40'd0;
      neigh_reg <= 3'd0;
      upper_power_reg <= {POWER_W{1'b0}};
      peak_step <= 2'd0;
      for (i = 0; i < 4; i = i + 1) begin
        lane_bit_reg[i] <= 10'd0;
        lane_rem_reg[i] <= 5'd0;
        lane_offset_reg[i] <= 10'd0;
      end
    end else begin
      done <= 1'b0;
      abort_pulse_reg <= 1'b0;
      if (fft_done && job_live_reg) begin
        done_seen_reg <= 1'b1;
      end

      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            mask_reg <= (10'd1 << nf_log2) - 10'd1;
            quarter_reg <= 10'd1 << (nf_log2 - 4'd2);
            for (i = 0; i < 4; i = i + 1) begin
              lane_offset_reg[i] <= i[9:0] << (nf_log2 - 4'd2);
            end
            window_reg <= ({1'b0, length} < (11'd1 << nf_log2)) ? {1'b0, length} :
                (11'd1 << nf_log2);
            count_reg <= 10'd0;
            count_rem_reg <= 5'd0;
            count_bit_reg <= 10'd0;
            lane_bit_reg[0] <= 10'd0;
            lane_rem_reg[0] <= 5'd0;
            energy <= 40'd0;
            aborted <= 1'b0;
            done_seen_reg <= 1'b0;
            last_seen_reg <= 1'b0;
            state_reg <= ST_INIT;
          end
        end

        // Find bit and position of the first sample of lanes 1 to 3
        ST_INIT: begin
          if (count_reg == quarter_reg) begin
            lane_bit_reg[1] <= count_bit_reg;
            lane_rem_reg[1] <= count_rem_reg;
          end
          if (count_reg == {quarter_reg[8:0], 1'b0}) begin
            lane_bit_reg[2] <= count_bit_reg;
            lane_rem_reg[2] <= count_rem_reg;
          end
          if (count_reg == quarter_reg + {quarter_reg[8:0], 1'b0}) begin
            lane_bit_reg[3] <= count_bit_reg;
            lane_rem_reg[3] <= count_rem_reg;
            beat_reg <= 8'd0;
            lane_reg <= 2'd0;
            state_reg <= cancel ? ST_FINISH : ST_JOB;
            aborted <= cancel;
          end
          count_reg <= count_reg + 10'd1;
          if (count_rem_reg == nb - 5'd1) begin
            count_rem_reg <= 5'd0;
            count_bit_reg <= count_bit_reg + 10'd1;
          end else begin
            count_rem_reg <= count_rem_reg + 5'd1;
          end
        end

        // Request the transform
        ST_JOB: begin
          if (fft_job_ready) begin
            job_live_reg <= 1'b1;
            state_reg <= ST_ISSUE;
          end
        end

        // Issue the four samples of one beat
        ST_ISSUE: begin
          if (issue_rem == nb - 5'd1) begin
            lane_rem_reg[issue_lane] <= 5'd0;
            lane_bit_reg[issue_lane] <= issue_bit + 10'd1;
          end else begin
            lane_rem_reg[issue_lane] <= issue_rem + 5'd1;
          end
          lane_reg <= lane_reg + 2'd1;
          if (lane_reg == 2'd3) begin
            state_reg <= ST_WAIT;
          end
        end

        ST_WAIT: begin
          if (cancel) begin
            abort_pulse_reg <= 1'b1;
            state_reg <= ST_DRAIN;
          end else if (filled_reg == 3'd4) begin
            state_reg <= ST_SEND;
          end
        end

        ST_SEND: begin
          if (fft_in_ready) begin
            beat_reg <= beat_reg + 8'd1;
            if ({2'b00, beat_reg} == quarter_reg - 10'd1) begin
              state_reg <= ST_COLLECT;
            end else begin
              state_reg <= ST_ISSUE;
            end
          end
        end

        ST_COLLECT: begin
          if (cancel) begin
            abort_pulse_reg <= 1'b1;
            state_reg <= ST_DRAIN;
          end else if (fft_out_valid && fft_out_ready && fft_out_last) begin
            last_seen_reg <= 1'b1;
          end else if (last_seen_reg && (out_left_reg == 3'd0) && !power_valid_reg &&
                       !align_valid_reg && done_seen_reg) begin
            job_live_reg <= 1'b0;
            neigh_reg <= 3'd0;
            state_reg <= ST_NEIGH;
          end
        end

        // Read the powers beside the peak
        ST_NEIGH: begin
          neigh_reg <= neigh_reg + 3'd1;
          if (neigh_reg == 3'd1) begin
            upper_power_reg <= power_rd_data;
          end
          if (neigh_reg == 3'd2) begin
            if (upper_power_reg > power_rd_data) begin
              peak_step <= 2'b01;
            end else if (upper_power_reg < power_rd_data) begin
              peak_step <= 2'b11;
            end else begin
              peak_step <= 2'b00;
            end
            state_reg <= ST_FINISH;
          end
        end

        // Wait for the engine to close an aborted job
        ST_DRAIN: begin
          if (done_seen_reg || (fft_done && job_live_reg)) begin
            job_live_reg <= 1'b0;
            aborted <= 1'b1;
            state_reg <= ST_FINISH;
          end
        end

        ST_FINISH: begin
          done <= 1'b1;
          state_reg <= ST_IDLE;
        end

        default: state_reg <= ST_IDLE;
      endcase

      // Assemble the beat
      if (state_reg == ST_ISSUE && lane_reg == 2'd0) begin
        filled_reg <= 3'd0;
      end else if (pipe_valid_reg[DEPTH-1]) begin
        filled_reg <= filled_reg + 3'd1;
        beat_data_reg[36*pipe_lane_reg[DEPTH-1]+:36] <= {
          {3{x3_i_reg[SAMPLE_W-1]}}, x3_i_reg, {3{x3_q_reg[SAMPLE_W-1]}}, x3_q_reg
        };
        energy <= energy + {10'd0, x_energy_reg};
      end
    end
  end

  // Wipe rate and data from one sample a cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid_reg  <= {DEPTH{1'b0}};
      pipe_active_reg <= {DEPTH{1'b0}};
      pipe_negate_reg <= {DEPTH{1'b0}};
      for (i = 0; i < DEPTH; i = i + 1) begin
        pipe_lane_reg[i] <= 2'd0;
      end
      v_reg <= 13'sd0;
      v_square_reg <= 20'd0;
      psi_reg <= 32'd0;
      psi_low_reg <= 35'd0;
      psi_high_reg <= 25'd0;
      r_i_reg <= 16'sd0;
      r_q_reg <= 16'sd0;
      r3_i_reg <= 16'sd0;
      r3_q_reg <= 16'sd0;
      r4_i_reg <= 16'sd0;
      r4_q_reg <= 16'sd0;
      cos_reg <= 16'sd0;
      sin_reg <= 16'sd0;
      prod_ic_reg <= 32'sd0;
      prod_qs_reg <= 32'sd0;
      prod_qc_reg <= 32'sd0;
      prod_is_reg <= 32'sd0;
      y_i_reg <= 33'sd0;
      y_q_reg <= 33'sd0;
      x_i_reg <= {SAMPLE_W{1'b0}};
      x_q_reg <= {SAMPLE_W{1'b0}};
      x2_i_reg <= {SAMPLE_W{1'b0}};
      x2_q_reg <= {SAMPLE_W{1'b0}};
      x3_i_reg <= {SAMPLE_W{1'b0}};
      x3_q_reg <= {SAMPLE_W{1'b0}};
      x_square_i_reg <= 30'd0;
      x_square_q_reg <= 30'd0;
      x_energy_reg <= 30'd0;
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[DEPTH-2:0], issue_fire};
      pipe_active_reg <= {pipe_active_reg[DEPTH-2:0], issue_active};
      pipe_negate_reg <= {
        pipe_negate_reg[DEPTH-2:0], data_bits[issue_bit[8:0]] ^ (polarity & issue_bit[0])
      };
      pipe_lane_reg[0] <= issue_lane;
      for (i = 1; i < DEPTH; i = i + 1) begin
        pipe_lane_reg[i] <= pipe_lane_reg[i-1];
      end

      // Stage 1: position in the window
      v_reg <= issue_v;

      // Stage 2: square of the position
      v_square_reg <= v_reg * v_reg;

      // Stage 3: chirp phase partial products, RAM data arrives
      // The phase product is split on the square to keep one multiply per cycle.
      psi_low_reg <= psi_low_full;
      psi_high_reg <= psi_high_full;
      r_i_reg <= tap_word[31:16];
      r_q_reg <= tap_word[15:0];

      // Stage 4: chirp phase
      psi_reg <= psi_full[34:3];
      r3_i_reg <= r_i_reg;
      r3_q_reg <= r_q_reg;

      // Stage 5: table look-up
      cos_reg <= table_cos;
      sin_reg <= table_sin;
      r4_i_reg <= r3_i_reg;
      r4_q_reg <= r3_q_reg;

      // Stage 6: products
      prod_ic_reg <= r4_i_reg * cos_reg;
      prod_qs_reg <= r4_q_reg * sin_reg;
      prod_qc_reg <= r4_q_reg * cos_reg;
      prod_is_reg <= r4_i_reg * sin_reg;

      // Stage 7: sums
      y_i_reg <= prod_ic_reg + prod_qs_reg;
      y_q_reg <= prod_qc_reg - prod_is_reg;

      // Stage 8: round, clamp and sign
      if (!pipe_active_reg[6]) begin
        x_i_reg <= {SAMPLE_W{1'b0}};
        x_q_reg <= {SAMPLE_W{1'b0}};
      end else begin
        x_i_reg <= sample_value(y_i_shift, pipe_negate_reg[6]);
        x_q_reg <= sample_value(y_q_shift, pipe_negate_reg[6]);
      end

      // Stage 9: squares
      x_square_i_reg <= x_i_reg * x_i_reg;
      x_square_q_reg <= x_q_reg * x_q_reg;
      x2_i_reg <= x_i_reg;
      x2_q_reg <= x_q_reg;

      // Stage 10: energy
      x_energy_reg <= x_square_i_reg + x_square_q_reg;
      x3_i_reg <= x2_i_reg;
      x3_q_reg <= x2_q_reg;
    end
  end

  // Clamp to the transform input range and apply the data sign
  function automatic [SAMPLE_W-1:0] sample_value;
    input signed [15:0] value;
    input negate;
    reg [SAMPLE_W-1:0] clamped;
    begin
      if (value > $signed({1'b0, SAMPLE_MAX})) begin
        clamped = SAMPLE_MAX;
      end else if (value < $signed({SAMPLE_MIN[SAMPLE_W-1], SAMPLE_MIN})) begin
        clamped = SAMPLE_MIN;
      end else begin
        clamped = value[SAMPLE_W-1:0];
      end
      sample_value = negate ? (~clamped + 1'b1) : clamped;
    end
  endfunction


  // Power of each output bin and the job peak
  always @(posedge clk) begin
    if (!rst_n) begin
      out_data_reg <= 144'd0;
      out_index_reg <= 40'd0;
      out_exp_reg <= 5'd0;
      out_left_reg <= 3'd0;
      power_valid_reg <= 1'b0;
      square_i_reg <= 36'sd0;
      square_q_reg <= 36'sd0;
      power_bin_reg <= 10'd0;
      power_exp_reg <= 5'd0;
      align_valid_reg <= 1'b0;
      power_reg <= {POWER_W{1'b0}};
      align_bin_reg <= 10'd0;
      align_exp_reg <= 5'd0;
      have_peak_reg <= 1'b0;
      peak_power <= 64'd0;
      peak_bin <= 10'd0;
    end else begin
      if (start && state_reg == ST_IDLE) begin
        have_peak_reg <= 1'b0;
        peak_power <= 64'd0;
        peak_bin <= 10'd0;
      end

      // Take one output beat and walk its lanes
      if (fft_out_valid && fft_out_ready) begin
        out_data_reg <= fft_out_data;
        out_index_reg <= {
          fft_out_index[51:42], fft_out_index[37:28], fft_out_index[23:14], fft_out_index[9:0]
        };
        out_exp_reg <= fft_out_exp;
        out_left_reg <= 3'd4;
      end else if (out_left_reg != 3'd0) begin
        out_data_reg  <= {36'd0, out_data_reg[143:36]};
        out_index_reg <= {10'd0, out_index_reg[39:10]};
        out_left_reg  <= out_left_reg - 3'd1;
      end

      // Square
      power_valid_reg <= (out_left_reg != 3'd0);
      square_i_reg <= out_i * out_i;
      square_q_reg <= out_q * out_q;
      power_bin_reg <= out_index_reg[9:0];
      power_exp_reg <= out_exp_reg;

      // Sum
      align_valid_reg <= power_valid_reg;
      power_reg <= square_i_reg[POWER_W-1:0] + square_q_reg[POWER_W-1:0];
      align_bin_reg <= power_bin_reg;
      align_exp_reg <= power_exp_reg;

      // Align and compare
      if (align_valid_reg && peak_better) begin
        have_peak_reg <= 1'b1;
        peak_power <= power_aligned;
        peak_bin <= align_bin_reg;
      end
    end
  end

endmodule
