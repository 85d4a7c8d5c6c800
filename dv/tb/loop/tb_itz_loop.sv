// Loop engine unit testbench

`timescale 1ns / 1ns
`include "itz_defs.vh"
`include "loop/itz_loop_defs.vh"

module tb_itz_loop_run #(
    parameter bit HD = 1'b1,
    parameter string SUFFIX = ""
) (
    output bit     done,
    output longint update_cycles
);

  localparam int AW = `ITZ_ACC_W;
  localparam int SW = `ITZ_SIDX_W;
  localparam real FS = 16.368e6;
  localparam real TWO64 = 18446744073709551616.0;
  localparam string tag = HD ? "high-dynamic" : "terrestrial";

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Ports
  logic [4*8*32-1:0] cfg_loop_coef;
  logic [63:0] cfg_nom_code_freq;
  logic commit_valid = 0;
  logic commit_ready;
  logic [5:0] commit_ch;
  logic [1:0] commit_kind;
  logic [11:0] commit_mask;
  logic [1:0] commit_mode;
  logic [5:0] commit_slot;
  logic [4:0] commit_int_len;
  logic [15:0] commit_spacing;
  logic [1:0] commit_loop_set;
  logic [63:0] commit_carr_freq;
  logic [31:0] commit_carr_rate;
  logic [31:0] commit_carr_jerk;
  logic [31:0] commit_carr_phase;
  logic [11:0] commit_code_chip;
  logic [31:0] commit_code_frac;
  logic [63:0] commit_code_freq;
  logic [6:0] commit_sec_index;
  logic [SW-1:0] commit_start;
  logic commit_done_valid;
  logic [5:0] commit_done_ch;
  logic commit_done_cancelled;
  logic [SW-1:0] commit_done_sample;
  logic fst_valid = 0;
  logic fst_ready;
  logic [5:0] fst_ch;
  logic [5:0] fst_slot;
  logic [SW-1:0] fst_start;
  logic [11:0] fst_code_chip;
  logic [31:0] fst_code_frac;
  logic [63:0] fst_carr_freq;
  logic ho_valid = 0;
  logic ho_ready;
  logic [5:0] ho_ch;
  logic ho_pass;
  logic [SW-1:0] ho_ref_sample;
  logic [63:0] ho_carr_freq;
  logic [31:0] ho_carr_rate;
  logic [31:0] ho_carr_phase;
  logic [31:0] ho_code_step;
  logic [4:0] ho_bit_edge;
  logic dump_valid = 0;
  logic dump_ready;
  logic [5:0] dump_ch;
  logic [3:0] dump_gen;
  logic [1:0] dump_mode;
  logic [SW-1:0] dump_sample;
  logic [5*2*AW-1:0] dump_acc;
  logic [63:0] dump_code_frac = '0;
  logic dump_boc = 1'b0;
  logic dump_epoch_next = 1'b1;
  logic stop_valid = 0;
  logic [5:0] stop_ch;
  logic cmd_valid;
  logic cmd_ready = 1;
  logic [1:0] cmd_kind;
  logic [5:0] cmd_ch;
  logic [3:0] cmd_gen;
  logic cmd_null;
  logic [11:0] cmd_mask;
  logic [1:0] cmd_mode;
  logic [5:0] cmd_slot;
  logic [4:0] cmd_int_len;
  logic [15:0] cmd_spacing;
  logic [63:0] cmd_carr_freq;
  logic [31:0] cmd_carr_rate;
  logic [31:0] cmd_carr_jerk;
  logic [31:0] cmd_carr_phase;
  logic [11:0] cmd_code_chip;
  logic [31:0] cmd_code_frac;
  logic [63:0] cmd_code_freq;
  logic [31:0] cmd_code_rate;
  logic [31:0] cmd_code_jerk;
  logic [6:0] cmd_sec_index;
  logic [SW-1:0] cmd_start;
  logic fdump_valid;
  logic [5:0] fdump_ch;
  logic [SW-1:0] fdump_sample;
  logic [3*2*AW-1:0] fdump_acc;
  logic prompt_valid;
  logic [5:0] prompt_ch;
  logic [5:0] prompt_slot;
  logic [SW-1:0] prompt_sample;
  logic [AW-1:0] prompt_i;
  logic [AW-1:0] prompt_q;
  logic [4:0] prompt_int_len;
  logic prompt_locked;
  logic bitsync_valid;
  logic [5:0] bitsync_ch;
  logic [4:0] bitsync_edge;
  logic [48*16-1:0] chan_status;

  itz_loop #(
      .HIGH_DYNAMIC(HD)
  ) dut (
      .*
  );

  // Captured outputs
  typedef struct {
    logic [1:0] kind;
    logic [5:0] ch;
    logic [3:0] gen;
    logic is_null;
    logic [11:0] mask;
    logic [1:0] mode;
    logic [4:0] int_len;
    logic [63:0] carr_freq;
    logic [31:0] carr_rate;
    logic [31:0] carr_jerk;
    logic [31:0] carr_phase;
    logic [11:0] code_chip;
    logic [31:0] code_frac;
    logic [63:0] code_freq;
    logic [31:0] code_rate;
    logic [31:0] code_jerk;
    logic [SW-1:0] start;
    logic [5:0] slot;
    logic [15:0] spacing;
  } cmd_t;

  typedef struct {
    logic [5:0] ch;
    logic cancelled;
    logic [SW-1:0] sample;
  } done_t;

  cmd_t cmd_queue[$];
  done_t done_queue[$];
  int prompt_count = 0;
  real jerk_phase_mean = 0.0;
  real jerk_phase_rms = 0.0;
  logic [5:0] last_prompt_slot;
  logic [5:0] start_slot = 6'd1;
  logic [15:0] start_spacing = 16'h8040;
  int fdump_count = 0;
  int bitsync_count = 0;
  logic [4:0] last_bitsync_edge;
  logic [5:0] last_bitsync_ch;
  longint cycle = 0;
  longint dump_accept_cycle = 0;
  longint max_update_cycles = 0;
  longint cmd_hold_cycles = 0;
  int errors = 0;
  bit debug = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 4000000) $fatal(1, "watchdog: test did not finish");
  end

  always @(posedge clk) begin
    if (rst_n && cmd_valid && cmd_ready) begin
      cmd_t c;
      c.kind = cmd_kind;
      c.ch = cmd_ch;
      c.gen = cmd_gen;
      c.is_null = cmd_null;
      c.mask = cmd_mask;
      c.mode = cmd_mode;
      c.int_len = cmd_int_len;
      c.carr_freq = cmd_carr_freq;
      c.carr_rate = cmd_carr_rate;
      c.carr_jerk = cmd_carr_jerk;
      c.carr_phase = cmd_carr_phase;
      c.code_chip = cmd_code_chip;
      c.code_frac = cmd_code_frac;
      c.code_freq = cmd_code_freq;
      c.code_rate = cmd_code_rate;
      c.code_jerk = cmd_code_jerk;
      c.start = cmd_start;
      c.slot = cmd_slot;
      c.spacing = cmd_spacing;
      cmd_queue.push_back(c);
      if (debug) $display("[tb %s] phase %h freq %h r0 %h r1 %h r3 %h r7 %h acc2 %h span %0d", tag, dut.u_engine.u_update.phase_err, dut.u_engine.u_update.freq_err, dut.u_engine.u_update.u_datapath.res_reg[0], dut.u_engine.u_update.u_datapath.res_reg[1], dut.u_engine.u_update.u_datapath.res_reg[3], dut.u_engine.u_update.u_datapath.res_reg[7], dut.u_engine.acc2, dut.u_engine.span_reg);
      if (debug) $display("[tb %s] pi %0d pq %0d dsample %0d prev %0d have %0d st %0d", tag, $signed(dut.u_engine.pi_reg), $signed(dut.u_engine.pq_reg), dut.u_engine.d_sample_reg, dut.u_engine.u_context.prev_sample_reg, dut.u_engine.have_prev_reg, dut.u_engine.state_reg);
      if (debug) $display("[tb %s] cmd kind %0d ch %0d gen %0d null %0d mask %h at %0d", tag, c.kind, c.ch, c.gen, c.is_null, c.mask, cycle);
    end
    if (rst_n && commit_done_valid) begin
      done_queue.push_back('{commit_done_ch, commit_done_cancelled, commit_done_sample});
    end
    if (rst_n && prompt_valid) begin
      prompt_count++;
      last_prompt_slot <= prompt_slot;
    end
    if (rst_n && fdump_valid) fdump_count++;
    if (rst_n && bitsync_valid) begin
      bitsync_count++;
      last_bitsync_edge <= bitsync_edge;
      last_bitsync_ch <= bitsync_ch;
    end
    if (rst_n && dump_valid && dump_ready) dump_accept_cycle = cycle;
    if (debug && rst_n && commit_valid && commit_ready) $display("[tb %s] commit accepted kind %0d at %0d", tag, commit_kind, cycle);
    if (debug && rst_n && dump_valid && dump_ready) $display("[tb %s] dump accepted at %0d st %0d jv %0d sample %0d", tag, cycle, dut.u_engine.state_reg, dut.job_valid, dump_sample);
    if (rst_n && cmd_valid && cmd_kind == `ITZ_CMD_UPDATE && !cmd_ready) cmd_hold_cycles++;
    if (rst_n && cmd_valid && cmd_ready && cmd_kind == `ITZ_CMD_UPDATE) begin
      if (cycle - dump_accept_cycle - cmd_hold_cycles > max_update_cycles)
        max_update_cycles = cycle - dump_accept_cycle - cmd_hold_cycles;
      cmd_hold_cycles = 0;
    end
  end

  // Stimulus helpers
  task automatic check(input bit ok, input string what);
    if (!ok) begin
      $display("[tb %s] ERROR %s", tag, what);
      errors++;
      $fatal(1, "check failed: %s", what);
    end
  endtask

  task automatic send_commit(input logic [1:0] kind, input logic [5:0] ch, input logic [11:0] mask);
    int waits;
    bit busy_at_take;
    send_commit_count(kind, ch, mask, waits, busy_at_take);
  endtask

  task automatic send_fst(input logic [5:0] ch, input logic [SW-1:0] start, input logic [63:0] freq);
    @(negedge clk);
    fst_ch = ch;
    fst_slot = 6'd3;
    fst_start = start;
    fst_code_chip = 12'd100;
    fst_code_frac = 32'h8000_0000;
    fst_carr_freq = freq;
    fst_valid = 1'b1;
    #1;
    for (int guard = 0; !fst_ready; guard++) begin
      if (guard > 50000) $fatal(1, "fst_ready stuck low");
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1 fst_valid = 1'b0;
  endtask

  task automatic send_dump(input logic [5:0] ch, input logic [3:0] gen, input logic [1:0] mode,
                           input logic [SW-1:0] sample, input logic [5*2*AW-1:0] acc,
                           input logic [63:0] frac = '0, input logic boc = 1'b0,
                           input logic epoch_next = 1'b1);
    @(negedge clk);
    dump_code_frac = frac;
    dump_boc = boc;
    dump_epoch_next = epoch_next;
    dump_ch = ch;
    dump_gen = gen;
    dump_mode = mode;
    dump_sample = sample;
    dump_acc = acc;
    dump_valid = 1'b1;
    #1;
    for (int guard = 0; !dump_ready; guard++) begin
      if (guard > 50000) $fatal(1, "dump_ready stuck low");
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1 dump_valid = 1'b0;
  endtask

  task automatic send_handover(input logic [5:0] ch, input logic pass);
    @(negedge clk);
    ho_ch = ch;
    ho_pass = pass;
    ho_valid = 1'b1;
    #1;
    for (int guard = 0; !ho_ready; guard++) begin
      if (guard > 50000) $fatal(1, "ho_ready stuck low");
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1 ho_valid = 1'b0;
  endtask

  task automatic pulse_stop(input logic [5:0] ch);
    @(posedge clk);
    #1 stop_ch = ch;
    stop_valid = 1'b1;
    @(posedge clk);
    #1 stop_valid = 1'b0;
  endtask

  task automatic wait_cmd(output cmd_t c);
    int guard = 0;
    while (cmd_queue.size() == 0) begin
      @(posedge clk);
      guard++;
      if (guard > 20000) $fatal(1, "no lane command within 20000 cycles");
    end
    c = cmd_queue.pop_front();
  endtask

  task automatic wait_done(output done_t d);
    int guard = 0;
    while (done_queue.size() == 0) begin
      @(posedge clk);
      guard++;
      if (guard > 20000) $fatal(1, "no commit completion within 20000 cycles");
    end
    d = done_queue.pop_front();
  endtask

  function automatic logic [5*2*AW-1:0] pack_taps(input int ei, eq, pi, pq, li, lq, input int vei = 0,
                                                   input int veq = 0, input int vli = 0, input int vlq = 0);
    logic [5*2*AW-1:0] acc;
    acc = '0;
    acc[0+:AW] = vei[AW-1:0];
    acc[AW+:AW] = veq[AW-1:0];
    acc[4*2*AW+:AW] = vli[AW-1:0];
    acc[4*2*AW+AW+:AW] = vlq[AW-1:0];
    acc[1*2*AW+:AW] = ei[AW-1:0];
    acc[1*2*AW+AW+:AW] = eq[AW-1:0];
    acc[2*2*AW+:AW] = pi[AW-1:0];
    acc[2*2*AW+AW+:AW] = pq[AW-1:0];
    acc[3*2*AW+:AW] = li[AW-1:0];
    acc[3*2*AW+AW+:AW] = lq[AW-1:0];
    return acc;
  endfunction

  function automatic logic [15:0] status_of(input int ch);
    return chan_status[16*ch+:16];
  endfunction

  string vec_dir;
  int fd;

  function automatic string vec(input string name);
    return {vec_dir, "/", name};
  endfunction

  // Load coefficients and the open-loop start
  logic [63:0] ol_start_freq;
  logic [31:0] ol_start_rate;
  logic [31:0] ol_start_jerk;
  logic [SW-1:0] ol_start_sample;

  task automatic load_config();
    logic [31:0] word;
    fd = $fopen(vec("loop_config.txt"), "r");
    if (fd == 0) $fatal(1, "missing loop_config.txt");
    for (int k = 0; k < 32; k++) begin
      void'($fscanf(fd, "%h", word));
      cfg_loop_coef[k*32+:32] = word;
    end
    void'($fscanf(fd, "%h", cfg_nom_code_freq));
    void'($fscanf(fd, "%h", ol_start_freq));
    void'($fscanf(fd, "%h", ol_start_rate));
    void'($fscanf(fd, "%h", ol_start_jerk));
    void'($fscanf(fd, "%h", ol_start_sample));
    $fclose(fd);
  endtask

  task automatic host_start(input logic [5:0] ch, input logic [1:0] mode, input logic [1:0] set,
                            input logic [63:0] freq, input logic [31:0] rate, input logic [31:0] jerk,
                            input logic [SW-1:0] start, input logic [63:0] code_freq = 64'd0);
    commit_mode = mode;
    commit_slot = start_slot;
    commit_int_len = 5'd1;
    commit_spacing = start_spacing;
    commit_loop_set = set;
    commit_carr_freq = freq;
    commit_carr_rate = rate;
    commit_carr_jerk = jerk;
    commit_carr_phase = 32'd0;
    commit_code_chip = 12'd0;
    commit_code_frac = 32'd0;
    commit_code_freq = code_freq;
    commit_sec_index = 7'd0;
    commit_start = start;
    send_commit(`ITZ_CMD_START, ch, 12'hFFF);
  endtask

  // Test: open-loop discriminators and filters against the model
  task automatic test_open_loop();
    cmd_t c;
    done_t d;
    logic [63:0] e_code_freq;
    logic [31:0] e_code_rate, e_code_jerk;
    logic [SW-1:0] sample;
    logic [AW-1:0] t[10];
    logic [43:0] e_step;
    logic [11:0] e_mask;
    logic [63:0] e_freq, e_cfreq;
    logic [31:0] e_rate, e_jerk, e_crate, e_cjerk;
    logic [15:0] e_status;
    int n = 0;
    int jumps = 0;
    int efd;
    $display("[tb %s] open loop: start channel 5 in track mode on set 1", tag);
    host_start(6'd5, `ITZ_MODE_TRACK, 2'd1, ol_start_freq, ol_start_rate, ol_start_jerk, ol_start_sample);
    wait_cmd(c);
    fd = $fopen(vec({"loop_start", SUFFIX, ".txt"}), "r");
    void'($fscanf(fd, "%h %h %h", e_code_freq, e_code_rate, e_code_jerk));
    $fclose(fd);
    check(c.kind == `ITZ_CMD_START && c.ch == 5, "start command kind and channel");
    check(c.carr_freq == ol_start_freq && c.start == ol_start_sample, "start carrier and first sample");
    check(c.code_freq == e_code_freq, $sformatf("start code freq %h expected %h", c.code_freq, e_code_freq));
    check(c.code_rate == e_code_rate && c.code_jerk == e_code_jerk, "start code rate and jerk");
    wait_done(d);
    check(d.ch == 5 && !d.cancelled && d.sample == ol_start_sample, "start commit done at first sample");

    // Check the status of the fresh channel before its first dump
    check(status_of(5)[2] && status_of(5)[1:0] == `ITZ_MODE_TRACK, "started channel shows active in track mode");
    check(!status_of(5)[3], "no PLL lock before the first dump");
    check(!status_of(5)[4] && !status_of(5)[5], "no code lock or slip before the first dump");
    fd = $fopen(vec("loop_dumps.txt"), "r");
    efd = $fopen(vec({"loop_expect", SUFFIX, ".txt"}), "r");
    if (fd == 0 || efd == 0) $fatal(1, "missing open-loop vectors");
    while ($fscanf(fd, "%h %h %h %h %h %h %h %h %h %h %h", sample, t[0], t[1], t[2], t[3], t[4], t[5], t[6],
                   t[7], t[8], t[9]) == 11) begin
      void'($fscanf(efd, "%h %h %h %h %h %h %h %h %h", e_mask, e_freq, e_rate, e_jerk, e_cfreq, e_crate,
                    e_cjerk, e_step, e_status));
      send_dump(6'd5, 4'd9, `ITZ_MODE_TRACK, sample, pack_taps(
                $signed(t[0]), $signed(t[1]), $signed(t[2]), $signed(t[3]), $signed(t[4]), $signed(t[5]),
                $signed(t[6]), $signed(t[7]), $signed(t[8]), $signed(t[9])));
      wait_cmd(c);
      repeat (3) @(posedge clk);
      check(c.kind == `ITZ_CMD_UPDATE && c.gen == 4'd9 && !c.is_null, $sformatf("dump %0d update kind %0d gen %0d null %0d", n, c.kind, c.gen, c.is_null));
      check(c.mask == e_mask, $sformatf("dump %0d mask %h expected %h", n, c.mask, e_mask));
      check(c.carr_freq == e_freq, $sformatf("dump %0d carrier freq %h expected %h", n, c.carr_freq, e_freq));
      check(c.carr_rate == e_rate, $sformatf("dump %0d carrier rate %h expected %h", n, c.carr_rate, e_rate));
      check(c.carr_jerk == e_jerk, $sformatf("dump %0d carrier jerk %h expected %h", n, c.carr_jerk, e_jerk));
      check(c.code_freq == e_cfreq, $sformatf("dump %0d code freq %h expected %h", n, c.code_freq, e_cfreq));
      check(c.code_rate == e_crate && c.code_jerk == e_cjerk, $sformatf("dump %0d code rate and jerk", n));
      if (e_mask[`ITZ_FLD_CODE_PHASE]) begin
        check({c.code_chip, c.code_frac} == e_step, $sformatf("dump %0d bump-jump step %h expected %h", n,
                                                              {c.code_chip, c.code_frac}, e_step));
        jumps++;
      end
      check(status_of(5) == e_status, $sformatf("dump %0d status %h expected %h", n, status_of(5), e_status));
      n++;
    end
    $fclose(fd);
    $fclose(efd);
    check(n == 48, "all 48 scripted dumps compared");
    check(prompt_count == n, "one prompt per track dump");
    check(jumps == 3, $sformatf("%0d bump-jump steps, the vectors hold 3", jumps));
    $display("[tb %s] open loop: %0d updates match the model, %0d with a bump-jump step", tag, n, jumps);
  endtask


  int cur_level_set = -1;

  // Test: C/N0 field against the true C/N0 and against the model, with and without carrier lock
  task automatic test_cn0();
    cmd_t c;
    done_t d;
    logic [SW-1:0] sample;
    logic [AW-1:0] t[10];
    logic [11:0] e_mask;
    logic [63:0] e_freq, e_cfreq;
    logic [31:0] e_rate, e_jerk, e_crate, e_cjerk;
    logic [43:0] e_step;
    logic [15:0] e_status, status;
    int set, cur_set, truth, bound, turning, reading, efd;
    int n = 0;
    int windows = 0;
    int misses = 0;
    int mismatches = 0;
    int level = 0;
    int level_sum = 0;
    int level_windows = 0;
    int level_bound = 0;
    int level_misses = 0;
    logic [5:0] ch = 6'd36;
    cur_set = -1;
    fd = $fopen(vec("loop_cn0_dumps.txt"), "r");
    efd = $fopen(vec({"loop_cn0_expect", SUFFIX, ".txt"}), "r");
    if (fd == 0 || efd == 0) $fatal(1, "missing C/N0 vectors");
    while ($fscanf(fd, "%d %h %h %h %h %h %h %h %h %h %h %h %d %d %d", set, sample, t[0], t[1], t[2], t[3], t[4],
                   t[5], t[6], t[7], t[8], t[9], truth, bound, turning) == 15) begin
      if ($fscanf(efd, "%h %h %h %h %h %h %h %h %h", e_mask, e_freq, e_rate, e_jerk, e_cfreq, e_crate, e_cjerk,
                  e_step, e_status) != 9)
        $fatal(1, "C/N0 expectations end before the dumps");

      // Start a channel on the run's set
      if (set != cur_set) begin
        cur_set = set;
        ch = 6'd36 + 6'(set);
        $display("[tb %s] cn0: start channel %0d in track mode on set %0d", tag, ch, set);
        host_start(ch, `ITZ_MODE_TRACK, 2'(set), 64'($rtoi((1500.0 / FS) * 1099511627776.0)) << 24, 32'd0, 32'd0,
                   3000000);
        wait_cmd(c);
        wait_done(d);
        check(d.ch == ch && !d.cancelled, "C/N0 run start done");
      end
      send_dump(ch, 4'd3, `ITZ_MODE_TRACK, sample, pack_taps(
                $signed(t[0]), $signed(t[1]), $signed(t[2]), $signed(t[3]), $signed(t[4]), $signed(t[5]),
                $signed(t[6]), $signed(t[7]), $signed(t[8]), $signed(t[9])));
      wait_cmd(c);
      repeat (3) @(posedge clk);
      status = status_of(ch);

      // Every field against the model
      if (c.mask != e_mask || c.carr_freq != e_freq || c.carr_rate != e_rate || c.carr_jerk != e_jerk ||
          c.code_freq != e_cfreq || c.code_rate != e_crate || c.code_jerk != e_cjerk || status != e_status) begin
        if (mismatches < 10)
          $display("[tb %s] ERROR cn0: dump %0d status %h expected %h, update fields %s", tag, n, status, e_status,
                   (c.mask == e_mask && c.carr_freq == e_freq && c.code_freq == e_cfreq) ? "equal" : "differ");
        mismatches++;
      end

      // Window end against the true C/N0, then the mean of a level's windows
      if (truth != 0) begin
        reading = status[15:8];
        windows++;
        if (truth != level || set != cur_level_set) begin
          if (level_windows > 0 && !cn0_mean_ok(level_sum, level_windows, level, level_bound)) level_misses++;
          level = truth;
          cur_level_set = set;
          level_sum = 0;
          level_windows = 0;
        end
        level_sum += reading;
        level_windows++;
        level_bound = bound;
        $display("[tb %s] cn0: set %0d, %0d dB-Hz, %s carrier, PLL lock %0d: C/N0 %0d dB-Hz (bound %0d dB), code lock %0d",
                 tag, set, truth, turning ? "turning" : "locked", status[3], reading, bound, status[4]);
        if (reading > truth + bound || reading < truth - bound) begin
          $display("[tb %s] ERROR cn0: C/N0 %0d dB-Hz is more than %0d dB from %0d dB-Hz", tag, reading, bound,
                   truth);
          misses++;
        end
      end
      n++;
    end
    if (level_windows > 0 && !cn0_mean_ok(level_sum, level_windows, level, level_bound)) level_misses++;
    $fclose(fd);
    $fclose(efd);
    pulse_stop(6'd36);
    pulse_stop(6'd39);
    $display("[tb %s] cn0: %0d dumps, %0d windows, %0d outside the bound, %0d level means outside half of it, %0d dumps differ from the model",
             tag, n, windows, misses, level_misses, mismatches);
    check(n == 1024 && windows == 32, "all C/N0 dumps and windows compared");
    check(mismatches == 0, "C/N0 run updates and status equal the model");
    check(misses == 0, "C/N0 readings within the bound of the true C/N0");
    check(level_misses == 0, "C/N0 level means within half the bound of the true C/N0");
  endtask

  // Mean reading of one level's windows against half the bound
  function automatic bit cn0_mean_ok(input int sum, input int count, input int truth, input int bound);
    real mean = real'(sum) / count;
    $display("[tb %s] cn0: %0d dB-Hz on set %0d, mean of %0d windows %0.2f dB-Hz (bound %0.1f dB)", tag, truth,
             cur_level_set, count, mean, bound / 2.0);
    return mean - truth <= bound / 2.0 && truth - mean <= bound / 2.0;
  endfunction

  // Test: a dump of a stale generation gets a null update
  task automatic test_stale();
    cmd_t c;
    int prompts = prompt_count;
    $display("[tb %s] stale generation: dump of generation 4 on channel 5", tag);
    send_dump(6'd5, 4'd4, `ITZ_MODE_TRACK, ol_start_sample + 64'd900000, pack_taps(1000, 0, 50000, 100, 900, 0));
    wait_cmd(c);
    check(c.kind == `ITZ_CMD_UPDATE && c.ch == 5 && c.gen == 4'd4 && c.is_null && c.mask == 0,
          "stale dump answered by a null update");
    repeat (3) @(posedge clk);
    check(prompt_count == prompts, "stale dump not forwarded");
  endtask

  // Test: code terms of track and hold starts from host register words
  task automatic test_start_code();
    cmd_t c;
    done_t d;
    logic [63:0] freq, host_code;
    logic [31:0] rate, jerk;
    logic [63:0] e_freq[2];
    logic [31:0] e_rate[2], e_jerk[2];
    logic [1:0] modes[2] = '{`ITZ_MODE_TRACK, `ITZ_MODE_HOLD};
    logic [SW-1:0] s0 = 48'd7000000;
    fd = $fopen(vec({"loop_start_code", SUFFIX, ".txt"}), "r");
    if (fd == 0) $fatal(1, "missing loop_start_code%s.txt", SUFFIX);
    if ($fscanf(fd, "%h %h %h %h", freq, rate, jerk, host_code) != 4) $fatal(1, "short loop_start_code file");
    for (int k = 0; k < 2; k++)
      if ($fscanf(fd, "%h %h %h", e_freq[k], e_rate[k], e_jerk[k]) != 3) $fatal(1, "short loop_start_code file");
    $fclose(fd);
    for (int k = 0; k < 2; k++) begin
      $display("[tb %s] start code: channel %0d started in mode %0d at a negative Doppler with a host code rate",
               tag, 44 + k, modes[k]);
      host_start(6'd44 + 6'(k), modes[k], 2'd0, freq, rate, jerk, s0, host_code);
      wait_cmd(c);
      wait_done(d);
      check(c.kind == `ITZ_CMD_START && c.ch == 6'd44 + 6'(k) && d.sample == s0, "start command and completion");
      check(c.code_freq == e_freq[k], $sformatf("mode %0d start code freq %h expected %h", modes[k], c.code_freq,
                                                e_freq[k]));
      check(c.code_rate == e_rate[k] && c.code_jerk == e_jerk[k],
            $sformatf("mode %0d start code rate %h jerk %h expected %h %h", modes[k], c.code_rate, c.code_jerk,
                      e_rate[k], e_jerk[k]));
      pulse_stop(6'd44 + 6'(k));
    end
    $display("[tb %s] start code: track start carrier-aided, hold start kept the host code rate", tag);
  endtask

  // Test: a pending commit is cancelled when the lane stops the channel
  task automatic test_cancel();
    done_t d;
    $display("[tb %s] cancel: commit to channel 5, then an overrun stop", tag);
    commit_carr_freq = 64'h1111;
    send_commit(`ITZ_CMD_UPDATE, 6'd5, 12'h010);
    repeat (5) @(posedge clk);
    check(done_queue.size() == 0, "commit still pending");
    pulse_stop(6'd5);
    wait_done(d);
    check(d.ch == 5 && d.cancelled, "commit cancelled by the stop");
    repeat (3) @(posedge clk);
    check(status_of(5)[2] == 1'b0, "status shows channel 5 inactive");
  endtask

  // Test: stop, commit, handover and loop requests meeting on one dump
  logic [63:0] h_fine, h_freq, h_commit, e_h_freq, e_code_freq_commit;
  logic [31:0] h_rate, h_phase, h_code, e_h_phase, e_code_rate_ho;
  logic [SW-1:0] h_ref, h_dump, h_span;
  logic [43:0] e_h_code;

  task automatic load_handover();
    fd = $fopen(vec("loop_handover.txt"), "r");
    if (fd == 0) $fatal(1, "missing loop_handover.txt");
    void'($fscanf(fd, "%h", h_fine));
    void'($fscanf(fd, "%h", h_freq));
    void'($fscanf(fd, "%h", h_rate));
    void'($fscanf(fd, "%h", h_phase));
    void'($fscanf(fd, "%h", h_code));
    void'($fscanf(fd, "%h", h_ref));
    void'($fscanf(fd, "%h", h_dump));
    void'($fscanf(fd, "%h", h_span));
    void'($fscanf(fd, "%h", h_commit));
    void'($fscanf(fd, "%h", e_h_freq));
    void'($fscanf(fd, "%h", e_h_phase));
    void'($fscanf(fd, "%h", e_h_code));
    void'($fscanf(fd, "%h", e_code_freq_commit));
    void'($fscanf(fd, "%h", e_code_rate_ho));
    $fclose(fd);
  endtask

  task automatic fine_channel(input logic [5:0] ch);
    cmd_t c;
    int fdumps = fdump_count;
    send_fst(ch, h_ref, h_fine);
    wait_cmd(c);
    check(c.kind == `ITZ_CMD_START && c.ch == ch && c.mode == `ITZ_MODE_FINE && c.int_len == 1,
          "fine start command");
    check(c.carr_freq == h_fine && c.start == h_ref, "fine start carrier and sample");
    for (int k = 1; k < 300; k++) begin
      send_dump(ch, 4'd2, `ITZ_MODE_FINE, h_dump - (300 - k) * h_span, pack_taps(10, 10, 2000, 30, 9, 9));
      wait_cmd(c);
      check(c.is_null && c.gen == 4'd2, "fine dump answered by a null update");
    end
    repeat (3) @(posedge clk);
    check(fdump_count == fdumps + 299, "every fine dump forwarded");
  endtask

  task automatic test_merge();
    cmd_t c;
    done_t d;
    int prompts;
    $display("[tb %s] merge: commit and handover on one fine dump of channel 7", tag);
    fine_channel(6'd7);
    commit_carr_freq = h_commit;
    commit_int_len = 5'd2;
    send_commit(`ITZ_CMD_UPDATE, 6'd7, (12'd1 << `ITZ_FLD_CARR_FREQ) | (12'd1 << `ITZ_FLD_INT_LEN));
    ho_ref_sample = h_ref;
    ho_carr_freq = h_freq;
    ho_carr_rate = h_rate;
    ho_carr_phase = h_phase;
    ho_code_step = h_code;
    ho_bit_edge = 5'd13;
    send_handover(6'd7, 1'b1);
    send_dump(6'd7, 4'd2, `ITZ_MODE_FINE, h_dump, pack_taps(10, 10, 2000, 30, 9, 9));
    wait_cmd(c);
    check(c.kind == `ITZ_CMD_UPDATE && !c.is_null && c.mode == `ITZ_MODE_TRACK, "switch to track");
    check(c.mask[`ITZ_FLD_MODE] && c.mask[`ITZ_FLD_CARR_PHASE] && c.mask[`ITZ_FLD_CODE_PHASE] &&
          c.mask[`ITZ_FLD_INT_LEN] && c.mask[`ITZ_FLD_CODE_FREQ], $sformatf("merged mask %h", c.mask));
    check(c.carr_freq == h_commit, "commit carrier frequency wins over the handover");
    check(c.int_len == 5'd2, "commit integration length");
    check(c.carr_phase == e_h_phase, $sformatf("carrier phase step %h expected %h", c.carr_phase, e_h_phase));
    check({c.code_chip, c.code_frac} == e_h_code, $sformatf("code step %h expected %h", {c.code_chip, c.code_frac},
                                                            e_h_code));
    check(c.carr_rate == h_rate, "handover rate");
    check(c.code_freq == e_code_freq_commit && c.code_rate == e_code_rate_ho, "carrier-aided code terms");
    check(done_queue.size() == 0, "commit not done before its boundary");
    // Boundary where the switch applies: old generation, forwarded as a fine dump
    send_dump(6'd7, 4'd2, `ITZ_MODE_FINE, h_dump + h_span, pack_taps(10, 10, 2000, 30, 9, 9));
    wait_cmd(c);
    check(c.is_null, "dump at the switch boundary answered null");
    wait_done(d);
    check(d.ch == 7 && !d.cancelled && d.sample == h_dump + h_span, "commit done at the boundary it applied");
    prompts = prompt_count;
    send_dump(6'd7, 4'd3, `ITZ_MODE_TRACK, h_dump + 3 * h_span, pack_taps(10, 10, 2000, 30, 9, 9));
    wait_cmd(c);
    repeat (3) @(posedge clk);
    check(!c.is_null && c.mask[`ITZ_FLD_CARR_FREQ], "first track dump closes the loop");
    check(prompt_count == prompts + 1 && bitsync_count == 1 && last_bitsync_ch == 7, "prompt with bitsync");
    // Boundary periods since the fine start: 300 + 1 (switch) + 2 (first track dump) = 303; edge at 13 mod 20
    check(last_bitsync_edge == 5'd10, $sformatf("bit edge %0d expected 10", last_bitsync_edge));

    $display("[tb %s] merge: stop, commit, handover and dump on channel 9", tag);
    fine_channel(6'd9);
    commit_carr_freq = h_commit;
    send_commit(`ITZ_CMD_UPDATE, 6'd9, 12'd1 << `ITZ_FLD_CARR_FREQ);
    send_handover(6'd9, 1'b1);
    send_commit(`ITZ_CMD_STOP, 6'd9, 12'd0);
    send_dump(6'd9, 4'd2, `ITZ_MODE_FINE, h_dump, pack_taps(10, 10, 2000, 30, 9, 9));
    wait_cmd(c);
    check(c.kind == `ITZ_CMD_STOP && c.ch == 9, "stop command goes first");
    wait_cmd(c);
    check(c.kind == `ITZ_CMD_UPDATE && c.ch == 9 && c.is_null, "dump of a stopping channel answered null");
    pulse_stop(6'd9);
    wait_done(d);
    check(d.ch == 9 && d.cancelled, "pending commit cancelled");
    wait_done(d);
    check(d.ch == 9 && !d.cancelled, "stop commit done");
    repeat (3) @(posedge clk);
    check(bitsync_count == 1, "no bitsync from the dropped handover");

    $display("[tb %s] merge: handover fail stops channel 10", tag);
    fine_channel(6'd10);
    send_handover(6'd10, 1'b0);
    wait_cmd(c);
    check(c.kind == `ITZ_CMD_STOP && c.ch == 10, "failed handover stops the channel");
    pulse_stop(6'd10);
  endtask

  // Test: requests of channels that never had a commit or a handover, RAMs filled with ones
  task automatic test_guard();
    cmd_t c;
    done_t d;
    $display("[tb %s] guard: track and fine channels with no commit or handover pending", tag);
    host_start(6'd30, `ITZ_MODE_TRACK, 2'd0, 64'h10_0000_0000, 32'd0, 32'd0, 48'd1000);
    wait_cmd(c);
    wait_done(d);
    for (int n = 1; n <= 3; n++) begin
      send_dump(6'd30, 4'd1, `ITZ_MODE_TRACK, 48'd1000 + n * 16368, pack_taps(1000, 0, 50000, 100, 900, 0));
      wait_cmd(c);
      check(!c.is_null && !c.mask[`ITZ_FLD_MODE] && !c.mask[`ITZ_FLD_CODE_PHASE], "loop update only");
    end
    send_fst(6'd31, 48'd2000, h_fine);
    wait_cmd(c);
    for (int n = 1; n <= 3; n++) begin
      send_dump(6'd31, 4'd1, `ITZ_MODE_FINE, 48'd2000 + n * 16368, pack_taps(10, 10, 2000, 30, 9, 9));
      wait_cmd(c);
      check(c.is_null, "fine dump without a handover answered null");
    end
    pulse_stop(6'd30);
    pulse_stop(6'd31);
    $display("[tb %s] guard: no pending word taken", tag);
  endtask

  // Test: the handover switches at the exact next boundary of the fine channel
  task automatic test_switch();
    cmd_t c;
    logic [SW-1:0] start, switch_at, sample;
    logic [63:0] e_freq, frac;
    logic [31:0] e_phase;
    logic [43:0] e_code;
    logic [31:0] saved_window;
    int count;
    int sfd;
    sfd = $fopen(vec("loop_switch.txt"), "r");
    if (sfd == 0) $fatal(1, "missing loop_switch.txt");
    for (int k = 0; k < 2; k++) begin
      if ($fscanf(sfd, "%h %d %h %h %h %h", start, count, switch_at, e_freq, e_phase, e_code) != 6)
        $fatal(1, "bad loop_switch.txt header");
      $display("[tb %s] switch: channel %0d, %0d fine dumps, switch at sample %0d (%0d mod 512)", tag, 20 + k,
               count, switch_at, switch_at % 512);
      // The second case runs with a track spacing in register 7 of set 0
      saved_window = cfg_loop_coef[7*32+:32];
      if (k == 1) cfg_loop_coef[7*32+:32] = {16'h4010, saved_window[15:0]};
      send_fst(6'(20 + k), start, h_fine);
      wait_cmd(c);
      check(c.kind == `ITZ_CMD_START && c.start == start, "fine start of the switch case");
      for (int n = 0; n < count; n++) begin
        if ($fscanf(sfd, "%h %h", sample, frac) != 2) $fatal(1, "bad loop_switch.txt dump line");
        if (n == count - 1) begin
          ho_ref_sample = start;
          ho_carr_freq = h_freq;
          ho_carr_rate = h_rate;
          ho_carr_phase = h_phase;
          ho_code_step = h_code;
          ho_bit_edge = 5'd0;
          send_handover(6'(20 + k), 1'b1);
        end
        send_dump(6'(20 + k), 4'd2, `ITZ_MODE_FINE, sample, pack_taps(10, 10, 2000, 30, 9, 9), frac);
        wait_cmd(c);
        if (n < count - 1) check(c.is_null, "fine dump answered by a null update");
      end
      check(!c.is_null && c.mode == `ITZ_MODE_TRACK, "handover switches to track");
      check(c.carr_freq == e_freq, $sformatf("switch carrier frequency %h expected %h", c.carr_freq, e_freq));
      check(c.carr_phase == e_phase, $sformatf("switch carrier phase step %h expected %h", c.carr_phase,
                                               e_phase));
      check({c.code_chip, c.code_frac} == e_code, $sformatf("switch code step %h expected %h",
                                                            {c.code_chip, c.code_frac}, e_code));
      if (k == 1)
        check(c.mask[`ITZ_FLD_SPACING] && c.spacing == 16'h4010, "track spacing loaded by the handover");
      else check(!c.mask[`ITZ_FLD_SPACING], "no spacing in the handover without a track spacing");
      cfg_loop_coef[7*32+:32] = saved_window;
      pulse_stop(6'(20 + k));
    end
    $fclose(sfd);
  endtask


  // Test: a BOC slot and a C/A slot handed over in one configuration
  task automatic test_boc_handover();
    cmd_t c;
    logic [SW-1:0] ref_sample, sample;
    logic [SW-1:0] fine_sample[4];
    logic [63:0] fine_frac[4];
    logic [63:0] fine_freq, ho_freq, e_freq, e_code_freq, e_cfreq, d_freq, a_freq, a_code_freq;
    logic [31:0] ho_rate, ho_phase, ho_code, e_phase, e_code_rate, e_rate, e_jerk, e_crate;
    logic [31:0] a_phase, a_code_rate;
    logic [43:0] e_code, e_step, a_code;
    int switch_at;
    logic [15:0] e_spacing, e_status;
    logic [11:0] e_mask;
    logic [AW-1:0] t[10];
    int count, bitsyncs, prompts, cn0_last;
    int bfd;
    bfd = $fopen(vec({"loop_boc4", SUFFIX, ".txt"}), "r");
    if (bfd == 0) $fatal(1, "missing loop_boc4 vectors");
    if ($fscanf(bfd, "%h %h %h %h %h %h", ref_sample, fine_freq, ho_freq, ho_rate, ho_phase, ho_code) != 6)
      $fatal(1, "bad loop_boc4 header");
    for (int j = 0; j < 4; j++)
      if ($fscanf(bfd, "%h %h", fine_sample[j], fine_frac[j]) != 2) $fatal(1, "bad loop_boc4 fine line");
    if ($fscanf(bfd, "%h %h %h %h %h %h", e_freq, e_phase, e_code, e_spacing, e_code_freq, e_code_rate) != 6)
      $fatal(1, "bad loop_boc4 handover line");
    if ($fscanf(bfd, "%h %h %h %h %h", a_freq, a_phase, a_code, a_code_freq, a_code_rate) != 5)
      $fatal(1, "bad loop_boc4 C/A handover line");
    if ($fscanf(bfd, "%d", count) != 1) $fatal(1, "bad loop_boc4 count");

    // Same quarter-period fine dumps twice, on a BOC slot and on a C/A slot. The BOC handover waits
    // for the dump whose next boundary is a code epoch.
    for (int boc = 1; boc >= 0; boc--) begin
      logic [5:0] ch = boc ? 6'd40 : 6'd41;
      $display("[tb %s] boc_handover: channel %0d, %s slot handed over from set 0", tag, ch,
               boc ? "4,092-chip BOC(1,1)" : "C/A");
      bitsyncs = bitsync_count;
      send_fst(ch, ref_sample, fine_freq);
      wait_cmd(c);
      check(c.kind == `ITZ_CMD_START && c.mode == `ITZ_MODE_FINE, "fine start");
      switch_at = boc ? 2 : 1;
      for (int j = 0; j < (boc ? 4 : 3); j++) begin
        if (j == 1) begin
          ho_ref_sample = ref_sample;
          ho_carr_freq = ho_freq;
          ho_carr_rate = ho_rate;
          ho_carr_phase = ho_phase;
          ho_code_step = ho_code;
          ho_bit_edge = 5'd7;
          send_handover(ch, 1'b1);
        end
        send_dump(ch, 4'd2, `ITZ_MODE_FINE, fine_sample[j], pack_taps(10, 10, 2000, 30, 9, 9), fine_frac[j],
                  1'(boc), boc ? 1'(j == 2) : 1'b1);
        wait_cmd(c);
        if (j != switch_at) begin
          check(c.is_null, $sformatf("fine dump %0d answered by a null update", j));
        end else if (boc) begin
          check(!c.is_null && c.mode == `ITZ_MODE_TRACK, "handover switches to track");
          check(c.carr_freq == e_freq, $sformatf("handover carrier frequency %h expected %h", c.carr_freq, e_freq));
          check(c.carr_phase == e_phase, $sformatf("handover phase step %h expected %h", c.carr_phase, e_phase));
          check({c.code_chip, c.code_frac} == e_code, $sformatf("handover code step %h expected %h",
                                                                {c.code_chip, c.code_frac}, e_code));
          check(c.code_freq == e_code_freq && c.code_rate == e_code_rate, "handover code terms");
        end else begin
          check(!c.is_null && c.mode == `ITZ_MODE_TRACK, "handover switches to track");
          check(c.carr_freq == a_freq, $sformatf("handover carrier frequency %h expected %h", c.carr_freq, a_freq));
          check(c.carr_phase == a_phase, $sformatf("handover phase step %h expected %h", c.carr_phase, a_phase));
          check({c.code_chip, c.code_frac} == a_code, $sformatf("handover code step %h expected %h",
                                                                {c.code_chip, c.code_frac}, a_code));
          check(c.code_freq == a_code_freq && c.code_rate == a_code_rate, "handover code terms");
        end
        if (j == switch_at) begin
          if (boc)
            check(c.mask[`ITZ_FLD_SPACING] && c.spacing == e_spacing,
                  $sformatf("BOC handover loads the spacing %h of set 3, mask %h spacing %h", e_spacing, c.mask,
                            c.spacing));
          else check(!c.mask[`ITZ_FLD_SPACING], "C/A handover keeps the fine spacing of set 0");
        end
      end
      if (boc) begin
        // Scripted 4 ms dumps against the model on set 3
        prompts = prompt_count;
        for (int n = 0; n < count; n++) begin
          if ($fscanf(bfd, "%h %h %h %h %h %h %h %h %h %h %h", sample, t[0], t[1], t[2], t[3], t[4], t[5], t[6],
                      t[7], t[8], t[9]) != 11)
            $fatal(1, "bad loop_boc4 dump line");
          if ($fscanf(bfd, "%h %h %h %h %h %h %h %h", e_mask, d_freq, e_rate, e_jerk, e_cfreq, e_crate, e_step,
                      e_status) != 8)
            $fatal(1, "bad loop_boc4 expect line");
          send_dump(ch, 4'd3, `ITZ_MODE_TRACK, sample, pack_taps(
                    $signed(t[0]), $signed(t[1]), $signed(t[2]), $signed(t[3]), $signed(t[4]), $signed(t[5]),
                    $signed(t[6]), $signed(t[7]), $signed(t[8]), $signed(t[9])), '0, 1'b1);
          wait_cmd(c);
          repeat (3) @(posedge clk);
          check(!c.is_null && c.mask == e_mask, $sformatf("4 ms dump %0d mask %h expected %h", n, c.mask, e_mask));
          check(c.carr_freq == d_freq && c.carr_rate == e_rate && c.carr_jerk == e_jerk,
                $sformatf("4 ms dump %0d carrier terms %h %h %h expected %h %h %h", n, c.carr_freq, c.carr_rate,
                          c.carr_jerk, d_freq, e_rate, e_jerk));
          check(c.code_freq == e_cfreq && c.code_rate == e_crate,
                $sformatf("4 ms dump %0d code terms %h %h expected %h %h", n, c.code_freq, c.code_rate, e_cfreq,
                          e_crate));
          if (e_mask[`ITZ_FLD_CODE_PHASE]) check({c.code_chip, c.code_frac} == e_step, "bump-jump step");
          check(status_of(ch) == e_status, $sformatf("4 ms dump %0d status %h expected %h", n, status_of(ch),
                                                     e_status));
        end
        cn0_last = status_of(ch)[15:8];
        check(prompt_count == prompts + count, "one prompt per 4 ms dump");
        check(bitsync_count == bitsyncs, "no bit edge from a BOC handover");
        $display("[tb %s] boc_handover: %0d updates of set 3 match the model, C/N0 %0d dB-Hz", tag, count,
                 cn0_last);
      end else begin
        // The first track dump carries the bit edge
        send_dump(ch, 4'd3, `ITZ_MODE_TRACK, fine_sample[2] + 48'd16368, pack_taps(1000, 0, 50000, 100, 900, 0));
        wait_cmd(c);
        repeat (3) @(posedge clk);
        check(!c.is_null && !c.mask[`ITZ_FLD_CODE_PHASE], "C/A track update on set 0");
        check(bitsync_count == bitsyncs + 1 && last_bitsync_ch == ch, "bit edge from a C/A handover");
      end
      pulse_stop(ch);
    end
    $fclose(bfd);
  endtask

  // Closed loop with a behavioral correlator
  real sig_freq, sig_rate, sig_jerk, sig_phase, sig_code, nco_phase, nco_freq, nco_rate, nco_jerk;
  real nco_code, nco_code_freq, nco_code_rate;
  real noise_sigma, amplitude;
  int seed_state = 12345;
  int outer_seed_state = 54321;

  // The outer taps draw from their own sequence, so the inner taps see the same noise as without them
  function automatic real gauss(input bit outer_taps = 0);
    real u1, u2;
    if (outer_taps) begin
      u1 = ($urandom(outer_seed_state) % 1000000 + 1) / 1000001.0;
      outer_seed_state = outer_seed_state + 7919;
      u2 = ($urandom(outer_seed_state) % 1000000) / 1000000.0;
      outer_seed_state = outer_seed_state + 104729;
    end else begin
      u1 = ($urandom(seed_state) % 1000000 + 1) / 1000001.0;
      seed_state = seed_state + 7919;
      u2 = ($urandom(seed_state) % 1000000) / 1000000.0;
      seed_state = seed_state + 104729;
    end
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.14159265358979 * u2);
  endfunction

  // Correlation of a BPSK or a sine-phased BOC(1,1) code at an offset in chips
  function automatic real corr(input real err, input bit boc = 0);
    real a;
    a = (err < 0.0) ? -err : err;
    if (boc) return (a < 0.5) ? 1.0 - 3.0 * a : (a < 1.0) ? a - 1.0 : 0.0;
    return (a < 1.0) ? 1.0 - a : 0.0;
  endfunction

  function automatic real s64(input logic [63:0] v);
    return $itor($signed(v));
  endfunction

  task automatic test_closed_loop(input logic [5:0] ch, input real rate_hz, input real jerk_hz, input bit boc = 0,
                                  input real code0 = 0.3, input int dumps = 1500, input bit handover = 0,
                                  input int chips = 1023);
    cmd_t c;
    cmd_t ho_cmd;
    logic [255:0] saved_set;
    logic [127:0] fine_phase, fine_period, fine_steps;
    logic [63:0] fine_freq_word, fine_frac;
    logic [SW-1:0] fine_sample;
    done_t d;
    cmd_t held;
    bit have_held = 0;
    int n;
    int steps = 32;
    int jumps = 0;
    real max_late_err = 0.0;
    real inner = boc ? 0.125 : 0.5;
    real outer = boc ? 0.5 : 1.0;
    real ip, qp, ie, qe, il, ql, ive, qve, ivl, qvl, dtheta, t, code_err, data, weight;
    real nco_f_end, err_hz;
    real phase_err, phase_sum = 0.0, phase_sq = 0.0;
    int phase_count = 0;
    longint sample = 2000000;
    int length;
    int lock_at = -1;
    int bitsyncs = bitsync_count;
    bit boc_slot = (chips != 1023);
    real period_s = chips / 1023.0 * 1e-3;
    logic [3:0] gen = 4'd5;
    sig_freq = 1500.0 / FS;
    sig_rate = rate_hz / (FS * FS);
    sig_jerk = jerk_hz / (FS * FS * FS);
    sig_phase = 0.3;
    sig_code = code0;
    amplitude = 40000.0;
    noise_sigma = amplitude / $sqrt(2.0 * 31623.0 * period_s);
    if (handover) begin
      // Fine start on set 0, two fine dumps of an exact code NCO, then the handover. A 1,023-chip code runs
      // with the BOC set copied into set 0, a 4,092-chip BOC slot takes set 3 through set 0.
      $display("[tb %s] closed loop: channel %0d, BOC(1,1) %0d chips after a handover on set 0, 45 dB-Hz, %0.0f Hz/s, 5 Hz and %0.4f chip off at the switch",
               tag, ch, chips, rate_hz, code0);
      saved_set = cfg_loop_coef[0+:256];
      if (!boc_slot) cfg_loop_coef[0+:256] = cfg_loop_coef[2*256+:256];
      fine_freq_word = 64'($rtoi((1525.0 / FS) * 1099511627776.0)) << 24;
      send_fst(ch, sample[SW-1:0], fine_freq_word);
      wait_cmd(c);
      fine_phase = (128'd100 << 64) + (128'h8000_0000 << 32);
      fine_period = 128'(chips) << 64;
      for (int j = 1; j <= 3; j++) begin
        fine_steps = (j * fine_period - fine_phase + {64'd0, c.code_freq} - 1) / {64'd0, c.code_freq};
        fine_sample = sample[SW-1:0] + fine_steps[SW-1:0];
        fine_frac = 64'(fine_phase + fine_steps * {64'd0, c.code_freq} - j * fine_period);
        if (j == 2) begin
          ho_ref_sample = sample[SW-1:0];
          ho_carr_freq = fine_freq_word;
          ho_carr_rate = 32'($rtoi(rate_hz / (FS * FS) * TWO64));
          ho_carr_phase = 32'd0;
          ho_code_step = 32'd0;
          ho_bit_edge = 5'd0;
          send_handover(ch, 1'b1);
        end
        send_dump(ch, 4'd6, `ITZ_MODE_FINE, fine_sample, pack_taps(10, 10, 2000, 30, 9, 9), fine_frac, boc_slot);
        wait_cmd(ho_cmd);
        if (j == 2) begin
          check(!ho_cmd.is_null && ho_cmd.mode == `ITZ_MODE_TRACK && ho_cmd.mask[`ITZ_FLD_SPACING] &&
                ho_cmd.spacing == 16'h4010, "handover to track with the BOC spacing");
          c = ho_cmd;
        end else check(ho_cmd.is_null, "fine dump answered by a null update");
      end
      gen = 4'd7;
      sample = fine_sample;
      nco_freq = s64(c.carr_freq) / TWO64;
      nco_rate = $itor($signed(c.carr_rate)) / TWO64;
      sig_freq = nco_freq - 5.0 / FS;
      sig_rate = nco_rate;
      nco_code_freq = s64(c.code_freq) / TWO64;
      nco_code_rate = $itor($signed(c.code_rate)) / TWO64;
    end else begin
      $display("[tb %s] closed loop: channel %0d, %s, 45 dB-Hz, 1500 Hz, %0.0f Hz/s, %0.0f Hz/s^2, NCO 25 Hz off, code %0.4f chip",
               tag, ch, boc ? "BOC(1,1) on set 2" : "C/A on set 0", rate_hz, jerk_hz, code0);
      start_spacing = boc ? 16'h4010 : 16'h8040;
      host_start(ch, `ITZ_MODE_TRACK, boc ? 2'd2 : 2'd0, 64'($rtoi((1525.0 / FS) * 1099511627776.0)) << 24, 32'd0,
                 32'd0, sample);
      start_spacing = 16'h8040;
      wait_cmd(c);
      wait_done(d);
      check(d.ch == ch && !d.cancelled, "closed-loop start done");
      nco_freq = s64(c.carr_freq) / TWO64;
      nco_rate = 0.0;
      nco_code_freq = s64(c.code_freq) / TWO64;
      nco_code_rate = 0.0;
    end
    nco_jerk = 0.0;
    nco_phase = 0.0;
    nco_code = 0.0;
    for (n = 0; n < dumps; n++) begin
      // Integrate one code period
      length = $rtoi((chips - nco_code) / nco_code_freq) + 1;
      ip = 0; qp = 0; ie = 0; qe = 0; il = 0; ql = 0; ive = 0; qve = 0; ivl = 0; qvl = 0;
      data = ((n / 20) % 3 == 1) ? -1.0 : 1.0;
      for (int m = 0; m < steps; m++) begin
        t = (m + 0.5) * length / steps;
        dtheta = (sig_phase + sig_freq * t + 0.5 * sig_rate * t * t + sig_jerk * t * t * t / 6.0) -
                 (nco_phase + nco_freq * t + 0.5 * nco_rate * t * t + nco_jerk * t * t * t / 6.0);
        code_err = (sig_code + (1.023e6 / FS + sig_freq / 1540.0) * t) -
                   (nco_code + nco_code_freq * t + 0.5 * nco_code_rate * t * t);
        weight = data * corr(code_err, boc) / steps;
        ip += weight * $cos(2.0 * 3.14159265358979 * dtheta);
        qp += weight * $sin(2.0 * 3.14159265358979 * dtheta);
        weight = data * corr(code_err + inner, boc) / steps;
        ie += weight * $cos(2.0 * 3.14159265358979 * dtheta);
        qe += weight * $sin(2.0 * 3.14159265358979 * dtheta);
        weight = data * corr(code_err - inner, boc) / steps;
        il += weight * $cos(2.0 * 3.14159265358979 * dtheta);
        ql += weight * $sin(2.0 * 3.14159265358979 * dtheta);
        weight = data * corr(code_err + outer, boc) / steps;
        ive += weight * $cos(2.0 * 3.14159265358979 * dtheta);
        qve += weight * $sin(2.0 * 3.14159265358979 * dtheta);
        weight = data * corr(code_err - outer, boc) / steps;
        ivl += weight * $cos(2.0 * 3.14159265358979 * dtheta);
        qvl += weight * $sin(2.0 * 3.14159265358979 * dtheta);
      end
      // Sample the carrier phase error mid-period over the last 500 dumps, modulo half a cycle
      t = 0.5 * length;
      phase_err = (sig_phase + sig_freq * t + 0.5 * sig_rate * t * t + sig_jerk * t * t * t / 6.0) -
                  (nco_phase + nco_freq * t + 0.5 * nco_rate * t * t + nco_jerk * t * t * t / 6.0);
      phase_err = phase_err - $floor(2.0 * phase_err + 0.5) / 2.0;
      if (n >= 1000) begin
        phase_sum += phase_err;
        phase_sq += phase_err * phase_err;
        phase_count++;
      end
      // Advance the signal and the NCO to the boundary
      t = length;
      sig_phase = sig_phase + sig_freq * t + 0.5 * sig_rate * t * t + sig_jerk * t * t * t / 6.0;
      sig_code = sig_code + (1.023e6 / FS + sig_freq / 1540.0) * t - chips;
      sig_freq = sig_freq + sig_rate * t + 0.5 * sig_jerk * t * t;
      sig_rate = sig_rate + sig_jerk * t;
      nco_phase = nco_phase + nco_freq * t + 0.5 * nco_rate * t * t + nco_jerk * t * t * t / 6.0;
      nco_freq = nco_freq + nco_rate * t + 0.5 * nco_jerk * t * t;
      nco_rate = nco_rate + nco_jerk * t;
      nco_code = nco_code + nco_code_freq * t + 0.5 * nco_code_rate * t * t - chips;
      nco_code_freq = nco_code_freq + nco_code_rate * t;
      sample += length;
      // Apply the update answered at the previous boundary
      if (have_held && !held.is_null) begin
        if (held.mask[`ITZ_FLD_CARR_FREQ]) nco_freq = s64(held.carr_freq) / TWO64;
        if (held.mask[`ITZ_FLD_CARR_RATE]) nco_rate = $itor($signed(held.carr_rate)) / TWO64;
        if (held.mask[`ITZ_FLD_CARR_JERK]) nco_jerk = $itor($signed(held.carr_jerk)) / TWO64 / 4294967296.0;
        if (held.mask[`ITZ_FLD_CODE_FREQ]) begin
          nco_code_freq = s64(held.code_freq) / TWO64;
          nco_code_rate = $itor($signed(held.code_rate)) / TWO64;
        end
        if (held.mask[`ITZ_FLD_CODE_PHASE]) begin
          nco_code = nco_code + $itor($signed({held.code_chip, held.code_frac})) / 4294967296.0;
          jumps++;
          $display("[tb %s] closed loop: bump-jump of %0.2f chip at dump %0d, code error before it %0.4f chip",
                   tag, $itor($signed({held.code_chip, held.code_frac})) / 4294967296.0, n, sig_code - nco_code +
                   $itor($signed({held.code_chip, held.code_frac})) / 4294967296.0);
        end
      end
      send_dump(ch, gen, `ITZ_MODE_TRACK, sample[SW-1:0], pack_taps(
                $rtoi(amplitude * ie + noise_sigma * gauss()), $rtoi(amplitude * qe + noise_sigma * gauss()),
                $rtoi(amplitude * ip + noise_sigma * gauss()), $rtoi(amplitude * qp + noise_sigma * gauss()),
                $rtoi(amplitude * il + noise_sigma * gauss()), $rtoi(amplitude * ql + noise_sigma * gauss()),
                $rtoi(amplitude * ive + noise_sigma * gauss(1)), $rtoi(amplitude * qve + noise_sigma * gauss(1)),
                $rtoi(amplitude * ivl + noise_sigma * gauss(1)), $rtoi(amplitude * qvl + noise_sigma * gauss(1))),
                '0, boc_slot);
      wait_cmd(held);
      code_err = sig_code - nco_code;
      if (n >= dumps / 2 && (code_err > max_late_err || -code_err > max_late_err))
        max_late_err = (code_err < 0.0) ? -code_err : code_err;
      have_held = 1;
      if (lock_at < 0 && status_of(ch)[3]) lock_at = n;
      if (n % 250 == 249) begin
        err_hz = (nco_freq - sig_freq) * FS;
        $display("[tb %s] closed loop: dump %0d frequency error %0.2f Hz, status %h", tag, n + 1, err_hz,
                 status_of(ch));
      end
    end
    err_hz = (nco_freq - sig_freq) * FS;
    code_err = sig_code - nco_code;
    $display("[tb %s] closed loop: PLL lock after %0d dumps, final error %0.3f Hz, code error %0.4f chip, C/N0 %0d", tag,
             lock_at, err_hz, code_err, status_of(ch)[15:8]);
    if (phase_count > 0)
      $display("[tb %s] closed loop: phase error over dumps 1000 to 1499, mean %0.2f deg, rms %0.2f deg", tag,
               360.0 * phase_sum / phase_count, 360.0 * $sqrt(phase_sq / phase_count));
    if (jerk_hz != 0.0) begin
      jerk_phase_mean = 360.0 * phase_sum / phase_count;
      jerk_phase_rms = 360.0 * $sqrt(phase_sq / phase_count);
    end
    if (boc) begin
      $display("[tb %s] closed loop: BOC start %0.4f chip, %0d bump-jumps, largest code error over the second half %0.4f chip",
               tag, code0, jumps, max_late_err);
      check(max_late_err < 0.05, "BOC code error below 0.05 chip over the second half, main peak held");
      if (code0 < 0.3 && code0 > -0.3) check(jumps == 0, "no bump-jump from a main-peak start");
      else check(jumps == 1, "one bump-jump from a side-peak start");
    end
    check(lock_at >= 0 && status_of(ch)[3], "PLL lock reached and held");
    // The BOC runs check the code, their end point is too early for the frequency figure
    if (!boc) check(err_hz < 2.0 && err_hz > -2.0, "frequency error below 2 Hz");
    check(code_err < 0.1 && code_err > -0.1, "code error below 0.1 chip");
    check(status_of(ch)[15:8] > 40 && status_of(ch)[15:8] < 50, "C/N0 estimate within 5 dB of 45 dB-Hz");
    check(status_of(ch)[4], "code lock");
    if (boc_slot) check(bitsync_count == bitsyncs, "no bit edge from a BOC handover");
    if (handover) cfg_loop_coef[0+:256] = saved_set;
    pulse_stop(ch);
  endtask


  // Test: prompts carry the slot of the start, then the slot of a commit
  task automatic test_slot();
    cmd_t c;
    done_t d;
    logic [SW-1:0] s0 = 48'd5000000;
    $display("[tb %s] slot: channel 16 started on slot 17, then a commit to slot 22", tag);
    start_slot = 6'd17;
    host_start(6'd16, `ITZ_MODE_TRACK, 2'd0, 64'h10_0000_0000, 32'd0, 32'd0, s0);
    start_slot = 6'd1;
    wait_cmd(c);
    wait_done(d);
    send_dump(6'd16, 4'd3, `ITZ_MODE_TRACK, s0 + 16368, pack_taps(1000, 0, 50000, 100, 900, 0));
    wait_cmd(c);
    repeat (3) @(posedge clk);
    check(last_prompt_slot == 6'd17, $sformatf("prompt slot %0d after the start, expected 17", last_prompt_slot));
    commit_slot = 6'd22;
    send_commit(`ITZ_CMD_UPDATE, 6'd16, 12'd1 << `ITZ_FLD_SLOT);
    send_dump(6'd16, 4'd3, `ITZ_MODE_TRACK, s0 + 2 * 16368, pack_taps(1000, 0, 50000, 100, 900, 0));
    wait_cmd(c);
    repeat (3) @(posedge clk);
    check(c.mask[`ITZ_FLD_SLOT] && c.slot == 6'd22, "slot commit merged into the update");
    check(last_prompt_slot == 6'd17, "dump that carries the slot commit still reports the old slot");
    send_dump(6'd16, 4'd3, `ITZ_MODE_TRACK, s0 + 3 * 16368, pack_taps(1000, 0, 50000, 100, 900, 0));
    wait_cmd(c);
    wait_done(d);
    repeat (3) @(posedge clk);
    check(d.ch == 16 && !d.cancelled && d.sample == s0 + 3 * 16368, "slot commit done at its boundary");
    check(last_prompt_slot == 6'd17, "dump at the boundary of the slot commit reports the old slot");
    send_dump(6'd16, 4'd3, `ITZ_MODE_TRACK, s0 + 4 * 16368, pack_taps(1000, 0, 50000, 100, 900, 0));
    wait_cmd(c);
    repeat (3) @(posedge clk);
    check(last_prompt_slot == 6'd22, $sformatf("prompt slot %0d after the boundary, expected 22", last_prompt_slot));
    pulse_stop(6'd16);
    $display("[tb %s] slot: prompts carried slot 17, then 22", tag);
  endtask

  // Test: track to hold by a commit, then a host frequency in hold mode
  task automatic test_hold();
    cmd_t c;
    done_t d;
    int prompts;
    logic [SW-1:0] s0 = 48'd3000000;
    $display("[tb %s] hold: channel 14 from track to hold, host frequency in hold", tag);
    host_start(6'd14, `ITZ_MODE_TRACK, 2'd0, 64'h10_0000_0000, 32'd0, 32'd0, s0);
    wait_cmd(c);
    wait_done(d);
    send_dump(6'd14, 4'd7, `ITZ_MODE_TRACK, s0 + 16368, pack_taps(1000, 0, 50000, 100, 900, 0));
    wait_cmd(c);
    check(!c.is_null && c.gen == 4'd7, "track update before the mode change");
    commit_mode = `ITZ_MODE_HOLD;
    send_commit(`ITZ_CMD_UPDATE, 6'd14, 12'd1 << `ITZ_FLD_MODE);
    send_dump(6'd14, 4'd7, `ITZ_MODE_TRACK, s0 + 2 * 16368, pack_taps(1000, 0, 50000, 100, 900, 0));
    wait_cmd(c);
    check(c.mask[`ITZ_FLD_MODE] && c.mode == `ITZ_MODE_HOLD && c.mask[`ITZ_FLD_CARR_FREQ], "mode change merged");
    repeat (3) @(posedge clk);
    prompts = prompt_count;
    send_dump(6'd14, 4'd7, `ITZ_MODE_TRACK, s0 + 3 * 16368, pack_taps(1000, 0, 50000, 100, 900, 0));
    wait_cmd(c);
    check(c.is_null && c.gen == 4'd7, "dump at the change boundary answered null");
    wait_done(d);
    check(d.ch == 14 && !d.cancelled && d.sample == s0 + 3 * 16368, $sformatf("mode commit done at its boundary: ch %0d cancelled %0d sample %0d", d.ch, d.cancelled, d.sample));
    send_dump(6'd14, 4'd8, `ITZ_MODE_HOLD, s0 + 4 * 16368, pack_taps(1000, 0, 50000, 100, 900, 0));
    wait_cmd(c);
    check(c.is_null && c.gen == 4'd8, "hold mode sends no loop output");
    repeat (3) @(posedge clk);
    check(prompt_count == prompts + 2, "transition and hold dumps forwarded as prompts");
    check(status_of(14)[1:0] == `ITZ_MODE_HOLD, "status shows hold");
    commit_carr_freq = 64'h20_0000_0000;
    send_commit(`ITZ_CMD_UPDATE, 6'd14, 12'd1 << `ITZ_FLD_CARR_FREQ);
    send_dump(6'd14, 4'd8, `ITZ_MODE_HOLD, s0 + 5 * 16368, pack_taps(1000, 0, 50000, 100, 900, 0));
    wait_cmd(c);
    check(c.mask == ((12'd1 << `ITZ_FLD_CARR_FREQ) | (12'd1 << `ITZ_FLD_CODE_FREQ)) &&
          c.carr_freq == 64'h20_0000_0000, $sformatf("host frequency in hold, mask %h", c.mask));
    check(c.code_freq == cfg_nom_code_freq + ((64'h20_0000_0000 >> 24) * 64'd713968589 >> 16),
          "carrier-aided code frequency in hold");
    pulse_stop(6'd14);
    wait_done(d);
    check(d.ch == 14 && d.cancelled, "commit waiting for its boundary cancelled by the stop");
  endtask

  // Test: reset in the middle of a job, then a start in the first cycle after it
  task automatic test_reset();
    cmd_t c;
    done_t d;
    $display("[tb %s] reset: during a track update of channel 12", tag);
    host_start(6'd12, `ITZ_MODE_TRACK, 2'd0, 64'h10_0000_0000, 32'd0, 32'd0, 48'd1000);
    wait_cmd(c);
    wait_done(d);
    send_dump(6'd12, 4'd1, `ITZ_MODE_TRACK, 48'd17368, pack_taps(1000, 0, 50000, 100, 900, 0));
    repeat (20) @(posedge clk);
    #1 rst_n = 1'b0;
    repeat (3) begin
      @(posedge clk);
      #1 check(!cmd_valid && !commit_done_valid && !prompt_valid && !fdump_valid && chan_status == '0,
               "outputs idle in reset");
    end
    check(!dump_ready && !fst_ready, "no request accepted in reset");
    @(negedge clk);
    rst_n = 1'b1;
    cmd_queue.delete();
    done_queue.delete();
    commit_kind = `ITZ_CMD_START;
    commit_ch = 6'd12;
    commit_valid = 1'b1;
    #1 check(commit_ready, "start accepted in the first cycle after reset");
    @(posedge clk);
    #1 commit_valid = 1'b0;
    wait_cmd(c);
    check(c.kind == `ITZ_CMD_START && c.ch == 12, "start after reset");
    wait_done(d);
    check(d.ch == 12 && !d.cancelled, "start done after reset");
    send_dump(6'd12, 4'd1, `ITZ_MODE_TRACK, 48'd17368, pack_taps(1000, 0, 50000, 100, 900, 0));
    wait_cmd(c);
    check(c.kind == `ITZ_CMD_UPDATE && !c.is_null, "first dump after reset closes the loop");
  endtask

  // Send a commit and count the cycles until it is taken
  task automatic send_commit_count(input logic [1:0] kind, input logic [5:0] ch, input logic [11:0] mask,
                                   output int waits, output bit busy_at_take);
    @(negedge clk);
    commit_kind = kind;
    commit_ch = ch;
    commit_mask = mask;
    commit_valid = 1'b1;
    waits = 0;
    #1;
    while (!commit_ready) begin
      waits++;
      if (waits > 50000) $fatal(1, "commit_ready stuck low");
      @(negedge clk);
      #1;
    end
    busy_at_take = dut.engine_busy && dut.engine_ch == ch;
    @(posedge clk);
    #1 commit_valid = 1'b0;
  endtask

  task automatic wait_engine_on(input logic [5:0] ch);
    int guard = 0;
    while (!(dut.engine_busy && dut.engine_ch == ch)) begin
      @(posedge clk);
      guard++;
      if (guard > 2000) $fatal(1, "engine never ran a job of channel %0d", ch);
    end
  endtask

  // Test: a commit and a stop for the channel of the running job are taken within the bound
  task automatic test_busy();
    cmd_t c;
    done_t d;
    int waits;
    bit busy;
    logic [SW-1:0] first = 48'd17368;
    logic [SW-1:0] period = 48'd16368;
    logic [63:0] freq = 64'h0000_0012_3456_789A;
    $display("[tb %s] busy: commit and stop during jobs of channel 15", tag);
    host_start(6'd15, `ITZ_MODE_TRACK, 2'd0, 64'h10_0000_0000, 32'd0, 32'd0, 48'd1000);
    wait_cmd(c);
    wait_done(d);

    // Commit while the engine answers the first dump
    commit_carr_freq = freq;
    send_dump(6'd15, 4'd1, `ITZ_MODE_TRACK, first, pack_taps(1000, 0, 50000, 100, 900, 0));
    wait_engine_on(6'd15);
    send_commit_count(`ITZ_CMD_UPDATE, 6'd15, 12'd1 << `ITZ_FLD_CARR_FREQ, waits, busy);
    $display("[tb %s] busy: commit taken after %0d cycles, engine on the channel %0d", tag, waits, busy);
    check(busy, "commit taken while the engine runs a job of its channel");
    check(waits <= 12, $sformatf("commit waited %0d cycles, the bound is 12", waits));
    wait_cmd(c);
    check(c.kind == `ITZ_CMD_UPDATE && c.ch == 15 && c.carr_freq != freq, "commit held out of the running job");
    check(done_queue.size() == 0, "held commit not done early");

    // The next dump carries the commit and the one after completes it
    send_dump(6'd15, 4'd1, `ITZ_MODE_TRACK, first + period, pack_taps(1000, 0, 50000, 100, 900, 0));
    wait_cmd(c);
    check(c.kind == `ITZ_CMD_UPDATE && c.mask[`ITZ_FLD_CARR_FREQ] && c.carr_freq == freq,
          $sformatf("commit merged into the next update, mask %h frequency %h", c.mask, c.carr_freq));
    send_dump(6'd15, 4'd1, `ITZ_MODE_TRACK, first + 2 * period, pack_taps(1000, 0, 50000, 100, 900, 0));
    wait_cmd(c);
    wait_done(d);
    check(d.ch == 15 && !d.cancelled, "held commit completed");

    // Stop while the engine answers a dump
    send_dump(6'd15, 4'd1, `ITZ_MODE_TRACK, first + 3 * period, pack_taps(1000, 0, 50000, 100, 900, 0));
    wait_engine_on(6'd15);
    send_commit_count(`ITZ_CMD_STOP, 6'd15, 12'd0, waits, busy);
    $display("[tb %s] busy: stop taken after %0d cycles, engine on the channel %0d", tag, waits, busy);
    check(busy, "stop taken while the engine runs a job of its channel");
    check(waits <= 12, $sformatf("stop waited %0d cycles, the bound is 12", waits));
    wait_cmd(c);
    check(c.kind == `ITZ_CMD_UPDATE && c.ch == 15, "running job answered first");
    wait_cmd(c);
    check(c.kind == `ITZ_CMD_STOP && c.ch == 15, "held stop sent after the job");
    pulse_stop(6'd15);
    wait_done(d);
    check(d.ch == 15 && !d.cancelled, "stop done");
    repeat (3) @(posedge clk);
    check(status_of(15)[2] == 1'b0, "channel 15 inactive after the stop");
  endtask

  // One group of tests when +test=<group> is given, all of them otherwise
  string only = "";

  function automatic bit selected(input string group);
    return only == "" || only == group;
  endfunction

  // A pending word seen by the engine is zero unless its flag says it was written
  always @(posedge clk) begin
    if (rst_n && selected("guard") && dut.u_engine.state_reg == `ITZ_LOOP_S_CLASS) begin
      if (dut.u_engine.f_cstate_reg == `ITZ_LOOP_CS_IDLE && dut.u_engine.cm_reg != '0)
        $fatal(1, "engine took a commit word of channel %0d with no commit pending", dut.u_engine.ch_reg);
      if (!dut.u_engine.f_ho_reg && dut.u_engine.ho_reg != '0)
        $fatal(1, "engine took a handover word of channel %0d with no handover pending", dut.u_engine.ch_reg);
    end
  end

  initial begin
    if (!$value$plusargs("vec_dir=%s", vec_dir)) vec_dir = ".";
    void'($value$plusargs("test=%s", only));
    load_config();
    // Fill the request RAMs with ones, as a never-written macro may hold anything
    for (int k = 0; k < 64; k++) begin
      dut.u_commit_ram.mem[k] = '1;
      dut.u_handover_ram.mem[k] = '1;
    end
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    if (selected("open_loop")) begin
      test_open_loop();
      test_stale();
      test_cancel();
    end
    load_handover();
    if (selected("merge")) test_merge();
    if (selected("switch")) test_switch();
    if (selected("guard")) test_guard();
    if (selected("closed_loop")) test_closed_loop(6'd11, 60.0, 0.0);
    if (selected("jerk")) test_closed_loop(6'd13, 500.0, 100.0);
    if (selected("boc")) begin
      test_closed_loop(6'd24, 60.0, 0.0, 1'b1, 0.125, 1500);
      test_closed_loop(6'd25, 60.0, 0.0, 1'b1, -0.125, 1500);
      test_closed_loop(6'd26, 60.0, 0.0, 1'b1, 0.5625, 1500);
      test_closed_loop(6'd27, 60.0, 0.0, 1'b1, -0.5625, 1500);
      test_closed_loop(6'd28, 60.0, 0.0, 1'b1, 0.125, 1500, 1'b1);
      test_closed_loop(6'd29, 60.0, 0.0, 1'b1, -0.125, 1500, 1'b1);
    end
    if (selected("boc4")) begin
      test_closed_loop(6'd34, 60.0, 0.0, 1'b1, 0.125, 1500, 1'b1, 4092);
      test_closed_loop(6'd35, 60.0, 0.0, 1'b1, -0.125, 1500, 1'b1, 4092);
    end
    if (selected("boc_handover")) test_boc_handover();
    if (selected("cn0")) test_cn0();
    if (selected("start_code")) test_start_code();
    if (selected("slot")) test_slot();
    if (selected("hold")) test_hold();
    if (selected("busy")) test_busy();
    if (selected("reset")) test_reset();
    update_cycles = max_update_cycles;
    done = 1'b1;
  end

endmodule

module tb_itz_loop;

  bit done_high;
  bit done_terr;
  longint cycles_high;
  longint cycles_terr;
  real rms_high;
  real rms_terr;

  // Both builds run side by side
  tb_itz_loop_run #(
      .HD    (1'b1),
      .SUFFIX("")
  ) u_high_dynamic (
      .done         (done_high),
      .update_cycles(cycles_high)
  );

  tb_itz_loop_run #(
      .HD    (1'b0),
      .SUFFIX("_terr")
  ) u_terrestrial (
      .done         (done_terr),
      .update_cycles(cycles_terr)
  );

  initial begin
    wait (done_high && done_terr);
    rms_high = u_high_dynamic.jerk_phase_rms;
    rms_terr = u_terrestrial.jerk_phase_rms;
    if (u_high_dynamic.selected("jerk")) begin
      $display("MEASURE loop_phase_error_mean_deg_high_dynamic %0.4f", u_high_dynamic.jerk_phase_mean);
      $display("MEASURE loop_phase_error_rms_deg_high_dynamic %0.4f", rms_high);
      $display("MEASURE loop_phase_error_mean_deg_terrestrial %0.4f", u_terrestrial.jerk_phase_mean);
      $display("MEASURE loop_phase_error_rms_deg_terrestrial %0.4f", rms_terr);
      // The jerk integrator must at least halve the rms phase error under a constant jerk
      if (!(rms_high < 0.5 * rms_terr))
        $fatal(1, "jerk benefit: high-dynamic rms phase error %0.4f deg not below half the terrestrial %0.4f deg",
               rms_high, rms_terr);
    end
    $display("MEASURE loop_cycles_per_update %0d", (cycles_high > cycles_terr) ? cycles_high : cycles_terr);
    if (cycles_high >= 1000 || cycles_terr >= 1000) $fatal(1, "1000 cycles per update exceeded");
    $display("TEST PASSED");
    $finish;
  end

endmodule
