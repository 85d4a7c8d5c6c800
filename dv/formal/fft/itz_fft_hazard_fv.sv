// FFT bank schedule check, 64-point jobs

module itz_fft_hazard_fv (
    input wire        clk,
    input wire        job_request,
    input wire        job_abort,
    input wire        in_valid,
    input wire        pop_request,
    input wire [ 2:0] watch_bank_choice,
    input wire [11:0] watch_addr_choice
);

  localparam integer LEVEL_W = 5;
  localparam integer BEATS = 16;
  localparam [3:0] JOB_LOG2N = 4'd6;
  localparam [8:0] JOB_BATCH = 9'd1;
  localparam [12:0] JOB_BEATS = 13'd16;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RUN = 3'd1;
  localparam [2:0] ST_GAP = 3'd2;
  localparam [2:0] ST_ABORT = 3'd3;

  reg init_reg = 1'b1;
  reg [LEVEL_W-1:0] level_reg;
  reg [2:0] pass_count_reg;
  reg pass_open_reg;
  reg [12:0] write_count_reg[0:1];
  reg [2:0] watch_bank;
  reg [11:0] watch_addr;
  reg watch_valid_reg;
  reg [2:0] watch_pass_reg;

  wire rst_n = !init_reg;
  wire idle;
  wire in_ready;
  wire in_capture;
  wire out_enable;
  wire [55:0] out_index;
  wire out_last;
  wire done;
  wire pass_start;
  wire first_pass;
  wire radix2;
  wire [11:0] twiddle_base;
  wire [1:0] rd_rotate;
  wire rd_set;
  wire data_valid;
  wire push;
  wire [1:0] wr_rotate;
  wire wr_swap;
  wire [7:0] bank_rd;
  wire [7:0] bank_wr;
  wire [95:0] bank_addr;
  wire job_start = job_request && idle;
  wire out_pop = pop_request && (level_reg != {LEVEL_W{1'b0}});
  wire read_set = bank_rd[7:4] != 4'h0;
  wire reading = bank_rd != 8'h00;
  wire writing = bank_wr != 8'h00;
  wire write_set = bank_wr[7:4] != 4'h0;
  wire [2:0] next_pass = pass_open_reg ? pass_count_reg + 3'd1 : 3'd0;
  wire read_ok = pass_open_reg && (pass_count_reg != 3'd0) && (read_set == !pass_count_reg[0]) &&
      (write_count_reg[read_set] == JOB_BEATS);

  itz_fft_ctrl u_ctrl (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_start   (job_start),
      .job_log2n   (JOB_LOG2N),
      .job_batch   (JOB_BATCH),
      .job_abort   (job_abort),
      .idle        (idle),
      .in_valid    (in_valid),
      .in_ready    (in_ready),
      .in_capture  (in_capture),
      .out_pop     (out_pop),
      .fifo_empty  (level_reg == {LEVEL_W{1'b0}}),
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

  // Model the output buffer level
  always @(posedge clk) begin
    init_reg <= 1'b0;
    if (init_reg) begin
      level_reg <= {LEVEL_W{1'b0}};
    end else begin
      level_reg <= level_reg + {{(LEVEL_W - 1) {1'b0}}, push} - {{(LEVEL_W - 1) {1'b0}}, out_pop};
    end
  end

  // Count passes of the current job
  always @(posedge clk) begin
    if (init_reg || job_start) begin
      pass_count_reg <= 3'd0;
      pass_open_reg  <= 1'b0;
    end else if (pass_start) begin
      pass_open_reg <= 1'b1;
      if (pass_open_reg) begin
        pass_count_reg <= pass_count_reg + 3'd1;
      end
    end
  end

  // Count beat writes into each set since the pass that fills it began
  always @(posedge clk) begin
    if (init_reg) begin
      write_count_reg[0] <= 13'd0;
      write_count_reg[1] <= 13'd0;
    end else begin
      if (pass_start && !idle) begin
        write_count_reg[next_pass[0]] <= 13'd0;
      end else if (writing) begin
        write_count_reg[write_set] <= write_count_reg[write_set] + 13'd1;
      end
    end
  end

  // Pick one bank word to watch for the whole trace
  always @(posedge clk) begin
    if (init_reg) begin
      watch_bank <= watch_bank_choice;
      watch_addr <= watch_addr_choice;
    end
  end

  reg [11:0] watch_word;
  reg watch_rd;
  reg watch_wr;
  integer bank;

  // Select the watched bank
  always @(*) begin
    watch_word = 12'd0;
    watch_rd   = 1'b0;
    watch_wr   = 1'b0;
    for (bank = 0; bank < 8; bank = bank + 1) begin
      if (watch_bank == bank[2:0]) begin
        watch_word = bank_addr[12*bank+:12];
        watch_rd   = bank_rd[bank];
        watch_wr   = bank_wr[bank];
      end
    end
  end

  wire watch_read = watch_rd && (watch_word == watch_addr);
  wire watch_write = watch_wr && (watch_word == watch_addr);
  wire watch_read_ok = watch_valid_reg && pass_open_reg && (watch_pass_reg + 3'd1 == pass_count_reg);
  wire watch_write_ok = !(watch_valid_reg && (watch_pass_reg == pass_count_reg));

  // Stamp the watched word with the pass that wrote it
  always @(posedge clk) begin
    if (init_reg || job_start) begin
      watch_valid_reg <= 1'b0;
      watch_pass_reg  <= 3'd0;
    end else if (watch_write) begin
      watch_valid_reg <= 1'b1;
      watch_pass_reg  <= pass_count_reg;
    end
  end

  // Check the schedule
  always @(*) begin
    if (!init_reg) begin
      // A read finds every beat of the previous pass written into its set
      assert (!reading || read_ok);

      // The watched word is read only in the pass after the one that wrote it
      assert (!watch_read || watch_read_ok);

      // The watched word is written at most once per pass
      assert (!watch_write || watch_write_ok);

      // The output buffer never overflows
      assert (level_reg <= 5'd16);
    end
  end

  // Sequencer state seen through the hierarchy
  wire [2:0] state = u_ctrl.state_reg;
  wire [2:0] pass = u_ctrl.pass_reg;
  wire [3:0] span = u_ctrl.span_reg;
  wire [12:0] count = u_ctrl.count_reg;
  wire [4:0] timer = u_ctrl.timer_reg;
  wire [4:0] reserved = u_ctrl.reserved_reg;
  wire [12:0] out_count = u_ctrl.out_count_reg;
  wire pass_first = u_ctrl.pass_start_reg;
  wire issue = u_ctrl.issue_reg;
  wire [5:0] pipe = u_ctrl.wr_pipe_valid_reg;
  wire [3:0] rd_bank = u_ctrl.rd_bank_reg;
  wire [3:0] wr_bank = u_ctrl.wr_bank_reg;
  wire push_now = u_ctrl.push_reg;
  wire active = state != ST_IDLE;
  wire last = span == 4'd0;
  wire [12:0] landed = write_count_reg[pass[0]];

  // Beats in flight from issue to the bank write or the push
  wire [3:0] inflight = {3'd0, issue} + {3'd0, pipe[0]} + {3'd0, pipe[1]} + {3'd0, pipe[2]} +
      {3'd0, pipe[3]} + {3'd0, pipe[4]} + {3'd0, pipe[5]} + {3'd0, wr_bank != 4'h0} +
      {3'd0, push_now};

  // Younger beats ahead of each write stage
  wire [3:0] younger[0:5];
  assign younger[0] = {3'd0, issue};
  genvar stage_gen;
  generate
    for (stage_gen = 1; stage_gen < 6; stage_gen = stage_gen + 1) begin : g_younger
      assign younger[stage_gen] = younger[stage_gen-1] + {3'd0, pipe[stage_gen-1]};
    end
  endgenerate

  // Bank words of the beat being read and of the beat being written
  wire [47:0] rd_map;
  wire [47:0] wr_map;
  wire [ 1:0] rd_map_rotate;
  wire [ 1:0] wr_map_rotate;
  wire [12:0] rd_beat = count - 13'd1;

  itz_fft_addr u_rd_map (
      .count    (rd_beat[11:0]),
      .span     (span),
      .swap     (1'b0),
      .rotate   (rd_map_rotate),
      .bank_addr(rd_map)
  );

  itz_fft_addr u_wr_map (
      .count    (landed[11:0]),
      .span     (span),
      .swap     (span[0]),
      .rotate   (wr_map_rotate),
      .bank_addr(wr_map)
  );

  // Beats of this pass and of the previous one that hit the watched word
  wire [3:0] prev_span = (pass == 3'd1) ? 4'd4 : 4'd2;
  wire [BEATS-1:0] hit_now;
  wire [BEATS-1:0] hit_prev;
  genvar beat_gen;
  generate
    for (beat_gen = 0; beat_gen < BEATS; beat_gen = beat_gen + 1) begin : g_hit
      localparam [11:0] BEAT = beat_gen;
      wire [47:0] now_map;
      wire [47:0] prev_map;
      wire [ 1:0] now_rotate;
      wire [ 1:0] prev_rotate;
      itz_fft_addr u_now (
          .count    (BEAT),
          .span     (span),
          .swap     (span[0]),
          .rotate   (now_rotate),
          .bank_addr(now_map)
      );
      itz_fft_addr u_prev (
          .count    (BEAT),
          .span     (prev_span),
          .swap     (prev_span[0]),
          .rotate   (prev_rotate),
          .bank_addr(prev_map)
      );
      assign hit_now[beat_gen] = (now_map[12*watch_bank[1:0]+:12] == watch_addr) &&
          (landed > {1'b0, BEAT});
      assign hit_prev[beat_gen] = (prev_map[12*watch_bank[1:0]+:12] == watch_addr);
    end
  endgenerate

  wire watch_in_write_set = (watch_bank[2] == pass[0]);
  wire stamped_now = watch_valid_reg && (watch_pass_reg == pass);
  wire stamped_prev = watch_valid_reg && (watch_pass_reg + 3'd1 == pass);

  // Strengthen the induction. Each invariant is proved along with the properties.
`ifdef INVARIANTS
  integer check_stage;
  always @(*) begin
    if (!init_reg) begin
      // Job shape
      assert (state <= ST_ABORT);
      assert (!active || (u_ctrl.beats_reg == JOB_BEATS && u_ctrl.log2n_reg == JOB_LOG2N));
      assert (!active || (pass == 3'd0 && span == 4'd4) || (pass == 3'd1 && span == 4'd2) ||
              (pass == 3'd2 && span == 4'd0));
      assert (!active || count <= JOB_BEATS);
      assert (state != ST_GAP || (count == JOB_BEATS && timer <= 5'd8 && !last));
      assert (state != ST_ABORT || timer <= 5'd12);

      // Pass numbering of the harness
      assert (!pass_first || (state == ST_RUN && count == 13'd0 && inflight == 4'd0));
      assert (!(active && pass_first) ||
              (pass_open_reg ? pass_count_reg + 3'd1 == pass : pass == 3'd0));
      assert (!(active && !pass_first) || (pass_open_reg && pass_count_reg == pass));

      // Idle leaves nothing in flight
      assert (active || (inflight == 4'd0 && rd_bank == 4'h0 && level_reg == 5'd0 &&
                         reserved == 5'd0 && !pass_first));

      // Drain of the pipeline in the gap and in the abort wait
      assert (state != ST_GAP || !issue);
      assert (state != ST_ABORT || timer == 5'd12 || !issue);
      for (check_stage = 0; check_stage < 6; check_stage = check_stage + 1) begin
        assert (!(state == ST_GAP && check_stage + timer < 8) || !pipe[check_stage]);
        assert (!(state == ST_ABORT && check_stage + timer < 11) || !pipe[check_stage]);
        assert (!pipe[check_stage] ||
                u_ctrl.wr_pipe_count_reg[check_stage] == count[11:0] - 12'd1 - {8'd0, younger[check_stage]});
      end
      assert (!(state == ST_GAP && timer < 5'd2) || (wr_bank == 4'h0 && !push_now));
      assert (!(state == ST_ABORT && timer < 5'd5) || (wr_bank == 4'h0 && !push_now));

      // Bank strobes and sets
      assert (wr_bank == 4'h0 || (wr_bank == 4'hf && active && !last && u_ctrl.wr_set_reg == pass[0]));
      assert (!push_now || (active && last));
      assert (rd_bank == ((issue && pass != 3'd0) ? 4'hf : 4'h0));
      assert (!issue || (active && u_ctrl.rd_set_reg == !pass[0] &&
                         u_ctrl.issue_count_reg == rd_beat[11:0]));
      for (check_stage = 0; check_stage < 4; check_stage = check_stage + 1) begin
        assert (!issue || u_ctrl.rd_addr_reg[check_stage] == rd_map[12*check_stage+:12]);
        assert (wr_bank == 4'h0 || u_ctrl.wr_addr_reg[check_stage] == wr_map[12*check_stage+:12]);
      end

      // Beat accounting
      assert (!(active && !last) || (level_reg == 5'd0 && reserved == 5'd0 && out_count == 13'd0));
      assert (write_count_reg[0] <= JOB_BEATS && write_count_reg[1] <= JOB_BEATS);
      assert (!(active && !last && !pass_first) ||
              (landed <= count && landed + {9'd0, inflight} == count));
      assert (!(active && pass != 3'd0) || write_count_reg[!pass[0]] == JOB_BEATS);
      assert (!(active && last) || (out_count + {8'd0, reserved} == count &&
                                    {1'b0, level_reg} + {2'd0, inflight} == {1'b0, reserved} &&
                                    reserved <= 5'd16));

      // Stamp of the watched word
      assert (!watch_valid_reg || !active || watch_pass_reg <= pass);
      assert (!(active && !pass_first && stamped_now) || (!last && watch_in_write_set));
      assert (!(active && !last && !pass_first && watch_in_write_set) ||
              (stamped_now == (hit_now != {BEATS{1'b0}})));
      assert (!(active && pass != 3'd0 && !watch_in_write_set) ||
              (stamped_prev == (hit_prev != {BEATS{1'b0}})));
    end
  end
`endif

  // Follow whole jobs, completed and aborted
  reg job_aborted_reg;
  reg [1:0] jobs_done_reg;
  reg after_abort_reg;

  always @(posedge clk) begin
    if (init_reg) begin
      job_aborted_reg <= 1'b0;
      jobs_done_reg   <= 2'd0;
      after_abort_reg <= 1'b0;
    end else begin
      if (active && job_abort) begin
        job_aborted_reg <= 1'b1;
      end
      if (done) begin
        job_aborted_reg <= 1'b0;
        after_abort_reg <= job_aborted_reg;
        if (!job_aborted_reg && jobs_done_reg != 2'd3) begin
          jobs_done_reg <= jobs_done_reg + 2'd1;
        end
      end
    end
  end

  // Reach the last pass, and a read in a job that follows an aborted one
  always @(*) begin
    if (!init_reg) begin
      cover (watch_read && pass == 3'd2);
      cover (after_abort_reg && watch_read && pass == 3'd1);
    end
  end

`ifdef JOB_COVERS
  // Reach a whole job, an abort in the last pass of the next one, and two whole jobs
  always @(*) begin
    if (!init_reg) begin
      cover (done && !job_aborted_reg);
      cover (jobs_done_reg == 2'd1 && job_aborted_reg && state == ST_ABORT && pass == 3'd2);
      cover (jobs_done_reg == 2'd2);
    end
  end
`endif

endmodule
