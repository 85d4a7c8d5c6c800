// FFT butterfly datapath

module itz_fft_dp (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         pass_start,
    input  wire         first_pass,
    input  wire         radix2,
    input  wire         inverse,
    input  wire         in_capture,
    input  wire [143:0] in_data,
    input  wire [143:0] rd_lanes,
    input  wire [107:0] twiddle,
    input  wire         data_valid,
    output wire [143:0] result,
    output wire [  4:0] job_exp
);

  localparam integer DATA_W = 18;
  localparam integer CPLX_W = 2 * DATA_W;
  localparam integer BEAT_W = 4 * CPLX_W;
  localparam integer TWIDDLE_W = 18;
  localparam integer PROD_W = DATA_W + TWIDDLE_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer SHIFT_W = 3;
  localparam integer EXP_W = 5;
  localparam signed [SUM_W-1:0] ROUND = 32768;
  localparam signed [DATA_W:0] HALF_ZERO = 0;
  localparam signed [DATA_W:0] HALF_ONE = 1;

  reg        [ BEAT_W-1:0] in_reg;
  reg        [ BEAT_W-1:0] in_hold_reg;
  reg        [ BEAT_W-1:0] lane_reg;
  reg        [SHIFT_W-1:0] shift_reg;
  reg        [  EXP_W-1:0] exp_reg;
  reg        [ DATA_W-1:0] peak_reg;

  reg signed [ DATA_W-1:0] a_re_reg       [0:3];
  reg signed [ DATA_W-1:0] a_im_reg       [0:3];
  reg signed [ DATA_W-1:0] t_re_reg       [0:3];
  reg signed [ DATA_W-1:0] t_im_reg       [0:3];
  reg signed [ DATA_W-1:0] y_re_reg       [0:3];
  reg signed [ DATA_W-1:0] y_im_reg       [0:3];
  reg signed [ DATA_W-1:0] y0_re_reg;
  reg signed [ DATA_W-1:0] y0_im_reg;
  reg signed [ PROD_W-1:0] prod_rr_reg    [1:3];
  reg signed [ PROD_W-1:0] prod_ii_reg    [1:3];
  reg signed [ PROD_W-1:0] prod_ri_reg    [1:3];
  reg signed [ PROD_W-1:0] prod_ir_reg    [1:3];
  reg signed [ DATA_W-1:0] z_re_reg       [0:3];
  reg signed [ DATA_W-1:0] z_im_reg       [0:3];

  reg        [ DATA_W-1:0] abs_reg        [0:7];
  reg                      abs_valid_reg;
  reg        [ DATA_W-1:0] pair_reg       [0:3];
  reg                      pair_valid_reg;

  wire       [SHIFT_W-1:0] shift_now;
  wire       [ DATA_W-1:0] pair_max       [0:3];
  wire       [ DATA_W-1:0] quad_max_lo;
  wire       [ DATA_W-1:0] quad_max_hi;
  wire       [ DATA_W-1:0] quad_max;

  // Capture input beats
  always @(posedge clk) begin
    if (in_capture) begin
      in_reg <= in_data;
    end
    in_hold_reg <= in_reg;
  end

  // Select lane source
  always @(posedge clk) begin
    lane_reg <= first_pass ? in_hold_reg : rd_lanes;
  end

  genvar lane;
  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_shift
      wire signed [DATA_W:0] wide_re = $signed(
          {lane_reg[CPLX_W*lane+CPLX_W-1], lane_reg[CPLX_W*lane+DATA_W+:DATA_W]}
      );
      wire signed [DATA_W:0] wide_im = $signed(
          {lane_reg[CPLX_W*lane+DATA_W-1], lane_reg[CPLX_W*lane+:DATA_W]}
      );
      wire signed [DATA_W:0] half = (shift_reg == 3'd0) ? HALF_ZERO : (HALF_ONE <<< (shift_reg - 3'd1));
      // The pass shift keeps the result inside DATA_W bits, so the top bit is a sign copy
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [DATA_W:0] round_re = (wide_re + half) >>> shift_reg;
      wire signed [DATA_W:0] round_im = (wide_im + half) >>> shift_reg;
      /* verilator lint_on UNUSEDSIGNAL */

      // Shift with rounding
      always @(posedge clk) begin
        a_re_reg[lane] <= $signed(round_re[DATA_W-1:0]);
        a_im_reg[lane] <= $signed(round_im[DATA_W-1:0]);
      end
    end
  endgenerate

  // First butterfly stage
  always @(posedge clk) begin
    t_re_reg[0] <= a_re_reg[0] + a_re_reg[2];
    t_im_reg[0] <= a_im_reg[0] + a_im_reg[2];
    t_re_reg[1] <= a_re_reg[0] - a_re_reg[2];
    t_im_reg[1] <= a_im_reg[0] - a_im_reg[2];
    t_re_reg[2] <= a_re_reg[1] + a_re_reg[3];
    t_im_reg[2] <= a_im_reg[1] + a_im_reg[3];
    if (radix2) begin
      t_re_reg[3] <= a_re_reg[1] - a_re_reg[3];
      t_im_reg[3] <= a_im_reg[1] - a_im_reg[3];
    end else if (inverse) begin
      t_re_reg[3] <= a_im_reg[3] - a_im_reg[1];
      t_im_reg[3] <= a_re_reg[1] - a_re_reg[3];
    end else begin
      t_re_reg[3] <= a_im_reg[1] - a_im_reg[3];
      t_im_reg[3] <= a_re_reg[3] - a_re_reg[1];
    end
  end

  // Second butterfly stage
  always @(posedge clk) begin
    if (radix2) begin
      y_re_reg[0] <= t_re_reg[0];
      y_im_reg[0] <= t_im_reg[0];
      y_re_reg[1] <= t_re_reg[2];
      y_im_reg[1] <= t_im_reg[2];
      y_re_reg[2] <= t_re_reg[1];
      y_im_reg[2] <= t_im_reg[1];
      y_re_reg[3] <= t_re_reg[3];
      y_im_reg[3] <= t_im_reg[3];
    end else begin
      y_re_reg[0] <= t_re_reg[0] + t_re_reg[2];
      y_im_reg[0] <= t_im_reg[0] + t_im_reg[2];
      y_re_reg[1] <= t_re_reg[1] + t_re_reg[3];
      y_im_reg[1] <= t_im_reg[1] + t_im_reg[3];
      y_re_reg[2] <= t_re_reg[0] - t_re_reg[2];
      y_im_reg[2] <= t_im_reg[0] - t_im_reg[2];
      y_re_reg[3] <= t_re_reg[1] - t_re_reg[3];
      y_im_reg[3] <= t_im_reg[1] - t_im_reg[3];
    end
  end

  // Multiply by twiddles
  generate
    for (lane = 1; lane < 4; lane = lane + 1) begin : g_twiddle
      wire signed [TWIDDLE_W-1:0] w_re = $signed(
          twiddle[2*TWIDDLE_W*(lane-1)+TWIDDLE_W+:TWIDDLE_W]
      );
      wire signed [TWIDDLE_W-1:0] w_im = $signed(twiddle[2*TWIDDLE_W*(lane-1)+:TWIDDLE_W]);
      // Bits below 16 are rounded away and bits above 15 + DATA_W are sign copies by the magnitude bound
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SUM_W-1:0] z_re_sum = $signed(
          {prod_rr_reg[lane][PROD_W-1], prod_rr_reg[lane]}
      ) - $signed(
          {prod_ii_reg[lane][PROD_W-1], prod_ii_reg[lane]}
      ) + ROUND;
      wire signed [SUM_W-1:0] z_im_sum = $signed(
          {prod_ri_reg[lane][PROD_W-1], prod_ri_reg[lane]}
      ) + $signed(
          {prod_ir_reg[lane][PROD_W-1], prod_ir_reg[lane]}
      ) + ROUND;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        prod_rr_reg[lane] <= y_re_reg[lane] * w_re;
        prod_ii_reg[lane] <= y_im_reg[lane] * w_im;
        prod_ri_reg[lane] <= y_re_reg[lane] * w_im;
        prod_ir_reg[lane] <= y_im_reg[lane] * w_re;
      end

      // Round the product
      always @(posedge clk) begin
        z_re_reg[lane] <= $signed(z_re_sum[16+:DATA_W]);
        z_im_reg[lane] <= $signed(z_im_sum[16+:DATA_W]);
      end
    end
  endgenerate

  // Carry lane 0 past the multiplier
  always @(posedge clk) begin
    y0_re_reg   <= y_re_reg[0];
    y0_im_reg   <= y_im_reg[0];
    z_re_reg[0] <= y0_re_reg;
    z_im_reg[0] <= y0_im_reg;
  end

  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_result
      assign result[CPLX_W*lane+:CPLX_W] = {z_re_reg[lane], z_im_reg[lane]};
    end
  endgenerate

  // Track the largest written magnitude
  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_abs
      always @(posedge clk) begin
        abs_reg[2*lane] <= $unsigned(z_re_reg[lane][DATA_W-1] ? -z_re_reg[lane] : z_re_reg[lane]);
        abs_reg[2*lane+1] <= $unsigned(z_im_reg[lane][DATA_W-1] ? -z_im_reg[lane] : z_im_reg[lane]);
      end
      assign pair_max[lane] = (abs_reg[2*lane] > abs_reg[2*lane+1]) ? abs_reg[2*lane] : abs_reg[2*lane+1];
    end
  endgenerate

  always @(posedge clk) begin
    pair_reg[0] <= pair_max[0];
    pair_reg[1] <= pair_max[1];
    pair_reg[2] <= pair_max[2];
    pair_reg[3] <= pair_max[3];
  end

  assign quad_max_lo = (pair_reg[0] > pair_reg[1]) ? pair_reg[0] : pair_reg[1];
  assign quad_max_hi = (pair_reg[2] > pair_reg[3]) ? pair_reg[2] : pair_reg[3];
  assign quad_max = (quad_max_lo > quad_max_hi) ? quad_max_lo : quad_max_hi;

  // Derive the next pass shift
  assign shift_now = peak_reg[DATA_W-1] ? 3'd4 : peak_reg[DATA_W-2] ? 3'd3 :
      peak_reg[DATA_W-3] ? 3'd2 : peak_reg[DATA_W-4] ? 3'd1 : 3'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      abs_valid_reg <= 1'b0;
      pair_valid_reg <= 1'b0;
      peak_reg <= {DATA_W{1'b0}};
      shift_reg <= {SHIFT_W{1'b0}};
      exp_reg <= {EXP_W{1'b0}};
    end else begin
      abs_valid_reg  <= data_valid;
      pair_valid_reg <= abs_valid_reg;
      if (pass_start) begin
        peak_reg <= {DATA_W{1'b0}};
        if (first_pass) begin
          shift_reg <= {SHIFT_W{1'b0}};
          exp_reg   <= {EXP_W{1'b0}};
        end else begin
          shift_reg <= shift_now;
          exp_reg   <= exp_reg + {2'b00, shift_now};
        end
      end else if (pair_valid_reg && (quad_max > peak_reg)) begin
        peak_reg <= quad_max;
      end
    end
  end

  assign job_exp = exp_reg;

endmodule
