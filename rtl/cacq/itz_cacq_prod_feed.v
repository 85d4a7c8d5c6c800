// Spectrum product feeder with bin rotation and mask

`include "itz_defs.vh"
`include "cacq/itz_cacq_defs.vh"

module itz_cacq_prod_feed (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           start,
    input  wire                           stop,
    input  wire [                    3:0] log2n,
    input  wire [    `ITZ_CACQ_BIN_W-1:0] rotation,
    input  wire [     `ITZ_FFT_IDX_W-1:0] mask_lo,
    input  wire [     `ITZ_FFT_IDX_W-1:0] mask_hi,
    input  wire                           credit,
    output wire                           signal_rd_en,
    output wire [`ITZ_CACQ_QUARTER_W-1:0] signal_rd_addr,
    input  wire [                  143:0] signal_rd_data,
    output wire                           code_rd_en,
    output wire [`ITZ_CACQ_QUARTER_W-1:0] code_rd_addr,
    input  wire [                  143:0] code_rd_data,
    output wire                           beat_valid,
    output wire [                  143:0] beat_data,
    output wire                           busy
);

  localparam integer LANES = 4;
  localparam integer DATA_W = 18;
  localparam integer CPLX_W = 36;
  localparam integer BIN_W = `ITZ_CACQ_BIN_W;
  localparam integer BEAT_W = `ITZ_CACQ_QUARTER_W;
  localparam integer MASK_W = `ITZ_FFT_IDX_W;
  localparam integer STAGES = 4;
  localparam integer PRODUCT_SHIFT = 21;
  localparam signed [2*DATA_W:0] ROUND_HALF = 37'sd1 <<< (PRODUCT_SHIFT - 1);

  reg               running_reg;
  reg  [BEAT_W-1:0] beat_reg;
  reg  [BEAT_W-1:0] last_beat_reg;
  reg  [ BIN_W-1:0] rotated_reg;
  reg  [ BIN_W-1:0] bin_mask_reg;
  reg  [       3:0] quarter_shift_reg;

  wire              issue = running_reg && credit && !stop;

  // Walk the beats of one transform
  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
    end else if (stop) begin
      running_reg <= 1'b0;
    end else if (start) begin
      running_reg <= 1'b1;
    end else if (issue && beat_reg == last_beat_reg) begin
      running_reg <= 1'b0;
    end
  end

  // Reset the walk as well, so that no start clear in a netlist depends on an unknown old value
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg          <= {BEAT_W{1'b0}};
      last_beat_reg     <= {BEAT_W{1'b0}};
      bin_mask_reg      <= {BIN_W{1'b0}};
      rotated_reg       <= {BIN_W{1'b0}};
      quarter_shift_reg <= 4'd0;
    end else if (start) begin
      beat_reg          <= {BEAT_W{1'b0}};
      last_beat_reg     <= ({{(BEAT_W - 1) {1'b0}}, 1'b1} << (log2n - 4'd2)) - 1'b1;
      bin_mask_reg      <= ({{(BIN_W - 1) {1'b0}}, 1'b1} << log2n) - 1'b1;
      rotated_reg       <= rotation & (({{(BIN_W - 1) {1'b0}}, 1'b1} << log2n) - 1'b1);
      quarter_shift_reg <= log2n - 4'd2;
    end else if (issue) begin
      beat_reg    <= beat_reg + 1'b1;
      rotated_reg <= (rotated_reg + 1'b1) & bin_mask_reg;
    end
  end

  // Rotated bins share one row in every bank
  wire [BIN_W-1:0] row_mask = bin_mask_reg >> 2;
  // verilator lint_off UNUSEDSIGNAL
  wire [BIN_W-1:0] rotated_row = rotated_reg & row_mask;
  wire [BIN_W-1:0] rotated_quarter = rotated_reg >> quarter_shift_reg;
  // verilator lint_on UNUSEDSIGNAL

  assign signal_rd_en   = issue;
  assign signal_rd_addr = rotated_row[BEAT_W-1:0];
  assign code_rd_en     = issue;
  assign code_rd_addr   = beat_reg;

  reg [STAGES-1:0] stage_valid_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= {STAGES{1'b0}};
    end else begin
      stage_valid_reg <= {stage_valid_reg[STAGES-2:0], issue};
    end
  end

  reg [       1:0] read_quarter_reg;
  reg [BEAT_W-1:0] read_beat_reg;
  always @(posedge clk) begin
    read_quarter_reg <= rotated_quarter[1:0];
    read_beat_reg    <= beat_reg;
  end

  reg [LANES*CPLX_W-1:0] out_reg;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      reg signed [DATA_W-1:0] signal_i_reg;
      reg signed [DATA_W-1:0] signal_q_reg;
      reg signed [DATA_W-1:0] code_i_reg;
      reg signed [DATA_W-1:0] code_q_reg;
      reg pass_reg;
      reg pass_delay_reg;
      reg signed [2*DATA_W-1:0] prod_ii_reg;
      reg signed [2*DATA_W-1:0] prod_qq_reg;
      reg signed [2*DATA_W-1:0] prod_qi_reg;
      reg signed [2*DATA_W-1:0] prod_iq_reg;

      wire [1:0] bank = read_quarter_reg + lane[1:0];
      wire [CPLX_W-1:0] signal_word = signal_rd_data[bank*CPLX_W+:CPLX_W];
      wire [BIN_W-1:0] bin = {2'd0, read_beat_reg} | ({{BEAT_W{1'b0}}, lane[1:0]} << quarter_shift_reg);
      // Compare at the width of the mask fields
      // verilator lint_off UNUSEDSIGNAL
      wire [MASK_W+BIN_W-1:0] bin_wide = {{MASK_W{1'b0}}, bin};
      // verilator lint_on UNUSEDSIGNAL
      // Round the scaled product, because a floor leaves a bias that the
      // inverse transform gathers into a false peak at code offset zero
      wire signed [2*DATA_W:0] sum_i = {prod_ii_reg[2*DATA_W-1], prod_ii_reg} +
          {prod_qq_reg[2*DATA_W-1], prod_qq_reg} + ROUND_HALF;
      wire signed [2*DATA_W:0] sum_q = {prod_qi_reg[2*DATA_W-1], prod_qi_reg} -
          {prod_iq_reg[2*DATA_W-1], prod_iq_reg} + ROUND_HALF;

      always @(posedge clk) begin
        // Rotate banks into lanes and apply the mask
        signal_i_reg <= signal_word[DATA_W+:DATA_W];
        signal_q_reg <= signal_word[0+:DATA_W];
        code_i_reg <= code_rd_data[lane*CPLX_W+DATA_W+:DATA_W];
        code_q_reg <= code_rd_data[lane*CPLX_W+:DATA_W];
        pass_reg <= (bin_wide[MASK_W-1:0] >= mask_lo) && (bin_wide[MASK_W-1:0] <= mask_hi);

        // Multiply by the conjugate code spectrum
        prod_ii_reg <= signal_i_reg * code_i_reg;
        prod_qq_reg <= signal_q_reg * code_q_reg;
        prod_qi_reg <= signal_q_reg * code_i_reg;
        prod_iq_reg <= signal_i_reg * code_q_reg;
        pass_delay_reg <= pass_reg;

        // Scale and mask
        out_reg[lane*CPLX_W+DATA_W+:DATA_W] <= pass_delay_reg ?
            {{2{sum_i[2*DATA_W]}}, sum_i[2*DATA_W:PRODUCT_SHIFT]} : {DATA_W{1'b0}};
        out_reg[lane*CPLX_W+:DATA_W] <= pass_delay_reg ?
            {{2{sum_q[2*DATA_W]}}, sum_q[2*DATA_W:PRODUCT_SHIFT]} : {DATA_W{1'b0}};
      end
    end
  endgenerate

  assign beat_valid = stage_valid_reg[STAGES-1];
  assign beat_data = out_reg;
  assign busy = running_reg || (stage_valid_reg != {STAGES{1'b0}});

endmodule
