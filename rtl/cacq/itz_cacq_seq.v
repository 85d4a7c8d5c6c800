// Coarse search sequencer

`include "itz_defs.vh"
`include "cacq/itz_cacq_defs.vh"

module itz_cacq_seq (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        cmd_valid,
    input  wire                        cmd_abort,
    input  wire [                 3:0] cmd_log2n,
    input  wire [                 5:0] cmd_blocks,
    input  wire [                 1:0] cmd_sideband,
    input  wire [                13:0] cmd_sb_rot,
    input  wire [                 2:0] cmd_mask_count,
    input  wire [            4*14-1:0] cmd_mask_lo,
    input  wire [            4*14-1:0] cmd_mask_hi,
    input  wire [                31:0] cmd_dop_start,
    input  wire [                31:0] cmd_dop_step,
    input  wire [                 7:0] cmd_dop_count,
    input  wire                        snap_busy,
    input  wire                        snap_valid,
    input  wire [                13:0] snap_words,
    output wire                        accept,
    output wire                        busy,
    output wire                        done,
    output wire                        aborted,
    output wire                        refused,
    output wire [                15:0] search_id,
    output wire [                 7:0] cand_count,
    output wire [                31:0] cycles,
    input  wire                        cand_push,
    output wire                        fft_job_valid,
    input  wire                        fft_job_ready,
    output wire                        fft_job_inverse,
    output wire                        fft_job_abort,
    output wire                        aborting,
    output wire                        hold_input,
    output wire [`ITZ_CACQ_DESC_W-1:0] job_desc,
    input  wire [                 2:0] jobs_open,
    input  wire                        job_done,
    output wire                        code_start,
    input  wire                        code_busy,
    output wire                        snap_start,
    output wire [                 5:0] snap_block,
    output wire [                15:0] snap_sub_bin,
    input  wire                        snap_busy_feed,
    output wire                        prod_start,
    output wire [ `ITZ_CACQ_BIN_W-1:0] prod_rotation,
    output wire [                13:0] prod_mask_lo,
    output wire [                13:0] prod_mask_hi,
    input  wire                        prod_busy,
    input  wire                        input_empty,
    input  wire                        output_idle,
    output wire                        dedup_start,
    input  wire                        dedup_finished
);

  localparam integer HYP_W = `ITZ_HYP_W;
  localparam integer MAX_HYP = `ITZ_MAX_HYP;
  localparam integer BIN_W = `ITZ_CACQ_BIN_W;
  localparam [3:0] MIN_LOG2N = `ITZ_CACQ_MIN_LOG2N;
  localparam [3:0] MAX_LOG2N = `ITZ_FFT_LOG2N_MAX;
  localparam integer ROT_SHIFT = 16;

  localparam integer PLANES = `ITZ_CACQ_PLANES;

  // The accumulator holds this many planes of the smallest transform
  localparam [8:0] MIN_N_PLANES = `ITZ_CACQ_MIN_N_PLANES;
  localparam [8:0] GROUP_MAX = PLANES[8:0];

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_CODE = 4'd1;
  localparam [3:0] ST_FEED = 4'd2;
  localparam [3:0] ST_GROUP = 4'd3;
  localparam [3:0] ST_SIGNAL = 4'd4;
  localparam [3:0] ST_SETTLE = 4'd5;
  localparam [3:0] ST_CORR = 4'd6;
  localparam [3:0] ST_ADVANCE = 4'd7;
  localparam [3:0] ST_FINISH = 4'd8;
  localparam [3:0] ST_DEDUP = 4'd9;
  localparam [3:0] ST_DONE = 4'd10;
  localparam [3:0] ST_ABORT = 4'd11;

  reg [3:0] state_reg;
  reg [3:0] state_next;
  reg [3:0] after_feed_reg;

  // Command fields held for the search
  reg [5:0] blocks_reg;
  reg [1:0] sideband_reg;
  reg [BIN_W-1:0] sb_rot_reg;
  reg [2:0] mask_count_reg;
  reg [4*14-1:0] mask_lo_reg;
  reg [4*14-1:0] mask_hi_reg;
  reg [31:0] dop_start_reg;
  reg [31:0] dop_step_reg;
  reg [7:0] dop_count_reg;

  reg [15:0] search_id_reg;
  reg [7:0] cand_count_reg;
  reg [31:0] cycle_count_reg;
  reg [31:0] cycles_reg;
  reg done_reg;
  reg aborted_reg;
  reg refused_reg;
  reg abort_pulse_reg;

  // Group state
  reg [MAX_HYP-1:0] taken_reg;
  reg [7:0] scan_hyp_reg;
  reg [31:0] scan_doppler_reg;
  reg class_found_reg;
  reg [15:0] class_reg;
  reg [7:0] members_reg;
  reg [8:0] group_limit_reg;
  reg [HYP_W-1:0] member_hyp_reg[0:PLANES-1];
  reg [BIN_W-1:0] member_rot_reg[0:PLANES-1];

  // Job loop state
  reg [5:0] block_reg;
  reg [7:0] plane_reg;
  reg [1:0] mask_reg;
  reg side_reg;

  wire config_ok = (cmd_log2n >= MIN_LOG2N) && (cmd_log2n <= MAX_LOG2N) && (cmd_blocks != 6'd0) &&
      (cmd_dop_count != 8'd0) && (cmd_dop_count <= 8'd128) && (cmd_mask_count != 3'd0) &&
      (cmd_mask_count <= 3'd4);

  // Check the span of the search against the last capture
  // The compare is registered to keep the shifter off the accept path. The fields and the snapshot
  // length are therefore taken from the cycle before cmd_valid, which the host always meets.
  localparam integer SPAN_W = 6 + 16;
  wire [SPAN_W-1:0] span_samples = {{(SPAN_W - 6) {1'b0}}, cmd_blocks} << cmd_log2n;
  wire [SPAN_W-1:0] snap_samples = {{(SPAN_W - 17) {1'b0}}, snap_words, 3'b000};
  reg snap_fits_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      snap_fits_reg <= 1'b0;
    end else begin
      snap_fits_reg <= snap_valid && (span_samples <= snap_samples);
    end
  end

  wire idle = (state_reg == ST_IDLE);
  assign accept = cmd_valid && idle && !snap_busy && config_ok && snap_fits_reg;
  wire refuse = cmd_valid && !accept;
  wire abort_now = cmd_abort && !idle && (state_reg != ST_ABORT) && (state_reg != ST_DONE);

  wire job_offer = (state_reg == ST_CODE) || (state_reg == ST_SIGNAL) || (state_reg == ST_CORR);
  wire job_take = job_offer && fft_job_ready && !abort_now;

  // Keep offering a job that waits at the abort, because a request is never withdrawn. The engine
  // grants it later, and the grant is answered with an abort of that job. The beat offered to the
  // engine is kept as well until that abort.
  reg  held_reg;
  reg  held_inverse_reg;
  reg  held_abort_reg;
  wire abort_grant = fft_job_ready && (held_reg || abort_now);
  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg         <= 1'b0;
      held_inverse_reg <= 1'b0;
      held_abort_reg   <= 1'b0;
    end else begin
      held_abort_reg <= abort_grant;
      if (abort_now && job_offer && !fft_job_ready) begin
        held_reg         <= 1'b1;
        held_inverse_reg <= (state_reg == ST_CORR);
      end else if (fft_job_ready) begin
        held_reg <= 1'b0;
      end
    end
  end

  // Start the feeder when the job is offered, so that its first beats wait in
  // the input FIFO while the engine finishes the previous job
  reg  prefill_reg;
  wire feed_start = job_offer && !prefill_reg && !abort_now;
  always @(posedge clk) begin
    if (!rst_n) begin
      prefill_reg <= 1'b0;
    end else if (job_take || abort_now) begin
      prefill_reg <= 1'b0;
    end else if (feed_start) begin
      prefill_reg <= 1'b1;
    end
  end
  wire feeding = code_busy || snap_busy_feed || prod_busy;

  wire last_side = (sideband_reg != 2'd3) || side_reg;
  wire last_mask = ({1'b0, mask_reg} == mask_count_reg - 3'd1);
  wire last_plane = ({1'b0, plane_reg} == {1'b0, members_reg} - 9'd1);
  wire last_block = (block_reg == blocks_reg - 6'd1);
  wire scan_last = (scan_hyp_reg == dop_count_reg - 8'd1);
  wire [15:0] scan_class = scan_doppler_reg[15:0];
  wire scan_join = !taken_reg[scan_hyp_reg[HYP_W-1:0]] &&
      (!class_found_reg || scan_class == class_reg) && ({1'b0, members_reg} < group_limit_reg);

  // Advance the search
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE:   if (accept) state_next = ST_CODE;
      ST_CODE:   if (fft_job_ready) state_next = ST_FEED;
      ST_FEED:   if (!feeding) state_next = after_feed_reg;
      ST_GROUP: begin
        if (scan_last) begin
          state_next = (members_reg != 8'd0 || scan_join) ? ST_SIGNAL : ST_FINISH;
        end
      end
      ST_SIGNAL: if (fft_job_ready) state_next = ST_FEED;
      ST_SETTLE: if (jobs_open == 3'd0) state_next = ST_CORR;
      ST_CORR:   if (fft_job_ready) state_next = ST_FEED;
      ST_ADVANCE: begin
        if (last_side && last_mask && last_plane) begin
          state_next = last_block ? ST_GROUP : ST_SIGNAL;
        end else begin
          state_next = ST_CORR;
        end
      end
      ST_FINISH: if (jobs_open == 3'd0 && output_idle) state_next = ST_DEDUP;
      ST_DEDUP:  if (dedup_finished) state_next = ST_DONE;
      ST_DONE:   state_next = ST_IDLE;
      ST_ABORT: begin
        if (jobs_open == 3'd0 && !held_reg && !feeding && input_empty && output_idle &&
            !abort_pulse_reg) begin
          state_next = ST_DONE;
        end
      end
      default:   state_next = ST_IDLE;
    endcase
    if (abort_now) begin
      state_next = ST_ABORT;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      after_feed_reg <= ST_IDLE;
    end else begin
      state_reg <= state_next;
      if (job_take) begin
        case (state_reg)
          ST_CODE:   after_feed_reg <= ST_GROUP;
          ST_SIGNAL: after_feed_reg <= ST_SETTLE;
          default:   after_feed_reg <= ST_ADVANCE;
        endcase
      end
    end
  end

  // Latch the command
  always @(posedge clk) begin
    if (accept) begin
      blocks_reg     <= cmd_blocks;
      sideband_reg   <= cmd_sideband;
      sb_rot_reg     <= cmd_sb_rot[BIN_W-1:0];
      mask_count_reg <= cmd_mask_count;
      mask_lo_reg    <= cmd_mask_lo;
      mask_hi_reg    <= cmd_mask_hi;
      dop_start_reg  <= cmd_dop_start;
      dop_step_reg   <= cmd_dop_step;
      dop_count_reg  <= cmd_dop_count;
    end
  end

  // Form the next group of one sub-bin class
  wire [8:0] group_planes = MIN_N_PLANES >> (cmd_log2n - MIN_LOG2N);

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_reg <= {MAX_HYP{1'b0}};
    end else if (accept) begin
      taken_reg       <= {MAX_HYP{1'b0}};
      group_limit_reg <= (group_planes > GROUP_MAX) ? GROUP_MAX : group_planes;
    end else if (state_reg == ST_GROUP) begin
      if (scan_join) begin
        taken_reg[scan_hyp_reg[HYP_W-1:0]]     <= 1'b1;
        member_hyp_reg[members_reg[HYP_W-1:0]] <= scan_hyp_reg[HYP_W-1:0];
        member_rot_reg[members_reg[HYP_W-1:0]] <= scan_doppler_reg[ROT_SHIFT+:BIN_W];
      end
    end
  end

  // The scan, group and job loop registers are reset, although every search clears them, so that
  // no clear in a netlist depends on an unknown old value.
  always @(posedge clk) begin
    if (!rst_n) begin
      scan_hyp_reg     <= 8'd0;
      scan_doppler_reg <= 32'd0;
      class_found_reg  <= 1'b0;
      members_reg      <= 8'd0;
    end else if (state_reg != ST_GROUP) begin
      scan_hyp_reg     <= 8'd0;
      scan_doppler_reg <= dop_start_reg;
      if (state_reg != ST_SIGNAL && state_reg != ST_FEED && state_reg != ST_SETTLE &&
          state_reg != ST_CORR && state_reg != ST_ADVANCE) begin
        class_found_reg <= 1'b0;
        members_reg     <= 8'd0;
      end
    end else begin
      scan_hyp_reg     <= scan_hyp_reg + 8'd1;
      scan_doppler_reg <= scan_doppler_reg + dop_step_reg;
      if (scan_join) begin
        members_reg <= members_reg + 8'd1;
        if (!class_found_reg) begin
          class_found_reg <= 1'b1;
          class_reg       <= scan_class;
        end
      end
    end
    if (state_reg == ST_ADVANCE && state_next == ST_GROUP) begin
      class_found_reg <= 1'b0;
      members_reg     <= 8'd0;
    end
  end

  // Step block, plane, mask and sideband
  always @(posedge clk) begin
    if (!rst_n) begin
      block_reg <= 6'd0;
      plane_reg <= 8'd0;
      mask_reg  <= 2'd0;
      side_reg  <= 1'b0;
    end else if (state_reg == ST_GROUP) begin
      block_reg <= 6'd0;
      plane_reg <= 8'd0;
      mask_reg  <= 2'd0;
      side_reg  <= 1'b0;
    end else if (state_reg == ST_ADVANCE) begin
      if (!last_side) begin
        side_reg <= 1'b1;
      end else begin
        side_reg <= 1'b0;
        if (!last_mask) begin
          mask_reg <= mask_reg + 2'd1;
        end else begin
          mask_reg <= 2'd0;
          if (!last_plane) begin
            plane_reg <= plane_reg + 8'd1;
          end else begin
            plane_reg <= 8'd0;
            block_reg <= block_reg + 6'd1;
          end
        end
      end
    end
  end

  // Select the job parameters
  reg [BIN_W-1:0] side_offset;
  always @(*) begin
    case (sideband_reg)
      2'd1:    side_offset = sb_rot_reg;
      2'd2:    side_offset = {BIN_W{1'b0}} - sb_rot_reg;
      2'd3:    side_offset = side_reg ? {BIN_W{1'b0}} - sb_rot_reg : sb_rot_reg;
      default: side_offset = {BIN_W{1'b0}};
    endcase
  end

  wire job_first = (block_reg == 6'd0) && (mask_reg == 2'd0) && !side_reg;
  wire job_last = last_block && last_mask && last_side;
  reg [1:0] job_kind;
  always @(*) begin
    case (state_reg)
      ST_CODE:   job_kind = `ITZ_CACQ_JOB_CODE;
      ST_SIGNAL: job_kind = `ITZ_CACQ_JOB_SIGNAL;
      default:   job_kind = `ITZ_CACQ_JOB_CORR;
    endcase
  end

  assign job_desc = {
    job_last, job_first, member_hyp_reg[plane_reg[HYP_W-1:0]], plane_reg[HYP_W-1:0], job_kind
  };
  assign fft_job_valid = job_offer || held_reg;
  assign fft_job_inverse = held_reg ? held_inverse_reg : (state_reg == ST_CORR);
  assign code_start = feed_start && (state_reg == ST_CODE);
  assign snap_start = feed_start && (state_reg == ST_SIGNAL);
  assign prod_start = feed_start && (state_reg == ST_CORR);
  assign snap_block = block_reg;
  assign snap_sub_bin = class_reg;
  assign prod_rotation = member_rot_reg[plane_reg[HYP_W-1:0]] + side_offset;
  assign prod_mask_lo = mask_lo_reg[mask_reg*14+:14];
  assign prod_mask_hi = mask_hi_reg[mask_reg*14+:14];
  assign dedup_start = (state_reg == ST_FINISH) && (state_next == ST_DEDUP);

  // Report status and cycles
  always @(posedge clk) begin
    if (!rst_n) begin
      search_id_reg   <= 16'd0;
      cand_count_reg  <= 8'd0;
      cycle_count_reg <= 32'd0;
      cycles_reg      <= 32'd0;
      done_reg        <= 1'b0;
      aborted_reg     <= 1'b0;
      refused_reg     <= 1'b0;
      abort_pulse_reg <= 1'b0;
    end else begin
      done_reg        <= (state_reg == ST_DONE);
      refused_reg     <= refuse;
      abort_pulse_reg <= (abort_now && (jobs_open != 3'd0) && !job_done) || abort_grant;
      if (accept) begin
        search_id_reg   <= search_id_reg + 16'd1;
        cand_count_reg  <= 8'd0;
        cycle_count_reg <= 32'd1;
        aborted_reg     <= 1'b0;
      end else if (!idle) begin
        cycle_count_reg <= cycle_count_reg + 32'd1;
      end
      if (cand_push) begin
        cand_count_reg <= cand_count_reg + 8'd1;
        cycles_reg     <= cycle_count_reg;
      end
      if (state_reg == ST_DONE && cand_count_reg == 8'd0 && !cand_push) begin
        cycles_reg <= cycle_count_reg;
      end
      if (state_reg == ST_ABORT && state_next == ST_DONE) begin
        aborted_reg <= 1'b1;
      end
    end
  end

  assign busy = !idle;
  assign done = done_reg;
  assign aborted = aborted_reg;
  assign refused = refused_reg;
  assign search_id = search_id_reg;
  assign cand_count = cand_count_reg;
  assign cycles = cycles_reg;
  assign fft_job_abort = abort_pulse_reg;
  assign aborting = (state_reg == ST_ABORT);
  assign hold_input = held_reg || held_abort_reg;

endmodule
