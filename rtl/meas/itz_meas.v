// Measurement epochs and time marks

`include "itz_defs.vh"

module itz_meas (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      cfg_enable,
    input  wire                      fe_enable,
    input  wire                      fe_strobe,
    input  wire [   `ITZ_SIDX_W-1:0] smp_count,
    input  wire                      epoch_tick,
    input  wire                      time_mark,
    output wire [              31:0] epoch_count,
    output wire                      epoch_post_valid,
    output wire [   `ITZ_SIDX_W-1:0] epoch_post_sample,
    input  wire                      epoch_mask_valid,
    input  wire [   `ITZ_NUM_CH-1:0] epoch_mask,
    input  wire                      latch_valid,
    input  wire [     `ITZ_CH_W-1:0] latch_ch,
    input  wire                      latch_ok,
    output wire                      latch_rd_en,
    output wire [     `ITZ_CH_W-1:0] latch_rd_ch,
    input  wire [             191:0] latch_rd_data,
    input  wire [`ITZ_NUM_CH*16-1:0] chan_status,
    output wire                      rec_valid,
    input  wire                      rec_ready,
    output wire [             255:0] rec_data,
    output wire [               7:0] status,
    output wire                      epoch_done,
    output wire                      mark_done,
    output wire                      tick_dropped
);

  localparam integer NUM_CH = `ITZ_NUM_CH;
  localparam integer CH_W = `ITZ_CH_W;
  localparam integer SIDX_W = `ITZ_SIDX_W;
  localparam integer REC_W = `ITZ_REC_W;
  localparam integer AGE_W = 17;
  localparam integer OFFSET_W = 16;
  localparam integer MARK_W = SIDX_W + OFFSET_W + 1;
  // C/N0, code lock and PLL lock of one channel, held from the tick
  localparam integer HELD_W = 10;

  // Cycles from the edge cycle to the cycle where the synchronized rise is seen
  localparam [AGE_W-1:0] SYNC_DELAY = 17'd2;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  // Synchronizer stages that still hold reset values, and the shortest edge spacing in cycles
  localparam [1:0] MARK_SETTLE = 2'd2;
  localparam [2:0] MARK_HOLDOFF = 3'd4;

  localparam [2:0] EP_IDLE = 3'd0;
  localparam [2:0] EP_WAIT = 3'd1;
  localparam [2:0] EP_HEAD = 3'd2;
  localparam [2:0] EP_READ = 3'd3;
  localparam [2:0] EP_BUILD = 3'd4;
  localparam [2:0] EP_SEND = 3'd5;
  localparam [2:0] EP_CLOSE = 3'd6;

  integer              i;

  // Sample index of the next strobe
  reg     [SIDX_W-1:0] smp_prev_reg;
  reg                  inflight_reg;
  wire                 strobe = fe_strobe && fe_enable;
  wire                 count_moved = (smp_count != smp_prev_reg);
  wire                 inflight = inflight_reg && !count_moved;
  wire    [SIDX_W-1:0] next_index = smp_count + {{(SIDX_W - 1) {1'b0}}, inflight};

  // Drop the flag while the front end is disabled, because a disable discards a sample in flight
  // without moving a count that is still zero
  always @(posedge clk) begin
    if (!rst_n) begin
      smp_prev_reg <= {SIDX_W{1'b0}};
      inflight_reg <= 1'b0;
    end else begin
      smp_prev_reg <= smp_count;
      if (!fe_enable) begin
        inflight_reg <= 1'b0;
      end else if (strobe) begin
        inflight_reg <= 1'b1;
      end else if (count_moved) begin
        inflight_reg <= 1'b0;
      end
    end
  end

  // Epoch state
  reg [2:0] ep_state_reg;
  reg [2:0] ep_state_next;
  reg [SIDX_W-1:0] se_reg;
  reg post_valid_reg;
  reg mask_seen_reg;
  reg [NUM_CH-1:0] active_reg;
  reg [NUM_CH-1:0] wait_reg;
  reg [NUM_CH-1:0] latched_reg;
  reg [NUM_CH-1:0] emit_reg;
  reg [31:0] epoch_count_reg;
  reg drop_sticky_reg;
  reg epoch_done_reg;
  reg tick_dropped_reg;
  reg [CH_W-1:0] ch_sel_reg;
  reg [REC_W-1:0] chan_rec_reg;
  reg [NUM_CH-1:0] slip_seen_reg;
  reg [NUM_CH*HELD_W-1:0] held_status_reg;

  wire epoch_open = (ep_state_reg != EP_IDLE);
  wire tick_take = epoch_tick && cfg_enable && !epoch_open;
  wire tick_drop = epoch_tick && cfg_enable && epoch_open;

  // Latch bookkeeping
  wire [     NUM_CH-1:0] latch_bit = latch_valid ? ({{(NUM_CH - 1) {1'b0}}, 1'b1} << latch_ch) :
      {NUM_CH{1'b0}};
  wire [NUM_CH-1:0] wait_base = epoch_mask_valid ? epoch_mask : wait_reg;
  wire [NUM_CH-1:0] wait_next = wait_base & ~latch_bit;
  wire mask_seen = mask_seen_reg || epoch_mask_valid;

  // First channel left to emit
  reg [CH_W-1:0] emit_ch;
  always @(*) begin
    emit_ch = {CH_W{1'b0}};
    for (i = NUM_CH - 1; i >= 0; i = i - 1) begin
      if (emit_reg[i]) begin
        emit_ch = i[CH_W-1:0];
      end
    end
  end

  // Output register and its sources
  reg rec_valid_reg;
  reg [REC_W-1:0] rec_data_reg;
  reg rec_last_reg;
  reg rec_mark_reg;
  reg mark_done_reg;
  reg [31:0] mark_count_reg;
  reg mark_lost_reg;

  wire out_free = !rec_valid_reg || rec_ready;
  wire mark_pending;
  wire [MARK_W-1:0] mark_entry;
  wire mark_load = out_free && mark_pending;
  wire ep_offer = (ep_state_reg == EP_HEAD) || (ep_state_reg == EP_SEND);
  wire ep_load = out_free && !mark_pending && ep_offer;
  wire [NUM_CH-1:0] emit_left = emit_reg & ~({{(NUM_CH - 1) {1'b0}}, 1'b1} << ch_sel_reg);
  wire                   ep_last = (ep_state_reg == EP_HEAD) ? (active_reg == {NUM_CH{1'b0}}) :
      (emit_left == {NUM_CH{1'b0}});
  wire drop_flag = drop_sticky_reg || tick_drop;

  // Epoch record
  wire [REC_W-1:0] head_rec = {
    {(64 - NUM_CH) {1'b0}},
    active_reg,
    {(64 - NUM_CH) {1'b0}},
    latched_reg,
    {(64 - SIDX_W) {1'b0}},
    se_reg,
    epoch_count_reg,
    23'd0,
    drop_flag,
    `ITZ_REC_EPOCH
  };

  // Channel record from the latch RAM, the status held at the tick and the slip flags
  wire [15:0] sel_status = chan_status[ch_sel_reg*16+:16];
  wire [HELD_W-1:0] sel_held = held_status_reg[ch_sel_reg*HELD_W+:HELD_W];
  wire sel_valid = latched_reg[ch_sel_reg];
  wire sel_slip = slip_seen_reg[ch_sel_reg] || sel_status[5];
  wire [191:0] sel_latch = sel_valid ? latch_rd_data : 192'd0;
  wire [REC_W-1:0] build_rec = {
    sel_latch[191:128],
    sel_latch[127:96],
    sel_latch[95:64],
    9'd0,
    sel_latch[50:44],
    4'd0,
    sel_latch[43:32],
    sel_latch[31:0],
    epoch_count_reg,
    sel_held[9:2],
    2'd0,
    sel_latch[52:51],
    sel_slip,
    sel_held[1],
    sel_held[0],
    sel_valid,
    2'd0,
    ch_sel_reg,
    `ITZ_REC_CHAN_MEAS
  };

  // Epoch sequencer
  always @(*) begin
    ep_state_next = ep_state_reg;
    case (ep_state_reg)
      EP_IDLE: begin
        if (tick_take) begin
          ep_state_next = EP_WAIT;
        end
      end
      EP_WAIT: begin
        if (mask_seen && (wait_next == {NUM_CH{1'b0}})) begin
          ep_state_next = EP_HEAD;
        end
      end
      EP_HEAD: begin
        if (ep_load) begin
          ep_state_next = ep_last ? EP_CLOSE : EP_READ;
        end
      end
      EP_READ: begin
        ep_state_next = EP_BUILD;
      end
      EP_BUILD: begin
        ep_state_next = EP_SEND;
      end
      EP_SEND: begin
        if (ep_load) begin
          ep_state_next = ep_last ? EP_CLOSE : EP_READ;
        end
      end
      EP_CLOSE: begin
        if (rec_valid_reg && rec_ready && rec_last_reg) begin
          ep_state_next = EP_IDLE;
        end
      end
      default: begin
        ep_state_next = EP_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ep_state_reg <= EP_IDLE;
      se_reg <= {SIDX_W{1'b0}};
      post_valid_reg <= 1'b0;
      mask_seen_reg <= 1'b0;
      active_reg <= {NUM_CH{1'b0}};
      wait_reg <= {NUM_CH{1'b0}};
      latched_reg <= {NUM_CH{1'b0}};
      emit_reg <= {NUM_CH{1'b0}};
      epoch_count_reg <= 32'd0;
      drop_sticky_reg <= 1'b0;
      epoch_done_reg <= 1'b0;
      tick_dropped_reg <= 1'b0;
      ch_sel_reg <= {CH_W{1'b0}};
    end else begin
      ep_state_reg <= ep_state_next;
      post_valid_reg <= tick_take;
      tick_dropped_reg <= tick_drop;
      epoch_done_reg <= 1'b0;

      // Open an epoch
      if (tick_take) begin
        se_reg <= next_index;
        mask_seen_reg <= 1'b0;
        active_reg <= {NUM_CH{1'b0}};
        wait_reg <= {NUM_CH{1'b0}};
        latched_reg <= {NUM_CH{1'b0}};
      end

      // Collect the mask and the latch reports
      if (ep_state_reg == EP_WAIT) begin
        if (epoch_mask_valid) begin
          mask_seen_reg <= 1'b1;
          active_reg <= epoch_mask;
        end
        wait_reg <= wait_next;
        if (latch_valid && latch_ok && wait_base[latch_ch]) begin
          latched_reg[latch_ch] <= 1'b1;
        end
      end

      // Walk the channels of the mask
      if (ep_state_reg == EP_HEAD) begin
        emit_reg <= active_reg;
      end
      if (ep_state_reg == EP_READ) begin
        ch_sel_reg <= emit_ch;
      end
      if ((ep_state_reg == EP_SEND) && ep_load) begin
        emit_reg <= emit_left;
      end

      // Keep the dropped-tick flag until an epoch record carries it
      if ((ep_state_reg == EP_HEAD) && ep_load) begin
        drop_sticky_reg <= 1'b0;
      end else if (tick_drop) begin
        drop_sticky_reg <= 1'b1;
      end

      // Close the epoch when its last record is taken
      if ((ep_state_reg == EP_CLOSE) && rec_valid_reg && rec_ready && rec_last_reg) begin
        epoch_count_reg <= epoch_count_reg + 32'd1;
        epoch_done_reg  <= 1'b1;
      end
    end
  end

  // Capture the channel record while the latch data is valid
  always @(posedge clk) begin
    if (ep_state_reg == EP_BUILD) begin
      chan_rec_reg <= build_rec;
    end
  end

  // Hold lock and C/N0 of every channel at the tick
  always @(posedge clk) begin
    if (tick_take) begin
      for (i = 0; i < NUM_CH; i = i + 1) begin
        held_status_reg[i*HELD_W+:HELD_W] <= {
          chan_status[i*16+8+:8], chan_status[i*16+4], chan_status[i*16+3]
        };
      end
    end
  end

  // Accumulate cycle slips per channel between records
  always @(posedge clk) begin
    if (!rst_n) begin
      slip_seen_reg <= {NUM_CH{1'b0}};
    end else begin
      for (i = 0; i < NUM_CH; i = i + 1) begin
        if (!chan_status[i*16+2]) begin
          slip_seen_reg[i] <= 1'b0;
        end else if ((ep_state_reg == EP_BUILD) && (ch_sel_reg == i[CH_W-1:0])) begin
          slip_seen_reg[i] <= 1'b0;
        end else if (chan_status[i*16+5]) begin
          slip_seen_reg[i] <= 1'b1;
        end
      end
    end
  end

  // Synchronize the time mark and find its rising edge
  wire       mark_sync;
  reg  [1:0] mark_settle_reg;
  reg        mark_low_reg;
  reg  [2:0] mark_hold_reg;

  itz_sync2 u_mark_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (time_mark),
      .q    (mark_sync)
  );

  // Count an edge only after a low sample taken out of reset, and not within the hold-off
  wire mark_settled = (mark_settle_reg == MARK_SETTLE);
  wire mark_rise = mark_settled && mark_sync && mark_low_reg && (mark_hold_reg == 3'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_settle_reg <= 2'd0;
      mark_low_reg <= 1'b0;
      mark_hold_reg <= 3'd0;
    end else begin
      if (!mark_settled) begin
        mark_settle_reg <= mark_settle_reg + 2'd1;
      end
      mark_low_reg <= mark_settled && !mark_sync;
      if (mark_rise) begin
        mark_hold_reg <= MARK_HOLDOFF - 3'd1;
      end else if (mark_hold_reg != 3'd0) begin
        mark_hold_reg <= mark_hold_reg - 3'd1;
      end
    end
  end

  // Keep the last two strobes, enough because strobes are at least 12 cycles apart
  reg  [SIDX_W-1:0] last_index_reg;
  reg  [ AGE_W-1:0] last_age_reg;
  reg  [SIDX_W-1:0] prev_index_reg;
  reg  [ AGE_W-1:0] prev_age_reg;

  wire [ AGE_W-1:0] last_age_inc = (last_age_reg == AGE_MAX) ? AGE_MAX : last_age_reg + 1'b1;
  wire [ AGE_W-1:0] prev_age_inc = (prev_age_reg == AGE_MAX) ? AGE_MAX : prev_age_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_index_reg <= {SIDX_W{1'b0}};
      last_age_reg   <= AGE_MAX;
      prev_index_reg <= {SIDX_W{1'b0}};
      prev_age_reg   <= AGE_MAX;
    end else begin
      if (strobe) begin
        prev_index_reg <= last_index_reg;
        prev_age_reg   <= last_age_inc;
        last_index_reg <= next_index;
        last_age_reg   <= {{(AGE_W - 1) {1'b0}}, 1'b1};
      end else begin
        last_age_reg <= last_age_inc;
        prev_age_reg <= prev_age_inc;
      end
    end
  end

  // Pick the strobe at or before the edge and remove the synchronizer delay
  wire use_last = (last_age_reg >= SYNC_DELAY);
  wire [SIDX_W-1:0] mark_index = use_last ? last_index_reg : prev_index_reg;
  wire [AGE_W-1:0] mark_age = use_last ? last_age_reg : prev_age_reg;
  wire [AGE_W-1:0] mark_offset_full = mark_age - SYNC_DELAY;
  wire [OFFSET_W-1:0] mark_offset = ((mark_age == AGE_MAX) || mark_offset_full[AGE_W-1]) ?
      {OFFSET_W{1'b1}} : mark_offset_full[OFFSET_W-1:0];

  // Queue time marks for the record port
  reg mark_push_reg;
  reg [MARK_W-1:0] mark_push_data_reg;
  wire mark_fifo_ready;
  wire [2:0] mark_level;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_push_reg <= 1'b0;
      mark_push_data_reg <= {MARK_W{1'b0}};
    end else begin
      mark_push_reg <= mark_rise;
      if (mark_rise) begin
        mark_push_data_reg <= {mark_lost_reg, mark_index, mark_offset};
      end
    end
  end

  itz_fifo #(
      .WIDTH     (MARK_W),
      .DEPTH_LOG2(2)
  ) u_mark_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mark_push_reg),
      .in_ready (mark_fifo_ready),
      .in_data  (mark_push_data_reg),
      .out_valid(mark_pending),
      .out_ready(mark_load),
      .out_data (mark_entry),
      .level    (mark_level)
  );

  // Flag a mark lost to a full queue in the next mark record
  always @(posedge clk) begin
    if (!rst_n) begin
      mark_lost_reg <= 1'b0;
    end else if (mark_push_reg && !mark_fifo_ready) begin
      mark_lost_reg <= 1'b1;
    end else if (mark_rise) begin
      mark_lost_reg <= 1'b0;
    end
  end

  wire [REC_W-1:0] mark_rec = {
    64'd0,
    {(64 - OFFSET_W) {1'b0}},
    mark_entry[OFFSET_W-1:0],
    {(64 - SIDX_W) {1'b0}},
    mark_entry[OFFSET_W+:SIDX_W],
    mark_count_reg,
    23'd0,
    mark_entry[MARK_W-1],
    `ITZ_REC_TIME_MARK
  };

  // Load the output register, time marks first
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_reg  <= 1'b0;
      rec_last_reg   <= 1'b0;
      rec_mark_reg   <= 1'b0;
      mark_done_reg  <= 1'b0;
      mark_count_reg <= 32'd0;
    end else begin
      mark_done_reg <= rec_valid_reg && rec_ready && rec_mark_reg;
      if (mark_load) begin
        rec_valid_reg  <= 1'b1;
        rec_last_reg   <= 1'b0;
        rec_mark_reg   <= 1'b1;
        mark_count_reg <= mark_count_reg + 32'd1;
      end else if (ep_load) begin
        rec_valid_reg <= 1'b1;
        rec_last_reg  <= ep_last;
        rec_mark_reg  <= 1'b0;
      end else if (rec_ready) begin
        rec_valid_reg <= 1'b0;
        rec_last_reg  <= 1'b0;
        rec_mark_reg  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (mark_load) begin
      rec_data_reg <= mark_rec;
    end else if (ep_load) begin
      rec_data_reg <= (ep_state_reg == EP_HEAD) ? head_rec : chan_rec_reg;
    end
  end

  // Status bits not carried in records and spare latch bits
  wire unused_inputs = &{1'b0, sel_status[15:6], sel_status[4:0], sel_latch[63:53], mark_level};

  // Outputs
  assign epoch_count = epoch_count_reg;
  assign epoch_post_valid = post_valid_reg;
  assign epoch_post_sample = se_reg;
  assign latch_rd_en = (ep_state_reg == EP_READ);
  assign latch_rd_ch = emit_ch;
  assign rec_valid = rec_valid_reg;
  assign rec_data = rec_data_reg;
  assign status = {5'd0, mark_lost_reg, drop_sticky_reg, epoch_open};
  assign epoch_done = epoch_done_reg;
  assign mark_done = mark_done_reg;
  assign tick_dropped = tick_dropped_reg;

endmodule
