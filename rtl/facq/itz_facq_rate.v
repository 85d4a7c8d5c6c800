// Fine acquisition rate transform

`include "itz_defs.vh"

module itz_facq_rate #(
    parameter integer HIGH_DYNAMIC = 1
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire        [  9:0] t_ms,
    input  wire        [  4:0] nb,
    input  wire                residual,
    input  wire        [  1:0] tap,
    input  wire        [  6:0] bin,
    input  wire signed [ 26:0] bin_rate,
    input  wire                idle,
    input  wire                tap_start,
    input  wire                bin_start,
    input  wire                product_issue,
    input  wire                stream_issue,
    input  wire        [  9:0] issue_index,
    input  wire        [ 95:0] rd_data,
    input  wire        [ 31:0] theta,
    input  wire                issue_block,
    input  wire                issue_first,
    input  wire        [  4:0] issue_edge,
    input  wire                metric_valid,
    input  wire        [  4:0] metric_edge,
    output reg         [ 59:0] best_metric,
    output reg         [  1:0] best_tap,
    output reg         [  6:0] best_bin,
    output reg         [  4:0] best_edge,
    output reg signed  [ 26:0] best_rate,
    output wire        [ 47:0] best_noise,
    output wire        [ 29:0] coherent_i,
    output wire        [ 29:0] coherent_q,
    output reg         [511:0] data_bits
);

  localparam integer MAX_NB = 20;
  localparam integer D_W = 18;
  localparam integer E_W = 19;
  localparam integer S_W = 24;
  localparam integer C_W = 30;
  localparam integer M_W = 60;
  localparam integer H_W = 30;
  localparam integer PIPE = 10;
  localparam signed [D_W-1:0] D_MAX = 18'sd131071;
  localparam signed [D_W-1:0] D_MIN = -18'sd131071;

  // Products
  reg [31:0] line_reg[0:MAX_NB-1];
  reg dp_valid_reg[0:4];
  reg [9:0] dp_index_reg[0:4];
  reg signed [15:0] dp_a_i_reg;
  reg signed [15:0] dp_a_q_reg;
  reg signed [15:0] dp_b_i_reg;
  reg signed [15:0] dp_b_q_reg;
  reg signed [31:0] dp_ii_reg;
  reg signed [31:0] dp_qq_reg;
  reg signed [31:0] dp_qi_reg;
  reg signed [31:0] dp_iq_reg;
  // Registers below keep full products, and only the bits that the arithmetic needs are read
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [32:0] dp_p_i_reg;
  reg signed [32:0] dp_p_q_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [D_W-1:0] dp_d_i_reg;
  reg signed [D_W-1:0] dp_d_q_reg;
  reg [35:0] dp_square_i_reg;
  reg [35:0] dp_square_q_reg;
  reg [36:0] dp_square_reg;
  reg [47:0] noise_reg[0:2];
  reg [9:0] dp_fetch_reg;
  reg dp_fetch_valid_reg;
  reg [9:0] dp_issue_reg;
  reg dp_issue_valid_reg;

  // Stream
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] st_theta_reg;
  reg [PIPE-1:0] st_valid_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg st_block_reg[0:PIPE-1];
  reg st_first_reg[0:PIPE-1];
  reg [4:0] st_edge_reg[0:PIPE-1];
  reg signed [D_W-1:0] st_d_i_reg;
  reg signed [D_W-1:0] st_d_q_reg;
  reg signed [D_W-1:0] st_d2_i_reg;
  reg signed [D_W-1:0] st_d2_q_reg;
  reg signed [15:0] st_cos_reg;
  reg signed [15:0] st_sin_reg;
  reg signed [33:0] st_dc_i_reg;
  reg signed [33:0] st_ds_q_reg;
  reg signed [33:0] st_dc_q_reg;
  reg signed [33:0] st_ds_i_reg;
  reg signed [E_W-1:0] st_e_i_reg;
  reg signed [E_W-1:0] st_e_q_reg;
  reg [31:0] prefix_i_reg;
  reg [31:0] prefix_q_reg;
  reg [31:0] history_i_reg[0:MAX_NB-1];
  reg [31:0] history_q_reg[0:MAX_NB-1];
  reg [31:0] st_new_i_reg;
  reg [31:0] st_new_q_reg;
  reg [31:0] st_old_i_reg;
  reg [31:0] st_old_q_reg;
  reg signed [S_W-1:0] st_s_i_reg;
  reg signed [S_W-1:0] st_s_q_reg;
  reg signed [S_W-1:0] st_s2_i_reg;
  reg signed [S_W-1:0] st_s2_q_reg;
  reg signed [C_W-1:0] st_c_i_reg;
  reg signed [C_W-1:0] st_c_q_reg;
  reg signed [47:0] st_dot_i_reg;
  reg signed [47:0] st_dot_q_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [48:0] st_dot_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [C_W-1:0] st_plus_i_reg;
  reg signed [C_W-1:0] st_plus_q_reg;
  reg signed [C_W-1:0] st_minus_i_reg;
  reg signed [C_W-1:0] st_minus_q_reg;
  reg signed [S_W-1:0] st_s3_i_reg;
  reg signed [S_W-1:0] st_s3_q_reg;
  reg signed [S_W-1:0] st_s4_i_reg;
  reg signed [S_W-1:0] st_s4_q_reg;
  reg signed [S_W-1:0] st_ctop_i_reg;
  reg signed [S_W-1:0] st_ctop_q_reg;
  reg signed [C_W-1:0] st_c2_i_reg;
  reg signed [C_W-1:0] st_c2_q_reg;
  reg signed [C_W-1:0] coherent_i_reg[0:MAX_NB-1];
  reg signed [C_W-1:0] coherent_q_reg[0:MAX_NB-1];
  reg [8:0] block_index_reg;
  reg data_sign_reg;

  // Metric and best cell
  reg mt_valid_reg[0:4];
  reg [4:0] mt_edge_reg[0:4];
  reg signed [C_W-1:0] mt_c_i_reg;
  reg signed [C_W-1:0] mt_c_q_reg;
  reg [H_W-2:0] mt_high_i_reg;
  reg [H_W-2:0] mt_high_q_reg;
  reg signed [H_W-1:0] mt_cross_i_reg;
  reg signed [H_W-1:0] mt_cross_q_reg;
  reg [H_W-1:0] mt_low_i_reg;
  reg [H_W-1:0] mt_low_q_reg;
  reg [H_W-2:0] mt_high2_i_reg;
  reg [H_W-2:0] mt_high2_q_reg;
  reg signed [15:0] mt_cross_top_i_reg;
  reg signed [15:0] mt_cross_top_q_reg;
  reg [H_W:0] mt_lower_i_reg;
  reg [H_W:0] mt_lower_q_reg;
  reg [H_W-2:0] mt_upper_i_reg;
  reg [H_W-2:0] mt_upper_q_reg;
  reg [H_W:0] mt_lower_sum_reg;
  reg [M_W-1:0] mt_metric_reg;
  reg have_best_reg;

  wire [15:0] table_cos;
  wire [15:0] table_sin;
  wire [35:0] work_rd_data;

  wire high_dynamic = (HIGH_DYNAMIC != 0);
  wire [31:0] tap_word = rd_data[32*tap+:32];
  wire [31:0] line_old = line_reg[nb-5'd1];
  wire [31:0] history_i_sel = (nb == 5'd1) ? prefix_i_reg : history_i_reg[nb-5'd2];
  wire [31:0] history_q_sel = (nb == 5'd1) ? prefix_q_reg : history_q_reg[nb-5'd2];
  wire [31:0] prefix_i_next = prefix_i_reg + {{(32 - E_W) {st_e_i_reg[E_W-1]}}, st_e_i_reg};
  wire [31:0] prefix_q_next = prefix_q_reg + {{(32 - E_W) {st_e_q_reg[E_W-1]}}, st_e_q_reg};
  // Block sums are exact in the low bits of the wrapping running sums
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] block_i_full = st_new_i_reg - st_old_i_reg;
  wire [31:0] block_q_full = st_new_q_reg - st_old_q_reg;
  wire signed [C_W-1:0] coherent_i_sel = coherent_i_reg[st_edge_reg[5]];
  wire signed [C_W-1:0] coherent_q_sel = coherent_q_reg[st_edge_reg[5]];
  wire signed [S_W-1:0] coherent_i_top = coherent_i_sel[C_W-1:6];
  wire signed [S_W-1:0] coherent_q_top = coherent_q_sel[C_W-1:6];
  wire sign_positive = st_first_reg[8] || !st_dot_reg[48];
  wire signed [C_W-1:0] s4_i_wide = {{(C_W - S_W) {st_s4_i_reg[S_W-1]}}, st_s4_i_reg};
  wire signed [C_W-1:0] s4_q_wide = {{(C_W - S_W) {st_s4_q_reg[S_W-1]}}, st_s4_q_reg};
  wire signed [C_W-1:0] metric_c_i = coherent_i_reg[metric_edge];
  wire signed [C_W-1:0] metric_c_q = coherent_q_reg[metric_edge];
  wire metric_greater = (mt_metric_reg[M_W-1:H_W] > best_metric[M_W-1:H_W]) ||
      ((mt_metric_reg[M_W-1:H_W] == best_metric[M_W-1:H_W]) &&
       (mt_metric_reg[H_W-1:0] > best_metric[H_W-1:0]));
  wire signed [21:0] dp_round_i = {dp_p_i_reg[32], dp_p_i_reg[32:12]} + {21'd0, dp_p_i_reg[11]};
  wire signed [21:0] dp_round_q = {dp_p_q_reg[32], dp_p_q_reg[32:12]} + {21'd0, dp_p_q_reg[11]};
  wire signed [34:0] st_sum_i = st_dc_i_reg + st_ds_q_reg + 35'sd16384;
  wire signed [34:0] st_sum_q = st_dc_q_reg - st_ds_i_reg + 35'sd16384;
  /* verilator lint_on UNUSEDSIGNAL */

  integer i;

  assign best_noise = noise_reg[best_tap];
  assign coherent_i = coherent_i_reg[best_edge];
  assign coherent_q = coherent_q_reg[best_edge];

  itz_facq_sincos u_sincos (
      .index    (st_theta_reg[31:24]),
      .cos_value(table_cos),
      .sin_value(table_sin)
  );

  itz_ram_1r1w #(
      .WIDTH (2 * D_W),
      .DEPTH (`ITZ_FA_DEPTH),
      .ADDR_W(10)
  ) u_work_ram (
      .clk    (clk),
      .wr_en  (dp_valid_reg[3]),
      .wr_addr(dp_index_reg[3]),
      .wr_data({dp_d_i_reg, dp_d_q_reg}),
      .rd_en  (stream_issue),
      .rd_addr(issue_index),
      .rd_data(work_rd_data)
  );

  // Differential products and noise estimate
  always @(posedge clk) begin
    if (!rst_n) begin
      dp_fetch_reg <= 10'd0;
      dp_fetch_valid_reg <= 1'b0;
      dp_issue_reg <= 10'd0;
      dp_issue_valid_reg <= 1'b0;
      for (i = 0; i < 5; i = i + 1) begin
        dp_valid_reg[i] <= 1'b0;
        dp_index_reg[i] <= 10'd0;
      end
      for (i = 0; i < MAX_NB; i = i + 1) begin
        line_reg[i] <= 32'd0;
      end
      for (i = 0; i < 3; i = i + 1) begin
        noise_reg[i] <= 48'd0;
      end
      dp_a_i_reg <= 16'sd0;
      dp_a_q_reg <= 16'sd0;
      dp_b_i_reg <= 16'sd0;
      dp_b_q_reg <= 16'sd0;
      dp_ii_reg <= 32'sd0;
      dp_qq_reg <= 32'sd0;
      dp_qi_reg <= 32'sd0;
      dp_iq_reg <= 32'sd0;
      dp_p_i_reg <= 33'sd0;
      dp_p_q_reg <= 33'sd0;
      dp_d_i_reg <= {D_W{1'b0}};
      dp_d_q_reg <= {D_W{1'b0}};
      dp_square_i_reg <= 36'd0;
      dp_square_q_reg <= 36'd0;
      dp_square_reg <= 37'd0;
    end else begin
      // Wait for the slot buffer, which returns data two cycles after the issue
      dp_fetch_reg <= issue_index;
      dp_fetch_valid_reg <= product_issue;
      dp_issue_reg <= dp_fetch_reg;
      dp_issue_valid_reg <= dp_fetch_valid_reg;

      // Pair each dump with the one NB earlier
      dp_valid_reg[0] <= dp_issue_valid_reg && (dp_issue_reg >= {5'd0, nb});
      dp_index_reg[0] <= dp_issue_reg - {5'd0, nb};
      if (dp_issue_valid_reg) begin
        dp_a_i_reg  <= tap_word[31:16];
        dp_a_q_reg  <= tap_word[15:0];
        dp_b_i_reg  <= line_old[31:16];
        dp_b_q_reg  <= line_old[15:0];
        line_reg[0] <= tap_word;
        for (i = 1; i < MAX_NB; i = i + 1) begin
          line_reg[i] <= line_reg[i-1];
        end
      end
      for (i = 1; i < 5; i = i + 1) begin
        dp_valid_reg[i] <= dp_valid_reg[i-1];
        dp_index_reg[i] <= dp_index_reg[i-1];
      end

      // Multiply
      dp_ii_reg <= dp_a_i_reg * dp_b_i_reg;
      dp_qq_reg <= dp_a_q_reg * dp_b_q_reg;
      dp_qi_reg <= dp_a_q_reg * dp_b_i_reg;
      dp_iq_reg <= dp_a_i_reg * dp_b_q_reg;

      // Sum
      dp_p_i_reg <= dp_ii_reg + dp_qq_reg;
      dp_p_q_reg <= dp_qi_reg - dp_iq_reg;

      // Round and clamp
      dp_d_i_reg <= clamp_d(dp_round_i);
      dp_d_q_reg <= clamp_d(dp_round_q);

      // Square
      dp_square_i_reg <= dp_d_i_reg * dp_d_i_reg;
      dp_square_q_reg <= dp_d_q_reg * dp_d_q_reg;
      dp_square_reg <= ((dp_valid_reg[4] && (dp_index_reg[4] < t_ms)) ?
                        ({1'b0, dp_square_i_reg} + {1'b0, dp_square_q_reg}) : 37'd0);

      // Accumulate the noise estimate of the tap
      if (tap_start && !residual) begin
        noise_reg[tap] <= 48'd0;
      end else if (!residual) begin
        noise_reg[tap] <= noise_reg[tap] + {11'd0, dp_square_reg};
      end
    end
  end

  function automatic signed [D_W-1:0] clamp_d;
    input signed [21:0] value;
    begin
      if (value > $signed({{4{1'b0}}, D_MAX})) begin
        clamp_d = D_MAX;
      end else if (value < $signed({{4{1'b1}}, D_MIN})) begin
        clamp_d = D_MIN;
      end else begin
        clamp_d = value[D_W-1:0];
      end
    end
  endfunction

  // Square of the signed upper half, which never exceeds 2^28
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [H_W-2:0] square_high;
    input signed [H_W/2-1:0] value;
    reg signed [H_W-1:0] product;
    begin
      product = value * value;
      square_high = product[H_W-2:0];
    end
  endfunction

  // Product of the signed upper half and the unsigned lower half
  function automatic signed [H_W-1:0] cross_product;
    input signed [C_W-1:0] value;
    reg signed [H_W:0] product;
    begin
      product = $signed(value[C_W-1:H_W/2]) * $signed({1'b0, value[H_W/2-1:0]});
      cross_product = product[H_W-1:0];
    end
  endfunction

  function automatic [H_W-2:0] upper_half;
    input [H_W-2:0] high;
    input signed [15:0] cross_top;
    input carry;
    reg [H_W-1:0] sum;
    begin
      sum = {1'b0, high} + {{(H_W - 16) {cross_top[15]}}, cross_top} + {{(H_W - 1) {1'b0}}, carry};
      upper_half = sum[H_W-2:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Derotate, prefix sums, block sums and sign selection
  always @(posedge clk) begin
    if (!rst_n) begin
      st_valid_reg <= {PIPE{1'b0}};
      st_theta_reg <= 32'd0;
      for (i = 0; i < PIPE; i = i + 1) begin
        st_block_reg[i] <= 1'b0;
        st_first_reg[i] <= 1'b0;
        st_edge_reg[i]  <= 5'd0;
      end
      for (i = 0; i < MAX_NB; i = i + 1) begin
        history_i_reg[i]  <= 32'd0;
        history_q_reg[i]  <= 32'd0;
        coherent_i_reg[i] <= {C_W{1'b0}};
        coherent_q_reg[i] <= {C_W{1'b0}};
      end
      st_d_i_reg <= {D_W{1'b0}};
      st_d_q_reg <= {D_W{1'b0}};
      st_d2_i_reg <= {D_W{1'b0}};
      st_d2_q_reg <= {D_W{1'b0}};
      st_cos_reg <= 16'sd0;
      st_sin_reg <= 16'sd0;
      st_dc_i_reg <= 34'sd0;
      st_ds_q_reg <= 34'sd0;
      st_dc_q_reg <= 34'sd0;
      st_ds_i_reg <= 34'sd0;
      st_e_i_reg <= {E_W{1'b0}};
      st_e_q_reg <= {E_W{1'b0}};
      prefix_i_reg <= 32'd0;
      prefix_q_reg <= 32'd0;
      st_new_i_reg <= 32'd0;
      st_new_q_reg <= 32'd0;
      st_old_i_reg <= 32'd0;
      st_old_q_reg <= 32'd0;
      st_s_i_reg <= {S_W{1'b0}};
      st_s_q_reg <= {S_W{1'b0}};
      st_s2_i_reg <= {S_W{1'b0}};
      st_s2_q_reg <= {S_W{1'b0}};
      st_s3_i_reg <= {S_W{1'b0}};
      st_s3_q_reg <= {S_W{1'b0}};
      st_s4_i_reg <= {S_W{1'b0}};
      st_s4_q_reg <= {S_W{1'b0}};
      st_ctop_i_reg <= {S_W{1'b0}};
      st_ctop_q_reg <= {S_W{1'b0}};
      st_c_i_reg <= {C_W{1'b0}};
      st_c_q_reg <= {C_W{1'b0}};
      st_c2_i_reg <= {C_W{1'b0}};
      st_c2_q_reg <= {C_W{1'b0}};
      st_dot_i_reg <= 48'sd0;
      st_dot_q_reg <= 48'sd0;
      st_dot_reg <= 49'sd0;
      st_plus_i_reg <= {C_W{1'b0}};
      st_plus_q_reg <= {C_W{1'b0}};
      st_minus_i_reg <= {C_W{1'b0}};
      st_minus_q_reg <= {C_W{1'b0}};
      data_bits <= 512'd0;
      block_index_reg <= 9'd0;
      data_sign_reg <= 1'b0;
      for (i = 0; i < 5; i = i + 1) begin
        mt_valid_reg[i] <= 1'b0;
        mt_edge_reg[i]  <= 5'd0;
      end
      mt_c_i_reg <= {C_W{1'b0}};
      mt_c_q_reg <= {C_W{1'b0}};
      mt_high_i_reg <= {(H_W - 1) {1'b0}};
      mt_high_q_reg <= {(H_W - 1) {1'b0}};
      mt_cross_i_reg <= {H_W{1'b0}};
      mt_cross_q_reg <= {H_W{1'b0}};
      mt_low_i_reg <= {H_W{1'b0}};
      mt_low_q_reg <= {H_W{1'b0}};
      mt_high2_i_reg <= {(H_W - 1) {1'b0}};
      mt_high2_q_reg <= {(H_W - 1) {1'b0}};
      mt_cross_top_i_reg <= 16'sd0;
      mt_cross_top_q_reg <= 16'sd0;
      mt_lower_i_reg <= {(H_W + 1) {1'b0}};
      mt_lower_q_reg <= {(H_W + 1) {1'b0}};
      mt_upper_i_reg <= {(H_W - 1) {1'b0}};
      mt_upper_q_reg <= {(H_W - 1) {1'b0}};
      mt_lower_sum_reg <= {(H_W + 1) {1'b0}};
      mt_metric_reg <= {M_W{1'b0}};
      have_best_reg <= 1'b0;
      best_metric <= {M_W{1'b0}};
      best_tap <= 2'd0;
      best_bin <= 7'd0;
      best_edge <= 5'd0;
      best_rate <= 27'sd0;
    end else begin
      st_valid_reg <= {st_valid_reg[PIPE-2:0], stream_issue};
      st_theta_reg <= theta;
      st_block_reg[0] <= issue_block;
      st_first_reg[0] <= issue_first;
      st_edge_reg[0] <= issue_edge;
      for (i = 1; i < PIPE; i = i + 1) begin
        st_block_reg[i] <= st_block_reg[i-1];
        st_first_reg[i] <= st_first_reg[i-1];
        st_edge_reg[i]  <= st_edge_reg[i-1];
      end

      // Stage 1: product from the work RAM and table look-up
      st_d_i_reg  <= work_rd_data[2*D_W-1:D_W];
      st_d_q_reg  <= work_rd_data[D_W-1:0];
      st_cos_reg  <= table_cos;
      st_sin_reg  <= table_sin;

      // Stage 2: derotation products
      st_d2_i_reg <= st_d_i_reg;
      st_d2_q_reg <= st_d_q_reg;
      st_dc_i_reg <= st_d_i_reg * st_cos_reg;
      st_ds_q_reg <= st_d_q_reg * st_sin_reg;
      st_dc_q_reg <= st_d_q_reg * st_cos_reg;
      st_ds_i_reg <= st_d_i_reg * st_sin_reg;

      // Stage 3: derotated product, passed through when the rate is zero
      if (high_dynamic) begin
        st_e_i_reg <= st_sum_i[33:15];
        st_e_q_reg <= st_sum_q[33:15];
      end else begin
        st_e_i_reg <= {{(E_W - D_W) {st_d2_i_reg[D_W-1]}}, st_d2_i_reg};
        st_e_q_reg <= {{(E_W - D_W) {st_d2_q_reg[D_W-1]}}, st_d2_q_reg};
      end

      // Stage 4: running sum and its value NB products earlier
      if (bin_start) begin
        prefix_i_reg <= 32'd0;
        prefix_q_reg <= 32'd0;
      end else if (st_valid_reg[3]) begin
        prefix_i_reg <= prefix_i_next;
        prefix_q_reg <= prefix_q_next;
        st_new_i_reg <= prefix_i_next;
        st_new_q_reg <= prefix_q_next;
        st_old_i_reg <= history_i_sel;
        st_old_q_reg <= history_q_sel;
        history_i_reg[0] <= prefix_i_reg;
        history_q_reg[0] <= prefix_q_reg;
        for (i = 1; i < MAX_NB; i = i + 1) begin
          history_i_reg[i] <= history_i_reg[i-1];
          history_q_reg[i] <= history_q_reg[i-1];
        end
      end

      // Stage 5: block sum
      st_s_i_reg <= block_i_full[S_W-1:0];
      st_s_q_reg <= block_q_full[S_W-1:0];

      // Stage 6: running coherent sum of the hypothesis
      st_c_i_reg <= coherent_i_sel;
      st_c_q_reg <= coherent_q_sel;
      st_ctop_i_reg <= coherent_i_top;
      st_ctop_q_reg <= coherent_q_top;
      st_s2_i_reg <= st_s_i_reg;
      st_s2_q_reg <= st_s_q_reg;

      // Stage 7: projection on the running sum
      st_dot_i_reg <= st_s2_i_reg * st_ctop_i_reg;
      st_dot_q_reg <= st_s2_q_reg * st_ctop_q_reg;
      st_c2_i_reg <= st_c_i_reg;
      st_c2_q_reg <= st_c_q_reg;
      st_s3_i_reg <= st_s2_i_reg;
      st_s3_q_reg <= st_s2_q_reg;

      // Stage 8: both candidate sums
      st_dot_reg <= st_dot_i_reg + st_dot_q_reg;
      st_plus_i_reg <= st_c2_i_reg + {{(C_W - S_W) {st_s3_i_reg[S_W-1]}}, st_s3_i_reg};
      st_plus_q_reg <= st_c2_q_reg + {{(C_W - S_W) {st_s3_q_reg[S_W-1]}}, st_s3_q_reg};
      st_minus_i_reg <= st_c2_i_reg - {{(C_W - S_W) {st_s3_i_reg[S_W-1]}}, st_s3_i_reg};
      st_minus_q_reg <= st_c2_q_reg - {{(C_W - S_W) {st_s3_q_reg[S_W-1]}}, st_s3_q_reg};
      st_s4_i_reg <= st_s3_i_reg;
      st_s4_q_reg <= st_s3_q_reg;

      // Stage 9: choose the block sign
      // A hypothesis is read in stage 6 and written here, so its next block must enter at
      // least four cycles later. Products are spaced out for NB below 4 to keep that.
      if (bin_start) begin
        data_bits <= 512'd0;
        block_index_reg <= 9'd0;
        data_sign_reg <= 1'b0;
      end else if (st_valid_reg[8] && st_block_reg[8]) begin
        if (st_first_reg[8]) begin
          coherent_i_reg[st_edge_reg[8]] <= s4_i_wide;
          coherent_q_reg[st_edge_reg[8]] <= s4_q_wide;
        end else if (sign_positive) begin
          coherent_i_reg[st_edge_reg[8]] <= st_plus_i_reg;
          coherent_q_reg[st_edge_reg[8]] <= st_plus_q_reg;
        end else begin
          coherent_i_reg[st_edge_reg[8]] <= st_minus_i_reg;
          coherent_q_reg[st_edge_reg[8]] <= st_minus_q_reg;
        end
        if (residual && (st_edge_reg[8] == best_edge)) begin
          data_bits[block_index_reg+9'd1] <= data_sign_reg ^ !sign_positive;
          data_sign_reg <= data_sign_reg ^ !sign_positive;
          block_index_reg <= block_index_reg + 9'd1;
        end
      end

      // Statistic of each hypothesis
      // Every wide add is cut into 30-bit halves over two stages, because the adders of the
      // synthesis flow ripple and a 60-bit carry chain does not fit in one cycle.
      for (i = 1; i < 5; i = i + 1) begin
        mt_valid_reg[i] <= mt_valid_reg[i-1];
        mt_edge_reg[i]  <= mt_edge_reg[i-1];
      end
      mt_valid_reg[0] <= metric_valid;
      mt_edge_reg[0] <= metric_edge;
      mt_c_i_reg <= metric_c_i;
      mt_c_q_reg <= metric_c_q;

      // Square each sum as halves h and l: h^2 2^30 + h l 2^16 + l^2
      mt_high_i_reg <= square_high(mt_c_i_reg[C_W-1:H_W/2]);
      mt_high_q_reg <= square_high(mt_c_q_reg[C_W-1:H_W/2]);
      mt_cross_i_reg <= cross_product(mt_c_i_reg);
      mt_cross_q_reg <= cross_product(mt_c_q_reg);
      mt_low_i_reg <= mt_c_i_reg[H_W/2-1:0] * mt_c_i_reg[H_W/2-1:0];
      mt_low_q_reg <= mt_c_q_reg[H_W/2-1:0] * mt_c_q_reg[H_W/2-1:0];

      // Add the lower 30 bits of each square
      mt_lower_i_reg <= {1'b0, mt_low_i_reg} + {1'b0, mt_cross_i_reg[13:0], 16'd0};
      mt_lower_q_reg <= {1'b0, mt_low_q_reg} + {1'b0, mt_cross_q_reg[13:0], 16'd0};
      mt_high2_i_reg <= mt_high_i_reg;
      mt_high2_q_reg <= mt_high_q_reg;
      mt_cross_top_i_reg <= mt_cross_i_reg[H_W-1:14];
      mt_cross_top_q_reg <= mt_cross_q_reg[H_W-1:14];

      // Upper halves of the squares and the lower half of their sum
      mt_upper_i_reg <= upper_half(mt_high2_i_reg, mt_cross_top_i_reg, mt_lower_i_reg[H_W]);
      mt_upper_q_reg <= upper_half(mt_high2_q_reg, mt_cross_top_q_reg, mt_lower_q_reg[H_W]);
      mt_lower_sum_reg <= {1'b0, mt_lower_i_reg[H_W-1:0]} + {1'b0, mt_lower_q_reg[H_W-1:0]};

      // Upper half of the sum
      mt_metric_reg <= {
        {1'b0, mt_upper_i_reg} + {1'b0, mt_upper_q_reg} + {{(H_W - 1) {1'b0}}, mt_lower_sum_reg[H_W]},
        mt_lower_sum_reg[H_W-1:0]
      };
      if (idle) begin
        have_best_reg <= 1'b0;
        best_metric   <= {M_W{1'b0}};
      end else if (mt_valid_reg[4] && (!have_best_reg || metric_greater)) begin
        have_best_reg <= 1'b1;
        best_metric <= mt_metric_reg;
        best_tap <= tap;
        best_bin <= bin;
        best_edge <= mt_edge_reg[4];
        best_rate <= bin_rate;
      end
    end
  end

endmodule
