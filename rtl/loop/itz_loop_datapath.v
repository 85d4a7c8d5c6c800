// Loop engine datapath

`include "itz_defs.vh"
`include "loop/itz_loop_defs.vh"

module itz_loop_datapath (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [           5:0] state,
    input  wire [           4:0] issue,
    input  wire [           2:0] sub,
    input  wire [`ITZ_ACC_W-1:0] pi,
    input  wire [`ITZ_ACC_W-1:0] pq,
    input  wire [`ITZ_ACC_W-1:0] prev_i,
    input  wire [`ITZ_ACC_W-1:0] prev_q,
    input  wire [          15:0] sp_i,
    input  wire [          15:0] sp_q,
    input  wire [          15:0] sv_i,
    input  wire [          15:0] sv_q,
    input  wire [          15:0] se_i,
    input  wire [          15:0] se_q,
    input  wire [          15:0] sl_i,
    input  wire [          15:0] sl_q,
    input  wire [          33:0] dot_sum,
    input  wire [          33:0] cross_sum,
    input  wire [          32:0] dll_num,
    input  wire [          31:0] dll_den,
    input  wire [          32:0] nb_num,
    input  wire [          31:0] nb_den,
    input  wire [          31:0] phase_err,
    input  wire [          31:0] freq_err,
    input  wire [          16:0] dll_disc,
    input  wire [          29:0] coef_pll1,
    input  wire [          29:0] coef_pll2,
    input  wire [          29:0] coef_pll3,
    input  wire [          29:0] coef_fll2,
    input  wire [          29:0] coef_fll3,
    input  wire [          29:0] coef_dll,
    input  wire [          31:0] cn0_change,
    input  wire [          30:0] cn0_mean2,
    input  wire [          63:0] cn0_spread,
    input  wire [          31:0] rate,
    input  wire [          31:0] jerk,
    input  wire [          31:0] span,
    input  wire [          11:0] cn0_log,
    input  wire [          47:0] ho_elapsed,
    input  wire [          47:0] ho_dfreq_high,
    input  wire [          31:0] ho_rate,
    input  wire [          47:0] drift,
    input  wire [          39:0] carr_freq_high,
    input  wire [          31:0] carr_rate,
    input  wire [          31:0] carr_jerk,
    input  wire                  pll_done,
    input  wire                  prev_ok,
    output wire [     16*64-1:0] results,
    output wire                  mul_busy,
    output wire                  cordic_done,
    output wire [          31:0] cordic_angle,
    output wire                  div_done,
    output wire [          31:0] div_quot,
    output wire                  sqrt_done,
    output wire [          31:0] sqrt_root
);

  localparam integer AW = `ITZ_ACC_W;
  localparam [3:0] R_AUX = 4'd12;
  localparam [3:0] R_JERK = 4'd13;
  localparam [5:0] S_CODE_MUL = `ITZ_LOOP_S_CODE_MUL;
  localparam [5:0] S_H_MUL0 = `ITZ_LOOP_S_H_MUL0;
  localparam [5:0] S_H_MUL1 = `ITZ_LOOP_S_H_MUL1;
  localparam [5:0] S_H_MUL2 = `ITZ_LOOP_S_H_MUL2;
  localparam [5:0] S_START = `ITZ_LOOP_S_START;
  localparam [5:0] S_T_CN0B = `ITZ_LOOP_S_T_CN0B;
  localparam [5:0] S_T_CN0P = `ITZ_LOOP_S_T_CN0P;
  localparam [5:0] S_T_CN0S = `ITZ_LOOP_S_T_CN0S;
  localparam [5:0] S_T_COEF = `ITZ_LOOP_S_T_COEF;
  localparam [5:0] S_T_DLL = `ITZ_LOOP_S_T_DLL;
  localparam [5:0] S_T_FLL = `ITZ_LOOP_S_T_FLL;
  localparam [5:0] S_T_MUL = `ITZ_LOOP_S_T_MUL;
  localparam [5:0] S_T_RATE = `ITZ_LOOP_S_T_RATE;
  localparam [5:0] S_T_SCALE = `ITZ_LOOP_S_T_SCALE;

  reg         mul_valid;
  reg  [47:0] mul_a;
  reg  [31:0] mul_b;
  reg  [ 6:0] mul_shift;
  reg  [ 3:0] mul_dest;
  wire        mul_out_valid;
  wire [ 3:0] mul_out_dest;
  wire [63:0] mul_out_data;
  reg         cordic_start;
  reg  [33:0] cordic_x;
  reg  [33:0] cordic_y;
  reg         div_start;
  reg  [63:0] div_num;
  reg  [31:0] div_den;
  reg  [ 5:0] div_steps;
  reg         sqrt_start;
  reg  [63:0] res_reg       [0:15];

  itz_loop_mul u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mul_valid),
      .in_a     (mul_a),
      .in_b     (mul_b),
      .in_shift (mul_shift),
      .in_dest  (mul_dest),
      .out_valid(mul_out_valid),
      .out_dest (mul_out_dest),
      .out_data (mul_out_data),
      .busy     (mul_busy)
  );

  itz_loop_cordic u_cordic (
      .clk  (clk),
      .rst_n(rst_n),
      .start(cordic_start),
      .in_x (cordic_x),
      .in_y (cordic_y),
      .done (cordic_done),
      .angle(cordic_angle)
  );

  itz_loop_div u_div (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (div_start),
      .in_num  (div_num),
      .in_den  (div_den),
      .in_steps(div_steps),
      .done    (div_done),
      .quotient(div_quot)
  );

  itz_loop_sqrt u_sqrt (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (sqrt_start),
      .in_value(cn0_spread[63] ? 64'd0 : cn0_spread),
      .done    (sqrt_done),
      .root    (sqrt_root)
  );

  // Multiplier results
  always @(posedge clk) begin
    if (mul_out_valid) begin
      res_reg[mul_out_dest] <= mul_out_data;
    end
  end

  genvar g;
  generate
    for (g = 0; g < 16; g = g + 1) begin : g_results
      assign results[64*g+:64] = res_reg[g];
    end
  endgenerate

  // Pick the value to square
  reg [AW-1:0] square_value;

  always @(*) begin
    case (issue)
      5'd4: square_value = {{(AW - 16) {se_i[15]}}, se_i};
      5'd5: square_value = {{(AW - 16) {se_q[15]}}, se_q};
      5'd6: square_value = {{(AW - 16) {sl_i[15]}}, sl_i};
      5'd7: square_value = {{(AW - 16) {sl_q[15]}}, sl_q};
      5'd8: square_value = {{(AW - 16) {sp_i[15]}}, sp_i};
      5'd9: square_value = {{(AW - 16) {sp_q[15]}}, sp_q};
      5'd10: square_value = pi;
      5'd11: square_value = pq;
      5'd12: square_value = prev_i;
      default: square_value = prev_q;
    endcase
  end

  // Pick the loop coefficient and the error it scales
  reg [29:0] coef;
  reg [47:0] coef_error;

  always @(*) begin
    case (issue)
      5'd0: begin
        coef       = coef_pll1;
        coef_error = {{16{phase_err[31]}}, phase_err};
      end
      5'd1: begin
        coef       = coef_pll2;
        coef_error = {{16{phase_err[31]}}, phase_err};
      end
      5'd2: begin
        coef       = coef_pll3;
        coef_error = {{16{phase_err[31]}}, phase_err};
      end
      5'd3: begin
        coef       = coef_fll2;
        coef_error = {{16{freq_err[31]}}, freq_err};
      end
      5'd4: begin
        coef       = coef_fll3;
        coef_error = {{16{freq_err[31]}}, freq_err};
      end
      default: begin
        coef       = coef_dll;
        coef_error = {{31{dll_disc[16]}}, dll_disc};
      end
    endcase
  end

  // Issue and unit start decode
  always @(*) begin
    mul_valid    = 1'b0;
    mul_a        = 48'd0;
    mul_b        = 32'd0;
    mul_shift    = 7'd0;
    mul_dest     = 4'd0;
    cordic_start = 1'b0;
    cordic_x     = 34'd0;
    cordic_y     = 34'd0;
    div_start    = 1'b0;
    div_num      = 64'd0;
    div_den      = 32'd0;
    div_steps    = 6'd16;
    sqrt_start   = 1'b0;
    case (state)
      S_T_SCALE: begin
        cordic_start = 1'b1;
        cordic_x     = {{(34 - AW) {pi[AW-1]}}, pi};
        cordic_y     = {{(34 - AW) {pq[AW-1]}}, pq};
      end
      S_T_MUL: begin
        mul_valid = 1'b1;
        mul_dest  = issue[3:0];
        case (issue)
          5'd0: begin
            mul_a = {{32{sp_i[15]}}, sp_i};
            mul_b = {{16{sv_i[15]}}, sv_i};
          end
          5'd1: begin
            mul_a = {{32{sp_q[15]}}, sp_q};
            mul_b = {{16{sv_q[15]}}, sv_q};
          end
          5'd2: begin
            mul_a = {{32{sv_i[15]}}, sv_i};
            mul_b = {{16{sp_q[15]}}, sp_q};
          end
          5'd3: begin
            mul_a = {{32{sv_q[15]}}, sv_q};
            mul_b = {{16{sp_i[15]}}, sp_i};
          end
          default: begin
            mul_a = {{(48 - AW) {square_value[AW-1]}}, square_value};
            mul_b = {{(32 - AW) {square_value[AW-1]}}, square_value};
          end
        endcase
      end
      S_T_FLL: begin
        cordic_start = pll_done && prev_ok;
        cordic_x     = dot_sum;
        cordic_y     = cross_sum;
        div_start    = pll_done;
        div_num      = {16'd0, (dll_num[32] ? -dll_num : dll_num), 15'd0};
        div_den      = dll_den[31:0];
      end
      S_T_DLL: begin
        div_start = div_done;
        div_num   = {16'd0, (nb_num[32] ? -nb_num : nb_num), 15'd0};
        div_den   = nb_den[31:0];
      end
      S_T_COEF: begin
        mul_valid = 1'b1;
        mul_dest  = issue[3:0];
        case (issue)
          5'd0, 5'd1, 5'd2, 5'd3, 5'd4, 5'd5: begin
            mul_a     = coef_error;
            mul_b     = {coef[23:0], 8'd0};
            mul_shift = {1'b0, coef[29:24]};
          end
          5'd6: begin
            mul_a     = {{16{cn0_change[31]}}, cn0_change};
            mul_b     = cn0_change;
            mul_shift = 7'd8;
            mul_dest  = R_AUX;
          end
          default: begin
            mul_a    = {{16{jerk[31]}}, jerk};
            mul_b    = span;
            mul_dest = R_JERK;
          end
        endcase
      end
      S_T_RATE: begin
        mul_valid = (sub == 3'd2);
        mul_a     = {{16{rate[31]}}, rate};
        mul_b     = span;
        mul_dest  = 4'd7;
      end
      S_T_CN0P: begin
        mul_valid = 1'b1;
        mul_a     = {17'd0, cn0_mean2};
        mul_b     = {1'b0, cn0_mean2};
        mul_shift = 7'd8;
        mul_dest  = R_AUX;
      end
      S_T_CN0S: begin
        sqrt_start = (sub == 3'd1);
      end
      S_T_CN0B: begin
        mul_valid = 1'b1;
        mul_a     = {{36{cn0_log[11]}}, cn0_log};
        mul_b     = 32'd771;
        mul_dest  = R_AUX;
      end
      S_H_MUL0: begin
        mul_valid = 1'b1;
        mul_dest  = issue[3:0];
        case (issue)
          5'd0: begin
            mul_a     = ho_elapsed;
            mul_b     = ho_elapsed[31:0];
            mul_shift = 7'd19;
          end
          5'd1: begin
            mul_a     = ho_dfreq_high;
            mul_b     = ho_elapsed[31:0];
            mul_shift = 7'd16;
          end
          default: begin
            mul_a = ho_elapsed;
            mul_b = ho_rate;
          end
        endcase
      end
      S_H_MUL1: begin
        mul_valid = 1'b1;
        mul_a     = {{16{ho_rate[31]}}, ho_rate};
        mul_b     = res_reg[0][31:0];
        mul_shift = 7'd14;
        mul_dest  = 4'd3;
      end
      S_H_MUL2: begin
        mul_valid = (sub == 3'd1);
        mul_a     = drift;
        mul_b     = `ITZ_LOOP_K1540;
        mul_shift = 7'd40;
        mul_dest  = 4'd4;
      end
      S_CODE_MUL, S_START: begin
        mul_valid = 1'b1;
        mul_dest  = 4'd8 + issue[3:0];
        case (issue)
          5'd0: begin
            mul_a     = {{8{carr_freq_high[39]}}, carr_freq_high};
            mul_b     = `ITZ_LOOP_K1540;
            mul_shift = 7'd16;
          end
          5'd1: begin
            mul_a     = {{16{carr_rate[31]}}, carr_rate};
            mul_b     = `ITZ_LOOP_K1540;
            mul_shift = 7'd40;
          end
          default: begin
            mul_a     = {{16{carr_jerk[31]}}, carr_jerk};
            mul_b     = `ITZ_LOOP_K1540;
            mul_shift = 7'd40;
          end
        endcase
      end
      default: begin
      end
    endcase
  end

endmodule
