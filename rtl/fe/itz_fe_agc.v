// AGC magnitude histograms

`include "itz_defs.vh"

module itz_fe_agc (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      strobe,
    input  wire [               3:0] fe_i,
    input  wire [               3:0] fe_q,
    input  wire                      cfg_enable,
    input  wire [               1:0] cfg_bits,
    input  wire [               4:0] cfg_window,
    input  wire                      cfg_restart,
    output wire [`ITZ_AGC_BUS_W-1:0] count_i,
    output wire [`ITZ_AGC_BUS_W-1:0] count_q,
    output wire                      agc_valid,
    output wire [              63:0] agc_i_hist,
    output wire [              63:0] agc_q_hist
);

  localparam integer COUNT_W = `ITZ_AGC_COUNT_W;
  localparam integer NUM_LEVELS = `ITZ_AGC_LEVELS;
  localparam integer BUS_W = `ITZ_AGC_BUS_W;
  localparam integer FRACTION_W = 8;
  localparam [4:0] FRACTION_LOG2 = 5'd8;

  // Sign-extend the used input bits
  reg [3:0] value_i;
  reg [3:0] value_q;

  always @(*) begin
    case (cfg_bits)
      `ITZ_FE_BITS_2: begin
        value_i = {{2{fe_i[1]}}, fe_i[1:0]};
        value_q = {{2{fe_q[1]}}, fe_q[1:0]};
      end
      `ITZ_FE_BITS_3: begin
        value_i = {fe_i[2], fe_i[2:0]};
        value_q = {fe_q[2], fe_q[2:0]};
      end
      default: begin
        value_i = fe_i;
        value_q = fe_q;
      end
    endcase
  end

  // Detect a change of input width, codes 2 and 3 being the same width
  wire [1:0] width = (cfg_bits == 2'd3) ? `ITZ_FE_BITS_4 : cfg_bits;
  reg  [1:0] width_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      width_reg <= `ITZ_FE_BITS_2;
    end else begin
      width_reg <= width;
    end
  end

  wire       restart = !cfg_enable || cfg_restart || (width != width_reg);

  // Register the magnitude level, -x - 1 for a negative x
  reg        level_valid_reg;
  reg  [2:0] level_i_reg;
  reg  [2:0] level_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      level_valid_reg <= 1'b0;
      level_i_reg <= 3'd0;
      level_q_reg <= 3'd0;
    end else begin
      level_valid_reg <= strobe;
      level_i_reg <= value_i[2:0] ^ {3{value_i[3]}};
      level_q_reg <= value_q[2:0] ^ {3{value_q[3]}};
    end
  end

  // Hold W and the last sample index of a window, one cycle behind the register so that a
  // sample in flight at a restart ends its window with the old length
  reg [        4:0] window_reg;
  reg [COUNT_W-1:0] limit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      window_reg <= 5'd0;
      limit_reg  <= {COUNT_W{1'b0}};
    end else begin
      window_reg <= cfg_window;
      limit_reg  <= ({{(COUNT_W - 1) {1'b0}}, 1'b1} << cfg_window) - 1'b1;
    end
  end

  // Count the window, a sample in flight at a restart still belongs to the old window
  reg     [COUNT_W-1:0] position_reg;
  reg     [  BUS_W-1:0] running_i_reg;
  reg     [  BUS_W-1:0] running_q_reg;
  reg     [  BUS_W-1:0] next_i;
  reg     [  BUS_W-1:0] next_q;
  wire                  window_end = level_valid_reg && (position_reg == limit_reg);

  integer               level;

  always @(*) begin
    for (level = 0; level < NUM_LEVELS; level = level + 1) begin
      next_i[level*COUNT_W+:COUNT_W] = running_i_reg[level*COUNT_W+:COUNT_W] +
          {{(COUNT_W - 1) {1'b0}}, (level_i_reg == level[2:0])};
      next_q[level*COUNT_W+:COUNT_W] = running_q_reg[level*COUNT_W+:COUNT_W] +
          {{(COUNT_W - 1) {1'b0}}, (level_q_reg == level[2:0])};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || restart || window_end) begin
      position_reg  <= {COUNT_W{1'b0}};
      running_i_reg <= {BUS_W{1'b0}};
      running_q_reg <= {BUS_W{1'b0}};
    end else if (level_valid_reg) begin
      position_reg  <= position_reg + 1'b1;
      running_i_reg <= next_i;
      running_q_reg <= next_q;
    end
  end

  // Copy a finished window
  reg             done_reg;
  reg [      4:0] done_shift_reg;
  reg [BUS_W-1:0] done_i_reg;
  reg [BUS_W-1:0] done_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg <= 1'b0;
      done_shift_reg <= 5'd0;
      done_i_reg <= {BUS_W{1'b0}};
      done_q_reg <= {BUS_W{1'b0}};
    end else begin
      done_reg <= window_end;
      if (window_end) begin
        done_shift_reg <= window_reg - FRACTION_LOG2;
        done_i_reg <= next_i;
        done_q_reg <= next_q;
      end
    end
  end

  // Scale each count to 2^-8 of the window and saturate
  reg [63:0] fraction_i;
  reg [63:0] fraction_q;
  reg [COUNT_W-1:0] scaled_i;
  reg [COUNT_W-1:0] scaled_q;

  always @(*) begin
    for (level = 0; level < NUM_LEVELS; level = level + 1) begin
      scaled_i = done_i_reg[level*COUNT_W+:COUNT_W] >> done_shift_reg;
      scaled_q = done_q_reg[level*COUNT_W+:COUNT_W] >> done_shift_reg;
      fraction_i[level*FRACTION_W+:FRACTION_W] = (|scaled_i[COUNT_W-1:FRACTION_W]) ?
          {FRACTION_W{1'b1}} : scaled_i[FRACTION_W-1:0];
      fraction_q[level*FRACTION_W+:FRACTION_W] = (|scaled_q[COUNT_W-1:FRACTION_W]) ?
          {FRACTION_W{1'b1}} : scaled_q[FRACTION_W-1:0];
    end
  end

  reg        hist_valid_reg;
  reg [63:0] hist_i_reg;
  reg [63:0] hist_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hist_valid_reg <= 1'b0;
      hist_i_reg <= 64'd0;
      hist_q_reg <= 64'd0;
    end else begin
      hist_valid_reg <= done_reg;
      if (done_reg) begin
        hist_i_reg <= fraction_i;
        hist_q_reg <= fraction_q;
      end
    end
  end

  assign count_i    = done_i_reg;
  assign count_q    = done_q_reg;
  assign agc_valid  = hist_valid_reg;
  assign agc_i_hist = hist_i_reg;
  assign agc_q_hist = hist_q_reg;

endmodule
