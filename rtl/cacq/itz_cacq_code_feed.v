// Code spectrum feeder

`include "itz_defs.vh"
`include "cacq/itz_cacq_defs.vh"

module itz_cacq_code_feed (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         start,
    input  wire         stop,
    input  wire [  5:0] slot,
    input  wire [  3:0] log2n,
    input  wire [ 31:0] code_inc,
    input  wire         boc_allowed,
    input  wire         credit,
    output wire         code_rd_req,
    output wire [  5:0] code_rd_slot,
    output wire [ 11:0] code_rd_chip,
    input  wire         code_rd_ack,
    input  wire [127:0] code_rd_window,
    input  wire [ 12:0] code_rd_len,
    input  wire         code_rd_boc,
    output wire         beat_valid,
    output wire [143:0] beat_data,
    output wire         busy,
    output wire [ 12:0] slot_len,
    output wire         slot_boc
);

  localparam integer LANES = 4;
  localparam integer WINDOW = 128;
  localparam integer BIN_W = `ITZ_CACQ_BIN_W;
  localparam integer FRAC_W = 32;
  localparam integer POS_W = FRAC_W + BIN_W;
  localparam integer CHIP_W = 12;
  localparam integer LEN_W = 13;
  localparam integer DIV_W = LEN_W + BIN_W;
  localparam integer BEAT_W = BIN_W - 1;
  localparam integer TOP_STEP = BIN_W - 1;
  localparam [3:0] LAST_STEP = TOP_STEP[3:0];
  localparam [17:0] PLUS_ONE = 18'd8191;
  localparam [17:0] MINUS_ONE = 18'h3E001;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_FIRST = 3'd1;
  localparam [2:0] ST_STEP = 3'd2;
  localparam [2:0] ST_LOAD = 3'd3;
  localparam [2:0] ST_REDUCE = 3'd4;
  localparam [2:0] ST_RUN = 3'd5;
  localparam [2:0] ST_FLUSH = 3'd6;

  reg     [       2:0] state_reg;
  reg     [       2:0] state_next;

  reg     [ LEN_W-1:0] len_reg;
  reg                  boc_reg;
  reg     [ POS_W-1:0] position_reg;
  reg     [ POS_W-1:0] quarter_step_reg;
  reg     [       1:0] setup_lane_reg;
  reg     [ BIN_W-1:0] remainder_reg;
  reg     [       3:0] reduce_step_reg;
  reg     [BEAT_W-1:0] beats_left_reg;

  reg     [      31:0] frac_reg         [0:LANES-1];
  reg     [CHIP_W-1:0] chip_reg         [0:LANES-1];
  reg     [       6:0] offset_reg       [0:LANES-1];
  reg     [WINDOW-1:0] window_reg       [0:LANES-1];
  reg     [ LANES-1:0] window_valid_reg;

  reg                  out_valid_reg;
  reg     [CHIP_W-1:0] flush_chip_reg;
  reg     [     143:0] out_data_reg;

  integer              lane;

  // Pick the lowest lane without a window
  reg     [       1:0] fetch_lane;
  always @(*) begin
    fetch_lane = 2'd0;
    for (lane = LANES - 1; lane >= 0; lane = lane - 1) begin
      if (!window_valid_reg[lane]) begin
        fetch_lane = lane[1:0];
      end
    end
  end

  // Add the code increment per lane. The sums are kept as nets of their own, because a netlist
  // that merges them into the reset and load of frac_reg can leave that register X after reset
  // in a gate-level run from an unknown state.
  (* keep *) reg [32:0] frac_sum[0:LANES-1];
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      frac_sum[lane] = {1'b0, frac_reg[lane]} + {1'b0, code_inc};
    end
  end

  wire beats_remain = (beats_left_reg != {BEAT_W{1'b0}});
  wire all_windows = (window_valid_reg == {LANES{1'b1}});
  wire fetching = (state_reg == ST_FIRST) || (state_reg == ST_RUN && !all_windows && beats_remain);
  wire fire = (state_reg == ST_RUN) && all_windows && beats_remain && credit;

  // Reduce by the shifted length. The remainder never exceeds the quarter start chip, so it
  // needs BIN_W bits, and the step result is kept as a net for the same reason as the sums.
  wire [DIV_W-1:0] reduce_divisor = {{BIN_W{1'b0}}, len_reg} << reduce_step_reg;
  wire reduce_take = ({{LEN_W{1'b0}}, remainder_reg} >= reduce_divisor);
  wire [BIN_W-1:0] reduce_less = remainder_reg - reduce_divisor[BIN_W-1:0];
  (* keep *) wire [BIN_W-1:0] reduce_result = reduce_take ? reduce_less : remainder_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DIV_W-1:0] reduce_chip = {{LEN_W{1'b0}}, reduce_result};
  /* verilator lint_on UNUSEDSIGNAL */

  // Sequence setup and run
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE:  if (start) state_next = ST_FIRST;
      ST_FIRST: if (code_rd_ack) state_next = ST_STEP;
      ST_STEP:  state_next = ST_LOAD;
      ST_LOAD:  state_next = ST_REDUCE;
      ST_REDUCE: begin
        if (reduce_step_reg == 4'd0) begin
          state_next = (setup_lane_reg == 2'd3) ? ST_RUN : ST_STEP;
        end
      end
      ST_RUN:   if (!beats_remain && !out_valid_reg) state_next = ST_IDLE;
      ST_FLUSH: if (code_rd_ack) state_next = ST_IDLE;
      default:  state_next = ST_IDLE;
    endcase

    // A stopped fetch keeps its request until the ack, as the read service expects
    if (stop && state_reg != ST_FLUSH) begin
      state_next = (fetching && !code_rd_ack) ? ST_FLUSH : ST_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // Start a code spectrum. The position, step and lane registers are reset although a start
  // loads them, because a netlist can form that load from their own old value.
  always @(posedge clk) begin
    if (!rst_n) begin
      window_valid_reg <= {LANES{1'b0}};
      beats_left_reg   <= {BEAT_W{1'b0}};
      setup_lane_reg   <= 2'd0;
      reduce_step_reg  <= 4'd0;
      position_reg     <= {POS_W{1'b0}};
      quarter_step_reg <= {POS_W{1'b0}};
      remainder_reg    <= {BIN_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        frac_reg[lane]   <= 32'd0;
        chip_reg[lane]   <= {CHIP_W{1'b0}};
        offset_reg[lane] <= 7'd0;
      end
    end else if (stop) begin
      window_valid_reg <= {LANES{1'b0}};
      beats_left_reg   <= {BEAT_W{1'b0}};
    end else begin
      if (state_reg == ST_IDLE && start) begin
        window_valid_reg <= {LANES{1'b0}};
        setup_lane_reg   <= 2'd0;
        position_reg     <= {POS_W{1'b0}};
        quarter_step_reg <= {{BIN_W{1'b0}}, code_inc} << (log2n - 4'd2);
        beats_left_reg   <= {{(BEAT_W - 1) {1'b0}}, 1'b1} << (log2n - 4'd2);
      end

      // Take the first window and the slot length
      if (state_reg == ST_FIRST && code_rd_ack) begin
        len_reg             <= code_rd_len;
        boc_reg             <= code_rd_boc;
        window_reg[0]       <= code_rd_window;
        window_valid_reg[0] <= 1'b1;
        frac_reg[0]         <= 32'd0;
        chip_reg[0]         <= {CHIP_W{1'b0}};
        offset_reg[0]       <= 7'd0;
      end

      // Step to the next quarter of the transform
      if (state_reg == ST_STEP) begin
        position_reg   <= position_reg + quarter_step_reg;
        setup_lane_reg <= setup_lane_reg + 2'd1;
      end

      // Reduce the quarter start chip modulo the code length
      if (state_reg == ST_LOAD) begin
        remainder_reg   <= position_reg[POS_W-1:FRAC_W];
        reduce_step_reg <= LAST_STEP;
      end
      if (state_reg == ST_REDUCE) begin
        remainder_reg <= reduce_result;
        if (reduce_step_reg != 4'd0) begin
          reduce_step_reg <= reduce_step_reg - 4'd1;
        end else begin
          frac_reg[setup_lane_reg]   <= position_reg[31:0];
          chip_reg[setup_lane_reg]   <= reduce_chip[CHIP_W-1:0];
          offset_reg[setup_lane_reg] <= 7'd0;
        end
      end

      // Load a window for a lane that ran out
      if (state_reg == ST_RUN && fetching && code_rd_ack) begin
        window_reg[fetch_lane]       <= code_rd_window;
        window_valid_reg[fetch_lane] <= 1'b1;
        offset_reg[fetch_lane]       <= 7'd0;
      end

      // Step every lane by one sample
      if (fire) begin
        beats_left_reg <= beats_left_reg - 1'b1;
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          frac_reg[lane] <= frac_sum[lane][31:0];
          if (frac_sum[lane][32]) begin
            offset_reg[lane] <= offset_reg[lane] + 7'd1;
            if (offset_reg[lane] == 7'd127) begin
              window_valid_reg[lane] <= 1'b0;
            end
            if ({1'b0, chip_reg[lane]} == len_reg - 13'd1) begin
              chip_reg[lane] <= {CHIP_W{1'b0}};
            end else begin
              chip_reg[lane] <= chip_reg[lane] + 1'b1;
            end
          end
        end
      end
    end
  end

  // Form the beat
  reg [143:0] beat_next;
  reg         chip_negative;
  always @(*) begin
    beat_next = 144'd0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      chip_negative = window_reg[lane][offset_reg[lane]] ^ (boc_allowed && boc_reg && frac_reg[lane][31]);
      beat_next[lane*36+18+:18] = chip_negative ? MINUS_ONE : PLUS_ONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= fire && !stop;
    end
  end

  always @(posedge clk) begin
    if (fire) begin
      out_data_reg <= beat_next;
    end
    if (state_reg != ST_FLUSH) begin
      flush_chip_reg <= code_rd_chip;
    end
  end

  assign code_rd_req = fetching || (state_reg == ST_FLUSH);
  assign code_rd_slot = slot;
  assign code_rd_chip = (state_reg == ST_FIRST) ? {CHIP_W{1'b0}} :
      (state_reg == ST_FLUSH) ? flush_chip_reg : chip_reg[fetch_lane];
  assign beat_valid = out_valid_reg;
  assign beat_data = out_data_reg;
  assign busy = (state_reg != ST_IDLE) || out_valid_reg;
  assign slot_len = len_reg;
  assign slot_boc = boc_reg;

endmodule
