// Plane peak, second peak and threshold

`include "itz_defs.vh"
`include "cacq/itz_cacq_defs.vh"

module itz_cacq_peak (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         clear,
    input  wire [                  3:0] log2n,
    input  wire [                  3:0] dedup,
    input  wire [                 15:0] threshold,
    input  wire                         in_valid,
    input  wire [                127:0] in_cells,
    input  wire [4*`ITZ_CACQ_BIN_W-1:0] in_bins,
    input  wire                         in_plane_last,
    input  wire                         in_plane_end,
    input  wire [                  6:0] in_hyp,
    input  wire [                  6:0] in_slot,
    input  wire [                  7:0] in_exp,
    input  wire                         accum_idle,
    output wire                         post_release,
    output wire                         scan_en,
    output wire [  `ITZ_CACQ_ROW_W-1:0] scan_row,
    input  wire [                255:0] scan_cells,
    output wire                         stage_wr_en,
    output wire [                  6:0] stage_wr_hyp,
    output wire [`ITZ_CACQ_STAGE_W-1:0] stage_wr_data,
    output wire                         busy
);

  localparam integer BANKS = 8;
  localparam integer CELL_W = 32;
  localparam integer BIN_W = `ITZ_CACQ_BIN_W;
  localparam integer SUM_W = 48;
  localparam integer ROW_W = `ITZ_CACQ_ROW_W;
  localparam integer SLOT_W = `ITZ_HYP_W;
  localparam integer DEDUP_W = 4;
  localparam integer OFFSET_W = `ITZ_FFT_IDX_W;

  localparam [2:0] ST_STREAM = 3'd0;
  localparam [2:0] ST_DRAIN = 3'd1;
  localparam [2:0] ST_SCAN = 3'd2;
  localparam [2:0] ST_SCAN_DRAIN = 3'd3;
  localparam [2:0] ST_THRESHOLD = 3'd4;
  localparam [2:0] ST_WRITE = 3'd5;

  reg [2:0] state_reg;
  reg [2:0] state_next;

  wire [BIN_W-1:0] bin_mask = ({{(BIN_W - 1) {1'b0}}, 1'b1} << log2n) - 1'b1;
  wire [BIN_W-1:0] low_mask = ({{(BIN_W - 1) {1'b0}}, 1'b1} << (log2n - 4'd4)) - 1'b1;
  wire [BIN_W-1:0] row_count = {{(BIN_W - 1) {1'b0}}, 1'b1} << (log2n - 4'd3);

  // Compare two cells, lower bin wins a tie
  function automatic beats;
    input [CELL_W-1:0] value_a;
    input [BIN_W-1:0] bin_a;
    input [CELL_W-1:0] value_b;
    input [BIN_W-1:0] bin_b;
    begin
      beats = (value_a > value_b) || (value_a == value_b && bin_a < bin_b);
    end
  endfunction

  // Compare lane pairs
  wire                 take = in_valid && in_plane_last;
  reg                  t1_valid_reg;
  reg                  t1_end_reg;
  reg     [CELL_W-1:0] t1_value_reg                     [0:1];
  reg     [ BIN_W-1:0] t1_bin_reg                       [0:1];
  reg     [  CELL_W:0] t1_sum_reg                       [0:1];
  reg     [       6:0] t1_hyp_reg;
  reg     [       6:0] t1_slot_reg;
  reg     [       7:0] t1_exp_reg;
  integer              pair;
  always @(posedge clk) begin
    for (pair = 0; pair < 2; pair = pair + 1) begin
      if (beats(
              in_cells[(2*pair+1)*CELL_W+:CELL_W],
              in_bins[(2*pair+1)*BIN_W+:BIN_W],
              in_cells[2*pair*CELL_W+:CELL_W],
              in_bins[2*pair*BIN_W+:BIN_W]
          )) begin
        t1_value_reg[pair] <= in_cells[(2*pair+1)*CELL_W+:CELL_W];
        t1_bin_reg[pair]   <= in_bins[(2*pair+1)*BIN_W+:BIN_W] & bin_mask;
      end else begin
        t1_value_reg[pair] <= in_cells[2*pair*CELL_W+:CELL_W];
        t1_bin_reg[pair]   <= in_bins[2*pair*BIN_W+:BIN_W] & bin_mask;
      end
      t1_sum_reg[pair] <= {1'b0, in_cells[2*pair*CELL_W+:CELL_W]} +
          {1'b0, in_cells[(2*pair+1)*CELL_W+:CELL_W]};
    end
    t1_end_reg  <= in_plane_end;
    t1_hyp_reg  <= in_hyp;
    t1_slot_reg <= in_slot;
    t1_exp_reg  <= in_exp;
  end

  // Pick the winner of the beat
  reg              t2_valid_reg;
  reg              t2_end_reg;
  reg [CELL_W-1:0] t2_value_reg;
  reg [ BIN_W-1:0] t2_bin_reg;
  reg [CELL_W+1:0] t2_sum_reg;
  always @(posedge clk) begin
    if (beats(t1_value_reg[1], t1_bin_reg[1], t1_value_reg[0], t1_bin_reg[0])) begin
      t2_value_reg <= t1_value_reg[1];
      t2_bin_reg   <= t1_bin_reg[1];
    end else begin
      t2_value_reg <= t1_value_reg[0];
      t2_bin_reg   <= t1_bin_reg[0];
    end
    t2_sum_reg <= {1'b0, t1_sum_reg[0]} + {1'b0, t1_sum_reg[1]};
    t2_end_reg <= t1_end_reg;
  end

  // Keep the running peak and plane sum
  reg              plane_ready_reg;
  reg [CELL_W-1:0] peak_value_reg;
  reg [ BIN_W-1:0] peak_bin_reg;
  reg [ SUM_W-1:0] plane_sum_reg;
  reg [       6:0] plane_hyp_reg;
  reg [       6:0] plane_slot_reg;
  reg [       7:0] plane_exp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      t1_valid_reg    <= 1'b0;
      t2_valid_reg    <= 1'b0;
      plane_ready_reg <= 1'b0;
    end else begin
      t1_valid_reg    <= take && !clear;
      t2_valid_reg    <= t1_valid_reg && !clear;
      plane_ready_reg <= t2_valid_reg && t2_end_reg && !clear;
    end
  end

  // The running peak, the scan count, the second peak and the threshold step are reset although
  // every plane clears them, so that no clear in a netlist depends on an unknown old value.
  always @(posedge clk) begin
    if (!rst_n || clear || state_reg == ST_WRITE) begin
      peak_value_reg <= {CELL_W{1'b0}};
      peak_bin_reg   <= {BIN_W{1'b1}};
      plane_sum_reg  <= {SUM_W{1'b0}};
    end else if (t2_valid_reg) begin
      if (beats(t2_value_reg, t2_bin_reg, peak_value_reg, peak_bin_reg)) begin
        peak_value_reg <= t2_value_reg;
        peak_bin_reg   <= t2_bin_reg;
      end
      plane_sum_reg <= plane_sum_reg + {{(SUM_W - CELL_W - 2) {1'b0}}, t2_sum_reg};
    end
    if (t1_valid_reg) begin
      plane_hyp_reg  <= t1_hyp_reg;
      plane_slot_reg <= t1_slot_reg;
      plane_exp_reg  <= t1_exp_reg;
    end
  end

  // Scan the finished plane for the second peak
  reg  [       BIN_W-1:0] scan_count_reg;
  reg  [       BIN_W-1:0] scan_last_row_reg;
  reg                     scan_valid_reg;
  reg  [       BIN_W-1:0] scan_offset_reg;
  reg  [             3:0] scan_drain_reg;
  wire                    scan_issue = (state_reg == ST_SCAN);
  wire [       ROW_W-1:0] plane_base;
  // A plane always starts inside the banks, so the upper bits are zero
  // verilator lint_off UNUSEDSIGNAL
  wire [ROW_W+SLOT_W-1:0] plane_base_wide = {{ROW_W{1'b0}}, plane_slot_reg} << (log2n - 4'd3);
  // verilator lint_on UNUSEDSIGNAL

  assign plane_base = plane_base_wide[ROW_W-1:0];

  assign scan_en = scan_issue;
  assign scan_row = plane_base | scan_count_reg[ROW_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_valid_reg <= 1'b0;
    end else begin
      scan_valid_reg <= scan_issue;
    end
  end

  always @(posedge clk) begin
    scan_offset_reg <= scan_count_reg;
    if (!rst_n || state_reg != ST_SCAN) begin
      scan_count_reg <= {BIN_W{1'b0}};
    end else begin
      scan_count_reg <= scan_count_reg + 1'b1;
    end
    scan_last_row_reg <= row_count - 1'b1;
  end

  // Keep cells outside the peak neighbourhood
  reg [CELL_W-1:0] q_value_reg[0:BANKS-1];
  reg q_valid_reg;
  reg [BIN_W-1:0] cell_bin[0:BANKS-1];
  reg [BIN_W-1:0] distance[0:BANKS-1];
  wire [BIN_W:0] far_limit = {1'b0, bin_mask} + 1'b1 - {{(BIN_W + 1 - DEDUP_W) {1'b0}}, dedup};
  integer bank;

  // Find the bin of every bank at the scanned row
  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      cell_bin[bank] = (scan_offset_reg & low_mask) |
          ({{(BIN_W - 1) {1'b0}}, scan_offset_reg[log2n-4'd4]} << (log2n - 4'd3)) |
          ({{(BIN_W - 1) {1'b0}}, bank[2]} << (log2n - 4'd4)) |
          ({{(BIN_W - 2) {1'b0}}, bank[1:0]} << (log2n - 4'd2));
      distance[bank] = (cell_bin[bank] - peak_bin_reg) & bin_mask;
    end
  end

  always @(posedge clk) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (distance[bank] > {{(BIN_W - DEDUP_W) {1'b0}}, dedup} && {1'b0, distance[bank]} < far_limit) begin
        q_value_reg[bank] <= scan_cells[bank*CELL_W+:CELL_W];
      end else begin
        q_value_reg[bank] <= {CELL_W{1'b0}};
      end
    end
  end

  // Reduce eight cells to one
  reg [CELL_W-1:0] r4_reg [0:3];
  reg [CELL_W-1:0] r2_reg [0:1];
  reg [CELL_W-1:0] r1_reg;
  reg r4_valid_reg, r2_valid_reg, r1_valid_reg;
  reg [CELL_W-1:0] second_reg;
  integer index;
  always @(posedge clk) begin
    for (index = 0; index < 4; index = index + 1) begin
      r4_reg[index] <= (q_value_reg[2*index+1] > q_value_reg[2*index]) ? q_value_reg[2*index+1] :
          q_value_reg[2*index];
    end
    for (index = 0; index < 2; index = index + 1) begin
      r2_reg[index] <= (r4_reg[2*index+1] > r4_reg[2*index]) ? r4_reg[2*index+1] : r4_reg[2*index];
    end
    r1_reg <= (r2_reg[1] > r2_reg[0]) ? r2_reg[1] : r2_reg[0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      q_valid_reg  <= 1'b0;
      r4_valid_reg <= 1'b0;
      r2_valid_reg <= 1'b0;
      r1_valid_reg <= 1'b0;
    end else begin
      q_valid_reg  <= scan_valid_reg;
      r4_valid_reg <= q_valid_reg;
      r2_valid_reg <= r4_valid_reg;
      r1_valid_reg <= r2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || state_reg == ST_DRAIN) begin
      second_reg <= {CELL_W{1'b0}};
    end else if (r1_valid_reg && r1_reg > second_reg) begin
      second_reg <= r1_reg;
    end
  end

  // Test the threshold without a divider
  reg [31:0] part_reg           [0:2];
  reg [48:0] rhs_low_reg;
  reg [31:0] rhs_high_reg;
  reg [63:0] rhs_reg;
  reg [63:0] lhs_reg;
  reg        detect_reg;
  reg [ 2:0] threshold_step_reg;
  always @(posedge clk) begin
    part_reg[0]  <= threshold * plane_sum_reg[15:0];
    part_reg[1]  <= threshold * plane_sum_reg[31:16];
    part_reg[2]  <= threshold * plane_sum_reg[47:32];
    rhs_low_reg  <= {17'd0, part_reg[0]} + {1'b0, part_reg[1], 16'd0};
    rhs_high_reg <= part_reg[2];
    rhs_reg      <= {15'd0, rhs_low_reg} + {rhs_high_reg, 32'd0};
    lhs_reg      <= {32'd0, peak_value_reg} << ({1'b0, log2n} + 5'd8);
    detect_reg   <= (lhs_reg >= rhs_reg);
    if (!rst_n || state_reg != ST_THRESHOLD) begin
      threshold_step_reg <= 3'd0;
    end else begin
      threshold_step_reg <= threshold_step_reg + 3'd1;
    end
  end

  // Sequence the plane steps
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_STREAM:     if (plane_ready_reg) state_next = ST_DRAIN;
      ST_DRAIN:      if (accum_idle) state_next = ST_SCAN;
      ST_SCAN:       if (scan_count_reg == scan_last_row_reg) state_next = ST_SCAN_DRAIN;
      ST_SCAN_DRAIN: if (scan_drain_reg == 4'd7) state_next = ST_THRESHOLD;
      ST_THRESHOLD:  if (threshold_step_reg == 3'd5) state_next = ST_WRITE;
      ST_WRITE:      state_next = ST_STREAM;
      default:       state_next = ST_STREAM;
    endcase
    if (clear) begin
      state_next = ST_STREAM;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_STREAM;
      scan_drain_reg <= 4'd0;
    end else begin
      state_reg <= state_next;
      if (state_reg != ST_SCAN_DRAIN) begin
        scan_drain_reg <= 4'd0;
      end else begin
        scan_drain_reg <= scan_drain_reg + 4'd1;
      end
    end
  end

  assign stage_wr_en  = (state_reg == ST_WRITE);
  assign stage_wr_hyp = plane_hyp_reg;
  // Widen the peak bin to the code offset field
  // verilator lint_off UNUSEDSIGNAL
  wire [OFFSET_W+BIN_W-1:0] peak_offset_wide = {{OFFSET_W{1'b0}}, peak_bin_reg};
  // verilator lint_on UNUSEDSIGNAL

  assign stage_wr_data = {
    plane_exp_reg, second_reg, peak_offset_wide[OFFSET_W-1:0], peak_value_reg, detect_reg
  };
  assign post_release = (state_reg == ST_WRITE);
  assign busy = (state_reg != ST_STREAM) || t1_valid_reg || t2_valid_reg || plane_ready_reg;

endmodule
