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
  localparam integer SUM_W = VALUE_W + TABLE_W + 1;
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

  // Wipe off the IF carrier
  wire                    mix_valid;
  wire signed [SUM_W-1:0] mix_i;
  wire signed [SUM_W-1:0] mix_q;

  itz_wipe_mix #(
      .VALUE_W(VALUE_W),
      .TABLE_W(TABLE_W),
      .SIDE_W (1)
  ) u_mix (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (!cfg_enable),
      .in_valid (s0_valid_reg),
      .in_i     (s0_i_reg),
      .in_q     (s0_q_reg),
      .in_index (s0_index_reg),
      .in_side  (1'b0),
      .out_valid(mix_valid),
      .out_i    (mix_i),
      .out_q    (mix_q),
      .out_side ()
  );

  // Requantize to 4 bits
  wire [3:0] requant_i;
  wire [3:0] requant_q;

  itz_fe_requant #(
      .IN_W   (SUM_W),
      .ROUND_W(ROUND_W)
  ) u_requant_i (
      .value (mix_i),
      .shift (cfg_shift),
      .result(requant_i)
  );

  itz_fe_requant #(
      .IN_W   (SUM_W),
      .ROUND_W(ROUND_W)
  ) u_requant_q (
      .value (mix_q),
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
      out_valid_reg <= mix_valid;
    end
  end

  always @(posedge clk) begin
    if (mix_valid) begin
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
