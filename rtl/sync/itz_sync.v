// Symbol sync and navigation FIFOs

`include "itz_defs.vh"

module itz_sync (
    input wire clk,
    input wire rst_n,
    input wire [31:0] cfg_sync,
    input wire prompt_valid,
    input wire [`ITZ_CH_W-1:0] prompt_ch,
    input wire [5:0] prompt_slot,
    input wire [`ITZ_SIDX_W-1:0] prompt_sample,
    input wire [`ITZ_ACC_W-1:0] prompt_i,
    input wire [`ITZ_ACC_W-1:0] prompt_q,
    input wire [4:0] prompt_int_len,
    input wire prompt_locked,
    input wire bitsync_valid,
    input wire [`ITZ_CH_W-1:0] bitsync_ch,
    input wire [4:0] bitsync_edge,
    input wire stop_valid,
    input wire [`ITZ_CH_W-1:0] stop_ch,
    output wire code_rd_req,
    output wire [6-1:0] code_rd_slot,
    output wire [12-1:0] code_rd_chip,
    input wire code_rd_ack,
    input wire [6:0] code_rd_sec_len,
    input wire [99:0] code_rd_sec_mask,
    input wire [`ITZ_NUM_CH*16-1:0] chan_status,
    output wire rec_valid,
    input wire rec_ready,
    output wire [255:0] rec_data,
    output wire [`ITZ_NUM_CH*8-1:0] drop_count,
    output wire dropped,
    output wire [`ITZ_NUM_CH*3-1:0] sync_status,
    output wire sync_lost
);


  localparam integer NCH = `ITZ_NUM_CH;
  localparam integer CW = `ITZ_CH_W;
  localparam integer SW = `ITZ_SIDX_W;
  localparam integer AW = `ITZ_ACC_W;
  localparam integer SEC = `ITZ_SEC_MAX;

  // Channel state word fields (LSB)
  localparam integer F_PERIOD = 0;
  localparam integer F_PREV_SIGN = 5;
  localparam integer F_HAVE_PREV = 6;
  localparam integer F_HIST = 7;
  localparam integer F_TOP = 127;
  localparam integer F_TOP_POS = 133;
  localparam integer F_SECOND = 138;
  localparam integer F_LOCKED = 144;
  localparam integer F_EDGE = 145;
  localparam integer F_FINE = 150;
  localparam integer F_ACCUM = 151;
  localparam integer F_SUM = 152;
  localparam integer F_BIT_START = 186;
  localparam integer F_NUMBER = 234;
  localparam integer F_PART = 266;
  localparam integer F_GRP_NUMBER = 378;
  localparam integer F_GRP_START = 410;
  localparam integer F_GRP_FINE = 458;
  localparam integer F_SEC_HIST = 459;
  localparam integer F_SEC_SEEN = 559;
  localparam integer F_SEC_LOCKED = 566;
  localparam integer F_SEC_INDEX = 567;
  localparam integer F_SEC_BAD = 574;
  localparam integer F_SEC_ROUND = 577;
  localparam integer F_SEC_HITS = 584;
  localparam integer STATE_W = 586;

  // Sequencer states
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_READ = 3'd1;
  localparam [2:0] S_LOAD = 3'd2;
  localparam [2:0] S_SYMBOL = 3'd3;
  localparam [2:0] S_DECIDE = 3'd4;
  localparam [2:0] S_WRITE = 3'd5;
  localparam [2:0] S_FLUSH = 3'd6;
  localparam [2:0] S_WIPE = 3'd7;

  // Mask fetch states
  localparam M_IDLE = 1'b0;
  localparam M_REQ = 1'b1;
  localparam integer MASK_W = 7 + SEC;

  // Configuration fields
  wire [5:0] cfg_lead = cfg_sync[5:0];
  wire cfg_locked_only = cfg_sync[6];
  wire [3:0] cfg_shift = cfg_sync[11:8];
  wire cfg_sec_enable = cfg_sync[18];
  wire [6:0] cfg_sec_mismatch = cfg_sync[25:19];
  wire [2:0] cfg_sec_loss = cfg_sync[28:26];

  // Input event queue
  // Prompts have no backpressure. The queue absorbs the bursts of transition dumps that the loop
  // engine answers in 6 cycles, and an assertion checks that it never fills.
  localparam integer EV_W = 1 + CW + SW + AW + 5 + 1 + 5 + 6 + 1;
  wire ev_in_valid = prompt_valid;
  wire ev_in_ready;
  wire [EV_W-1:0] ev_in_data = {
    bitsync_valid && (bitsync_ch == prompt_ch),
    prompt_slot,
    bitsync_edge,
    prompt_locked,
    prompt_int_len,
    prompt_i,
    prompt_sample,
    prompt_ch,
    1'b0
  };
  wire ev_valid;
  reg ev_ready;
  wire [EV_W-1:0] ev_data;
  wire [3:0] ev_level;
  wire unused_q = ^prompt_q;

  itz_fifo #(
      .WIDTH     (EV_W),
      .DEPTH_LOG2(3)
  ) u_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ev_in_valid),
      .in_ready (ev_in_ready),
      .in_data  (ev_in_data),
      .out_valid(ev_valid),
      .out_ready(ev_ready),
      .out_data (ev_data),
      .level    (ev_level)
  );

  wire [CW-1:0] ev_ch = ev_data[1+:CW];
  wire [SW-1:0] ev_sample = ev_data[1+CW+:SW];
  wire signed [AW-1:0] ev_i = ev_data[1+CW+SW+:AW];
  wire [4:0] ev_int_len = ev_data[1+CW+SW+AW+:5];
  wire ev_locked = ev_data[1+CW+SW+AW+5];
  wire [4:0] ev_edge = ev_data[1+CW+SW+AW+6+:5];
  wire [5:0] ev_slot = ev_data[1+CW+SW+AW+11+:6];
  wire ev_bitsync = ev_data[EV_W-1];

  // Per-channel stop and state bookkeeping
  reg [NCH-1:0] stop_pend_reg;
  reg [NCH-1:0] written_reg;

  // Secondary code of each channel
  reg mask_state_reg;
  reg [CW-1:0] fetch_ch_reg;
  reg [5:0] fetch_slot_reg;
  reg [NCH-1:0] mask_pend_reg;
  reg [NCH-1:0] mask_valid_reg;
  reg [6*NCH-1:0] mask_slot_reg;
  reg fetch_found;
  reg [CW-1:0] fetch_pick;
  wire [MASK_W-1:0] mask_rd_data;

  // Secondary code of the prompt in the sequencer
  reg [SEC-1:0] sec_mask_reg;
  reg [6:0] sec_len_reg;
  reg sec_valid_reg;

  // Sequencer registers
  reg [2:0] state_reg;
  reg [CW-1:0] ch_reg;
  reg stop_job_reg;
  reg [STATE_W-1:0] st_reg;
  reg [4:0] pos_reg;
  reg push_reg;
  reg [15:0] push_value_reg;
  reg [SW-1:0] push_start_reg;
  reg [31:0] push_number_reg;
  reg push_fine_reg;
  reg check_reg;
  reg lost_reg;

  // State RAM
  wire st_en = (state_reg == S_READ) || (state_reg == S_WRITE) || (state_reg == S_FLUSH);
  wire st_we = (state_reg == S_WRITE) || (state_reg == S_FLUSH);
  wire [STATE_W-1:0] st_rd_data;
  wire [STATE_W-1:0] st_wr_data = (state_reg == S_FLUSH) ? {STATE_W{1'b0}} : st_reg;

  itz_ram_1rw #(
      .WIDTH (STATE_W),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_state_ram (
      .clk  (clk),
      .en   (st_en),
      .we   (st_we),
      .addr (ch_reg),
      .wdata(st_wr_data),
      .rdata(st_rd_data)
  );

  // Mask RAM, one row per channel, written by the fetch and read with the state word
  itz_ram_1r1w #(
      .WIDTH (MASK_W),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_mask_ram (
      .clk    (clk),
      .wr_en  (code_rd_ack && mask_state_reg == M_REQ),
      .wr_addr(fetch_ch_reg),
      .wr_data({code_rd_sec_len, code_rd_sec_mask}),
      .rd_en  (state_reg == S_READ),
      .rd_addr(ch_reg),
      .rd_data(mask_rd_data)
  );

  // Views of the loaded state
  wire [4:0] st_period = st_reg[F_PERIOD+:5];
  wire st_prev_sign = st_reg[F_PREV_SIGN];
  wire st_have_prev = st_reg[F_HAVE_PREV];
  wire [5:0] st_top = st_reg[F_TOP+:6];
  wire [4:0] st_top_pos = st_reg[F_TOP_POS+:5];
  wire [5:0] st_second = st_reg[F_SECOND+:6];
  wire st_locked = st_reg[F_LOCKED];
  wire [4:0] st_edge = st_reg[F_EDGE+:5];
  wire st_accum = st_reg[F_ACCUM];
  wire signed [33:0] st_sum = st_reg[F_SUM+:34];
  wire [31:0] st_number = st_reg[F_NUMBER+:32];
  wire [SEC-1:0] st_sec_hist = st_reg[F_SEC_HIST+:SEC];
  wire [6:0] st_sec_seen = st_reg[F_SEC_SEEN+:7];
  wire st_sec_locked = st_reg[F_SEC_LOCKED];
  wire [6:0] st_sec_index = st_reg[F_SEC_INDEX+:7];
  wire [2:0] st_sec_bad = st_reg[F_SEC_BAD+:3];
  wire [6:0] st_sec_round = st_reg[F_SEC_ROUND+:7];
  wire [1:0] st_sec_hits = st_reg[F_SEC_HITS+:2];

  // Boundary position and bit-edge arithmetic
  wire sec_mode = cfg_sec_enable && sec_valid_reg && (sec_len_reg != 7'd0);
  wire [5:0] pos_sum = {1'b0, st_period} + {1'b0, ev_int_len};
  wire [4:0] pos_next = (pos_sum >= 6'd20) ? pos_sum[4:0] - 5'd20 : pos_sum[4:0];
  wire [5:0] edge_sum = {1'b0, pos_next} + {1'b0, ev_edge};
  wire [4:0] edge_from_bitsync = (edge_sum >= 6'd20) ? edge_sum[4:0] - 5'd20 : edge_sum[4:0];
  wire sign_now = ev_i[AW-1];
  wire count_change = st_have_prev && (sign_now != st_prev_sign) &&
      (!cfg_locked_only || ev_locked) && !sec_mode;
  wire [5:0] hist_old = st_reg[F_HIST+6*st_period+:6];
  wire [5:0] hist_new = (hist_old == 6'd63) ? hist_old : hist_old + 6'd1;

  // Count the sign change, and halve every count when one reaches 63 while bit sync holds
  wire age = st_locked && (hist_new == 6'd63);
  reg [119:0] hist_next;
  reg [5:0] top_next;
  reg [4:0] top_pos_next;
  reg [5:0] second_next;
  integer hp;

  always @(*) begin
    hist_next = st_reg[F_HIST+:120];
    hist_next[6*st_period+:6] = hist_new;
    top_next = st_top;
    top_pos_next = st_top_pos;
    second_next = st_second;
    if (st_top_pos == st_period) begin
      top_next = hist_new;
    end else if (hist_new > st_top) begin
      top_next = hist_new;
      top_pos_next = st_period;
      second_next = st_top;
    end else if (hist_new > st_second) begin
      second_next = hist_new;
    end
    if (age) begin
      for (hp = 0; hp < 20; hp = hp + 1) begin
        hist_next[6*hp+:6] = {1'b0, hist_next[6*hp+1+:5]};
      end
      top_next = {1'b0, top_next[5:1]};
      second_next = {1'b0, second_next[5:1]};
    end
  end

  // Drop bit sync when another boundary leads the declared edge by the lead
  wire [5:0] edge_count = st_reg[F_HIST+6*st_edge+:6];
  wire bit_lost = st_locked && !sec_mode && (cfg_lead != 6'd0) && (st_top_pos != st_edge) &&
      ({1'b0, st_top} >= {1'b0, edge_count} + {1'b0, cfg_lead});

  // Secondary history and index of the prompt
  wire [SEC-1:0] len_mask = ({SEC{1'b1}} >> (7'd100 - sec_len_reg));
  wire [SEC-1:0] sec_hist_next = ((st_sec_hist >> 1) | ({{(SEC - 1) {1'b0}}, sign_now} << (sec_len_reg - 7'd1))) &
      len_mask;
  wire [6:0] index_now = (st_sec_seen == 7'd0) ? sec_len_reg - 7'd1 : st_sec_index;
  wire [6:0] seen_next = (st_sec_seen == sec_len_reg) ? st_sec_seen : st_sec_seen + 7'd1;
  wire [7:0] index_plus1 = {1'b0, index_now} + 8'd1;
  wire [6:0] index_step1 = (index_plus1 >= {1'b0, sec_len_reg}) ? index_plus1[6:0] - sec_len_reg :
      index_plus1[6:0];

  // Mismatch count of the history against the mask
  function [6:0] popcount100;
    input [SEC-1:0] value;
    integer b;
    begin
      popcount100 = 7'd0;
      for (b = 0; b < SEC; b = b + 1) begin
        popcount100 = popcount100 + {6'd0, value[b]};
      end
    end
  endfunction

  reg [SEC-1:0] match_hist_reg;
  reg [SEC-1:0] match_ref_reg;
  reg [6:0] match_index_reg;
  reg match_test_reg;
  wire [6:0] mismatches = popcount100(match_hist_reg ^ match_ref_reg);
  wire sec_agree = (mismatches <= cfg_sec_mismatch) || (mismatches >= sec_len_reg - cfg_sec_mismatch);

  // Search round of S tests
  // A hit sets the candidate to S-1 and every later prompt advances it, so at the end of a round with
  // one hit the candidate is the index of the last prompt.
  wire sec_hit = match_test_reg && sec_agree;
  wire [1:0] hits_next = (sec_hit && (st_sec_hits != 2'd2)) ? st_sec_hits + 2'd1 : st_sec_hits;
  wire round_end = match_test_reg && (st_sec_round == sec_len_reg - 7'd1);
  wire sec_lock = round_end && (hits_next == 2'd1);
  wire [6:0] candidate_next = sec_hit ? sec_len_reg - 7'd1 : match_index_reg;

  // Drop secondary lock after the configured number of symbols in a row that disagree
  wire [2:0] sec_bad_next = sec_agree ? 3'd0 : (st_sec_bad == 3'd7) ? 3'd7 : st_sec_bad + 3'd1;
  wire sec_lost = check_reg && !sec_agree && (cfg_sec_loss != 3'd0) && (sec_bad_next >= cfg_sec_loss);
  wire sec_chip = sec_mask_reg[index_step1];

  // Soft symbol of a completed bit
  // The secondary-code wipe is registered in S_WIPE, because the chip index arithmetic in front of
  // the sum, shift and saturation did not fit one cycle of the full design.
  wire signed [AW-1:0] wiped_i = (sec_mode && sec_chip) ? -ev_i : ev_i;
  reg signed [AW-1:0] wiped_i_reg;
  wire signed [33:0] sum_next = (st_accum ? st_sum : 34'sd0) + {{(34 - AW) {wiped_i_reg[AW-1]}}, wiped_i_reg};
  wire signed [33:0] sum_shift = sum_next >>> cfg_shift;
  wire [15:0] symbol_value = (sum_shift > 34'sd32767) ? 16'h7FFF :
      (sum_shift < -34'sd32768) ? 16'h8000 : sum_shift[15:0];

  // Navigation FIFOs
  wire [2:0] ch_part;
  wire fifo_full;

  itz_sync_fifo u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .ch        (ch_reg),
      .write     (state_reg == S_WRITE),
      .flush     (state_reg == S_FLUSH),
      .push      (push_reg),
      .lost      (lost_reg),
      .push_value(push_value_reg),
      .part_syms (st_reg[F_PART+:112]),
      .grp_number(st_reg[F_GRP_NUMBER+:32]),
      .grp_start (st_reg[F_GRP_START+:SW]),
      .grp_fine  (st_reg[F_GRP_FINE]),
      .ch_part   (ch_part),
      .fifo_full (fifo_full),
      .rec_valid (rec_valid),
      .rec_ready (rec_ready),
      .rec_data  (rec_data),
      .drop_count(drop_count),
      .dropped   (dropped)
  );

  // Stop requests
  reg stop_found;
  reg [CW-1:0] stop_pick;
  integer cs;
  integer cm;

  always @(*) begin
    stop_found = 1'b0;
    stop_pick  = {CW{1'b0}};
    for (cs = NCH - 1; cs >= 0; cs = cs - 1) begin
      if (stop_pend_reg[cs]) begin
        stop_found = 1'b1;
        stop_pick  = cs[CW-1:0];
      end
    end
  end

  // Sequencer
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= S_IDLE;
      ch_reg        <= {CW{1'b0}};
      stop_job_reg  <= 1'b0;
      push_reg      <= 1'b0;
      sec_valid_reg <= 1'b0;
      check_reg     <= 1'b0;
      lost_reg      <= 1'b0;
    end else begin
      case (state_reg)
        S_IDLE: begin
          push_reg  <= 1'b0;
          check_reg <= 1'b0;
          lost_reg  <= 1'b0;
          if (ev_valid) begin
            ch_reg       <= ev_ch;
            stop_job_reg <= 1'b0;
            state_reg    <= S_READ;
          end else if (stop_found) begin
            ch_reg       <= stop_pick;
            stop_job_reg <= 1'b1;
            state_reg    <= S_READ;
          end
        end

        // A mask written in this cycle is not yet readable, so its valid flag is taken here
        S_READ: begin
          sec_valid_reg <= mask_valid_reg[ch_reg] && (mask_slot_reg[6*ch_reg+:6] == ev_slot);
          state_reg     <= S_LOAD;
        end

        S_LOAD: begin
          st_reg <= written_reg[ch_reg] ? st_rd_data : {STATE_W{1'b0}};
          sec_mask_reg <= sec_valid_reg ? mask_rd_data[SEC-1:0] : {SEC{1'b0}};
          sec_len_reg  <= !sec_valid_reg ? 7'd0 :
              (mask_rd_data[SEC+:7] > 7'd100) ? 7'd100 : mask_rd_data[SEC+:7];
          state_reg <= stop_job_reg ? S_FLUSH : S_WIPE;
        end

        S_WIPE: begin
          wiped_i_reg <= wiped_i;
          state_reg   <= S_SYMBOL;
        end

        // Advance sync state and accumulate the bit
        S_SYMBOL: begin
          pos_reg             <= pos_next;
          st_reg[F_PERIOD+:5] <= pos_next;
          st_reg[F_PREV_SIGN] <= sign_now;
          st_reg[F_HAVE_PREV] <= 1'b1;
          match_hist_reg      <= sec_hist_next;
          match_ref_reg       <= sec_mask_reg & len_mask;
          match_index_reg     <= index_step1;
          match_test_reg      <= sec_mode && !st_sec_locked && (seen_next == sec_len_reg);
          if (sec_mode) begin
            st_reg[F_SEC_HIST+:SEC] <= sec_hist_next;
            st_reg[F_SEC_SEEN+:7]   <= seen_next;
          end else begin
            st_reg[F_SEC_SEEN+:7]  <= 7'd0;
            st_reg[F_SEC_LOCKED]   <= 1'b0;
            st_reg[F_SEC_ROUND+:7] <= 7'd0;
            st_reg[F_SEC_HITS+:2]  <= 2'd0;
          end
          check_reg <= sec_mode && st_sec_locked && (index_step1 == sec_len_reg - 7'd1);
          if (count_change) begin
            st_reg[F_HIST+:120]  <= hist_next;
            st_reg[F_TOP+:6]     <= top_next;
            st_reg[F_TOP_POS+:5] <= top_pos_next;
            st_reg[F_SECOND+:6]  <= second_next;
          end
          push_reg <= 1'b0;
          if (ev_bitsync && !sec_mode) begin
            st_reg[F_LOCKED]  <= 1'b1;
            st_reg[F_EDGE+:5] <= edge_from_bitsync;
            st_reg[F_FINE]    <= 1'b1;
            st_reg[F_ACCUM]   <= (edge_from_bitsync == pos_next);
            st_reg[F_SUM+:34] <= 34'sd0;
            st_reg[F_BIT_START+:SW] <= ev_sample;
          end else if ((st_locked && !sec_mode) || (sec_mode && st_sec_locked)) begin
            st_reg[F_SUM+:34] <= sum_next;
            if (sec_mode) begin
              st_reg[F_SEC_INDEX+:7] <= index_step1;
            end
            if (sec_mode ? (index_step1 == sec_len_reg - 7'd1) : (pos_next == st_edge)) begin
              push_reg                <= st_accum;
              push_value_reg          <= symbol_value;
              push_start_reg          <= st_reg[F_BIT_START+:SW];
              push_number_reg         <= st_number;
              push_fine_reg           <= st_reg[F_FINE];
              st_reg[F_NUMBER+:32]    <= st_accum ? st_number + 32'd1 : st_number;
              st_reg[F_ACCUM]         <= 1'b1;
              st_reg[F_SUM+:34]       <= 34'sd0;
              st_reg[F_BIT_START+:SW] <= ev_sample;
            end
          end
          state_reg <= S_DECIDE;
        end

        // Bit-sync decision and secondary-code lock
        S_DECIDE: begin
          if (!st_locked && !sec_mode && cfg_lead != 6'd0 && {1'b0, st_top} >= {1'b0, st_second} + {1'b0, cfg_lead}) begin
            st_reg[F_LOCKED]  <= 1'b1;
            st_reg[F_EDGE+:5] <= st_top_pos;
            st_reg[F_FINE]    <= 1'b0;
            st_reg[F_ACCUM]   <= (st_top_pos == pos_reg);
            st_reg[F_SUM+:34] <= 34'sd0;
            st_reg[F_BIT_START+:SW] <= ev_sample;
          end
          if (bit_lost) begin
            st_reg[F_LOCKED]  <= 1'b0;
            st_reg[F_ACCUM]   <= 1'b0;
            st_reg[F_SUM+:34] <= 34'sd0;
            lost_reg          <= 1'b1;
          end
          if (check_reg) begin
            st_reg[F_SEC_BAD+:3] <= sec_lost ? 3'd0 : sec_bad_next;
          end
          if (sec_lost) begin
            st_reg[F_SEC_LOCKED]   <= 1'b0;
            st_reg[F_SEC_ROUND+:7] <= 7'd0;
            st_reg[F_SEC_HITS+:2]  <= 2'd0;
            st_reg[F_ACCUM]        <= 1'b0;
            st_reg[F_SUM+:34]      <= 34'sd0;
            lost_reg               <= 1'b1;
          end
          if (sec_mode && !st_sec_locked) begin
            st_reg[F_SEC_INDEX+:7] <= candidate_next;
            if (match_test_reg) begin
              st_reg[F_SEC_ROUND+:7] <= round_end ? 7'd0 : st_sec_round + 7'd1;
              st_reg[F_SEC_HITS+:2]  <= round_end ? 2'd0 : hits_next;
            end
            if (sec_lock) begin
              st_reg[F_SEC_LOCKED]    <= 1'b1;
              st_reg[F_ACCUM]         <= (candidate_next == sec_len_reg - 7'd1);
              st_reg[F_SUM+:34]       <= 34'sd0;
              st_reg[F_BIT_START+:SW] <= ev_sample;
            end
          end
          if (push_reg && !fifo_full) begin
            if (ch_part == 3'd0) begin
              st_reg[F_GRP_NUMBER+:32] <= push_number_reg;
              st_reg[F_GRP_START+:SW]  <= push_start_reg;
              st_reg[F_GRP_FINE]       <= push_fine_reg;
            end
            if (ch_part != 3'd7) begin
              st_reg[F_PART+16*ch_part+:16] <= push_value_reg;
            end
          end
          state_reg <= S_WRITE;
        end

        S_WRITE: begin
          state_reg <= S_IDLE;
        end

        S_FLUSH: begin
          state_reg <= S_IDLE;
        end

        default: begin
          state_reg <= S_IDLE;
        end
      endcase
    end
  end

  always @(*) begin
    ev_ready = (state_reg == S_WRITE) && !stop_job_reg;
  end

  // Stop requests and written channels
  always @(posedge clk) begin
    if (!rst_n) begin
      stop_pend_reg <= {NCH{1'b0}};
      written_reg   <= {NCH{1'b0}};
    end else begin
      if (state_reg == S_FLUSH) begin
        stop_pend_reg[ch_reg] <= 1'b0;
      end
      if (state_reg == S_WRITE || state_reg == S_FLUSH) begin
        written_reg[ch_reg] <= 1'b1;
      end
      if (stop_valid) begin
        stop_pend_reg[stop_ch] <= 1'b1;
      end
    end
  end

  // Sync status of each channel, cleared when the channel stops
  reg [NCH-1:0] bit_held_reg;
  reg [NCH-1:0] sec_held_reg;
  reg [NCH-1:0] lost_seen_reg;
  reg lost_pulse_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bit_held_reg   <= {NCH{1'b0}};
      sec_held_reg   <= {NCH{1'b0}};
      lost_seen_reg  <= {NCH{1'b0}};
      lost_pulse_reg <= 1'b0;
    end else begin
      lost_pulse_reg <= (state_reg == S_WRITE) && lost_reg;
      if (state_reg == S_WRITE) begin
        bit_held_reg[ch_reg] <= st_locked && !sec_mode;
        sec_held_reg[ch_reg] <= st_sec_locked && sec_mode;
        if (lost_reg) begin
          lost_seen_reg[ch_reg] <= 1'b1;
        end
      end else if (state_reg == S_FLUSH) begin
        bit_held_reg[ch_reg]  <= 1'b0;
        sec_held_reg[ch_reg]  <= 1'b0;
        lost_seen_reg[ch_reg] <= 1'b0;
      end
    end
  end

  genvar gs;
  generate
    for (gs = 0; gs < NCH; gs = gs + 1) begin : g_status
      assign sync_status[3*gs+:3] = {lost_seen_reg[gs], sec_held_reg[gs], bit_held_reg[gs]};
    end
  endgenerate

  assign sync_lost = lost_pulse_reg;

  // Lowest channel waiting for its secondary code
  always @(*) begin
    fetch_found = 1'b0;
    fetch_pick  = {CW{1'b0}};
    for (cm = NCH - 1; cm >= 0; cm = cm - 1) begin
      if (mask_pend_reg[cm]) begin
        fetch_found = 1'b1;
        fetch_pick  = cm[CW-1:0];
      end
    end
  end

  wire ch_mask_match = (mask_slot_reg[6*ch_reg+:6] == ev_slot);
  wire mask_miss = (state_reg == S_READ) && !stop_job_reg && cfg_sec_enable &&
      !(mask_valid_reg[ch_reg] && ch_mask_match);
  wire mask_asked = ch_mask_match &&
      (mask_pend_reg[ch_reg] || ((mask_state_reg == M_REQ) && (fetch_ch_reg == ch_reg)));

  // Secondary code fetch through the code read service
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_state_reg <= M_IDLE;
      fetch_ch_reg   <= {CW{1'b0}};
      fetch_slot_reg <= 6'd0;
      mask_pend_reg  <= {NCH{1'b0}};
      mask_valid_reg <= {NCH{1'b0}};
      mask_slot_reg  <= {6 * NCH{1'b0}};
    end else begin
      case (mask_state_reg)
        M_IDLE: begin
          if (fetch_found) begin
            fetch_ch_reg              <= fetch_pick;
            fetch_slot_reg            <= mask_slot_reg[6*fetch_pick+:6];
            mask_pend_reg[fetch_pick] <= 1'b0;
            mask_state_reg            <= M_REQ;
          end
        end
        default: begin
          // A slot change during the fetch leaves the entry invalid, and the new request follows
          if (code_rd_ack) begin
            mask_valid_reg[fetch_ch_reg] <= (mask_slot_reg[6*fetch_ch_reg+:6] == fetch_slot_reg) &&
                !mask_pend_reg[fetch_ch_reg];
            mask_state_reg <= M_IDLE;
          end
        end
      endcase

      // Request a missing or changed code
      if (mask_miss && !mask_asked) begin
        mask_pend_reg[ch_reg]      <= 1'b1;
        mask_valid_reg[ch_reg]     <= 1'b0;
        mask_slot_reg[6*ch_reg+:6] <= ev_slot;
      end

      // Fetch again after a stop or a disable, because the code memory may have been reloaded
      if (state_reg == S_FLUSH) begin
        mask_valid_reg[ch_reg] <= 1'b0;
      end
      if (!cfg_sec_enable) begin
        mask_pend_reg  <= {NCH{1'b0}};
        mask_valid_reg <= {NCH{1'b0}};
      end
    end
  end

  assign code_rd_req  = (mask_state_reg == M_REQ);
  assign code_rd_slot = fetch_slot_reg;
  assign code_rd_chip = 12'd0;

  wire unused_inputs = ^{chan_status, ev_level, ev_in_ready, unused_q, ev_data[0], cfg_sync[31:29], cfg_sync[17:12], cfg_sync[7]};

endmodule
