// Symbol signs of a 4,092-chip code

module itz_facq_sign (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         start,
    input  wire         cancel,
    input  wire [  9:0] length,
    input  wire [  3:0] nf_log2,
    input  wire [  4:0] edge_b0,
    input  wire [  1:0] tap,
    input  wire [ 31:0] phase_step,
    input  wire [ 29:0] coherent_i,
    input  wire [ 29:0] coherent_q,
    output wire         rd_en,
    output wire [  9:0] rd_addr,
    input  wire [ 95:0] rd_data,
    output wire         busy,
    output reg          done,
    output reg  [127:0] sign_bits
);

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_PREP = 4'd1;
  localparam [3:0] ST_ANGLE = 4'd2;
  localparam [3:0] ST_STEP = 4'd3;
  localparam [3:0] ST_GRAD = 4'd4;
  localparam [3:0] ST_RUN = 4'd5;
  localparam [3:0] ST_DRAIN = 4'd6;
  localparam [3:0] ST_CHOOSE = 4'd7;
  localparam [3:0] ST_NEXT = 4'd8;

  localparam integer C_W = 30;
  localparam integer X_W = 32;
  localparam integer ANGLE_W = 16;
  localparam integer PHASE_W = 35;
  localparam integer Z_W = 17;
  localparam integer SYM_W = 19;
  localparam integer REF_W = 22;
  localparam integer DOT_W = SYM_W + REF_W;
  localparam integer SQUARE_W = 2 * SYM_W - 1;
  localparam integer ENERGY_W = 45;
  localparam [3:0] DECISION_PASS = 4'd8;
  localparam integer DECAY_SHIFT = 2;
  localparam [3:0] ANGLE_LAST = 4'd13;
  localparam integer PIPE = 5;
  localparam [3:0] DRAIN_CYCLES = 4'd10;

  // Control
  reg [3:0] state_reg;
  reg [3:0] pass_reg;
  reg [10:0] window_reg;
  reg [9:0] issue_reg;
  reg [1:0] gap_reg;
  reg [3:0] count_reg;
  reg angle_phase_reg;

  // Doppler step of the window
  reg signed [X_W-1:0] x_reg;
  reg signed [X_W-1:0] y_reg;
  reg signed [X_W-1:0] x_shift_reg;
  reg signed [X_W-1:0] y_shift_reg;
  reg [ANGLE_W-1:0] angle_reg;
  reg [19:0] square_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [41:0] span_product_reg;
  reg signed [52:0] origin_product_reg;
  reg signed [42:0] centre_product_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [31:0] base_reg;
  reg [31:0] step_reg;
  reg [ENERGY_W-1:0] best_energy_reg;
  reg [2:0] best_alias_reg;
  reg [PHASE_W-1:0] phase_reg;
  reg [PHASE_W-1:0] grad_reg;

  // Wipe-off pipeline
  reg [PIPE-1:0] valid_reg;
  reg [7:0] index_reg;
  reg signed [15:0] cos_reg;
  reg signed [15:0] sin_reg;
  reg signed [15:0] cos2_reg;
  reg signed [15:0] sin2_reg;
  reg signed [15:0] r_i_reg;
  reg signed [15:0] r_q_reg;
  reg signed [31:0] prod_ic_reg;
  reg signed [31:0] prod_qs_reg;
  reg signed [31:0] prod_qc_reg;
  reg signed [31:0] prod_is_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [32:0] sum_i_reg;
  reg signed [32:0] sum_q_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // Symbol sums and the decision loop
  reg [1:0] dump_count_reg;
  reg signed [SYM_W-1:0] sum_acc_i_reg;
  reg signed [SYM_W-1:0] sum_acc_q_reg;
  reg symbol_valid_reg;
  reg symbol2_valid_reg;
  reg symbol3_valid_reg;
  reg signed [SYM_W-1:0] z_i_reg;
  reg signed [SYM_W-1:0] z_q_reg;
  reg signed [DOT_W-1:0] dot_i_reg;
  reg signed [DOT_W-1:0] dot_q_reg;
  reg signed [REF_W-1:0] decay_i_reg;
  reg signed [REF_W-1:0] decay_q_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [DOT_W:0] dot_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [REF_W-1:0] plus_i_reg;
  reg signed [REF_W-1:0] plus_q_reg;
  reg signed [REF_W-1:0] minus_i_reg;
  reg signed [REF_W-1:0] minus_q_reg;
  reg signed [REF_W-1:0] z2_i_reg;
  reg signed [REF_W-1:0] z2_q_reg;
  reg signed [REF_W-1:0] ref_i_reg;
  reg signed [REF_W-1:0] ref_q_reg;
  reg [SQUARE_W-1:0] square_i_reg;
  reg [SQUARE_W-1:0] square_q_reg;
  reg [SQUARE_W:0] symbol_energy_reg;
  reg [ENERGY_W-1:0] energy_reg;
  reg [6:0] decision_reg;

  wire [15:0] table_cos;
  wire [15:0] table_sin;
  wire [31:0] tap_word = rd_data[32*tap+:32];
  wire [9:0] first_offset = length - 10'd1;
  wire [9:0] span = length - 10'd2;
  wire [10:0] centre_span = {5'd0, edge_b0, 1'b0} + {1'b0, length} - 11'd5;
  wire issue = (state_reg == ST_RUN) && (gap_reg == 2'd0) && ({1'b0, issue_reg} < window_reg);
  wire signed [X_W-1:0] coherent_i_wide = {{(X_W - C_W) {coherent_i[C_W-1]}}, coherent_i};
  wire signed [X_W-1:0] coherent_q_wide = {{(X_W - C_W) {coherent_q[C_W-1]}}, coherent_q};
  wire [PHASE_W-1:0] rate_grad = {phase_step, 3'd0};
  wire signed [Z_W-1:0] z_i_next = sum_i_reg[31:15];
  wire signed [Z_W-1:0] z_q_next = sum_q_reg[31:15];
  wire signed [SYM_W-1:0] sum_base_i = (dump_count_reg == 2'd0) ? {SYM_W{1'b0}} : sum_acc_i_reg;
  wire signed [SYM_W-1:0] sum_base_q = (dump_count_reg == 2'd0) ? {SYM_W{1'b0}} : sum_acc_q_reg;
  wire signed [SYM_W-1:0] sum_next_i = sum_base_i + {{(SYM_W - Z_W) {z_i_next[Z_W-1]}}, z_i_next};
  wire signed [SYM_W-1:0] sum_next_q = sum_base_q + {{(SYM_W - Z_W) {z_q_next[Z_W-1]}}, z_q_next};
  wire sign_negative = dot_reg[DOT_W];

  assign busy = (state_reg != ST_IDLE);
  assign rd_en = issue;
  assign rd_addr = {5'd0, edge_b0} + issue_reg;

  itz_facq_sincos u_sincos (
      .index    (index_reg),
      .cos_value(table_cos),
      .sin_value(table_sin)
  );

  // Sequence angle, phase set-up and the window
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      pass_reg <= 4'd0;
      window_reg <= 11'd0;
      issue_reg <= 10'd0;
      gap_reg <= 2'd0;
      count_reg <= 4'd0;
      angle_phase_reg <= 1'b0;
      x_reg <= {X_W{1'b0}};
      y_reg <= {X_W{1'b0}};
      x_shift_reg <= {X_W{1'b0}};
      y_shift_reg <= {X_W{1'b0}};
      angle_reg <= {ANGLE_W{1'b0}};
      square_reg <= 20'd0;
      span_product_reg <= 42'sd0;
      origin_product_reg <= 53'sd0;
      centre_product_reg <= 43'sd0;
      base_reg <= 32'd0;
      step_reg <= 32'd0;
      best_energy_reg <= {ENERGY_W{1'b0}};
      best_alias_reg <= 3'd0;
      phase_reg <= {PHASE_W{1'b0}};
      grad_reg <= {PHASE_W{1'b0}};
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      if (cancel) begin
        state_reg <= ST_IDLE;
      end else begin
        case (state_reg)
          ST_IDLE: begin
            if (start) begin
              window_reg <= ({1'b0, length} < (11'd1 << nf_log2)) ? {1'b0, length} :
                  (11'd1 << nf_log2);

              // Turn the sum into the right half plane
              if (coherent_i[C_W-1]) begin
                x_reg <= -coherent_i_wide;
                y_reg <= -coherent_q_wide;
                angle_reg <= 16'h8000;
              end else begin
                x_reg <= coherent_i_wide;
                y_reg <= coherent_q_wide;
                angle_reg <= 16'h0000;
              end
              state_reg <= ST_PREP;
            end
          end

          // Multiply the rate step by the window lengths
          ST_PREP: begin
            square_reg <= {10'd0, first_offset} * {10'd0, first_offset};
            span_product_reg <= $signed(phase_step) * $signed({1'b0, span});
            centre_product_reg <= $signed(phase_step) * $signed({1'b0, centre_span});
            count_reg <= 4'd0;
            angle_phase_reg <= 1'b0;
            state_reg <= ST_ANGLE;
          end

          // Vector the sum, shift in one cycle and add in the next
          ST_ANGLE: begin
            angle_phase_reg <= !angle_phase_reg;
            if (!angle_phase_reg) begin
              x_shift_reg <= x_reg >>> count_reg;
              y_shift_reg <= y_reg >>> count_reg;
            end else begin
              if (!y_reg[X_W-1]) begin
                x_reg <= x_reg + y_shift_reg;
                y_reg <= y_reg - x_shift_reg;
                angle_reg <= angle_reg + angle_entry(count_reg);
              end else begin
                x_reg <= x_reg - y_shift_reg;
                y_reg <= y_reg + x_shift_reg;
                angle_reg <= angle_reg - angle_entry(count_reg);
              end
              count_reg <= count_reg + 4'd1;
              if (count_reg == ANGLE_LAST) begin
                state_reg <= ST_STEP;
              end
            end
            if (count_reg == 4'd0 && !angle_phase_reg) begin
              origin_product_reg <= $signed(phase_step) * $signed({1'b0, square_reg});
            end
          end

          // Take a quarter of the four-dump angle and move it to the window centre
          ST_STEP: begin
            base_reg  <= {2'b00, angle_reg, 14'd0} + centre_product_reg[32:1];
            step_reg  <= {2'b00, angle_reg, 14'd0} + centre_product_reg[32:1];
            pass_reg  <= 4'd0;
            state_reg <= ST_GRAD;
          end

          ST_GRAD: begin
            phase_reg <= origin_product_reg[PHASE_W-1:0];
            grad_reg  <= {step_reg, 3'd0} - {span_product_reg[32:0], 2'd0};
            issue_reg <= 10'd0;
            gap_reg   <= 2'd0;
            state_reg <= ST_RUN;
          end

          // Take one dump every fourth cycle, so each decision lands before the next projection
          ST_RUN: begin
            gap_reg <= gap_reg + 2'd1;
            if (issue) begin
              issue_reg <= issue_reg + 10'd1;
              phase_reg <= phase_reg + grad_reg;
              grad_reg  <= grad_reg + rate_grad;
            end
            if ({1'b0, issue_reg} == window_reg) begin
              count_reg <= 4'd0;
              state_reg <= ST_DRAIN;
            end
          end

          ST_DRAIN: begin
            count_reg <= count_reg + 4'd1;
            if (count_reg == DRAIN_CYCLES) begin
              if (pass_reg == DECISION_PASS) begin
                done <= 1'b1;
                state_reg <= ST_IDLE;
              end else begin
                state_reg <= ST_CHOOSE;
              end
            end
          end

          // Keep the first alias with the largest symbol energy
          ST_CHOOSE: begin
            if (pass_reg == 4'd0 || energy_reg > best_energy_reg) begin
              best_energy_reg <= energy_reg;
              best_alias_reg  <= pass_reg[2:0];
            end
            state_reg <= ST_NEXT;
          end

          // Try the next alias, or decide the signs with the chosen one after the eighth
          ST_NEXT: begin
            if (pass_reg == DECISION_PASS - 4'd1) begin
              step_reg <= base_reg + {best_alias_reg, 29'd0};
            end else begin
              step_reg <= base_reg + {pass_reg[2:0] + 3'd1, 29'd0};
            end
            pass_reg  <= pass_reg + 4'd1;
            state_reg <= ST_GRAD;
          end

          default: state_reg <= ST_IDLE;
        endcase
      end
    end
  end

  // Angle of 2^-i in 2^-16 cycle, round(2^16 atan(2^-i) / (2 pi))
  function automatic [ANGLE_W-1:0] angle_entry;
    input [3:0] step_index;
    begin
      case (step_index)
        4'd0: angle_entry = 16'd8192;
        4'd1: angle_entry = 16'd4836;
        4'd2: angle_entry = 16'd2555;
        4'd3: angle_entry = 16'd1297;
        4'd4: angle_entry = 16'd651;
        4'd5: angle_entry = 16'd326;
        4'd6: angle_entry = 16'd163;
        4'd7: angle_entry = 16'd81;
        4'd8: angle_entry = 16'd41;
        4'd9: angle_entry = 16'd20;
        4'd10: angle_entry = 16'd10;
        4'd11: angle_entry = 16'd5;
        4'd12: angle_entry = 16'd3;
        4'd13: angle_entry = 16'd1;
        default: angle_entry = 16'd0;
      endcase
    end
  endfunction

  // Wipe rate and Doppler off each dump, sum each symbol and decide its sign
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {PIPE{1'b0}};
      index_reg <= 8'd0;
      cos_reg <= 16'sd0;
      sin_reg <= 16'sd0;
      cos2_reg <= 16'sd0;
      sin2_reg <= 16'sd0;
      r_i_reg <= 16'sd0;
      r_q_reg <= 16'sd0;
      prod_ic_reg <= 32'sd0;
      prod_qs_reg <= 32'sd0;
      prod_qc_reg <= 32'sd0;
      prod_is_reg <= 32'sd0;
      sum_i_reg <= 33'sd0;
      sum_q_reg <= 33'sd0;
      dump_count_reg <= 2'd0;
      sum_acc_i_reg <= {SYM_W{1'b0}};
      sum_acc_q_reg <= {SYM_W{1'b0}};
      symbol_valid_reg <= 1'b0;
      symbol2_valid_reg <= 1'b0;
      symbol3_valid_reg <= 1'b0;
      z_i_reg <= {SYM_W{1'b0}};
      z_q_reg <= {SYM_W{1'b0}};
      square_i_reg <= {SQUARE_W{1'b0}};
      square_q_reg <= {SQUARE_W{1'b0}};
      symbol_energy_reg <= {(SQUARE_W + 1) {1'b0}};
      energy_reg <= {ENERGY_W{1'b0}};
      dot_i_reg <= {DOT_W{1'b0}};
      dot_q_reg <= {DOT_W{1'b0}};
      decay_i_reg <= {REF_W{1'b0}};
      decay_q_reg <= {REF_W{1'b0}};
      dot_reg <= {(DOT_W + 1) {1'b0}};
      plus_i_reg <= {REF_W{1'b0}};
      plus_q_reg <= {REF_W{1'b0}};
      minus_i_reg <= {REF_W{1'b0}};
      minus_q_reg <= {REF_W{1'b0}};
      z2_i_reg <= {REF_W{1'b0}};
      z2_q_reg <= {REF_W{1'b0}};
      ref_i_reg <= {REF_W{1'b0}};
      ref_q_reg <= {REF_W{1'b0}};
      decision_reg <= 7'd0;
      sign_bits <= 128'd0;
    end else begin
      valid_reg <= {valid_reg[PIPE-2:0], issue && !cancel};
      if (cancel) begin
        valid_reg <= {PIPE{1'b0}};
      end

      // Stage 1: table index of the wipe-off phase
      index_reg <= phase_reg[PHASE_W-1:PHASE_W-8];

      // Stage 2: table look-up
      cos_reg <= table_cos;
      sin_reg <= table_sin;

      // Stage 3: slot buffer data arrives
      r_i_reg <= tap_word[31:16];
      r_q_reg <= tap_word[15:0];
      cos2_reg <= cos_reg;
      sin2_reg <= sin_reg;

      // Stage 4: products
      prod_ic_reg <= r_i_reg * cos2_reg;
      prod_qs_reg <= r_q_reg * sin2_reg;
      prod_qc_reg <= r_q_reg * cos2_reg;
      prod_is_reg <= r_i_reg * sin2_reg;

      // Stage 5: sums with the rounding half
      sum_i_reg <= prod_ic_reg + prod_qs_reg + 33'sd16384;
      sum_q_reg <= prod_qc_reg - prod_is_reg + 33'sd16384;

      // Stage 6: sum the four dumps of a symbol
      symbol_valid_reg <= 1'b0;
      if (state_reg == ST_IDLE && start) begin
        dump_count_reg <= 2'd0;
      end else if (valid_reg[PIPE-1]) begin
        dump_count_reg <= dump_count_reg + 2'd1;
        sum_acc_i_reg  <= sum_next_i;
        sum_acc_q_reg  <= sum_next_q;
        if (dump_count_reg == 2'd3) begin
          z_i_reg <= sum_next_i;
          z_q_reg <= sum_next_q;
          symbol_valid_reg <= 1'b1;
        end
      end

      // Stage 7: projection on the reference, its decay and the symbol squares
      symbol2_valid_reg <= symbol_valid_reg && !cancel;
      square_i_reg <= square(z_i_reg);
      square_q_reg <= square(z_q_reg);
      dot_i_reg <= z_i_reg * ref_i_reg;
      dot_q_reg <= z_q_reg * ref_q_reg;
      decay_i_reg <= ref_i_reg - (ref_i_reg >>> DECAY_SHIFT);
      decay_q_reg <= ref_q_reg - (ref_q_reg >>> DECAY_SHIFT);
      z2_i_reg <= z_wide(z_i_reg);
      z2_q_reg <= z_wide(z_q_reg);

      // Stage 8: projection sum, both updates and the symbol energy
      symbol3_valid_reg <= symbol2_valid_reg && !cancel;
      symbol_energy_reg <= {1'b0, square_i_reg} + {1'b0, square_q_reg};
      dot_reg <= dot_i_reg + dot_q_reg;
      plus_i_reg <= decay_i_reg + z2_i_reg;
      plus_q_reg <= decay_q_reg + z2_q_reg;
      minus_i_reg <= decay_i_reg - z2_i_reg;
      minus_q_reg <= decay_q_reg - z2_q_reg;

      // Stage 9: energy of an alias pass, or sign and reference in the decision pass, where the
      // first symbol starts the reference with sign +1
      if (state_reg == ST_GRAD) begin
        energy_reg <= {ENERGY_W{1'b0}};
      end else if (symbol3_valid_reg) begin
        energy_reg <= energy_reg + {{(ENERGY_W - SQUARE_W - 1) {1'b0}}, symbol_energy_reg};
      end
      if (state_reg == ST_IDLE && start) begin
        decision_reg <= 7'd0;
        sign_bits <= 128'd0;
      end else if (symbol3_valid_reg && pass_reg == DECISION_PASS) begin
        decision_reg <= decision_reg + 7'd1;
        if (decision_reg == 7'd0) begin
          ref_i_reg <= z2_i_reg;
          ref_q_reg <= z2_q_reg;
        end else if (sign_negative) begin
          ref_i_reg <= minus_i_reg;
          ref_q_reg <= minus_q_reg;
          sign_bits[decision_reg] <= 1'b1;
        end else begin
          ref_i_reg <= plus_i_reg;
          ref_q_reg <= plus_q_reg;
        end
      end
    end
  end

  // The square of a 19-bit value fits 37 bits, so the sign bit of the product is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [SQUARE_W-1:0] square;
    input signed [SYM_W-1:0] value;
    reg signed [2*SYM_W-1:0] product;
    begin
      product = value * value;
      square  = product[SQUARE_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic signed [REF_W-1:0] z_wide;
    input signed [SYM_W-1:0] value;
    begin
      z_wide = {{(REF_W - SYM_W) {value[SYM_W-1]}}, value};
    end
  endfunction

endmodule
