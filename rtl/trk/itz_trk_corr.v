// Lane wipe-off and five-tap correlator

`include "itz_defs.vh"

module itz_trk_corr (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  acc_load,
    input  wire [`ITZ_NUM_TAPS*2*`ITZ_ACC_W-1:0] acc_init,
    input  wire                                  in_valid,
    input  wire [                           3:0] in_i,
    input  wire [                           3:0] in_q,
    input  wire [                           5:0] in_carr_index,
    input  wire [                          13:0] in_tap_base,
    input  wire                                  in_last,
    input  wire [                          15:0] spacing,
    input  wire [                         127:0] window,
    input  wire                                  boc,
    output wire [`ITZ_NUM_TAPS*2*`ITZ_ACC_W-1:0] acc,
    output reg                                   dump_strobe,
    output reg  [`ITZ_NUM_TAPS*2*`ITZ_ACC_W-1:0] dump_acc,
    output wire                                  busy
);

  localparam integer TAPS = `ITZ_NUM_TAPS;
  localparam integer ACC_W = `ITZ_ACC_W;

  // Stage B: sample, carrier index, tap base
  reg                     b_valid_reg;
  reg signed  [      3:0] b_i_reg;
  reg signed  [      3:0] b_q_reg;
  reg         [      5:0] b_index_reg;
  reg         [     13:0] b_base_reg;
  reg                     b_last_reg;

  // Stage C: table values and replica signs
  reg                     c_valid_reg;
  reg signed  [      3:0] c_i_reg;
  reg signed  [      3:0] c_q_reg;
  reg signed  [      4:0] c_cos_reg;
  reg signed  [      4:0] c_sin_reg;
  reg         [ TAPS-1:0] c_neg_reg;
  reg                     c_last_reg;

  // Stage D: products
  reg                     d_valid_reg;
  reg signed  [      8:0] d_ic_reg;
  reg signed  [      8:0] d_qs_reg;
  reg signed  [      8:0] d_qc_reg;
  reg signed  [      8:0] d_is_reg;
  reg         [ TAPS-1:0] d_neg_reg;
  reg                     d_last_reg;

  // Stage E: wiped sample
  reg                     e_valid_reg;
  reg signed  [      9:0] e_yi_reg;
  reg signed  [      9:0] e_yq_reg;
  reg         [ TAPS-1:0] e_neg_reg;
  reg                     e_last_reg;

  reg         [ACC_W-1:0] acc_i_reg      [0:TAPS-1];
  reg         [ACC_W-1:0] acc_q_reg      [0:TAPS-1];

  wire signed [      4:0] table_cos;
  wire signed [      4:0] table_sin;

  itz_trk_sincos u_sincos (
      .index    (b_index_reg),
      .cos_value(table_cos),
      .sin_value(table_sin)
  );

  // Place the taps in 2^-7 chip from the window start
  wire [7:0] early_late = spacing[7:0];
  wire [7:0] very_early_late = spacing[15:8];
  wire [13:0] tap_pos[0:TAPS-1];
  assign tap_pos[0] = b_base_reg - {6'd0, very_early_late};
  assign tap_pos[1] = b_base_reg - {6'd0, early_late};
  assign tap_pos[2] = b_base_reg;
  assign tap_pos[3] = b_base_reg + {6'd0, early_late};
  assign tap_pos[4] = b_base_reg + {6'd0, very_early_late};

  // Form the replica signs from the code and subcarrier chips
  reg [TAPS-1:0] replica_neg;
  integer tap;
  always @(*) begin
    for (tap = 0; tap < TAPS; tap = tap + 1) begin
      replica_neg[tap] = window[tap_pos[tap][13:7]] ^ (boc & tap_pos[tap][6]);
    end
  end

  assign busy = b_valid_reg || c_valid_reg || d_valid_reg || e_valid_reg;

  // Move valid flags
  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
      c_valid_reg <= 1'b0;
      d_valid_reg <= 1'b0;
      e_valid_reg <= 1'b0;
      dump_strobe <= 1'b0;
    end else begin
      b_valid_reg <= in_valid;
      c_valid_reg <= b_valid_reg;
      d_valid_reg <= c_valid_reg;
      e_valid_reg <= d_valid_reg;
      dump_strobe <= e_valid_reg && e_last_reg;
    end
  end

  // Register the sample and tap base
  always @(posedge clk) begin
    b_i_reg <= $signed(in_i);
    b_q_reg <= $signed(in_q);
    b_index_reg <= in_carr_index;
    b_base_reg <= in_tap_base;
    b_last_reg <= in_valid && in_last;
  end

  // Look up the table and the replica signs
  always @(posedge clk) begin
    c_i_reg <= b_i_reg;
    c_q_reg <= b_q_reg;
    c_cos_reg <= table_cos;
    c_sin_reg <= table_sin;
    c_neg_reg <= replica_neg;
    c_last_reg <= b_valid_reg && b_last_reg;
  end

  // Multiply
  always @(posedge clk) begin
    d_ic_reg   <= $signed({c_i_reg[3], c_i_reg}) * c_cos_reg;
    d_qs_reg   <= $signed({c_q_reg[3], c_q_reg}) * c_sin_reg;
    d_qc_reg   <= $signed({c_q_reg[3], c_q_reg}) * c_cos_reg;
    d_is_reg   <= $signed({c_i_reg[3], c_i_reg}) * c_sin_reg;
    d_neg_reg  <= c_neg_reg;
    d_last_reg <= c_valid_reg && c_last_reg;
  end

  // Add the products
  always @(posedge clk) begin
    e_yi_reg   <= $signed({d_ic_reg[8], d_ic_reg} + {d_qs_reg[8], d_qs_reg});
    e_yq_reg   <= $signed({d_qc_reg[8], d_qc_reg} - {d_is_reg[8], d_is_reg});
    e_neg_reg  <= d_neg_reg;
    e_last_reg <= d_valid_reg && d_last_reg;
  end

  // Accumulate, and restart after the last sample of an integration
  genvar t;
  generate
    for (t = 0; t < TAPS; t = t + 1) begin : g_tap
      wire [ACC_W-1:0] term_i = e_neg_reg[t] ? {ACC_W{1'b0}} - {{(ACC_W - 10) {e_yi_reg[9]}}, e_yi_reg} :
          {{(ACC_W - 10) {e_yi_reg[9]}}, e_yi_reg};
      wire [ACC_W-1:0] term_q = e_neg_reg[t] ? {ACC_W{1'b0}} - {{(ACC_W - 10) {e_yq_reg[9]}}, e_yq_reg} :
          {{(ACC_W - 10) {e_yq_reg[9]}}, e_yq_reg};
      wire [ACC_W-1:0] sum_i = acc_i_reg[t] + term_i;
      wire [ACC_W-1:0] sum_q = acc_q_reg[t] + term_q;

      always @(posedge clk) begin
        if (acc_load) begin
          acc_i_reg[t] <= acc_init[2*ACC_W*t+:ACC_W];
          acc_q_reg[t] <= acc_init[2*ACC_W*t+ACC_W+:ACC_W];
        end else if (e_valid_reg) begin
          if (e_last_reg) begin
            acc_i_reg[t] <= {ACC_W{1'b0}};
            acc_q_reg[t] <= {ACC_W{1'b0}};
            dump_acc[2*ACC_W*t+:ACC_W] <= sum_i;
            dump_acc[2*ACC_W*t+ACC_W+:ACC_W] <= sum_q;
          end else begin
            acc_i_reg[t] <= sum_i;
            acc_q_reg[t] <= sum_q;
          end
        end
      end

      assign acc[2*ACC_W*t+:ACC_W] = acc_i_reg[t];
      assign acc[2*ACC_W*t+ACC_W+:ACC_W] = acc_q_reg[t];
    end
  endgenerate

endmodule
