// Front-end testbench

`timescale 1ns / 1ps

module tb_itz_fe;

  localparam int MAX_CASES = 16;
  localparam int MAX_SAMPLES = 32768;
  localparam int RING_WORDS = 512;
  localparam int LATENCY = 5;
  localparam int WATCHDOG_CYCLES = 20000000;
  localparam int AGC_LATENCY = 3;
  localparam int AGC_MAX_STEPS = 16;
  localparam int AGC_MAX_SAMPLES = 16384;
  localparam int AGC_MAX_WINDOWS = 64;
  localparam int AGC_TOTAL_MAX = 1100000;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         fe_strobe = 1'b0;
  logic [  3:0] fe_i = '0;
  logic [  3:0] fe_q = '0;
  logic         cfg_enable = 1'b0;
  logic [  1:0] cfg_bits = '0;
  logic [  3:0] cfg_shift = '0;
  logic [ 31:0] cfg_if_freq = '0;
  logic [  4:0] cfg_agc_window = 5'd20;
  logic         cfg_agc_restart = 1'b0;
  wire  [167:0] agc_i_count;
  wire  [167:0] agc_q_count;
  wire          smp_valid;
  wire  [  3:0] smp_i;
  wire  [  3:0] smp_q;
  wire  [ 47:0] smp_count;
  logic         ring_rd_en = 1'b0;
  logic [  8:0] ring_rd_addr = '0;
  wire  [ 63:0] ring_rd_data;
  wire          fe_error;
  wire          agc_valid;
  wire  [ 63:0] agc_i_hist;
  wire  [ 63:0] agc_q_hist;

  itz_fe dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .fe_strobe      (fe_strobe),
      .fe_i           (fe_i),
      .fe_q           (fe_q),
      .cfg_enable     (cfg_enable),
      .cfg_bits       (cfg_bits),
      .cfg_shift      (cfg_shift),
      .cfg_if_freq    (cfg_if_freq),
      .cfg_agc_window (cfg_agc_window),
      .cfg_agc_restart(cfg_agc_restart),
      .smp_valid      (smp_valid),
      .smp_i          (smp_i),
      .smp_q          (smp_q),
      .smp_count      (smp_count),
      .ring_rd_en     (ring_rd_en),
      .ring_rd_addr   (ring_rd_addr),
      .ring_rd_data   (ring_rd_data),
      .fe_error       (fe_error),
      .agc_i_count    (agc_i_count),
      .agc_q_count    (agc_q_count),
      .agc_valid      (agc_valid),
      .agc_i_hist     (agc_i_hist),
      .agc_q_hist     (agc_q_hist)
  );

  always #1 clk = ~clk;

  // Vectors from the model
  logic [31:0] case_mem[0:MAX_CASES*7-1];
  logic [31:0] smp_mem[0:MAX_SAMPLES*6-1];
  logic [64:0] ring_mem[0:MAX_CASES*RING_WORDS-1];
  logic [31:0] meta_mem[0:4];
  logic [31:0] agc_step_mem[0:AGC_MAX_STEPS*7-1];
  logic [31:0] agc_smp_mem[0:AGC_MAX_SAMPLES*3-1];
  logic [31:0] agc_win_mem[0:AGC_MAX_WINDOWS*21-1];
  string vec_dir;

  int unsigned cycle = 0;
  int case_base = 0;
  int outputs_seen = 0;
  int errors_seen = 0;
  int strobe_cycle[$];
  bit monitor_on = 1'b0;
  bit agc_phase = 1'b0;
  int agc_strobe_cycle[];
  int agc_windows_seen = 0;
  int agc_windows_expected = 0;

  // Step to just after the next rising edge, so inputs never race the design
  task automatic tick();
    @(posedge clk);
    #0.1;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // Compare every output sample with the model
  always @(posedge clk) begin
    if (rst_n && smp_valid && !agc_phase) begin
      int k;
      int sent;
      k = case_base + outputs_seen;
      if (!monitor_on) $fatal(1, "output sample outside a case");
      if (smp_count !== 48'(outputs_seen))
        $fatal(1, "sample %0d: smp_count %0d", outputs_seen, smp_count);
      if (smp_i !== smp_mem[k*6+3][3:0] || smp_q !== smp_mem[k*6+4][3:0])
        $fatal(
            1,
            "sample %0d: output %h %h, expected %h %h",
            outputs_seen,
            smp_i,
            smp_q,
            smp_mem[k*6+3][3:0],
            smp_mem[k*6+4][3:0]
        );
      sent = strobe_cycle.pop_front();
      if (int'(cycle) - sent != LATENCY)
        $fatal(1, "sample %0d: latency %0d", outputs_seen, int'(cycle) - sent);
      outputs_seen++;
    end
  end

  // Compare every AGC window with the model
  always @(posedge clk) begin
    if (rst_n && agc_valid) begin
      int base;
      int last;
      if (!agc_phase || agc_windows_seen >= agc_windows_expected)
        $fatal(1, "unexpected AGC window after %0d windows", agc_windows_seen);
      base = agc_windows_seen * 21;
      last = int'(agc_win_mem[base]);
      if (int'(cycle) - agc_strobe_cycle[last] != AGC_LATENCY)
        $fatal(
            1,
            "AGC window %0d: latency %0d from sample %0d",
            agc_windows_seen,
            int'(cycle) - agc_strobe_cycle[last],
            last
        );
      for (int k = 0; k < 8; k++) begin
        if (agc_i_count[21*k+:21] !== agc_win_mem[base+1+k][20:0] ||
            agc_q_count[21*k+:21] !== agc_win_mem[base+9+k][20:0])
          $fatal(
              1,
              "AGC window %0d level %0d: counts %0d %0d, expected %0d %0d",
              agc_windows_seen,
              k,
              agc_i_count[21*k+:21],
              agc_q_count[21*k+:21],
              agc_win_mem[base+1+k],
              agc_win_mem[base+9+k]
          );
      end
      if (agc_i_hist !== {agc_win_mem[base+18], agc_win_mem[base+17]} ||
          agc_q_hist !== {agc_win_mem[base+20], agc_win_mem[base+19]})
        $fatal(
            1,
            "AGC window %0d: ports %h %h, expected %h%h %h%h",
            agc_windows_seen,
            agc_i_hist,
            agc_q_hist,
            agc_win_mem[base+18],
            agc_win_mem[base+17],
            agc_win_mem[base+20],
            agc_win_mem[base+19]
        );
      $display("[fe] AGC window %0d ends with sample %0d, I %h Q %h", agc_windows_seen, last,
               agc_i_hist, agc_q_hist);
      agc_windows_seen <= agc_windows_seen + 1;
    end
  end

  // Drive the AGC steps, each restart one cycle after the last strobe of the step before
  task automatic run_agc(int num_steps);
    int index = 0;
    $display("[fe] AGC: %0d steps, %0d windows expected", num_steps, agc_windows_expected);
    agc_phase = 1'b1;
    agc_strobe_cycle = new[AGC_TOTAL_MAX];
    for (int step = 0; step < num_steps; step++) begin
      int kind = int'(agc_step_mem[step*7]);
      int bits_code = int'(agc_step_mem[step*7+1]);
      int window = int'(agc_step_mem[step*7+2]);
      int count = int'(agc_step_mem[step*7+3]);
      int offset = int'(agc_step_mem[step*7+4]);
      int fill = int'(agc_step_mem[step*7+5]);
      int fixed_gap = int'(agc_step_mem[step*7+6]);
      $display("[fe] AGC step %0d: kind %0d, bits code %0d, W %0d, %0d samples", step, kind,
               bits_code, window, count);
      case (kind)
        0: begin
          rst_n = 1'b0;
          cfg_bits = bits_code[1:0];
          cfg_agc_window = window[4:0];
          tick();
          if (agc_valid !== 1'b0) $fatal(1, "agc_valid in reset");
          repeat (2) tick();
          if (agc_i_hist !== '0 || agc_q_hist !== '0 || agc_i_count !== '0)
            $fatal(1, "AGC outputs not cleared by reset");
          rst_n = 1'b1;
        end
        1: begin
          cfg_enable = 1'b0;
          cfg_bits = bits_code[1:0];
          cfg_agc_window = window[4:0];
          repeat (3) tick();
          cfg_enable = 1'b1;
        end
        2: begin
          cfg_agc_window  = window[4:0];
          cfg_agc_restart = 1'b1;
          tick();
          cfg_agc_restart = 1'b0;
        end
        default: cfg_bits = bits_code[1:0];
      endcase
      for (int k = 0; k < count; k++) begin
        int gap = (fixed_gap != 0) ? fixed_gap : int'(agc_smp_mem[(offset+k)*3]);
        for (int idle = 1; idle < gap; idle++) begin
          fe_strobe = 1'b0;
          fe_i = 4'($urandom);
          fe_q = 4'($urandom);
          tick();
        end
        fe_strobe = 1'b1;
        fe_i = (fill != 0) ? fill[7:4] : agc_smp_mem[(offset+k)*3+1][3:0];
        fe_q = (fill != 0) ? fill[3:0] : agc_smp_mem[(offset+k)*3+2][3:0];
        tick();
        agc_strobe_cycle[index] = int'(cycle) - 1;
        index++;
        fe_strobe = 1'b0;
      end
    end
    repeat (AGC_LATENCY + 4) tick();
    if (agc_windows_seen != agc_windows_expected)
      $fatal(1, "%0d AGC windows seen, expected %0d", agc_windows_seen, agc_windows_expected);
    cfg_enable = 1'b0;
    repeat (3) tick();
    agc_phase = 1'b0;
    $display("[fe] AGC: %0d windows over %0d samples match the model", agc_windows_seen, index);
  endtask

  // Drive one case
  task automatic run_case(int number);
    int bits_code = int'(case_mem[number*7]);
    int shift = int'(case_mem[number*7+1]);
    int count = int'(case_mem[number*7+3]);
    bit by_reset = (case_mem[number*7+4] == 0);
    int stop_end = int'(case_mem[number*7+5]);
    int offset = int'(case_mem[number*7+6]);
    int gap;
    int checked = 0;

    $display("[fe] case %0d: %0d samples, bits code %0d, shift %0d, start by %0s", number, count,
             bits_code, shift, by_reset ? "reset" : "enable");
    cfg_bits    = bits_code[1:0];
    cfg_shift   = shift[3:0];
    cfg_if_freq = case_mem[number*7+2];
    if (by_reset) begin
      rst_n = 1'b0;
      cfg_enable = 1'b1;
      repeat (3) tick();
    end else begin
      cfg_enable = 1'b0;
      repeat (3) tick();
    end
    if (smp_count !== '0) $fatal(1, "count not zero at the start of case %0d", number);
    strobe_cycle.delete();
    case_base    = offset;
    outputs_seen = 0;
    monitor_on   = 1'b1;

    // Strobes, the first one in the first cycle after reset or enable
    for (int k = 0; k < count; k++) begin
      gap = int'(smp_mem[(offset+k)*6]);
      for (int idle = 1; idle < gap; idle++) begin
        fe_strobe = 1'b0;
        fe_i = 4'($urandom);
        fe_q = 4'($urandom);
        tick();
      end
      if (k == 0) begin
        rst_n = 1'b1;
        cfg_enable = 1'b1;
      end
      fe_strobe = 1'b1;
      fe_i = smp_mem[(offset+k)*6+1][3:0];
      fe_q = smp_mem[(offset+k)*6+2][3:0];
      tick();
      strobe_cycle.push_back(int'(cycle) - 1);
      fe_strobe = 1'b0;
      if (fe_error !== smp_mem[(offset+k)*6+5][0])
        $fatal(1, "sample %0d: fe_error %0b", k, fe_error);
      if (fe_error) errors_seen++;
    end

    // Reset or disable with a sample in flight: nothing more may come out
    if (stop_end != 0) begin
      tick();
      if (stop_end == 1) rst_n = 1'b0;
      else cfg_enable = 1'b0;
      repeat (LATENCY + 2) begin
        tick();
        if (smp_valid) $fatal(1, "sample out after %0s", (stop_end == 1) ? "reset" : "disable");
      end
      monitor_on = 1'b0;
      if (outputs_seen != count - 1)
        $fatal(1, "%0d samples out before the stop, expected %0d", outputs_seen, count - 1);
      if (smp_count !== '0) $fatal(1, "count not cleared by the stop");
      $display("[fe] case %0d: %0s with one sample in flight, %0d samples checked", number,
               (stop_end == 1) ? "reset" : "disable", outputs_seen);
      return;
    end
    repeat (LATENCY + 2) tick();
    if (outputs_seen != count || smp_count !== 48'(count))
      $fatal(1, "case %0d: %0d samples out", number, outputs_seen);

    // Read the ring back, one read a cycle
    for (int w = 0; w < RING_WORDS; w++) begin
      ring_rd_en   = 1'b1;
      ring_rd_addr = 9'(w);
      tick();
      if (ring_mem[number*RING_WORDS+w][64]) begin
        if (ring_rd_data !== ring_mem[number*RING_WORDS+w][63:0])
          $fatal(
              1,
              "case %0d ring word %0d: %h, expected %h",
              number,
              w,
              ring_rd_data,
              ring_mem[number*RING_WORDS+w][63:0]
          );
        checked++;
      end
    end
    ring_rd_en = 1'b0;
    monitor_on = 1'b0;
    $display("[fe] case %0d: %0d samples and %0d ring words match", number, outputs_seen, checked);
  endtask

  initial begin
    int num_cases;
    if (!$value$plusargs("vec_dir=%s", vec_dir)) vec_dir = ".";
    $readmemh({vec_dir, "/fe_case.hex"}, case_mem);
    $readmemh({vec_dir, "/fe_smp.hex"}, smp_mem);
    $readmemh({vec_dir, "/fe_ring.hex"}, ring_mem);
    $readmemh({vec_dir, "/fe_meta.hex"}, meta_mem);
    $readmemh({vec_dir, "/fe_agc_step.hex"}, agc_step_mem);
    $readmemh({vec_dir, "/fe_agc_smp.hex"}, agc_smp_mem);
    $readmemh({vec_dir, "/fe_agc_win.hex"}, agc_win_mem);
    agc_windows_expected = int'(meta_mem[3]);
    cfg_agc_window = meta_mem[4][4:0];
    num_cases = int'(meta_mem[0]);
    if (num_cases == 0 || num_cases > MAX_CASES) $fatal(1, "bad vector files in %s", vec_dir);
    for (int n = 0; n < num_cases; n++) run_case(n);
    $display("[fe] %0d strobe spacing errors flagged as expected", errors_seen);
    if (errors_seen == 0) $fatal(1, "no spacing error exercised");
    run_agc(int'(meta_mem[2]));
    $display("TEST PASSED");
    $finish;
  end

endmodule
