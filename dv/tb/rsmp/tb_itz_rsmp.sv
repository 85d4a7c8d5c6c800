// Resampler testbench

`timescale 1ns / 1ps

module tb_itz_rsmp;

  localparam int MAX_CASES = 12;
  localparam int FIELDS = 23;
  localparam int MAX_SAMPLES = 1 << 20;
  localparam int MAX_WORDS = 16384;
  localparam int NONE = 32'hFFFFFFFF;
  localparam int EPOCH_PERIOD = 1000;
  localparam int WATCHDOG_CYCLES = 20000000;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        smp_valid = 1'b0;
  logic [ 3:0] smp_i = '0;
  logic [ 3:0] smp_q = '0;
  logic [47:0] smp_count = '0;
  logic [31:0] cfg_sb_freq = '0;
  logic [31:0] cfg_rate = '0;
  logic [ 3:0] cfg_shift = '0;
  logic [31:0] epoch_count = '0;
  logic        snap_cmd_valid = 1'b0;
  logic [13:0] snap_cmd_words = '0;
  logic        search_busy = 1'b0;
  wire         snap_busy;
  wire         snap_done;
  wire         snap_refused;
  wire         snap_valid;
  wire  [13:0] snap_words;
  wire  [31:0] snap_tag_epoch;
  wire  [47:0] snap_tag_sample;
  wire  [31:0] snap_tag_phase;
  logic        snap_rd_en = 1'b0;
  logic [12:0] snap_rd_addr = '0;
  wire  [63:0] snap_rd_data;

  itz_rsmp dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .smp_valid      (smp_valid),
      .smp_i          (smp_i),
      .smp_q          (smp_q),
      .smp_count      (smp_count),
      .cfg_sb_freq    (cfg_sb_freq),
      .cfg_rate       (cfg_rate),
      .cfg_shift      (cfg_shift),
      .epoch_count    (epoch_count),
      .snap_cmd_valid (snap_cmd_valid),
      .snap_cmd_words (snap_cmd_words),
      .search_busy    (search_busy),
      .snap_busy      (snap_busy),
      .snap_done      (snap_done),
      .snap_refused   (snap_refused),
      .snap_valid     (snap_valid),
      .snap_words     (snap_words),
      .snap_tag_epoch (snap_tag_epoch),
      .snap_tag_sample(snap_tag_sample),
      .snap_tag_phase (snap_tag_phase),
      .snap_rd_en     (snap_rd_en),
      .snap_rd_addr   (snap_rd_addr),
      .snap_rd_data   (snap_rd_data)
  );

  always #1 clk = ~clk;

  // Vectors from the model
  logic [31:0] case_mem[0:MAX_CASES*FIELDS-1];
  logic [7:0] smp_mem[0:MAX_SAMPLES-1];
  logic [63:0] snap_mem[0:MAX_WORDS-1];
  logic [31:0] meta_mem[0:2];
  string vec_dir;

  int unsigned cycle = 0;
  int done_count = 0;
  int done_sample = -1;
  int current_sample = 0;

  // Step to just after the next rising edge, so inputs never race the design
  task automatic tick();
    @(posedge clk);
    #0.1;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    if (rst_n && snap_done) begin
      done_count++;
      done_sample = current_sample;
    end
  end

  // Pulse one capture command and check the answer
  task automatic command(logic [13:0] words, bit with_search, bit expect_refused);
    bit busy_before = snap_busy;
    snap_cmd_valid = 1'b1;
    snap_cmd_words = words;
    search_busy    = with_search;
    tick();
    snap_cmd_valid = 1'b0;
    search_busy    = 1'b0;
    if (snap_refused !== expect_refused) $fatal(1, "command: snap_refused %0b", snap_refused);
    if (expect_refused && snap_busy !== busy_before) $fatal(1, "refused command changed snap_busy");
    if (!expect_refused && !snap_busy) $fatal(1, "accepted command without snap_busy");
    if (!expect_refused && snap_valid) $fatal(1, "snapshot still valid after the capture started");
    tick();
    if (snap_refused) $fatal(1, "snap_refused longer than one cycle");
  endtask

  task automatic run_case(int number);
    int base = number * FIELDS;
    int count = int'(case_mem[base+3]);
    logic [47:0] first_index = {case_mem[base+5][15:0], case_mem[base+4]};
    int restart = int'(case_mem[base+6]);
    int cmd_at = int'(case_mem[base+7]);
    int search_at = int'(case_mem[base+9]);
    int running_at = int'(case_mem[base+10]);
    int offset = int'(case_mem[base+11]);
    int words = int'(case_mem[base+16]);
    int snap_offset = int'(case_mem[base+17]);
    int gap_low = int'(case_mem[base+19]);
    int gap_high = int'(case_mem[base+20]);
    int last_sample = int'(case_mem[base+21]);
    int reset_at = int'(case_mem[base+22]);
    int gap;
    int used;

    $display("[rsmp] case %0d: %0d input samples, rate %h, sideband %h, %0d words", number, count,
             case_mem[base+1], case_mem[base], words);
    cfg_sb_freq = case_mem[base];
    cfg_rate    = case_mem[base+1];
    cfg_shift   = case_mem[base+2][3:0];
    rst_n       = 1'b0;
    repeat (3) tick();
    done_count = 0;
    done_sample = -1;
    used = 0;

    // The first sample comes in the first cycle after reset
    for (int n = 0; n < count; n++) begin
      gap = (n == 0) ? 1 : $urandom_range(gap_low, gap_high);
      for (int idle = used + 1; idle < gap; idle++) tick();
      rst_n          = 1'b1;
      current_sample = n;
      smp_valid      = 1'b1;
      smp_i          = smp_mem[offset+n][7:4];
      smp_q          = smp_mem[offset+n][3:0];
      smp_count      = (restart == NONE || n < restart) ? first_index + 48'(n) : 48'(n - restart);
      epoch_count    = case_mem[base+18] + 32'(n / EPOCH_PERIOD);
      tick();
      smp_valid = 1'b0;
      used = 0;
      if (n == search_at) begin
        command(14'd5, 1'b1, 1'b1);
        used = 2;
        $display("[rsmp] case %0d: command refused while a search runs", number);
      end
      if (n == running_at) begin
        if (!snap_busy) $fatal(1, "no capture running at sample %0d", n);
        command(14'd7, 1'b0, 1'b1);
        used = 2;
        $display("[rsmp] case %0d: command refused during a capture", number);
      end
      if (n == cmd_at) begin
        command(case_mem[base+8][13:0], 1'b0, 1'b0);
        used = 2;
      end
      if (n == reset_at) begin
        if (!snap_busy) $fatal(1, "no capture running at sample %0d", n);
        tick();
        rst_n = 1'b0;
        repeat (10) begin
          tick();
          if (snap_busy || snap_refused || snap_valid) $fatal(1, "capture state left after reset");
        end
        if (done_count != 0) $fatal(1, "done pulse for a capture cut by reset");
        $display("[rsmp] case %0d: reset during the capture ends it without done", number);
        return;
      end
    end
    repeat (10) tick();

    // One done pulse, in the gap after the last captured input sample
    if (done_count != 1) $fatal(1, "case %0d: %0d done pulses", number, done_count);
    if (done_sample != last_sample)
      $fatal(1, "case %0d: done after sample %0d, expected %0d", number, done_sample, last_sample);
    if (snap_busy) $fatal(1, "case %0d: still busy", number);
    if (snap_valid !== 1'b1 || snap_words !== 14'(words))
      $fatal(1, "case %0d: snapshot valid %0b with %0d words, expected valid with %0d", number, snap_valid,
             snap_words, words);

    // Tag
    if (snap_tag_epoch !== case_mem[base+12] || snap_tag_sample !== {case_mem[base+14][15:0], case_mem[base+13]}
        || snap_tag_phase !== case_mem[base+15])
      $fatal(
          1,
          "case %0d: tag %h %h %h, expected %h %h %h",
          number,
          snap_tag_epoch,
          snap_tag_sample,
          snap_tag_phase,
          case_mem[base+12],
          {
            case_mem[base+14][15:0], case_mem[base+13]
          },
          case_mem[base+15]
      );

    // Snapshot read-back, one read a cycle
    for (int w = 0; w < words; w++) begin
      snap_rd_en   = 1'b1;
      snap_rd_addr = 13'(w);
      tick();
      if (snap_rd_data !== snap_mem[snap_offset+w])
        $fatal(
            1,
            "case %0d word %0d: %h, expected %h",
            number,
            w,
            snap_rd_data,
            snap_mem[snap_offset+w]
        );
    end
    snap_rd_en = 1'b0;
    $display("[rsmp] case %0d: tag and %0d snapshot words match", number, words);
  endtask

  initial begin
    int num_cases;
    if (!$value$plusargs("vec_dir=%s", vec_dir)) vec_dir = ".";
    $readmemh({vec_dir, "/rs_case.hex"}, case_mem);
    $readmemh({vec_dir, "/rs_smp.hex"}, smp_mem);
    $readmemh({vec_dir, "/rs_snap.hex"}, snap_mem);
    $readmemh({vec_dir, "/rs_meta.hex"}, meta_mem);
    num_cases = int'(meta_mem[0]);
    if (num_cases == 0 || num_cases > MAX_CASES) $fatal(1, "bad vector files in %s", vec_dir);
    for (int n = 0; n < num_cases; n++) run_case(n);
    $display("TEST PASSED");
    $finish;
  end

endmodule
