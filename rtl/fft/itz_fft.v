// Shared FFT engine

`include "itz_defs.vh"

module itz_fft (
    input wire clk,
    input wire rst_n,
    input wire a_job_valid,
    output wire a_job_ready,
    input wire [3:0] a_job_log2n,
    input wire [8:0] a_job_batch,
    input wire a_job_inverse,
    input wire a_job_abort,
    input wire a_in_valid,
    output wire a_in_ready,
    input wire [143:0] a_in_data,
    output wire a_out_valid,
    input wire a_out_ready,
    output wire [143:0] a_out_data,
    output wire [55:0] a_out_index,
    output wire a_out_last,
    output wire [4:0] a_out_exp,
    output wire a_done,
    input wire f_job_valid,
    output wire f_job_ready,
    input wire [3:0] f_job_log2n,
    input wire [8:0] f_job_batch,
    input wire f_job_inverse,
    input wire f_job_abort,
    input wire f_in_valid,
    output wire f_in_ready,
    input wire [143:0] f_in_data,
    output wire f_out_valid,
    input wire f_out_ready,
    output wire [143:0] f_out_data,
    output wire [55:0] f_out_index,
    output wire f_out_last,
    output wire [4:0] f_out_exp,
    output wire f_done
);

  localparam integer BEAT_W = `ITZ_FFT_BEAT_W;
  localparam integer LANES = 4;
  localparam integer BANKS = 8;
  localparam integer LOG2N_MAX = `ITZ_FFT_LOG2N_MAX;
  localparam integer ADDR_W = LOG2N_MAX - 2;
  localparam integer BIN_W = LOG2N_MAX;
  localparam integer INDEX_W = `ITZ_FFT_IDX_W;
  localparam integer FIFO_DEPTH_LOG2 = 4;
  localparam [2:0] STREAK_LIMIT = 3'd4;
  localparam CLIENT_A = 1'b0;
  localparam CLIENT_F = 1'b1;

  reg                      client_reg;
  reg                      inverse_reg;
  reg  [              2:0] streak_reg;
  reg  [              2:0] streak_next;

  wire                     idle;
  wire                     grant_f;
  wire                     grant_a;
  wire                     job_start;
  wire [              3:0] job_log2n;
  wire [              8:0] job_batch;
  wire                     job_abort;
  wire                     in_valid;
  wire                     in_ready;
  wire                     in_capture;
  wire [       BEAT_W-1:0] in_data;
  wire                     out_enable;
  wire [  LANES*BIN_W-1:0] out_index;
  wire [LANES*INDEX_W-1:0] out_index_wide;
  wire                     out_last;
  wire                     out_ready;
  wire                     out_pop;
  wire                     done;
  wire                     pass_start;
  wire                     first_pass;
  wire                     radix2;
  wire [       ADDR_W-1:0] twiddle_base;
  wire [              1:0] rd_rotate;
  wire                     rd_set;
  wire                     data_valid;
  wire                     push;
  wire [              1:0] wr_rotate;
  wire                     wr_swap;
  wire [        BANKS-1:0] bank_rd;
  wire [        BANKS-1:0] bank_wr;
  wire [        BANKS-1:0] bank_en;
  wire [        BANKS-1:0] bank_we;
  wire [ BANKS*ADDR_W-1:0] bank_addr;
  wire [       BEAT_W-1:0] rd_lanes;
  wire [       BEAT_W-1:0] result;
  wire [              4:0] job_exp;
  wire [            107:0] twiddle;
  wire                     fifo_valid;
  wire [       BEAT_W-1:0] fifo_data;

  // Only the bound assertions read these, because issue credits keep the buffer from filling
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     fifo_in_ready;
  wire [FIFO_DEPTH_LOG2:0] fifo_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Arbitrate at job boundaries
  assign grant_f = f_job_valid && (!a_job_valid || (streak_reg == STREAK_LIMIT));
  assign grant_a = a_job_valid && !grant_f;
  // Hold every client handshake low while rst_n is low, because the state behind it is in reset
  assign a_job_ready = rst_n && idle && grant_a;
  assign f_job_ready = rst_n && idle && grant_f;
  assign job_start = a_job_ready || f_job_ready;
  assign job_log2n = grant_f ? f_job_log2n : a_job_log2n;
  assign job_batch = grant_f ? f_job_batch : a_job_batch;

  always @(*) begin
    streak_next = streak_reg;
    if (f_job_ready || !f_job_valid) begin
      streak_next = 3'd0;
    end else if (a_job_ready) begin
      streak_next = streak_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      client_reg  <= CLIENT_A;
      inverse_reg <= 1'b0;
      streak_reg  <= 3'd0;
    end else begin
      streak_reg <= streak_next;
      if (job_start) begin
        client_reg  <= grant_f ? CLIENT_F : CLIENT_A;
        inverse_reg <= grant_f ? f_job_inverse : a_job_inverse;
      end
    end
  end

  // Route the active client
  assign job_abort = !idle && ((client_reg == CLIENT_F) ? f_job_abort : a_job_abort);
  assign in_valid = (client_reg == CLIENT_F) ? f_in_valid : a_in_valid;
  assign in_data = (client_reg == CLIENT_F) ? f_in_data : a_in_data;
  assign a_in_ready = rst_n && in_ready && (client_reg == CLIENT_A);
  assign f_in_ready = rst_n && in_ready && (client_reg == CLIENT_F);
  assign out_ready = (client_reg == CLIENT_F) ? f_out_ready : a_out_ready;

  itz_fft_ctrl #(
      .LOG2N_MAX(LOG2N_MAX)
  ) u_ctrl (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_start   (job_start),
      .job_log2n   (job_log2n),
      .job_batch   (job_batch),
      .job_abort   (job_abort),
      .idle        (idle),
      .in_valid    (in_valid),
      .in_ready    (in_ready),
      .in_capture  (in_capture),
      .out_pop     (out_pop),
      .fifo_empty  (!fifo_valid),
      .out_enable  (out_enable),
      .out_index   (out_index),
      .out_last    (out_last),
      .done        (done),
      .pass_start  (pass_start),
      .first_pass  (first_pass),
      .radix2      (radix2),
      .twiddle_base(twiddle_base),
      .rd_rotate   (rd_rotate),
      .rd_set      (rd_set),
      .data_valid  (data_valid),
      .push        (push),
      .wr_rotate   (wr_rotate),
      .wr_swap     (wr_swap),
      .bank_rd     (bank_rd),
      .bank_wr     (bank_wr),
      .bank_addr   (bank_addr)
  );

  assign bank_en = bank_rd | bank_wr;
  assign bank_we = bank_wr;

  itz_fft_mem #(
      .LOG2N_MAX(LOG2N_MAX)
  ) u_mem (
      .clk      (clk),
      .bank_en  (bank_en),
      .bank_we  (bank_we),
      .bank_addr(bank_addr),
      .wr_lanes (result),
      .wr_rotate(wr_rotate),
      .wr_swap  (wr_swap),
      .rd_rotate(rd_rotate),
      .rd_set   (rd_set),
      .rd_lanes (rd_lanes)
  );

  // Generate twiddles
  // The generator sits beside the datapath rather than inside it, so that each of the two
  // stays below the cell count that one layout run can take.
  itz_fft_twiddle #(
      .LOG2N_MAX(LOG2N_MAX)
  ) u_twiddle (
      .clk         (clk),
      .radix2      (radix2),
      .inverse     (inverse_reg),
      .twiddle_base(twiddle_base),
      .twiddle     (twiddle)
  );

  itz_fft_dp u_dp (
      .clk       (clk),
      .rst_n     (rst_n),
      .pass_start(pass_start),
      .first_pass(first_pass),
      .radix2    (radix2),
      .inverse   (inverse_reg),
      .in_capture(in_capture),
      .in_data   (in_data),
      .rd_lanes  (rd_lanes),
      .twiddle   (twiddle),
      .data_valid(data_valid),
      .result    (result),
      .job_exp   (job_exp)
  );

  // Widen the bins to the port
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_index
      /* verilator lint_off UNUSEDSIGNAL */
      wire [INDEX_W+BIN_W-1:0] padded = {{INDEX_W{1'b0}}, out_index[BIN_W*lane+:BIN_W]};
      /* verilator lint_on UNUSEDSIGNAL */
      assign out_index_wide[INDEX_W*lane+:INDEX_W] = padded[INDEX_W-1:0];
    end
  endgenerate

  // Buffer last-pass beats
  itz_fifo #(
      .WIDTH     (BEAT_W),
      .DEPTH_LOG2(FIFO_DEPTH_LOG2)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_in_ready),
      .in_data  (result),
      .out_valid(fifo_valid),
      .out_ready(out_ready || !out_enable),
      .out_data (fifo_data),
      .level    (fifo_level)
  );

  // Aborted jobs drain the buffer without showing it to the client
  assign out_pop = fifo_valid && (out_ready || !out_enable);

  assign a_out_valid = rst_n && fifo_valid && out_enable && (client_reg == CLIENT_A);
  assign f_out_valid = rst_n && fifo_valid && out_enable && (client_reg == CLIENT_F);
  assign a_out_data = fifo_data;
  assign f_out_data = fifo_data;
  assign a_out_index = out_index_wide;
  assign f_out_index = out_index_wide;
  assign a_out_last = out_last;
  assign f_out_last = out_last;
  assign a_out_exp = job_exp;
  assign f_out_exp = job_exp;
  assign a_done = rst_n && done && (client_reg == CLIENT_A);
  assign f_done = rst_n && done && (client_reg == CLIENT_F);

endmodule
