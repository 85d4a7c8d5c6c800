// FFT twiddle generator

module itz_fft_twiddle #(
    parameter integer LOG2N_MAX = 14
) (
    input  wire                     clk,
    input  wire                     radix2,
    input  wire                     inverse,
    input  wire [(LOG2N_MAX-2)-1:0] twiddle_base,
    output wire [            107:0] twiddle
);

  localparam integer DATA_W = 18;
  localparam integer INDEX_W = 14;
  localparam integer TABLE_SHIFT = INDEX_W - LOG2N_MAX;
  localparam [INDEX_W-1:0] QUARTER_TURN = 1 << (INDEX_W - 2);
  localparam integer PROD_W = 36;
  localparam integer SUM_W = 37;
  localparam integer SLOTS = 3;
  localparam signed [SUM_W-1:0] ROUND = 37'sd32768;

  wire [INDEX_W-1:0] base;
  wire [INDEX_W-1:0] index_now[0:SLOTS-1];

  // Scale the base to the table step
  // The tables keep the step of 16,384 points at every size, so the fine index
  // of a smaller largest transform is constant and its products drop out.
  generate
    if (TABLE_SHIFT == 0) begin : g_full_turn
      assign base = {2'b00, twiddle_base};
    end else begin : g_coarse_turn
      assign base = {2'b00, twiddle_base, {TABLE_SHIFT{1'b0}}};
    end
  endgenerate

  reg [INDEX_W-1:0] index_reg[0:SLOTS-1];
  reg [1:0] quadrant_1_reg[0:SLOTS-1];
  reg [1:0] quadrant_2_reg[0:SLOTS-1];
  reg [1:0] quadrant_3_reg[0:SLOTS-1];
  reg signed [DATA_W-1:0] coarse_re_reg[0:SLOTS-1];
  reg signed [DATA_W-1:0] coarse_im_reg[0:SLOTS-1];
  reg signed [DATA_W-1:0] fine_re_reg[0:SLOTS-1];
  reg signed [DATA_W-1:0] fine_im_reg[0:SLOTS-1];
  reg signed [PROD_W-1:0] prod_rr_reg[0:SLOTS-1];
  reg signed [PROD_W-1:0] prod_ii_reg[0:SLOTS-1];
  reg signed [PROD_W-1:0] prod_ri_reg[0:SLOTS-1];
  reg signed [PROD_W-1:0] prod_ir_reg[0:SLOTS-1];
  reg signed [DATA_W-1:0] unit_re_reg[0:SLOTS-1];
  reg signed [DATA_W-1:0] unit_im_reg[0:SLOTS-1];
  reg signed [DATA_W-1:0] twiddle_re_reg[0:SLOTS-1];
  reg signed [DATA_W-1:0] twiddle_im_reg[0:SLOTS-1];

  // Select slot indices
  assign index_now[0] = radix2 ? {INDEX_W{1'b0}} : base;
  assign index_now[1] = radix2 ? base : {base[INDEX_W-2:0], 1'b0};
  assign index_now[2] = radix2 ? (base + QUARTER_TURN) : (base + {base[INDEX_W-2:0], 1'b0});

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire signed [DATA_W-1:0] coarse_re;
      wire signed [DATA_W-1:0] coarse_im;
      wire signed [DATA_W-1:0] fine_re;
      wire signed [DATA_W-1:0] fine_im;
      // Bits below 16 are rounded away and bits above 33 are sign copies of a unit twiddle
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [ SUM_W-1:0] unit_re_sum;
      wire signed [ SUM_W-1:0] unit_im_sum;
      /* verilator lint_on UNUSEDSIGNAL */

      itz_fft_twiddle_rom u_rom (
          .coarse_index(index_reg[slot][11:6]),
          .fine_index  (index_reg[slot][5:0]),
          .coarse_re   (coarse_re),
          .coarse_im   (coarse_im),
          .fine_re     (fine_re),
          .fine_im     (fine_im)
      );

      assign unit_re_sum = $signed(
          {prod_rr_reg[slot][PROD_W-1], prod_rr_reg[slot]}
      ) - $signed(
          {prod_ii_reg[slot][PROD_W-1], prod_ii_reg[slot]}
      ) + ROUND;
      assign unit_im_sum = $signed(
          {prod_ri_reg[slot][PROD_W-1], prod_ri_reg[slot]}
      ) + $signed(
          {prod_ir_reg[slot][PROD_W-1], prod_ir_reg[slot]}
      ) + ROUND;

      // Register slot index
      always @(posedge clk) begin
        index_reg[slot] <= index_now[slot];
      end

      // Look up both tables
      always @(posedge clk) begin
        coarse_re_reg[slot] <= coarse_re;
        coarse_im_reg[slot] <= coarse_im;
        fine_re_reg[slot] <= fine_re;
        fine_im_reg[slot] <= fine_im;
        quadrant_1_reg[slot] <= index_reg[slot][13:12];
      end

      // Multiply table entries
      always @(posedge clk) begin
        prod_rr_reg[slot] <= coarse_re_reg[slot] * fine_re_reg[slot];
        prod_ii_reg[slot] <= coarse_im_reg[slot] * fine_im_reg[slot];
        prod_ri_reg[slot] <= coarse_re_reg[slot] * fine_im_reg[slot];
        prod_ir_reg[slot] <= coarse_im_reg[slot] * fine_re_reg[slot];
        quadrant_2_reg[slot] <= quadrant_1_reg[slot];
      end

      // Round the table product
      always @(posedge clk) begin
        unit_re_reg[slot] <= $signed(unit_re_sum[16+:DATA_W]);
        unit_im_reg[slot] <= $signed(unit_im_sum[16+:DATA_W]);
        quadrant_3_reg[slot] <= quadrant_2_reg[slot];
      end

      // Rotate by quadrant and conjugate for the inverse
      always @(posedge clk) begin
        case (quadrant_3_reg[slot])
          2'd0: begin
            twiddle_re_reg[slot] <= unit_re_reg[slot];
            twiddle_im_reg[slot] <= inverse ? -unit_im_reg[slot] : unit_im_reg[slot];
          end
          2'd1: begin
            twiddle_re_reg[slot] <= unit_im_reg[slot];
            twiddle_im_reg[slot] <= inverse ? unit_re_reg[slot] : -unit_re_reg[slot];
          end
          2'd2: begin
            twiddle_re_reg[slot] <= -unit_re_reg[slot];
            twiddle_im_reg[slot] <= inverse ? unit_im_reg[slot] : -unit_im_reg[slot];
          end
          default: begin
            twiddle_re_reg[slot] <= -unit_im_reg[slot];
            twiddle_im_reg[slot] <= inverse ? -unit_re_reg[slot] : unit_re_reg[slot];
          end
        endcase
      end

      assign twiddle[36*slot+:36] = {twiddle_re_reg[slot], twiddle_im_reg[slot]};
    end
  endgenerate

endmodule
