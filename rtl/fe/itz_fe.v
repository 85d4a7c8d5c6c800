// Front end

`include "itz_defs.vh"

module itz_fe (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      fe_strobe,
    input  wire [               3:0] fe_i,
    input  wire [               3:0] fe_q,
    input  wire                      cfg_enable,
    input  wire [               1:0] cfg_bits,
    input  wire [               3:0] cfg_shift,
    input  wire [              31:0] cfg_if_freq,
    input  wire [               4:0] cfg_agc_window,
    input  wire                      cfg_agc_restart,
    output wire                      smp_valid,
    output wire [               3:0] smp_i,
    output wire [               3:0] smp_q,
    output wire [   `ITZ_SIDX_W-1:0] smp_count,
    input  wire                      ring_rd_en,
    input  wire [               8:0] ring_rd_addr,
    output wire [              63:0] ring_rd_data,
    output wire                      fe_error,
    output wire [`ITZ_AGC_BUS_W-1:0] agc_i_count,
    output wire [`ITZ_AGC_BUS_W-1:0] agc_q_count,
    output wire                      agc_valid,
    output wire [              63:0] agc_i_hist,
    output wire [              63:0] agc_q_hist
);

  localparam integer SIDX_W = `ITZ_SIDX_W;
  localparam integer PHASE_W = `ITZ_PHASE_W;
  localparam integer VALUE_W = 5;
  localparam integer TABLE_W = 6;
  localparam integer PRODUCT_W = VALUE_W + TABLE_W;
  localparam integer SUM_W = PRODUCT_W + 1;
  localparam integer ROUND_W = 18;
  localparam integer WORD_W = `ITZ_RING_WORD_W;
  localparam integer BANK_ADDR_W = 7;
  localparam integer NUM_BANKS = 4;
  localparam integer GAP_W = 4;
  localparam [GAP_W-1:0] MIN_GAP = 4'd12;

  // Accept strobes
  wire strobe = fe_strobe && cfg_enable;

  // Map the low b bits to v = 2x + 1
  reg signed [VALUE_W-1:0] map_i;
  reg signed [VALUE_W-1:0] map_q;

  always @(*) begin
    case (cfg_bits)
      `ITZ_FE_BITS_2: begin
        map_i = $signed({{2{fe_i[1]}}, fe_i[1:0], 1'b1});
        map_q = $signed({{2{fe_q[1]}}, fe_q[1:0], 1'b1});
      end
      `ITZ_FE_BITS_3: begin
        map_i = $signed({fe_i[2], fe_i[2:0], 1'b1});
        map_q = $signed({fe_q[2], fe_q[2:0], 1'b1});
      end
      default: begin
        map_i = $signed({fe_i[3:0], 1'b1});
        map_q = $signed({fe_q[3:0], 1'b1});
      end
    endcase
  end

  // Step the IF NCO from zero at enable
  reg [PHASE_W-1:0] if_phase_reg;

  always @(posedge clk) begin
    if (!rst_n || !cfg_enable) begin
      if_phase_reg <= {PHASE_W{1'b0}};
    end else if (strobe) begin
      if_phase_reg <= if_phase_reg + cfg_if_freq;
    end
  end

  // Register the mapped sample and table index
  reg                      s0_valid_reg;
  reg signed [VALUE_W-1:0] s0_i_reg;
  reg signed [VALUE_W-1:0] s0_q_reg;
  reg        [        5:0] s0_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s0_valid_reg <= 1'b0;
    end else begin
      s0_valid_reg <= strobe;
    end
  end

  always @(posedge clk) begin
    if (strobe) begin
      s0_i_reg     <= map_i;
      s0_q_reg     <= map_q;
      s0_index_reg <= if_phase_reg[PHASE_W-1-:6];
    end
  end

  // Look up the wipe-off table
  wire signed [TABLE_W-1:0] table_cos;
  wire signed [TABLE_W-1:0] table_sin;

  itz_wipe_table u_table (
      .phase (s0_index_reg),
      .cosine(table_cos),
      .sine  (table_sin)
  );

  reg                      s1_valid_reg;
  reg signed [VALUE_W-1:0] s1_i_reg;
  reg signed [VALUE_W-1:0] s1_q_reg;
  reg signed [TABLE_W-1:0] s1_cos_reg;
  reg signed [TABLE_W-1:0] s1_sin_reg;

  always @(posedge clk) begin
    if (!rst_n || !cfg_enable) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s0_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s0_valid_reg) begin
      s1_i_reg   <= s0_i_reg;
      s1_q_reg   <= s0_q_reg;
      s1_cos_reg <= table_cos;
      s1_sin_reg <= table_sin;
    end
  end

  // Form the four products
  wire signed [PRODUCT_W-1:0] wide_i = $signed({{TABLE_W{s1_i_reg[VALUE_W-1]}}, s1_i_reg});
  wire signed [PRODUCT_W-1:0] wide_q = $signed({{TABLE_W{s1_q_reg[VALUE_W-1]}}, s1_q_reg});
  wire signed [PRODUCT_W-1:0] wide_cos = $signed({{VALUE_W{s1_cos_reg[TABLE_W-1]}}, s1_cos_reg});
  wire signed [PRODUCT_W-1:0] wide_sin = $signed({{VALUE_W{s1_sin_reg[TABLE_W-1]}}, s1_sin_reg});

  reg                         s2_valid_reg;
  reg signed  [PRODUCT_W-1:0] s2_ic_reg;
  reg signed  [PRODUCT_W-1:0] s2_qs_reg;
  reg signed  [PRODUCT_W-1:0] s2_qc_reg;
  reg signed  [PRODUCT_W-1:0] s2_is_reg;

  always @(posedge clk) begin
    if (!rst_n || !cfg_enable) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_ic_reg <= wide_i * wide_cos;
      s2_qs_reg <= wide_q * wide_sin;
      s2_qc_reg <= wide_q * wide_cos;
      s2_is_reg <= wide_i * wide_sin;
    end
  end

  // Sum to (vi + j vq)(C - j S)
  reg                    s3_valid_reg;
  reg signed [SUM_W-1:0] s3_i_reg;
  reg signed [SUM_W-1:0] s3_q_reg;

  always @(posedge clk) begin
    if (!rst_n || !cfg_enable) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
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

  // Requantize to 4 bits
  wire [3:0] requant_i;
  wire [3:0] requant_q;

  itz_fe_requant #(
      .IN_W   (SUM_W),
      .ROUND_W(ROUND_W)
  ) u_requant_i (
      .value (s3_i_reg),
      .shift (cfg_shift),
      .result(requant_i)
  );

  itz_fe_requant #(
      .IN_W   (SUM_W),
      .ROUND_W(ROUND_W)
  ) u_requant_q (
      .value (s3_q_reg),
      .shift (cfg_shift),
      .result(requant_q)
  );

  reg       out_valid_reg;
  reg [3:0] out_i_reg;
  reg [3:0] out_q_reg;

  always @(posedge clk) begin
    if (!rst_n || !cfg_enable) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      out_i_reg <= requant_i;
      out_q_reg <= requant_q;
    end
  end

  assign smp_valid = out_valid_reg;
  assign smp_i     = out_i_reg;
  assign smp_q     = out_q_reg;

  // Count samples
  reg [SIDX_W-1:0] count_reg;

  always @(posedge clk) begin
    if (!rst_n || !cfg_enable) begin
      count_reg <= {SIDX_W{1'b0}};
    end else if (out_valid_reg) begin
      count_reg <= count_reg + 1'b1;
    end
  end

  assign smp_count = count_reg;

  // Pack eight samples a ring word
  reg  [WORD_W-9:0] pack_reg;
  wire [WORD_W-1:0] ring_word = {out_i_reg, out_q_reg, pack_reg};
  wire              ring_write = out_valid_reg && (count_reg[2:0] == 3'd7);

  always @(posedge clk) begin
    if (out_valid_reg) begin
      pack_reg <= ring_word[WORD_W-1:8];
    end
  end

  // Write and read the ring banks
  wire [`ITZ_RING_WORDS_LOG2-1:0] ring_wr_addr = count_reg[`ITZ_RING_LOG2-1:3];
  wire [    NUM_BANKS*WORD_W-1:0] bank_rd_data;
  reg  [                     1:0] rd_bank_reg;

  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      itz_ram_1r1w #(
          .WIDTH (WORD_W),
          .DEPTH (1 << BANK_ADDR_W),
          .ADDR_W(BANK_ADDR_W)
      ) u_bank (
          .clk    (clk),
          .wr_en  (ring_write && (ring_wr_addr[8:7] == bank[1:0])),
          .wr_addr(ring_wr_addr[BANK_ADDR_W-1:0]),
          .wr_data(ring_word),
          .rd_en  (ring_rd_en && (ring_rd_addr[8:7] == bank[1:0])),
          .rd_addr(ring_rd_addr[BANK_ADDR_W-1:0]),
          .rd_data(bank_rd_data[bank*WORD_W+:WORD_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_bank_reg <= 2'd0;
    end else if (ring_rd_en) begin
      rd_bank_reg <= ring_rd_addr[8:7];
    end
  end

  reg [WORD_W-1:0] rd_data_mux;

  always @(*) begin
    case (rd_bank_reg)
      2'd0: rd_data_mux = bank_rd_data[0*WORD_W+:WORD_W];
      2'd1: rd_data_mux = bank_rd_data[1*WORD_W+:WORD_W];
      2'd2: rd_data_mux = bank_rd_data[2*WORD_W+:WORD_W];
      default: rd_data_mux = bank_rd_data[3*WORD_W+:WORD_W];
    endcase
  end

  assign ring_rd_data = rd_data_mux;

  // Check the strobe spacing
  reg [GAP_W-1:0] gap_reg;
  reg             error_reg;

  always @(posedge clk) begin
    if (!rst_n || !cfg_enable) begin
      gap_reg   <= MIN_GAP;
      error_reg <= 1'b0;
    end else begin
      error_reg <= strobe && (gap_reg < MIN_GAP);
      if (strobe) begin
        gap_reg <= 4'd1;
      end else if (gap_reg < MIN_GAP) begin
        gap_reg <= gap_reg + 1'b1;
      end
    end
  end

  assign fe_error = error_reg;

  // Count magnitude levels of the raw input
  itz_fe_agc u_agc (
      .clk        (clk),
      .rst_n      (rst_n),
      .strobe     (strobe),
      .fe_i       (fe_i),
      .fe_q       (fe_q),
      .cfg_enable (cfg_enable),
      .cfg_bits   (cfg_bits),
      .cfg_window (cfg_agc_window),
      .cfg_restart(cfg_agc_restart),
      .count_i    (agc_i_count),
      .count_q    (agc_q_count),
      .agc_valid  (agc_valid),
      .agc_i_hist (agc_i_hist),
      .agc_q_hist (agc_q_hist)
  );

endmodule
