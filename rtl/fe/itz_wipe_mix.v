// Carrier wipe-off mixer

module itz_wipe_mix #(
    parameter integer VALUE_W = 5,
    parameter integer TABLE_W = 6,
    parameter integer SIDE_W  = 1
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               clear,
    input  wire                               in_valid,
    input  wire signed [         VALUE_W-1:0] in_i,
    input  wire signed [         VALUE_W-1:0] in_q,
    input  wire        [                 5:0] in_index,
    input  wire        [          SIDE_W-1:0] in_side,
    output wire                               out_valid,
    output wire signed [ VALUE_W+TABLE_W:0] out_i,
    output wire signed [ VALUE_W+TABLE_W:0] out_q,
    output wire        [          SIDE_W-1:0] out_side
);

  localparam integer PRODUCT_W = VALUE_W + TABLE_W;
  localparam integer SUM_W = PRODUCT_W + 1;

  // Look up the wipe-off table
  wire signed [TABLE_W-1:0] table_cos;
  wire signed [TABLE_W-1:0] table_sin;

  itz_wipe_table u_table (
      .phase (in_index),
      .cosine(table_cos),
      .sine  (table_sin)
  );

  reg                      s1_valid_reg;
  reg        [ SIDE_W-1:0] s1_side_reg;
  reg signed [VALUE_W-1:0] s1_i_reg;
  reg signed [VALUE_W-1:0] s1_q_reg;
  reg signed [TABLE_W-1:0] s1_cos_reg;
  reg signed [TABLE_W-1:0] s1_sin_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      s1_side_reg <= in_side;
      s1_i_reg    <= in_i;
      s1_q_reg    <= in_q;
      s1_cos_reg  <= table_cos;
      s1_sin_reg  <= table_sin;
    end
  end

  // Form the four products
  wire signed [PRODUCT_W-1:0] wide_i = $signed({{TABLE_W{s1_i_reg[VALUE_W-1]}}, s1_i_reg});
  wire signed [PRODUCT_W-1:0] wide_q = $signed({{TABLE_W{s1_q_reg[VALUE_W-1]}}, s1_q_reg});
  wire signed [PRODUCT_W-1:0] wide_cos = $signed({{VALUE_W{s1_cos_reg[TABLE_W-1]}}, s1_cos_reg});
  wire signed [PRODUCT_W-1:0] wide_sin = $signed({{VALUE_W{s1_sin_reg[TABLE_W-1]}}, s1_sin_reg});

  reg                         s2_valid_reg;
  reg         [   SIDE_W-1:0] s2_side_reg;
  reg signed  [PRODUCT_W-1:0] s2_ic_reg;
  reg signed  [PRODUCT_W-1:0] s2_qs_reg;
  reg signed  [PRODUCT_W-1:0] s2_qc_reg;
  reg signed  [PRODUCT_W-1:0] s2_is_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_side_reg <= s1_side_reg;
      s2_ic_reg   <= wide_i * wide_cos;
      s2_qs_reg   <= wide_q * wide_sin;
      s2_qc_reg   <= wide_q * wide_cos;
      s2_is_reg   <= wide_i * wide_sin;
    end
  end

  // Sum to (vi + j vq)(C - j S)
  reg                    s3_valid_reg;
  reg        [SIDE_W-1:0] s3_side_reg;
  reg signed [ SUM_W-1:0] s3_i_reg;
  reg signed [ SUM_W-1:0] s3_q_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_side_reg <= s2_side_reg;
      s3_i_reg <= $signed(
          {s2_ic_reg[PRODUCT_W-1], s2_ic_reg}
      ) + $signed(
          {s2_qs_reg[PRODUCT_W-1], s2_qs_reg}
      );
      s3_q_reg <= $signed(
          {s2_qc_reg[PRODUCT_W-1], s2_qc_reg}
      ) - $signed(
          {s2_is_reg[PRODUCT_W-1], s2_is_reg}
      );
    end
  end

  assign out_valid = s3_valid_reg;
  assign out_i     = s3_i_reg;
  assign out_q     = s3_q_reg;
  assign out_side  = s3_side_reg;

endmodule
