// FFT pass sequencer

module itz_fft_ctrl #(
    parameter integer LOG2N_MAX = 14
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       job_start,
    input  wire [                3:0] job_log2n,
    input  wire [                8:0] job_batch,
    input  wire                       job_abort,
    output wire                       idle,
    input  wire                       in_valid,
    output wire                       in_ready,
    output wire                       in_capture,
    input  wire                       out_pop,
    input  wire                       fifo_empty,
    output wire                       out_enable,
    output wire [    4*LOG2N_MAX-1:0] out_index,
    output wire                       out_last,
    output wire                       done,
    output wire                       pass_start,
    output wire                       first_pass,
    output wire                       radix2,
    output wire [  (LOG2N_MAX-2)-1:0] twiddle_base,
    output wire [                1:0] rd_rotate,
    output wire                       rd_set,
    output wire                       data_valid,
    output wire                       push,
    output wire [                1:0] wr_rotate,
    output wire                       wr_swap,
    output wire [                7:0] bank_rd,
    output wire [                7:0] bank_wr,
    output wire [8*(LOG2N_MAX-2)-1:0] bank_addr
);

  localparam integer POS_W = LOG2N_MAX;
  localparam integer ADDR_W = LOG2N_MAX - 2;
  localparam integer COUNT_W = ADDR_W + 1;
  localparam [3:0] ADDR_SPAN = ADDR_W[3:0];
  localparam integer BATCH_W = 9;
  localparam integer MIN_LOG2N = 6;
  localparam integer WR_DELAY = 6;
  localparam integer TIMER_W = 5;
  localparam integer CREDIT_W = 5;
  localparam [CREDIT_W-1:0] FIFO_DEPTH = 5'd16;

  // Wait this long between passes, so that the last write has landed and its
  // magnitude has reached the shift register in the datapath.
  localparam [TIMER_W-1:0] GAP_CYCLES = 5'd8;
  localparam [TIMER_W-1:0] ABORT_CYCLES = 5'd12;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RUN = 3'd1;
  localparam [2:0] ST_GAP = 3'd2;
  localparam [2:0] ST_ABORT = 3'd3;

  // Reverse the pass digits of a position
  function [POS_W-1:0] bin_of;
    input [POS_W-1:0] position;
    input [3:0] log2n;
    integer size;
    integer bit_index;
    /* verilator lint_off UNUSEDSIGNAL */
    integer source;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      bin_of = position;
      for (size = MIN_LOG2N; size <= POS_W; size = size + 1) begin
        if ($signed({28'd0, log2n}) == size) begin
          for (bit_index = 0; bit_index < size; bit_index = bit_index + 1) begin
            if ((size & 1) == 0) begin
              source = size - 2 - 2 * (bit_index >>> 1) + (bit_index & 1);
            end else if (bit_index == 0) begin
              source = size - 1;
            end else begin
              source = size - 3 - 2 * ((bit_index - 1) >>> 1) + ((bit_index - 1) & 1);
            end
            bin_of[bit_index] = position[source];
          end
        end
      end
    end
  endfunction

  reg     [                2:0] state_reg;
  reg     [                2:0] state_next;
  reg     [                3:0] log2n_reg;
  reg     [        COUNT_W-1:0] beats_reg;
  reg     [        COUNT_W-1:0] beats_next;
  reg     [                2:0] pass_reg;
  reg     [                2:0] pass_next;
  reg     [                3:0] span_reg;
  reg     [                3:0] span_next;
  reg     [        COUNT_W-1:0] count_reg;
  reg     [        COUNT_W-1:0] count_next;
  reg     [        TIMER_W-1:0] timer_reg;
  reg     [        TIMER_W-1:0] timer_next;
  reg     [       CREDIT_W-1:0] reserved_reg;
  reg     [       CREDIT_W-1:0] reserved_next;
  reg     [        COUNT_W-1:0] out_count_reg;
  reg     [        COUNT_W-1:0] out_count_next;
  reg                           aborted_reg;
  reg                           aborted_next;
  reg                           done_reg;
  reg                           done_next;
  reg                           pass_start_reg;
  reg                           pass_start_next;

  reg                           issue_reg;
  reg     [         ADDR_W-1:0] twiddle_base_reg;
  reg     [                1:0] rd_rotate_reg;
  reg                           rd_set_reg;
  reg     [                1:0] rd_lane_rotate_reg;
  reg                           rd_lane_set_reg;
  reg     [         ADDR_W-1:0] issue_count_reg;
  reg     [                3:0] rd_bank_reg;
  reg     [         ADDR_W-1:0] rd_addr_reg                             [         0:3];

  reg     [       WR_DELAY-1:0] wr_pipe_valid_reg;
  reg     [         ADDR_W-1:0] wr_pipe_count_reg                       [0:WR_DELAY-1];
  reg                           data_valid_reg;
  reg                           push_reg;
  reg     [                1:0] wr_rotate_reg;
  reg                           wr_swap_reg;
  reg     [                3:0] wr_bank_reg;
  reg                           wr_set_reg;
  reg     [         ADDR_W-1:0] wr_addr_reg                             [         0:3];

  wire                          running = (state_reg == ST_RUN);
  wire                          first_pass_now = (pass_reg == 3'd0);
  wire                          last_pass_now = (span_reg == 4'd0);
  wire                          beats_left = (count_reg != beats_reg);
  wire                          credit_ok = (reserved_reg < FIFO_DEPTH);
  wire                          issue_now;
  // A batch never holds more points than the memory, so the upper bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [COUNT_W+BATCH_W-1:0] job_beats;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [                1:0] rd_rotate_now;
  wire    [       4*ADDR_W-1:0] rd_addr_now;
  wire    [                1:0] wr_rotate_now;
  wire    [       4*ADDR_W-1:0] wr_addr_now;
  wire                          wr_stage_now;
  integer                       stage;
  integer                       bank;

  // Count the beats of one pass over the batch
  assign job_beats = {{COUNT_W{1'b0}}, job_batch} << (job_log2n - 4'd2);

  assign in_ready = running && first_pass_now && beats_left;
  assign in_capture = in_ready && in_valid;
  assign issue_now = running && beats_left && (first_pass_now ? in_valid : (!last_pass_now || credit_ok));

  // Next job and pass state
  always @(*) begin
    state_next = state_reg;
    beats_next = beats_reg;
    pass_next = pass_reg;
    span_next = span_reg;
    count_next = count_reg;
    timer_next = timer_reg;
    out_count_next = out_count_reg;
    aborted_next = aborted_reg;
    done_next = 1'b0;
    pass_start_next = 1'b0;
    reserved_next = reserved_reg;

    if (issue_now && last_pass_now) begin
      reserved_next = reserved_next + 1'b1;
    end
    if (out_pop) begin
      reserved_next  = reserved_next - 1'b1;
      out_count_next = out_count_reg + 1'b1;
    end
    if (issue_now) begin
      count_next = count_reg + 1'b1;
    end

    case (state_reg)
      ST_IDLE: begin
        if (job_start) begin
          state_next = ST_RUN;
          beats_next = job_beats[COUNT_W-1:0];
          pass_next = 3'd0;
          span_next = job_log2n - 4'd2;
          count_next = {COUNT_W{1'b0}};
          out_count_next = {COUNT_W{1'b0}};
          reserved_next = {CREDIT_W{1'b0}};
          pass_start_next = 1'b1;
        end
      end
      ST_RUN: begin
        if (job_abort) begin
          state_next   = ST_ABORT;
          aborted_next = 1'b1;
          timer_next   = ABORT_CYCLES;
        end else if (last_pass_now) begin
          if (out_count_reg == beats_reg) begin
            state_next = ST_IDLE;
            done_next  = 1'b1;
          end
        end else if (!beats_left) begin
          state_next = ST_GAP;
          timer_next = GAP_CYCLES;
        end
      end
      ST_GAP: begin
        if (job_abort) begin
          state_next   = ST_ABORT;
          aborted_next = 1'b1;
          timer_next   = ABORT_CYCLES;
        end else if (timer_reg == {TIMER_W{1'b0}}) begin
          state_next = ST_RUN;
          pass_next = pass_reg + 1'b1;
          span_next = span_reg - (span_reg[0] ? 4'd1 : 4'd2);
          count_next = {COUNT_W{1'b0}};
          pass_start_next = 1'b1;
        end else begin
          timer_next = timer_reg - 1'b1;
        end
      end
      ST_ABORT: begin
        if (timer_reg != {TIMER_W{1'b0}}) begin
          timer_next = timer_reg - 1'b1;
        end else if (fifo_empty) begin
          state_next = ST_IDLE;
          aborted_next = 1'b0;
          done_next = 1'b1;
        end
      end
      default: begin
        state_next = ST_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      log2n_reg <= 4'd0;
      beats_reg <= {COUNT_W{1'b0}};
      pass_reg <= 3'd0;
      span_reg <= 4'd0;
      count_reg <= {COUNT_W{1'b0}};
      timer_reg <= {TIMER_W{1'b0}};
      reserved_reg <= {CREDIT_W{1'b0}};
      out_count_reg <= {COUNT_W{1'b0}};
      aborted_reg <= 1'b0;
      done_reg <= 1'b0;
      pass_start_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      if (job_start && (state_reg == ST_IDLE)) begin
        log2n_reg <= job_log2n;
      end
      beats_reg <= beats_next;
      pass_reg <= pass_next;
      span_reg <= span_next;
      count_reg <= count_next;
      timer_reg <= timer_next;
      reserved_reg <= reserved_next;
      out_count_reg <= out_count_next;
      aborted_reg <= aborted_next;
      done_reg <= done_next;
      pass_start_reg <= pass_start_next;
    end
  end

  // Form read addresses
  itz_fft_addr #(
      .LOG2N_MAX(LOG2N_MAX)
  ) u_rd_addr (
      .count    (count_reg[ADDR_W-1:0]),
      .span     (span_reg),
      .swap     (1'b0),
      .rotate   (rd_rotate_now),
      .bank_addr(rd_addr_now)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_reg   <= 1'b0;
      rd_bank_reg <= 4'd0;
    end else begin
      issue_reg   <= issue_now;
      rd_bank_reg <= (issue_now && !first_pass_now) ? 4'hf : 4'h0;
    end
  end

  always @(posedge clk) begin
    issue_count_reg <= count_reg[ADDR_W-1:0];
    twiddle_base_reg <= count_reg[ADDR_W-1:0] << (ADDR_SPAN - span_reg);
    rd_rotate_reg <= rd_rotate_now;
    rd_lane_rotate_reg <= rd_rotate_reg;
    rd_set_reg <= ~pass_reg[0];
    rd_lane_set_reg <= rd_set_reg;
    for (bank = 0; bank < 4; bank = bank + 1) begin
      rd_addr_reg[bank] <= rd_addr_now[ADDR_W*bank+:ADDR_W];
    end
  end

  // Delay the beat count to the write stage
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_pipe_valid_reg <= {WR_DELAY{1'b0}};
    end else begin
      wr_pipe_valid_reg <= {wr_pipe_valid_reg[WR_DELAY-2:0], issue_reg};
    end
  end

  always @(posedge clk) begin
    wr_pipe_count_reg[0] <= issue_count_reg;
    for (stage = 1; stage < WR_DELAY; stage = stage + 1) begin
      wr_pipe_count_reg[stage] <= wr_pipe_count_reg[stage-1];
    end
  end

  // Form write addresses
  assign wr_stage_now = wr_pipe_valid_reg[WR_DELAY-1];
  itz_fft_addr #(
      .LOG2N_MAX(LOG2N_MAX)
  ) u_wr_addr (
      .count    (wr_pipe_count_reg[WR_DELAY-1]),
      .span     (span_reg),
      .swap     (span_reg[0]),
      .rotate   (wr_rotate_now),
      .bank_addr(wr_addr_now)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      data_valid_reg <= 1'b0;
      push_reg <= 1'b0;
      wr_bank_reg <= 4'd0;
    end else begin
      data_valid_reg <= wr_stage_now;
      push_reg <= wr_stage_now && last_pass_now;
      wr_bank_reg <= (wr_stage_now && !last_pass_now) ? 4'hf : 4'h0;
    end
  end

  always @(posedge clk) begin
    wr_rotate_reg <= wr_rotate_now;
    wr_swap_reg <= span_reg[0];
    wr_set_reg <= pass_reg[0];
    for (bank = 0; bank < 4; bank = bank + 1) begin
      wr_addr_reg[bank] <= wr_addr_now[ADDR_W*bank+:ADDR_W];
    end
  end

  // Drive the banks
  genvar bank_gen;
  generate
    for (bank_gen = 0; bank_gen < 8; bank_gen = bank_gen + 1) begin : g_bank
      localparam integer BANK_INDEX = (bank_gen >= 4) ? bank_gen - 4 : bank_gen;
      localparam SET_INDEX = (bank_gen >= 4) ? 1'b1 : 1'b0;
      assign bank_rd[bank_gen] = rd_bank_reg[BANK_INDEX] && (rd_set_reg == SET_INDEX);
      assign bank_wr[bank_gen] = wr_bank_reg[BANK_INDEX] && (wr_set_reg == SET_INDEX);
      assign bank_addr[ADDR_W*bank_gen+:ADDR_W] = bank_wr[bank_gen] ? wr_addr_reg[BANK_INDEX] : rd_addr_reg[BANK_INDEX];
    end
  endgenerate

  // Index the output beat
  genvar lane_gen;
  generate
    for (lane_gen = 0; lane_gen < 4; lane_gen = lane_gen + 1) begin : g_index
      localparam [1:0] LANE_INDEX = lane_gen;
      assign out_index[POS_W*lane_gen+:POS_W] = bin_of(
          {out_count_reg[ADDR_W-1:0], LANE_INDEX}, log2n_reg
      );
    end
  endgenerate

  assign idle = (state_reg == ST_IDLE);
  assign out_enable = !aborted_reg;
  assign out_last = (out_count_reg == beats_reg - 1'b1);
  assign done = done_reg;
  assign pass_start = pass_start_reg;
  assign first_pass = first_pass_now;
  assign radix2 = span_reg[0];
  assign twiddle_base = twiddle_base_reg;
  assign rd_rotate = rd_lane_rotate_reg;
  assign rd_set = rd_lane_set_reg;
  assign data_valid = data_valid_reg;
  assign push = push_reg;
  assign wr_rotate = wr_rotate_reg;
  assign wr_swap = wr_swap_reg;

endmodule
