// Coarse search unit testbench

module tb_itz_cacq;

  localparam int CFG_WORDS = 40;
  localparam int MAX_CASES = 16;
  localparam int MAX_CAND = 128;
  localparam int CASE_CYCLES = 4_000_000;
  localparam int MODE_NORMAL = 0;
  localparam int MODE_FULL_QUEUE = 1;
  localparam int MODE_ABORT = 2;
  localparam int MODE_REFUSE = 3;
  localparam int MODE_RESET = 4;
  localparam int MODE_ABORT_DEDUP = 5;
  localparam int MODE_GO_ABORT = 6;
  localparam int MODE_GO_ABORT_BUSY = 7;
  localparam int MODE_ABORT_LAST = 8;
  localparam int MODE_ABORT_OFFER = 9;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Unit under test and its stimulus
  logic cmd_valid = 1'b0;
  logic cmd_abort = 1'b0;
  logic [5:0] cmd_slot;
  logic [3:0] cmd_log2n;
  logic [5:0] cmd_blocks;
  logic [1:0] cmd_sideband;
  logic [13:0] cmd_sb_rot;
  logic [2:0] cmd_mask_count;
  logic [4*14-1:0] cmd_mask_lo;
  logic [4*14-1:0] cmd_mask_hi;
  logic [31:0] cmd_dop_start;
  logic [31:0] cmd_dop_step;
  logic [31:0] cmd_dop_start_hz;
  logic [31:0] cmd_dop_step_hz;
  logic [7:0] cmd_dop_count;
  logic [15:0] cmd_threshold;
  logic [31:0] cmd_code_inc;
  logic [3:0] cmd_dedup;
  logic [47:0] cmd_fine_start;
  logic snap_busy = 1'b0;
  logic snap_valid = 1'b1;
  logic [13:0] snap_words = 14'd8192;
  logic [31:0] snap_tag_epoch = 32'd7;
  logic [47:0] snap_tag_sample;
  logic [31:0] snap_tag_phase;
  wire busy, done, aborted, refused;
  wire [15:0] search_id;
  wire [7:0] cand_count;
  wire [31:0] cycles;
  wire snap_rd_en;
  wire [12:0] snap_rd_addr;
  logic [63:0] snap_rd_data;
  wire code_rd_req;
  wire [5:0] code_rd_slot;
  wire [11:0] code_rd_chip;
  logic code_rd_ack = 1'b0;
  logic [127:0] code_rd_window;
  logic [12:0] code_rd_len;
  logic code_rd_boc;
  wire fa_job_valid, fa_job_ready, fa_job_inverse, fa_job_abort;
  wire [3:0] fa_job_log2n;
  wire [8:0] fa_job_batch;
  wire fa_in_valid, fa_in_ready, fa_out_valid, fa_out_last, fa_done;
  wire  dut_out_ready;

  // Gaps in the FFT output stream, so the accumulator meets its bank guard
  logic out_open = 1'b1;
  bit   bubbles = 1'b0;
  always @(posedge clk) out_open <= !bubbles || ($urandom % 8 != 0);
  wire [143:0] fa_in_data, fa_out_data;
  wire [55:0] fa_out_index;
  wire [4:0] fa_out_exp;
  wire cand_valid;
  logic cand_ready = 1'b0;
  wire [383:0] cand_data;

  // Fine acquisition client of the engine, one forward transform per request
  localparam int FINE_LOG2N = 11;
  logic fine_request = 1'b0;
  logic fine_job_valid;
  wire fine_job_ready;
  int fine_in_left;
  wire fine_in_valid = fine_in_left != 0;
  wire fine_in_ready;
  wire fine_out_valid;
  wire fine_done;
  bit fine_owns;
  int fine_out_beats;
  int fine_dones;
  always @(posedge clk) begin
    if (!rst_n) begin
      fine_job_valid <= 1'b0;
      fine_in_left <= 0;
      fine_owns <= 1'b0;
    end else begin
      if (fine_request) fine_job_valid <= 1'b1;
      if (fine_job_valid && fine_job_ready) begin
        fine_job_valid <= 1'b0;
        fine_in_left <= 1 << (FINE_LOG2N - 2);
        fine_owns <= 1'b1;
      end else if (fine_in_valid && fine_in_ready) begin
        fine_in_left <= fine_in_left - 1;
      end
      if (fine_out_valid) fine_out_beats <= fine_out_beats + 1;
      if (fine_done) begin
        fine_owns <= 1'b0;
        fine_dones <= fine_dones + 1;
      end
    end
  end

  itz_cacq u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cmd_valid       (cmd_valid),
      .cmd_abort       (cmd_abort),
      .cmd_slot        (cmd_slot),
      .cmd_log2n       (cmd_log2n),
      .cmd_blocks      (cmd_blocks),
      .cmd_sideband    (cmd_sideband),
      .cmd_sb_rot      (cmd_sb_rot),
      .cmd_mask_count  (cmd_mask_count),
      .cmd_mask_lo     (cmd_mask_lo),
      .cmd_mask_hi     (cmd_mask_hi),
      .cmd_dop_start   (cmd_dop_start),
      .cmd_dop_step    (cmd_dop_step),
      .cmd_dop_start_hz(cmd_dop_start_hz),
      .cmd_dop_step_hz (cmd_dop_step_hz),
      .cmd_dop_count   (cmd_dop_count),
      .cmd_threshold   (cmd_threshold),
      .cmd_code_inc    (cmd_code_inc),
      .cmd_dedup       (cmd_dedup),
      .cmd_fine_start  (cmd_fine_start),
      .snap_busy       (snap_busy),
      .snap_valid      (snap_valid),
      .snap_words      (snap_words),
      .snap_tag_epoch  (snap_tag_epoch),
      .snap_tag_sample (snap_tag_sample),
      .snap_tag_phase  (snap_tag_phase),
      .busy            (busy),
      .done            (done),
      .aborted         (aborted),
      .refused         (refused),
      .search_id       (search_id),
      .cand_count      (cand_count),
      .cycles          (cycles),
      .snap_rd_en      (snap_rd_en),
      .snap_rd_addr    (snap_rd_addr),
      .snap_rd_data    (snap_rd_data),
      .code_rd_req     (code_rd_req),
      .code_rd_slot    (code_rd_slot),
      .code_rd_chip    (code_rd_chip),
      .code_rd_ack     (code_rd_ack),
      .code_rd_window  (code_rd_window),
      .code_rd_len     (code_rd_len),
      .code_rd_boc     (code_rd_boc),
      .fft_job_valid   (fa_job_valid),
      .fft_job_ready   (fa_job_ready),
      .fft_job_log2n   (fa_job_log2n),
      .fft_job_batch   (fa_job_batch),
      .fft_job_inverse (fa_job_inverse),
      .fft_job_abort   (fa_job_abort),
      .fft_in_valid    (fa_in_valid),
      .fft_in_ready    (fa_in_ready),
      .fft_in_data     (fa_in_data),
      .fft_out_valid   (fa_out_valid && out_open),
      .fft_out_ready   (dut_out_ready),
      .fft_out_data    (fa_out_data),
      .fft_out_index   (fa_out_index),
      .fft_out_last    (fa_out_last),
      .fft_out_exp     (fa_out_exp),
      .fft_done        (fa_done),
      .cand_valid      (cand_valid),
      .cand_ready      (cand_ready),
      .cand_data       (cand_data)
  );

  itz_fft u_fft (
      .clk          (clk),
      .rst_n        (rst_n),
      .a_job_valid  (fa_job_valid),
      .a_job_ready  (fa_job_ready),
      .a_job_log2n  (fa_job_log2n),
      .a_job_batch  (fa_job_batch),
      .a_job_inverse(fa_job_inverse),
      .a_job_abort  (fa_job_abort),
      .a_in_valid   (fa_in_valid),
      .a_in_ready   (fa_in_ready),
      .a_in_data    (fa_in_data),
      .a_out_valid  (fa_out_valid),
      .a_out_ready  (dut_out_ready && out_open),
      .a_out_data   (fa_out_data),
      .a_out_index  (fa_out_index),
      .a_out_last   (fa_out_last),
      .a_out_exp    (fa_out_exp),
      .a_done       (fa_done),
      .f_job_valid  (fine_job_valid),
      .f_job_ready  (fine_job_ready),
      .f_job_log2n  (4'(FINE_LOG2N)),
      .f_job_batch  (9'd1),
      .f_job_inverse(1'b0),
      .f_job_abort  (1'b0),
      .f_in_valid   (fine_in_valid),
      .f_in_ready   (fine_in_ready),
      .f_in_data    ({8{18'd100}}),
      .f_out_valid  (fine_out_valid),
      .f_out_ready  (1'b1),
      .f_out_data   (),
      .f_out_index  (),
      .f_out_last   (),
      .f_out_exp    (),
      .f_done       (fine_done)
  );

  // Behavioral snapshot memory
  logic [63:0] snap_mem[0:8191];
  always @(posedge clk) begin
    if (snap_rd_en) snap_rd_data <= snap_mem[snap_rd_addr];
  end

  // Behavioral code read service
  logic code_chips[0:4095];
  int code_len;
  logic code_boc;
  int code_wait = 0;
  always @(posedge clk) begin
    code_rd_ack <= 1'b0;
    code_rd_window <= {$urandom, $urandom, $urandom, $urandom};
    code_rd_len <= 13'($urandom);
    code_rd_boc <= 1'($urandom);
    if (code_rd_req && !code_rd_ack) begin
      if (code_wait == 0) begin
        code_wait <= 1 + ($urandom % 6);
      end else if (code_wait == 1) begin
        code_wait   <= 0;
        code_rd_ack <= 1'b1;
        code_rd_len <= 13'(code_len);
        code_rd_boc <= code_boc;
        for (int k = 0; k < 128; k++) begin
          code_rd_window[k] <= code_chips[(int'(code_rd_chip)+k)%code_len];
        end
      end else begin
        code_wait <= code_wait - 1;
      end
    end
  end

  // Vectors of the current case
  string vec_dir;
  logic [31:0] cfg_words[0:CFG_WORDS-1];
  logic [383:0] expected[0:MAX_CAND-1];
  logic [47:0] plane_words[0:6*MAX_CAND-1];
  int expected_count;
  int received;
  int mode;
  int case_index;
  int case_count;
  logic [31:0] case_words[0:0];
  bit sink_hold;
  int cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // Count beats held back by the accumulator bank guard
  int guard_holds;
  always @(posedge clk) begin
    if (u_dut.u_accum.beat_valid && u_dut.u_accum.write_next_conflict)
      guard_holds <= guard_holds + 1;
  end

  // Count FFT aborts and jobs started after one
  int abort_pulses;
  int jobs_after_abort;
  always @(posedge clk) begin
    if (fa_job_abort) abort_pulses <= abort_pulses + 1;
    if (fa_job_valid && fa_job_ready && abort_pulses != 0) jobs_after_abort <= jobs_after_abort + 1;
  end

  // Candidate sink
  always @(posedge clk) begin
    if (rst_n) begin
      cand_ready <= !sink_hold && ($urandom % 4 != 0);
      if (cand_valid && cand_ready) begin
        if (received >= expected_count) begin
          $display("[cacq] case %0d: unexpected candidate %h", case_index, cand_data);
          $fatal(1, "extra candidate");
        end
        if (cand_data !== expected[received]) begin
          $display("[cacq] case %0d: candidate %0d mismatch", case_index, received);
          $display("  got      %h", cand_data);
          $display("  expected %h", expected[received]);
          $fatal(1, "candidate mismatch");
        end
        $display("[cacq] case %0d: candidate %0d hyp %0d offset %0d v1 %0d ok", case_index,
                 received, cand_data[22:16], cand_data[47:32], cand_data[143:112]);
        received <= received + 1;
      end
    end
  end

  // Staging values against the model, per hypothesis
  always @(posedge clk) begin
    if (rst_n && u_dut.u_peak.stage_wr_en && mode != MODE_ABORT &&
        mode != MODE_GO_ABORT_BUSY) begin
      automatic int h = int'(u_dut.u_peak.stage_wr_hyp);
      automatic logic [86:0] got = u_dut.u_peak.stage_wr_data;
      if (got[0] !== plane_words[6*h][0] || got[32:1] !== plane_words[6*h+1][31:0] ||
          got[46:33] !== plane_words[6*h+2][13:0] || got[78:47] !== plane_words[6*h+3][31:0] ||
          got[86:79] !== plane_words[6*h+4][7:0]) begin
        $display("[cacq] case %0d hyp %0d staging mismatch", case_index, h);
        $display("  got      det %0d v1 %0d n1 %0d v2 %0d e_a %0d sum %0d", got[0], got[32:1],
                 got[46:33], got[78:47], got[86:79], u_dut.u_peak.plane_sum_reg);
        $display("  expected det %0d v1 %0d n1 %0d v2 %0d e_a %0d sum %0d", plane_words[6*h][0],
                 plane_words[6*h+1], plane_words[6*h+2], plane_words[6*h+3], plane_words[6*h+4],
                 plane_words[6*h+5]);
        $fatal(1, "staging mismatch");
      end
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic load_case(int index);
    string name;
    name = $sformatf("%s/cfg_%0d.hex", vec_dir, index);
    $readmemh(name, cfg_words);
    for (int w = 0; w < 8192; w++) snap_mem[w] = 64'd0;
    $readmemh($sformatf("%s/snap_%0d.hex", vec_dir, index), snap_mem, 0, int'(cfg_words[32]) - 1);
    code_len = int'(cfg_words[27]);
    code_boc = cfg_words[28][0];
    $readmemh($sformatf("%s/code_%0d.hex", vec_dir, index), code_chips, 0, code_len - 1);
    expected_count = int'(cfg_words[29]);
    $readmemh($sformatf("%s/cand_%0d.hex", vec_dir, index), expected, 0,
              (expected_count > 0 ? expected_count : 1) - 1);
    $readmemh($sformatf("%s/plane_%0d.hex", vec_dir, index), plane_words, 0,
              6 * int'(cfg_words[18]) - 1);
    mode = int'(cfg_words[30]);
    cmd_slot = cfg_words[0][5:0];
    cmd_log2n = cfg_words[1][3:0];
    cmd_blocks = cfg_words[2][5:0];
    cmd_sideband = cfg_words[3][1:0];
    cmd_sb_rot = cfg_words[4][13:0];
    cmd_mask_count = cfg_words[5][2:0];
    for (int m = 0; m < 4; m++) begin
      cmd_mask_lo[m*14+:14] = cfg_words[6+m][13:0];
      cmd_mask_hi[m*14+:14] = cfg_words[10+m][13:0];
    end
    cmd_dop_start = cfg_words[14];
    cmd_dop_step = cfg_words[15];
    cmd_dop_start_hz = cfg_words[16];
    cmd_dop_step_hz = cfg_words[17];
    cmd_dop_count = cfg_words[18][7:0];
    cmd_threshold = cfg_words[19][15:0];
    cmd_code_inc = cfg_words[20];
    cmd_dedup = cfg_words[21][3:0];
    cmd_fine_start = {cfg_words[23][15:0], cfg_words[22]};
    snap_tag_sample = {cfg_words[25][15:0], cfg_words[24]};
    snap_tag_phase = cfg_words[26];
    snap_valid = 1'b1;
    snap_words = cfg_words[32][13:0];
    wait_cycles(2);
  endtask

  task automatic pulse_command();
    @(negedge clk);
    cmd_valid = 1'b1;
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  // Check that a command is refused and leaves the search alone
  task automatic expect_refused(string why);
    bit seen = 1'b0;
    logic [15:0] id_before = search_id;
    @(negedge clk);
    cmd_valid = 1'b1;
    @(negedge clk);
    cmd_valid = 1'b0;
    for (int c = 0; c < 4; c++) begin
      @(posedge clk);
      if (refused) seen = 1'b1;
    end
    if (!seen) $fatal(1, "command %s was not refused", why);
    if (search_id !== id_before) $fatal(1, "refused command %s changed the search id", why);
    $display("[cacq] case %0d: command %s refused", case_index, why);
  endtask

  // Refuse a go without a snapshot, on a snapshot shorter than K times N, and above 65,536 samples
  task automatic snap_refusals();
    logic [13:0] words = cfg_words[32][13:0];
    logic [3:0] log2n = cmd_log2n;
    logic [5:0] blocks = cmd_blocks;
    if (32'(blocks) << log2n != 32'(words) * 8) $fatal(1, "case %0d: snapshot is not K times N", case_index);
    snap_valid = 1'b0;
    wait_cycles(2);
    expect_refused("without a valid snapshot");
    snap_valid = 1'b1;
    snap_words = words - 14'd1;
    wait_cycles(2);
    expect_refused("on a snapshot one word short of K times N");
    snap_words = 14'd8192;
    cmd_log2n = 4'd14;
    cmd_blocks = 6'd5;
    wait_cycles(2);
    expect_refused("with K times N of 81,920 samples");
    cmd_log2n = log2n;
    cmd_blocks = blocks;
    snap_words = words;
    wait_cycles(2);
    if (busy) $fatal(1, "refused command started a search");
  endtask

  // ---------------------------------------------------------------- requests that meet
  int rule_errors = 0;

  // Report a broken rule and go on, the test fails at its end
  function automatic void check_rule(bit ok, string name, string what);
    if (!ok) begin
      $display("ERROR %s: %s (cycle %0d)", name, what, cycle);
      rule_errors++;
    end
  endfunction

  task automatic wait_done(int start_cycle, output int done_at);
    do begin
      @(posedge clk);
      if (cycle - start_cycle > CASE_CYCLES) $fatal(1, "case %0d timed out", case_index);
    end while (!done);
    done_at = cycle;
  endtask

  // Go and abort in one SRCH_CTRL write, with no search running or with one running
  task automatic go_abort_case();
    int start_cycle = cycle;
    int done_at;
    bit idle_at_command, met, refused_seen, held_at_abort;
    bit [15:0] id_before;
    string name = mode == MODE_GO_ABORT ? "cacq_go_abort" : "cacq_go_abort_busy";
    if (mode == MODE_GO_ABORT_BUSY) begin
      int jobs_seen = 0;
      pulse_command();
      if (!busy) $fatal(1, "search did not start");
      while (jobs_seen < 3) begin
        @(posedge clk);
        if (fa_job_valid && fa_job_ready) jobs_seen++;
      end
      wait_cycles(150);
    end
    id_before = search_id;

    // Drive both pulses and sample them on the ports
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd_abort = 1'b1;
    held_at_abort = fa_job_valid && !fa_job_ready;
    @(posedge clk);
    met = cmd_valid && cmd_abort;
    idle_at_command = !busy;
    @(negedge clk);
    cmd_valid = 1'b0;
    cmd_abort = 1'b0;
    if (!met) $fatal(1, "go and abort not in one cycle");
    if (idle_at_command != (mode == MODE_GO_ABORT))
      $fatal(1, "busy %0d at the go and abort", !idle_at_command);
    refused_seen = 1'b0;
    for (int c = 0; c < 3; c++) begin
      @(posedge clk);
      if (refused) refused_seen = 1'b1;
    end
    if (idle_at_command) $display("[cacq] case %0d: go and abort in one cycle, no search running", case_index);
    else $display("[cacq] case %0d: go and abort in one cycle while a search runs", case_index);
    wait_done(start_cycle, done_at);
    wait_cycles(300);

    if (mode == MODE_GO_ABORT) begin
      // The abort is ignored and the search runs to its end
      check_rule(!refused_seen, name, "go refused");
      check_rule(!aborted, name, "search aborted by the abort written with its go");
      check_rule(search_id === cfg_words[31][15:0], name, $sformatf("search id %0d, expected %0d",
                 search_id, cfg_words[31]));
      check_rule(received == expected_count && cand_count === 8'(expected_count), name, $sformatf(
                 "%0d candidates received and %0d counted, %0d expected", received, cand_count,
                 expected_count));
    end else begin
      // The go is refused and the running search is aborted
      check_rule(refused_seen, name, "go not refused while a search runs");
      check_rule(aborted, name, "running search not aborted");
      check_rule(search_id === id_before, name, $sformatf("search id %0d, expected %0d", search_id,
                 id_before));
      // A job that waits at the abort is granted after it and ends with an abort of its own
      check_rule(abort_pulses == 1 + int'(held_at_abort) && jobs_after_abort == int'(held_at_abort), name,
                 $sformatf("%0d FFT aborts and %0d jobs after them, waiting job %0d", abort_pulses,
                           jobs_after_abort, held_at_abort));
      check_rule(received == 0 && cand_count === 8'd0, name, $sformatf(
                 "%0d candidates after an abort during the transforms", received));
    end
    if (busy) $fatal(1, "busy after done");
    $display("[cacq] case %0d: done, aborted %0d, refused %0d, %0d candidates", case_index, aborted,
             refused_seen, received);
  endtask

  // Searches after a reset each, the later ones with an abort placed from the end of the first
  task automatic abort_last_case();
    int fft_dones = 0;
    int tail = -1;
    int offsets[5] = '{0, 0, -1, 0, -2};
    int met_last = 0;
    for (int trial = 0; trial < 5; trial++) begin
      int start_cycle, done_at, last_fft, target, abort_at, dones;
      bit armed, sent, busy_at_abort;
      bit expect_abort = trial == 4;
      string name = "cacq_abort_last";

      // Reset, then the command
      @(negedge clk);
      rst_n = 1'b0;
      wait_cycles(3);
      @(negedge clk);
      rst_n = 1'b1;
      received = 0;
      abort_pulses = 0;
      jobs_after_abort = 0;
      start_cycle = cycle;
      pulse_command();
      if (!busy) $fatal(1, "search did not start");

      // Count FFT completions, abort at the planned cycle, stop at done
      dones = 0;
      last_fft = -1;
      abort_at = -1;
      armed = 0;
      sent = 0;
      busy_at_abort = 0;
      forever begin
        @(posedge clk);
        if (cmd_abort) begin
          abort_at = cycle;
          busy_at_abort = busy;
        end
        if (fa_done) begin
          dones++;
          last_fft = cycle;
        end
        if (done) begin
          done_at = cycle;
          break;
        end
        if (cycle - start_cycle > CASE_CYCLES) $fatal(1, "case %0d timed out", case_index);
        if (trial >= 2 && dones == fft_dones && !armed) begin
          target = last_fft + tail + offsets[trial];
          armed = 1;
          if (target - 1 < cycle) $fatal(1, "%0d cycles from the last transform to done, too few", tail);
        end
        if (armed && !sent && cycle == target - 1) begin
          @(negedge clk);
          cmd_abort = 1'b1;
          sent = 1;
        end else if (cmd_abort) begin
          @(negedge clk);
          cmd_abort = 1'b0;
        end
      end
      if (cmd_abort) begin
        @(negedge clk);
        cmd_abort = 1'b0;
      end
      wait_cycles(300);

      // Measure the end of the search twice, it must not move
      if (trial < 2) begin
        if (trial == 0) begin
          fft_dones = dones;
          tail = done_at - last_fft;
        end else if (dones != fft_dones || done_at - last_fft != tail) begin
          $fatal(1, "end of search moved: %0d transforms and %0d cycles, then %0d and %0d", fft_dones,
                 tail, dones, done_at - last_fft);
        end
        if (aborted || received != expected_count)
          $fatal(1, "search without abort: aborted %0d, %0d of %0d candidates", aborted, received,
                 expected_count);
        $display("[cacq] case %0d: %0d transforms, done %0d cycles after the last one", case_index,
                 dones, tail);
        continue;
      end

      // Check the placement against the ports, then the outcome
      if (abort_at != target)
        $fatal(1, "abort in cycle %0d, planned for %0d", abort_at, target);
      $display("[cacq] case %0d: abort %0d cycles before done of an unaborted search, busy %0d, done %0d cycles after it",
               case_index, -offsets[trial], busy_at_abort, done_at - abort_at);
      if (offsets[trial] == -1) begin
        if (!busy_at_abort) $fatal(1, "abort planned for the last busy cycle met busy low");
        met_last++;
      end
      if (expect_abort) begin
        check_rule(busy_at_abort && aborted, name, $sformatf(
                   "abort two cycles before the end: busy %0d, aborted %0d", busy_at_abort, aborted));
        check_rule(cand_count === 8'(received), name, $sformatf(
                   "cand_count %0d, %0d candidates queued", cand_count, received));
      end else begin
        check_rule(!aborted && done_at == last_fft + tail, name, $sformatf(
                   "abort %0d cycles before done: aborted %0d, done %0d cycles after the abort",
                   -offsets[trial], aborted, done_at - abort_at));
        check_rule(received == expected_count && cand_count === 8'(expected_count), name, $sformatf(
                   "abort %0d cycles before done: %0d candidates received and %0d counted, %0d expected",
                   -offsets[trial], received, cand_count, expected_count));
      end
    end
    if (met_last == 0) $fatal(1, "no abort met the last cycle of a search");
  endtask

  // Abort while a coarse job waits for the engine, then run the search to its end, after a reset
  // each. Trial 0 aborts while the engine serves a fine job, trial 1 while it runs the previous
  // coarse job, and trial 2 in the last cycle of the previous coarse job, so that the abort of that
  // job meets the idle engine in the grant cycle of the waiting one.
  task automatic abort_offer_case();
    string names[3] = '{"during a fine job", "during a coarse job", "at the end of a coarse job"};
    for (int trial = 0; trial < 3; trial++) begin
      int start_cycle, abort_at, grant_at, done_at, done_cycle;
      int grants, pulses_before, pulses_held, kept;
      bit found, held_done;
      logic [2:0] open_at_abort;

      // Reset, so that both searches take the ids of the model
      @(negedge clk);
      rst_n = 1'b0;
      wait_cycles(3);
      @(negedge clk);
      rst_n = 1'b1;
      received = 0;
      fine_out_beats = 0;
      fine_dones = 0;
      start_cycle = cycle;
      pulse_command();
      if (!busy) $fatal(1, "search did not start");
      if (trial == 0) begin
        @(negedge clk);
        fine_request = 1'b1;
        @(negedge clk);
        fine_request = 1'b0;
      end

      // Find a cycle from 500 after the go on in which a coarse job waits as the trial needs. The
      // values are read at the falling edge, before the abort can act on them.
      found = 1'b0;
      while (!found) begin
        @(negedge clk);
        if (cycle - start_cycle > 20_000 || !busy)
          $fatal(1, "case %0d trial %0d: no waiting coarse job %s", case_index, trial, names[trial]);
        if (cycle - start_cycle < 500 || !fa_job_valid || fa_job_ready) continue;
        case (trial)
          0: found = fine_owns && u_dut.jobs_open == 3'd0;
          1: found = u_dut.jobs_open == 3'd1 && !u_fft.idle && !u_fft.u_ctrl.done_next;
          default: found = u_dut.jobs_open == 3'd1 && u_fft.u_ctrl.done_next;
        endcase
      end

      // Abort in this cycle and watch the held job to the end of the search
      cmd_abort = 1'b1;
      open_at_abort = u_dut.jobs_open;
      @(posedge clk);
      abort_at = cycle;
      @(negedge clk);
      cmd_abort = 1'b0;
      grants = 0;
      grant_at = -1;
      held_done = 1'b0;
      pulses_before = 0;
      pulses_held = 0;
      kept = 0;
      forever begin
        @(posedge clk);
        if (u_dut.aborting && fa_in_valid) kept++;
        if (cycle - abort_at > CASE_CYCLES) $fatal(1, "case %0d trial %0d timed out", case_index, trial);
        if (fa_job_abort) begin
          if (grant_at >= 0 && cycle > grant_at && !held_done) pulses_held++;
          else if (grant_at < 0 || cycle == grant_at) pulses_before++;
          else $fatal(1, "case %0d trial %0d: FFT abort after the held job ended", case_index, trial);
        end
        if (fa_done && grant_at >= 0 && cycle > grant_at) held_done = 1'b1;
        if (fa_job_valid && fa_job_ready) begin
          grants++;
          grant_at = cycle;
        end
        if (done) break;
      end
      done_at = cycle;
      wait_cycles(300);

      // The held job is granted, ends with one abort, and the search ends aborted
      $display("[cacq] case %0d: abort %s %0d cycles after the go, %0d jobs open, held job granted %0d cycles after the abort",
               case_index, names[trial], abort_at - start_cycle, open_at_abort, grant_at - abort_at);
      if (grants != 1) $fatal(1, "case %0d trial %0d: %0d grants after the abort, expected the held job only",
                              case_index, trial, grants);
      if (!held_done) $fatal(1, "case %0d trial %0d: held job ended without fft_done", case_index, trial);
      if (pulses_held != 1)
        $fatal(1, "case %0d trial %0d: %0d FFT aborts for the held job, expected one", case_index, trial,
               pulses_held);
      if (pulses_before != (trial == 0 ? 0 : 1))
        $fatal(1, "case %0d trial %0d: %0d FFT aborts before the grant of the held job", case_index, trial,
               pulses_before);
      if (!aborted || busy) $fatal(1, "case %0d trial %0d: aborted %0d busy %0d at the end", case_index, trial,
                                   aborted, busy);
      if (received != 0 || cand_count !== 8'd0 || cand_valid)
        $fatal(1, "case %0d trial %0d: %0d candidates after the abort", case_index, trial, received);
      if (trial == 0 && kept == 0)
        $fatal(1, "case %0d trial 0: no input beat offered with the held job", case_index);
      if (trial == 0 && (fine_dones != 1 || fine_out_beats != 1 << (FINE_LOG2N - 2)))
        $fatal(1, "case %0d trial 0: fine job ended %0d times with %0d output beats", case_index, fine_dones,
               fine_out_beats);
      $display("[cacq] case %0d: %0d FFT aborts before the grant and one for the held job, input beat kept %0d cycles, search aborted after %0d cycles",
               case_index, pulses_before, kept, done_at - abort_at);

      // The next search matches the model
      start_cycle = cycle;
      pulse_command();
      if (!busy) $fatal(1, "search after the abort did not start");
      wait_done(start_cycle, done_cycle);
      while (received < expected_count) begin
        @(posedge clk);
        if (cycle - start_cycle > CASE_CYCLES) $fatal(1, "candidates missing in case %0d", case_index);
      end
      wait_cycles(50);
      if (aborted) $fatal(1, "case %0d trial %0d: search after the abort ended aborted", case_index, trial);
      if (search_id !== cfg_words[31][15:0])
        $fatal(1, "search id %0d, expected %0d", search_id, cfg_words[31]);
      if (received != expected_count || cand_count !== 8'(expected_count) || cand_valid)
        $fatal(1, "case %0d trial %0d: %0d candidates received and %0d counted, %0d expected", case_index,
               trial, received, cand_count, expected_count);
      $display("[cacq] case %0d: search after the abort, %0d candidates match the model", case_index,
               received);
    end
  endtask

  task automatic run_case(int index);
    int start_cycle;
    int jobs_seen;
    bit done_seen;
    bit held_at_abort;
    logic [2:0] open_at_abort;
    case_index = index;
    load_case(index);
    received = 0;
    guard_holds = 0;
    bubbles = cfg_words[35][0];
    abort_pulses = 0;
    jobs_after_abort = 0;
    sink_hold = (mode == MODE_FULL_QUEUE);
    $display(
        "[cacq] case %0d: L=%0d K=%0d hyps=%0d mode %0d, %0d candidates expected, output gaps %0d",
        index, cmd_log2n, cmd_blocks, cmd_dop_count, mode, expected_count, bubbles);

    if (mode == MODE_GO_ABORT || mode == MODE_GO_ABORT_BUSY) begin
      go_abort_case();
      return;
    end
    if (mode == MODE_ABORT_LAST) begin
      abort_last_case();
      return;
    end
    if (mode == MODE_ABORT_OFFER) begin
      abort_offer_case();
      return;
    end

    if (mode == MODE_REFUSE) begin
      snap_refusals();
      snap_busy = 1'b1;
      expect_refused("during capture");
      snap_busy = 1'b0;
      if (busy) $fatal(1, "refused command started a search");
    end

    if (mode == MODE_RESET) begin
      // Reset in mid-search, and command in the second cycle after the reset
      pulse_command();
      wait_cycles(1500);
      if (!busy) $fatal(1, "search not running at the reset");
      @(negedge clk);
      rst_n = 1'b0;
      wait_cycles(3);
      @(negedge clk);
      rst_n = 1'b1;
      $display("[cacq] case %0d: reset during a search, command in the second cycle after it",
               index);
    end

    start_cycle = cycle;
    pulse_command();
    if (!busy) $fatal(1, "search did not start");

    if (mode == MODE_REFUSE) begin
      wait_cycles(300);
      expect_refused("while busy");
    end

    if (mode == MODE_ABORT && cfg_words[34][0]) begin
      // Abort while the code windows are fetched
      wait_cycles(2);
      $display("[cacq] case %0d: abort during the code fetch, request %0d", index, code_rd_req);
      @(negedge clk);
      cmd_abort = 1'b1;
      held_at_abort = fa_job_valid && !fa_job_ready;
      open_at_abort = u_dut.jobs_open;
      @(negedge clk);
      cmd_abort = 1'b0;
    end else if (mode == MODE_ABORT) begin
      // Abort while a transform is in its passes
      jobs_seen = 0;
      while (jobs_seen < 3) begin
        @(posedge clk);
        if (fa_job_valid && fa_job_ready) jobs_seen++;
      end
      wait_cycles(150);
      $display("[cacq] case %0d: abort after %0d jobs", index, jobs_seen);
      @(negedge clk);
      cmd_abort = 1'b1;
      held_at_abort = fa_job_valid && !fa_job_ready;
      open_at_abort = u_dut.jobs_open;
      @(negedge clk);
      cmd_abort = 1'b0;
    end

    if (mode == MODE_ABORT_DEDUP) begin
      // Abort in the cycle after the first candidate enters the queue
      do @(posedge clk); while (!u_dut.cand_push);
      @(negedge clk);
      cmd_abort = 1'b1;
      @(negedge clk);
      cmd_abort = 1'b0;
      $display("[cacq] case %0d: abort after the first candidate entered the queue", index);
    end

    if (mode == MODE_FULL_QUEUE) begin
      // Hold the sink until the queue is full and the search stalls
      while (u_dut.u_queue.level_reg != 5'd16) begin
        @(posedge clk);
        if (cycle - start_cycle > CASE_CYCLES) $fatal(1, "queue never filled");
      end
      wait_cycles(2000);
      if (!busy) $fatal(1, "search finished while the queue was full");
      if (u_dut.u_queue.level_reg != 5'd16) $fatal(1, "queue level moved while held");
      $display("[cacq] case %0d: queue full and search stalled, releasing the sink", index);
      sink_hold = 1'b0;
    end

    done_seen = 1'b0;
    while (!done_seen) begin
      @(posedge clk);
      if (done) done_seen = 1'b1;
      if (cycle - start_cycle > CASE_CYCLES) $fatal(1, "case %0d timed out", index);
    end
    if (aborted !== (mode == MODE_ABORT || mode == MODE_ABORT_DEDUP))
      $fatal(1, "aborted flag %0d in mode %0d", aborted, mode);
    if (mode == MODE_ABORT) begin
      // A job that waits at the abort is granted after it and ends with an abort of its own
      if (open_at_abort != 3'd1)
        $fatal(1, "%0d jobs open at the abort, expected one in flight", open_at_abort);
      if (abort_pulses != 1 + int'(held_at_abort))
        $fatal(1, "%0d FFT aborts, expected %0d", abort_pulses, 1 + int'(held_at_abort));
      if (jobs_after_abort != int'(held_at_abort))
        $fatal(1, "%0d FFT jobs started after the abort, waiting job %0d", jobs_after_abort,
               held_at_abort);
      $display("[cacq] case %0d: job in flight aborted on the FFT, waiting job %0d granted and aborted, no other job after it",
               index, held_at_abort);
    end
    if (mode == MODE_ABORT_DEDUP) begin
      // Candidates queued before the abort stay, in model order, and no later one enters
      if (abort_pulses != 0) $fatal(1, "%0d FFT aborts with no job open", abort_pulses);
      if (busy) $fatal(1, "busy after done");
      if (search_id !== cfg_words[31][15:0])
        $fatal(1, "search id %0d, expected %0d", search_id, cfg_words[31]);
      wait_cycles(300);
      if (received < 1 || received >= expected_count || cand_valid)
        $fatal(1, "received %0d of %0d candidates after the abort", received, expected_count);
      if (cand_count !== 8'(received))
        $fatal(1, "cand_count %0d, %0d candidates queued", cand_count, received);
      $display("[cacq] case %0d: %0d of %0d candidates kept and counted", index, received,
               expected_count);
      return;
    end
    if (busy) $fatal(1, "busy after done");
    if (search_id !== cfg_words[31][15:0])
      $fatal(1, "search id %0d, expected %0d", search_id, cfg_words[31]);

    while (received < expected_count) begin
      @(posedge clk);
      if (cycle - start_cycle > CASE_CYCLES) $fatal(1, "candidates missing in case %0d", index);
    end
    wait_cycles(50);
    if (received != expected_count)
      $fatal(1, "received %0d candidates, expected %0d", received, expected_count);
    if (cand_count !== 8'(expected_count))
      $fatal(1, "cand_count %0d, expected %0d", cand_count, expected_count);
    if (cand_valid) $fatal(1, "candidate left in the queue");
    $display(
        "[cacq] case %0d: done in %0d cycles, %0d candidates match the model, bank guard held %0d beats",
        index, cycles, received, guard_holds);
    if (cfg_words[33][0]) begin
      $display("MEASURE search_cycles %0d", cycles);
      if (cycles > 2_000_000) $fatal(1, "search took %0d cycles, target 2000000", cycles);
    end
  endtask

  initial begin
    cycle = 0;
    if (!$value$plusargs("vec_dir=%s", vec_dir)) vec_dir = ".";
    $readmemh($sformatf("%s/cases.hex", vec_dir), case_words);
    case_count = int'(case_words[0]);
    sink_hold = 1'b0;
    mode = MODE_NORMAL;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(5);
    if ($test$plusargs("quick")) begin
      run_case(0);
    end else begin
      for (int index = 0; index < case_count; index++) run_case(index);
    end
    if (rule_errors != 0) $fatal(1, "requests that meet: %0d rule checks failed", rule_errors);
    $display("[cacq] requests that meet: every rule held");
    $display("TEST PASSED");
    $finish;
  end

endmodule
