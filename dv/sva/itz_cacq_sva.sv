// Coarse search assertions

// Ports, handshakes and status of the unit
module itz_cacq_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         cmd_valid,
    input logic         cmd_abort,
    input logic         busy,
    input logic         done,
    input logic         refused,
    input logic [  3:0] cmd_log2n,
    input logic [  5:0] cmd_blocks,
    input logic         snap_valid,
    input logic [ 13:0] snap_words,
    input logic         aborting,
    input logic         fft_job_valid,
    input logic         fft_job_ready,
    input logic [  3:0] fft_job_log2n,
    input logic         fft_job_inverse,
    input logic         fft_job_abort,
    input logic [  2:0] jobs_open,
    input logic         fft_in_valid,
    input logic         fft_in_ready,
    input logic [143:0] fft_in_data,
    input logic         code_rd_req,
    input logic         code_rd_ack,
    input logic [  5:0] code_rd_slot,
    input logic [ 11:0] code_rd_chip,
    input logic         cand_valid,
    input logic         cand_ready,
    input logic [383:0] cand_data,
    input logic         in_push,
    input logic         in_fifo_space,
    input logic         job_take,
    input logic         desc_space,
    input logic         signal_collision,
    input logic         code_collision,
    input logic         bank_conflict
);

  // Handshakes hold until taken
  a_cand_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_valid && !cand_ready |=> cand_valid && $stable(
      cand_data
  ));
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_job_valid && !fft_job_ready |=> fft_job_valid && $stable(
      fft_job_log2n
  ) && $stable(
      fft_job_inverse
  ));
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_in_valid && !fft_in_ready |=> fft_in_valid && $stable(
      fft_in_data
  ));
  a_code_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_rd_req && !code_rd_ack |=> code_rd_req && $stable(
      code_rd_chip
  ) && $stable(
      code_rd_slot
  ));

  // No input after an abort, one abort per job
  // Only the beat offered with a held job stays, up to the abort that answers its grant
  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) aborting && !fft_job_valid && !$past(
      fft_job_valid && fft_job_ready
  ) |-> !fft_in_valid);
  a_abort_open :
  assert property (@(posedge clk) disable iff (!rst_n) fft_job_abort |-> jobs_open != 3'd0);
  // A pulse in the grant cycle of a held job meets the idle engine, so a second one follows it
  a_abort_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_job_abort && !(fft_job_valid && fft_job_ready) |=> !fft_job_abort);
  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) jobs_open <= 3'd1);

  // Input bound of the FFT
  for (genvar lane = 0; lane < 4; lane++) begin : g_bound
    wire signed [17:0] value_i = fft_in_data[lane*36+18+:18];
    wire signed [17:0] value_q = fft_in_data[lane*36+:18];
    a_in_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        fft_in_valid |-> value_i < 18'sd16384 && value_i > -18'sd16384 &&
        value_q < 18'sd16384 && value_q > -18'sd16384);
  end

  // Status
  a_refuse_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && busy |=> refused);
  wire [21:0] span_samples = 22'(cmd_blocks) << cmd_log2n;
  a_refuse_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && (!snap_valid || span_samples > 22'({snap_words, 3'b000})) |=> refused);
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);
  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy);

  // Credit keeps the input FIFO from overflowing
  a_in_space :
  assert property (@(posedge clk) disable iff (!rst_n) in_push |-> in_fifo_space);
  a_desc_space :
  assert property (@(posedge clk) disable iff (!rst_n) job_take |-> desc_space);

  // Memories see one access per bank and cycle
  a_signal_port :
  assert property (@(posedge clk) disable iff (!rst_n) !signal_collision);
  a_code_port :
  assert property (@(posedge clk) disable iff (!rst_n) !code_collision);
  a_accum_banks :
  assert property (@(posedge clk) disable iff (!rst_n) !bank_conflict);

endmodule

// Candidate queue order, the simulation form of the queue proof
module itz_cacq_queue_sva #(
    parameter int WIDTH = 384,
    parameter int DEPTH_LOG2 = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                in_valid,
    input logic                in_ready,
    input logic [   WIDTH-1:0] in_data,
    input logic                out_valid,
    input logic                out_ready,
    input logic [   WIDTH-1:0] out_data,
    input logic [DEPTH_LOG2:0] level
);

  localparam int DEPTH = 1 << DEPTH_LOG2;

  // Shadow queue of pushed entries
  logic [WIDTH-1:0] shadow[0:DEPTH-1];
  logic [DEPTH_LOG2:0] pushed;
  logic [DEPTH_LOG2:0] popped;
  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed <= '0;
      popped <= '0;
    end else begin
      if (push) begin
        shadow[pushed[DEPTH_LOG2-1:0]] <= in_data;
        pushed <= pushed + 1'b1;
      end
      if (pop) popped <= popped + 1'b1;
    end
  end

  wire [DEPTH_LOG2:0] held = pushed - popped;

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> held != '0 && out_data == shadow[popped[DEPTH_LOG2-1:0]]);
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) level == held);
  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level <= DEPTH);
  a_full :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (level != DEPTH));
  a_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      held != '0 && !out_valid |=> ##[0:2] out_valid);

endmodule

// Staging table reads
module itz_cacq_stage_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       table_read,
    input logic [7:0] read_index,
    input logic [7:0] count
);

  // Read only hypotheses that the search wrote
  a_table_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) table_read |-> read_index < count);

endmodule

bind itz_cacq itz_cacq_sva u_itz_cacq_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .cmd_valid       (cmd_valid),
    .cmd_abort       (cmd_abort),
    .busy            (busy),
    .done            (done),
    .refused         (refused),
    .cmd_log2n       (cmd_log2n),
    .cmd_blocks      (cmd_blocks),
    .snap_valid      (snap_valid),
    .snap_words      (snap_words),
    .aborting        (aborting),
    .fft_job_valid   (fft_job_valid),
    .fft_job_ready   (fft_job_ready),
    .fft_job_log2n   (fft_job_log2n),
    .fft_job_inverse (fft_job_inverse),
    .fft_job_abort   (fft_job_abort),
    .jobs_open       (jobs_open),
    .fft_in_valid    (fft_in_valid),
    .fft_in_ready    (fft_in_ready),
    .fft_in_data     (fft_in_data),
    .code_rd_req     (code_rd_req),
    .code_rd_ack     (code_rd_ack),
    .code_rd_slot    (code_rd_slot),
    .code_rd_chip    (code_rd_chip),
    .cand_valid      (cand_valid),
    .cand_ready      (cand_ready),
    .cand_data       (cand_data),
    .in_push         (in_push),
    .in_fifo_space   (in_fifo_space),
    .job_take        (job_take),
    .desc_space      (desc_space),
    .signal_collision(signal_collision),
    .code_collision  (code_collision),
    .bank_conflict   (bank_conflict)
);

bind itz_cacq_queue itz_cacq_queue_sva #(
    .WIDTH     (WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_itz_cacq_queue_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .level    (level)
);

bind itz_cacq_stage itz_cacq_stage_sva u_itz_cacq_stage_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .table_read(u_table.rd_en),
    .read_index(read_index),
    .count     (count)
);
