// Staging table and candidate deduplication

`include "itz_defs.vh"
`include "cacq/itz_cacq_defs.vh"

module itz_cacq_stage (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         wr_en,
    input  wire [                  6:0] wr_hyp,
    input  wire [`ITZ_CACQ_STAGE_W-1:0] wr_data,
    input  wire                         start,
    input  wire                         stop,
    input  wire [                  7:0] count,
    input  wire [                  3:0] log2n,
    input  wire [                  3:0] dedup,
    input  wire [                 15:0] search_id,
    input  wire [                  5:0] slot,
    input  wire [                 31:0] dop_start,
    input  wire [                 31:0] dop_step,
    input  wire [                 31:0] dop_start_hz,
    input  wire [                 31:0] dop_step_hz,
    input  wire [      `ITZ_SIDX_W-1:0] tag_sample,
    input  wire [      `ITZ_SIDX_W-1:0] fine_start,
    input  wire [                 31:0] tag_phase,
    output wire                         cand_valid,
    input  wire                         cand_ready,
    output wire [                319:0] cand_data,
    output wire                         finished
);

  localparam integer ENTRY_W = `ITZ_CACQ_STAGE_W;
  localparam integer CELL_W = 32;
  localparam integer BIN_W = 14;
  localparam integer EXP_W = 8;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_READ = 3'd1;
  localparam [2:0] ST_LOAD = 3'd2;
  localparam [2:0] ST_ALIGN = 3'd3;
  localparam [2:0] ST_SHIFT = 3'd4;
  localparam [2:0] ST_DECIDE = 3'd5;
  localparam [2:0] ST_PUSH = 3'd6;
  localparam [2:0] ST_DONE = 3'd7;

  reg  [        2:0] state_reg;
  reg  [        2:0] state_next;

  reg  [        7:0] index_reg;
  reg                primed_reg;
  reg  [ENTRY_W-1:0] entry_reg                                           [0:2];
  reg  [        2:0] present_reg;
  reg  [       31:0] doppler_reg;
  reg  [       31:0] doppler_hz_reg;
  reg                keep_reg;

  wire [ENTRY_W-1:0] rd_data;
  wire [        7:0] read_index = primed_reg ? index_reg + 8'd1 : 8'd0;
  wire               read_present = (read_index < count);

  // Skip the read past the last hypothesis, whose entry this search never
  // wrote, and load that absent neighbour as zero
  wire               table_read = (state_reg == ST_READ) && read_present;

  itz_ram_1r1w #(
      .WIDTH (ENTRY_W),
      .DEPTH (`ITZ_MAX_HYP),
      .ADDR_W(`ITZ_HYP_W)
  ) u_table (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_hyp),
      .wr_data(wr_data),
      .rd_en  (table_read),
      .rd_addr(read_index[6:0]),
      .rd_data(rd_data)
  );

  // Step through the hypotheses
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE:   if (start) state_next = ST_READ;
      ST_READ:   state_next = ST_LOAD;
      ST_LOAD:   state_next = primed_reg ? ST_ALIGN : ST_READ;
      ST_ALIGN:  state_next = ST_SHIFT;
      ST_SHIFT:  state_next = ST_DECIDE;
      ST_DECIDE: state_next = ST_PUSH;
      ST_PUSH: begin
        if (!keep_reg || cand_ready) begin
          state_next = (index_reg + 8'd1 == count) ? ST_DONE : ST_READ;
        end
      end
      ST_DONE:   state_next = ST_IDLE;
      default:   state_next = ST_IDLE;
    endcase
    if (stop) begin
      state_next = ST_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // Slide the three-entry window
  always @(posedge clk) begin
    if (!rst_n) begin
      primed_reg  <= 1'b0;
      present_reg <= 3'b000;
      index_reg   <= 8'd0;
    end else if (state_reg == ST_IDLE) begin
      primed_reg  <= 1'b0;
      present_reg <= 3'b000;
      index_reg   <= 8'd0;
      doppler_reg    <= dop_start;
      doppler_hz_reg <= dop_start_hz;
    end else begin
      if (state_reg == ST_LOAD) begin
        if (!primed_reg) begin
          entry_reg[1]   <= rd_data;
          present_reg[1] <= 1'b1;
          primed_reg     <= 1'b1;
        end else begin
          entry_reg[2]   <= read_present ? rd_data : {ENTRY_W{1'b0}};
          present_reg[2] <= read_present;
        end
      end
      if (state_reg == ST_PUSH && state_next != ST_PUSH) begin
        entry_reg[0]   <= entry_reg[1];
        entry_reg[1]   <= entry_reg[2];
        present_reg    <= {1'b0, present_reg[2:1]};
        index_reg      <= index_reg + 8'd1;
        doppler_reg    <= doppler_reg + dop_step;
        doppler_hz_reg <= doppler_hz_reg + dop_step_hz;
      end
    end
  end

  // Compare with both neighbours
  wire [BIN_W-1:0] bin_mask = ({{(BIN_W - 1) {1'b0}}, 1'b1} << log2n) - 1'b1;
  wire [BIN_W:0] far_limit = {1'b0, bin_mask} + 1'b1 - {11'd0, dedup};

  reg [EXP_W-1:0] shift_own_reg[0:1];
  reg [EXP_W-1:0] shift_side_reg[0:1];
  reg [BIN_W-1:0] distance_reg[0:1];
  reg [CELL_W-1:0] own_aligned_reg[0:1];
  reg [CELL_W-1:0] side_aligned_reg[0:1];
  reg [1:0] near_reg;
  reg [1:0] contender_reg;

  wire [EXP_W-1:0] own_exp = entry_reg[1][`ITZ_CACQ_STAGE_EXP];
  reg [EXP_W-1:0] side_exp[0:1];
  reg [EXP_W-1:0] top_exp[0:1];
  integer side;

  // Side 0 is the lower neighbour, side 1 the upper
  always @(*) begin
    for (side = 0; side < 2; side = side + 1) begin
      side_exp[side] = entry_reg[2*side][`ITZ_CACQ_STAGE_EXP];
      top_exp[side]  = (own_exp > side_exp[side]) ? own_exp : side_exp[side];
    end
  end

  always @(posedge clk) begin
    for (side = 0; side < 2; side = side + 1) begin
      // Align exponents and measure distance
      if (state_reg == ST_ALIGN) begin
        shift_own_reg[side] <= top_exp[side] - own_exp;
        shift_side_reg[side] <= top_exp[side] - side_exp[side];
        distance_reg[side]   <= (entry_reg[2*side][`ITZ_CACQ_STAGE_OFFS] -
                                 entry_reg[1][`ITZ_CACQ_STAGE_OFFS]) & bin_mask;
        contender_reg[side] <= present_reg[2*side] && entry_reg[2*side][`ITZ_CACQ_STAGE_DET];
      end

      // Shift the peaks
      if (state_reg == ST_SHIFT) begin
        own_aligned_reg[side]  <= (shift_own_reg[side] >= 8'd32) ? {CELL_W{1'b0}} :
            entry_reg[1][`ITZ_CACQ_STAGE_PEAK] >> shift_own_reg[side][4:0];
        side_aligned_reg[side] <= (shift_side_reg[side] >= 8'd32) ? {CELL_W{1'b0}} :
            entry_reg[2*side][`ITZ_CACQ_STAGE_PEAK] >> shift_side_reg[side][4:0];
        near_reg[side] <= (distance_reg[side] <= {10'd0, dedup}) ||
            ({1'b0, distance_reg[side]} >= far_limit);
      end
    end

    // Drop when a neighbour wins
    if (state_reg == ST_DECIDE) begin
      keep_reg <= entry_reg[1][`ITZ_CACQ_STAGE_DET] &&
          !(contender_reg[0] && near_reg[0] && side_aligned_reg[0] >= own_aligned_reg[0]) &&
          !(contender_reg[1] && near_reg[1] && side_aligned_reg[1] > own_aligned_reg[1]);
    end
  end

  assign cand_valid = (state_reg == ST_PUSH) && keep_reg;
  assign cand_data = {
    tag_phase,
    fine_start,
    {4'd0, log2n},
    tag_sample,
    entry_reg[1][`ITZ_CACQ_STAGE_EXP],
    entry_reg[1][`ITZ_CACQ_STAGE_SEC],
    entry_reg[1][`ITZ_CACQ_STAGE_PEAK],
    doppler_hz_reg,
    doppler_reg,
    {2'd0, entry_reg[1][`ITZ_CACQ_STAGE_OFFS]},
    2'd0,
    slot,
    1'b0,
    index_reg[6:0],
    search_id
  };
  assign finished = (state_reg == ST_DONE);

endmodule
