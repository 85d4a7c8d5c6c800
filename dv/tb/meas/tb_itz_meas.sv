// itz_meas unit testbench

`timescale 1ns / 1ps

`include "itz_defs.vh"

bind itz_meas itz_meas_sva u_meas_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_enable       (cfg_enable),
    .epoch_tick       (epoch_tick),
    .epoch_count      (epoch_count),
    .epoch_post_valid (epoch_post_valid),
    .epoch_post_sample(epoch_post_sample),
    .latch_rd_en      (latch_rd_en),
    .rec_valid        (rec_valid),
    .rec_ready        (rec_ready),
    .rec_data         (rec_data),
    .status           (status),
    .epoch_done       (epoch_done),
    .mark_done        (mark_done),
    .tick_dropped     (tick_dropped)
);

module tb_itz_meas;

  localparam int NUM_CH = 48;
  localparam longint WATCHDOG = 300000;

  // Clock, reset, watchdog
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cyc = 0;
  always #1 clk = ~clk;
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) $fatal(1, "FAIL watchdog: %0d cycles", cyc);
  end

  function automatic void check(bit ok, string what);
    if (!ok) $fatal(1, "FAIL %s (cycle %0d)", what, cyc);
  endfunction

  // DUT signals
  logic cfg_enable = 0;
  logic fe_strobe = 0;
  logic [47:0] smp_count = 0;
  logic epoch_tick = 0;
  logic time_mark = 0;
  logic [31:0] epoch_count;
  logic epoch_post_valid;
  logic [47:0] epoch_post_sample;
  logic epoch_mask_valid = 0;
  logic [47:0] epoch_mask = 0;
  logic latch_valid = 0;
  logic [5:0] latch_ch = 0;
  logic latch_ok = 0;
  logic latch_rd_en;
  logic [5:0] latch_rd_ch;
  logic [191:0] latch_rd_data;
  logic [767:0] chan_status = 0;
  logic rec_valid;
  logic rec_ready = 0;
  logic [255:0] rec_data;
  logic [7:0] status;
  logic epoch_done, mark_done, tick_dropped;

  itz_meas dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enable       (cfg_enable),
      .fe_enable        (1'b1),
      .fe_strobe        (fe_strobe),
      .smp_count        (smp_count),
      .epoch_tick       (epoch_tick),
      .time_mark        (time_mark),
      .epoch_count      (epoch_count),
      .epoch_post_valid (epoch_post_valid),
      .epoch_post_sample(epoch_post_sample),
      .epoch_mask_valid (epoch_mask_valid),
      .epoch_mask       (epoch_mask),
      .latch_valid      (latch_valid),
      .latch_ch         (latch_ch),
      .latch_ok         (latch_ok),
      .latch_rd_en      (latch_rd_en),
      .latch_rd_ch      (latch_rd_ch),
      .latch_rd_data    (latch_rd_data),
      .chan_status      (chan_status),
      .rec_valid        (rec_valid),
      .rec_ready        (rec_ready),
      .rec_data         (rec_data),
      .status           (status),
      .epoch_done       (epoch_done),
      .mark_done        (mark_done),
      .tick_dropped     (tick_dropped)
  );

  // ---------------------------------------------------------------- latch RAM model
  bit [191:0] latch_mem[NUM_CH];
  always @(posedge clk) begin
    latch_rd_data <= latch_rd_en ? latch_mem[latch_rd_ch] : {6{$urandom}};
  end

  // ---------------------------------------------------------------- front end, ticks, marks
  int fe_latency = 4;
  bit strobes_on = 0;
  longint next_strobe = 0;
  longint last_strobe_cycle = -1;
  int strobes = 0;
  longint count_due[$];

  bit tick_req = 0;
  int tick_mode = 0;
  bit tick_expect_drop = 0;
  longint exp_se[$];
  int tick_on_strobe = 0, tick_inflight = 0;

  bit mark_req = 0;
  int mark_mode = 0;
  int mark_hold = 0;
  int mark_low = 0;
  bit [255:0] exp_marks[$];
  int marks_made = 0;
  int mark_cover[5];
  bit mark_direct = 0;

  always @(negedge clk) begin
    bit fire;
    if (!rst_n) begin
      fe_strobe = 0;
      epoch_tick = 0;
      if (!mark_direct) time_mark = 0;
    end else begin
      fe_strobe = strobes_on && (cyc == next_strobe);

      // Epoch tick, the expected S_e is the number of strobes before this cycle
      epoch_tick = 0;
      if (tick_req) begin
        case (tick_mode)
          1: fire = fe_strobe;
          2: fire = (cyc == last_strobe_cycle + 1) && !fe_strobe;
          default: fire = 1;
        endcase
        if (fire) begin
          epoch_tick = 1;
          tick_req = 0;
          if (!tick_expect_drop && cfg_enable) exp_se.push_back(strobes);
          if (fe_strobe) tick_on_strobe++;
          if (!fe_strobe && count_due.size() > 0) tick_inflight++;
        end
      end

      // Time mark edge in this cycle, with its expected timestamp
      if (mark_direct) begin
      end else if (time_mark) begin
        if (mark_hold > 0) mark_hold--;
        else begin
          time_mark = 0;
          mark_low  = 3 + $urandom % 5;
        end
      end else if (mark_low > 0) begin
        mark_low--;
      end else if (mark_req) begin
        case (mark_mode)
          1: fire = fe_strobe;
          2: fire = strobes_on && (cyc == next_strobe - 1);
          3: fire = (cyc == last_strobe_cycle + 1);
          4: fire = strobes_on && (cyc == next_strobe - 2);
          default: fire = 1;
        endcase
        if (fire) begin
          bit [255:0] r = 0;
          longint idx, off;
          time_mark = 1;
          mark_hold = 1 + $urandom % 12;
          mark_req = 0;
          if (fe_strobe) begin
            idx = strobes;
            off = 0;
          end else if (last_strobe_cycle >= 0) begin
            idx = strobes - 1;
            off = cyc - last_strobe_cycle;
          end else begin
            idx = 0;
            off = 16'hFFFF;
          end
          if (off > 16'hFFFF) off = 16'hFFFF;
          r[7:0] = 8'h03;
          r[63:32] = 32'(marks_made);
          r[111:64] = 48'(idx);
          r[143:128] = 16'(off);
          exp_marks.push_back(r);
          marks_made++;
          mark_cover[mark_mode]++;
        end
      end

      // Strobe bookkeeping and the front-end count, fe_latency cycles later
      if (fe_strobe) begin
        count_due.push_back(cyc + fe_latency);
        last_strobe_cycle = cyc;
        strobes++;
        next_strobe = cyc + 12 + $urandom % 29;
      end
      while (count_due.size() > 0 && count_due[0] <= cyc) begin
        smp_count = smp_count + 1;
        void'(count_due.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------- record checker
  bit [255:0] exp_epoch_recs[$];
  bit drop_pending = 0;
  int recs_seen = 0, epoch_recs_seen = 0, mark_recs_seen = 0;
  int ready_pct = 60;
  bit ready_hold = 0;
  bit [7:0] exp_types[$];
  int rule_errors = 0;

  // Report a broken rule and go on, the test fails at its end
  function automatic void check_rule(bit ok, string name, string what);
    if (!ok) begin
      $display("ERROR %s: %s (cycle %0d)", name, what, cyc);
      rule_errors++;
    end
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      rec_ready = 0;
    end else begin
      rec_ready = !ready_hold && (($urandom % 100) < ready_pct);
      if (rec_valid && rec_ready) begin
        bit [255:0] e;
        recs_seen++;
        if (exp_types.size() > 0) begin
          bit [7:0] t;
          t = exp_types.pop_front();
          check_rule(rec_data[7:0] == t, "meas_mark_before_epoch", $sformatf(
                     "record type %0d taken where the order gives %0d", rec_data[7:0], t));
        end
        if (rec_data[7:0] == 8'h03) begin
          check(exp_marks.size() > 0, "unexpected time mark record");
          e = exp_marks.pop_front();
          check(rec_data == e, $sformatf("time mark record\n got %h\n exp %h", rec_data, e));
          mark_recs_seen++;
        end else begin
          check(exp_epoch_recs.size() > 0, $sformatf("unexpected record %h", rec_data[63:0]));
          e = exp_epoch_recs.pop_front();
          if (rec_data[7:0] == 8'h01) begin
            e[8] = drop_pending;
            drop_pending = 0;
            epoch_recs_seen++;
          end
          check(rec_data == e, $sformatf("epoch stream record\n got %h\n exp %h", rec_data, e));
        end
      end
    end
  end

  // ---------------------------------------------------------------- channel status model
  bit slip_acc[NUM_CH];
  int status_moves = 0;
  int early_moves = 0;
  // Loop status in the cycle of the tick, which lock and C/N0 of the records must show
  bit [767:0] tick_status;
  int done_pulses = 0, drop_pulses = 0, mark_pulses = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (epoch_done) done_pulses++;
      if (tick_dropped) drop_pulses++;
      if (mark_done) mark_pulses++;
    end
  end

  task automatic new_status();
    for (int c = 0; c < NUM_CH; c++) begin
      bit [15:0] s;
      s = 16'($urandom);
      s[2] = ($urandom % 8) != 0;
      s[5] = ($urandom % 5) == 0;
      chan_status[16*c+:16] = s;
      slip_acc[c] = s[2] ? (slip_acc[c] | s[5]) : 0;
    end
  endtask

  // ---------------------------------------------------------------- one epoch
  int epochs_done = 0;
  bit drop_pending_next = 0;

  // Expected channel measurement record of channel c, from its latch when it latched
  function automatic bit [255:0] channel_record(int c, bit valid);
    bit [15:0] s = chan_status[16*c+:16];
    bit [15:0] held = tick_status[16*c+:16];
    bit [191:0] l = valid ? latch_mem[c] : 192'd0;
    bit [255:0] r = 0;
    r[7:0] = 8'h02;
    r[13:8] = 6'(c);
    r[16] = valid;
    r[17] = held[3];
    r[18] = held[4];
    r[19] = slip_acc[c] | s[5];
    r[21:20] = l[52:51];
    r[31:24] = held[15:8];
    r[63:32] = 32'(epochs_done);
    r[95:64] = l[31:0];
    r[107:96] = l[43:32];
    r[118:112] = l[50:44];
    r[191:128] = l[127:64];
    r[255:192] = l[191:128];
    return r;
  endfunction

  task automatic run_epoch(int mask_kind, int drop_kind);
    bit [47:0] mask;
    bit [47:0] ok_mask = 0;
    int order[$];
    longint se;
    bit [255:0] r;

    // Pick the channel set
    case (mask_kind)
      0: mask = 0;
      1: mask = '1;
      default: mask = {$urandom, $urandom} & {$urandom, $urandom};
    endcase

    // Tick and post
    @(negedge clk);
    tick_mode = $urandom % 3;
    tick_expect_drop = 0;
    tick_req = 1;
    while (!epoch_post_valid) @(negedge clk);
    check(exp_se.size() == 1, "one expected S_e per post");
    se = exp_se.pop_front();
    check(epoch_post_sample == 48'(se), $sformatf("S_e %0d, expected %0d", epoch_post_sample, se));
    check(status[0], "epoch open after post");
    tick_status = chan_status;

    // Move the loop status before any lane has latched in half the epochs
    if ($urandom % 2 == 0) begin
      new_status();
      early_moves++;
    end

    // A tick while the epoch waits for its latches
    if (drop_kind == 1) begin
      tick_mode = 0;
      tick_expect_drop = 1;
      tick_req = 1;
      @(negedge clk);
      while (tick_req) @(negedge clk);
      drop_pending = 1;
      @(negedge clk);
      check(status[1], "tick dropped flag");
    end

    // Mask then one latch report per channel, in random order
    repeat ($urandom % 20) @(negedge clk);
    epoch_mask_valid = 1;
    epoch_mask = mask;
    for (int c = 0; c < NUM_CH; c++) if (mask[c]) order.push_back(c);
    order.shuffle();
    @(negedge clk);
    epoch_mask_valid = 0;
    epoch_mask = $urandom;
    foreach (order[i]) begin
      repeat ($urandom % 4) @(negedge clk);
      latch_valid = 1;
      latch_ch = 6'(order[i]);
      latch_ok = ($urandom % 10) != 0;
      latch_mem[order[i]] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      if (latch_ok) ok_mask[order[i]] = 1;
      @(negedge clk);
      latch_valid = 0;
      latch_ch = $urandom;

      // Move the loop status after some reports, the mode must still come from the latch
      if ($urandom % 3 == 0) begin
        new_status();
        status_moves++;
      end
    end

    // Expected records
    r = 0;
    r[7:0] = 8'h01;
    r[63:32] = 32'(epochs_done);
    r[111:64] = 48'(se);
    r[175:128] = ok_mask;
    r[239:192] = mask;
    exp_epoch_recs.push_back(r);
    for (int c = 0; c < NUM_CH; c++) begin
      if (mask[c]) begin
        exp_epoch_recs.push_back(channel_record(c, ok_mask[c]));
      end
    end

    // A tick after the epoch record went out lands in the next epoch record
    if (drop_kind == 2 && mask != 0) begin
      int seen = epoch_recs_seen;
      while (epoch_recs_seen == seen) @(negedge clk);
      if (status[0]) begin
        tick_mode = 0;
        tick_expect_drop = 1;
        tick_req = 1;
        @(negedge clk);
        while (tick_req) @(negedge clk);
        drop_pending_next = 1;
      end
    end

    // Wait for the close
    while (done_pulses == epochs_done) @(negedge clk);
    epochs_done++;
    @(negedge clk);
    check(epoch_count == 32'(epochs_done), "epoch_count");
    check(!status[0], "epoch closed");
    check(exp_epoch_recs.size() == 0, "records of the epoch missing");
    if (drop_pending_next) begin
      check(status[1], "dropped flag kept for the next epoch");
      drop_pending = 1;
      drop_pending_next = 0;
    end
    for (int c = 0; c < NUM_CH; c++) begin
      if (mask[c]) slip_acc[c] = chan_status[16*c+2] & chan_status[16*c+5];
    end
    new_status();
  endtask

  // ---------------------------------------------------------------- marks
  task automatic run_marks(int count);
    for (int k = 0; k < count; k++) begin
      repeat ($urandom % 60) @(negedge clk);
      mark_mode = (k < 5) ? k : $urandom % 5;
      mark_req = 1;
      while (mark_req) @(negedge clk);
    end
  endtask

  int mark_base = 0;

  // Expected record of a mark in cycle c with strobes stopped
  function automatic bit [255:0] quiet_mark(longint c, bit after_reset);
    bit [255:0] r = 0;
    longint off = c - last_strobe_cycle;
    r[7:0] = 8'h03;
    r[63:32] = 32'(marks_made);
    r[111:64] = after_reset ? 48'd0 : 48'(strobes - 1);
    r[143:128] = (after_reset || off > 16'hFFFF) ? 16'hFFFF : 16'(off);
    return r;
  endfunction

  // Two rising edges spacing cycles apart, the second seen only from the hold-off on
  task automatic close_marks(int spacing);
    int seen_before = mark_recs_seen;
    bit second = (spacing >= 4);
    @(negedge clk);
    time_mark = 1;
    exp_marks.push_back(quiet_mark(cyc, 0));
    marks_made++;
    @(negedge clk);
    time_mark = 0;
    repeat (spacing - 1) @(negedge clk);
    time_mark = 1;
    if (second) begin
      exp_marks.push_back(quiet_mark(cyc, 0));
      marks_made++;
    end
    repeat (3) @(negedge clk);
    time_mark = 0;
    repeat (40) @(negedge clk);
    check(exp_marks.size() == 0 && mark_recs_seen == seen_before + 1 + int'(second),
          $sformatf("marks %0d cycles apart: %0d records", spacing, mark_recs_seen - seen_before));
  endtask

  // Reset with the mark input at a given level, then the first edges after reset
  task automatic reset_marks(bit high_in_reset, bit rise_with_reset);
    @(negedge clk);
    rst_n = 0;
    time_mark = high_in_reset;
    repeat (4) @(negedge clk);
    marks_made = 0;
    last_strobe_cycle = -1;
    rst_n = 1;
    if (rise_with_reset) time_mark = 1;
    repeat (6) @(negedge clk);
    time_mark = 0;
    repeat (6) @(negedge clk);
    check(mark_recs_seen == mark_base, $sformatf("edge at reset end counted (held %0d, rise %0d)",
                                                 high_in_reset, rise_with_reset));
    time_mark = 1;
    exp_marks.push_back(quiet_mark(cyc, 1));
    marks_made++;
    repeat (3) @(negedge clk);
    time_mark = 0;
    repeat (40) @(negedge clk);
    check(exp_marks.size() == 0 && mark_recs_seen == mark_base + 1, "first mark after reset");
    mark_base = mark_recs_seen;
  endtask

  // A mark that rises in the second cycle after reset is the first one counted
  task automatic early_mark();
    @(negedge clk);
    rst_n = 0;
    time_mark = 0;
    repeat (4) @(negedge clk);
    marks_made = 0;
    rst_n = 1;
    @(negedge clk);
    time_mark = 1;
    exp_marks.push_back(quiet_mark(cyc, 1));
    marks_made++;
    repeat (3) @(negedge clk);
    time_mark = 0;
    repeat (40) @(negedge clk);
    check(exp_marks.size() == 0 && mark_recs_seen == mark_base + 1, "mark one cycle after reset");
    mark_base = mark_recs_seen;
  endtask

  // A time mark record and an epoch record that both wait at one record boundary
  task automatic mark_before_epoch(int trial);
    longint report_at, mark_at, boundary;
    longint se;
    bit [255:0] r;
    int c = 3 + trial;
    int marks_before = mark_recs_seen;
    int epoch_recs_before = epoch_recs_seen;

    // Hold the port with a first mark record in the output register
    ready_hold = 1;
    @(negedge clk);
    time_mark = 1;
    exp_marks.push_back(quiet_mark(cyc, 0));
    marks_made++;
    repeat (3) @(negedge clk);
    time_mark = 0;
    while (!(rec_valid && rec_data[7:0] == 8'h03)) @(negedge clk);

    // Open an epoch of one channel and complete its report
    tick_mode = 0;
    tick_expect_drop = 0;
    tick_req = 1;
    while (!epoch_post_valid) @(negedge clk);
    se = exp_se.pop_front();
    check(epoch_post_sample == 48'(se), "S_e of the held epoch");
    tick_status = chan_status;
    repeat (2) @(negedge clk);
    epoch_mask_valid = 1;
    epoch_mask = 48'(1) << c;
    latch_valid = 1;
    latch_ch = 6'(c);
    latch_ok = 1;
    latch_mem[c] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    report_at = cyc;
    @(negedge clk);
    epoch_mask_valid = 0;
    latch_valid = 0;

    // Queue the epoch and channel records
    r = 0;
    r[7:0] = 8'h01;
    r[63:32] = 32'(epochs_done);
    r[111:64] = 48'(se);
    r[128+c] = 1'b1;
    r[192+c] = 1'b1;
    exp_epoch_recs.push_back(r);
    exp_epoch_recs.push_back(channel_record(c, 1'b1));

    // A second mark while the epoch record waits
    repeat (2 + trial) @(negedge clk);
    time_mark = 1;
    mark_at = cyc;
    exp_marks.push_back(quiet_mark(cyc, 0));
    marks_made++;
    repeat (3) @(negedge clk);
    time_mark = 0;
    repeat (8) @(negedge clk);

    // Release the port, both must still wait at the boundary after the first mark
    check(rec_valid && rec_data[7:0] == 8'h03 && rec_data[63:32] == 32'(marks_made - 2),
          "first mark record held in the output register");
    check(status[0] && epoch_recs_seen == epoch_recs_before, "epoch open with its record waiting");
    exp_types = '{8'h03, 8'h03, 8'h01, 8'h02};
    ready_pct = 100;
    ready_hold = 0;
    @(posedge clk);
    boundary = cyc + 1;
    check(boundary >= report_at + 3 && boundary >= mark_at + 4, $sformatf(
          "boundary %0d before the report (%0d) or the mark (%0d) could wait", boundary, report_at,
          mark_at));
    while (done_pulses == epochs_done) @(negedge clk);
    epochs_done++;
    repeat (10) @(negedge clk);
    check(exp_types.size() == 0 && exp_marks.size() == 0 && exp_epoch_recs.size() == 0, $sformatf(
          "records of the held mark and epoch missing: %0d types, %0d marks, %0d epoch stream",
          exp_types.size(), exp_marks.size(), exp_epoch_recs.size()));
    check(mark_recs_seen == marks_before + 2, "two mark records");
    $display("[%0d] epoch record waiting %0d cycles and mark %0d cycles at the boundary", cyc,
             boundary - report_at, boundary - mark_at);
    ready_pct = 60;
    for (int k = 0; k < NUM_CH; k++) begin
      if (k == c) slip_acc[k] = chan_status[16*k+2] & chan_status[16*k+5];
    end
    new_status();
  endtask

  // ---------------------------------------------------------------- main
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 11;
    void'($urandom(seed));
    $display("[0] itz_meas test, seed %0d", seed);
    repeat (4) @(negedge clk);
    rst_n = 1;
    for (int c = 0; c < NUM_CH; c++) slip_acc[c] = 0;
    new_status();

    // A mark before the first strobe, one cycle after reset so that its low level is seen
    @(negedge clk);
    $display("[%0d] time mark before any strobe", cyc);
    mark_mode = 0;
    mark_req = 1;
    while (mark_req) @(negedge clk);
    repeat (20) @(negedge clk);
    check(exp_marks.size() == 0 && mark_recs_seen == 1, "mark before any strobe");

    // Ticks are ignored while disabled
    $display("[%0d] tick with measurement epochs disabled", cyc);
    strobes_on = 1;
    next_strobe = cyc + 5;
    repeat (50) @(negedge clk);
    tick_mode = 0;
    tick_expect_drop = 1;
    tick_req = 1;
    while (tick_req) @(negedge clk);
    repeat (10) @(negedge clk);
    check(!status[0] && !status[1] && drop_pulses == 0 && exp_se.size() == 0, "disabled tick");

    // Epochs over changing channel sets, with time marks running alongside
    cfg_enable = 1;
    for (int phase = 0; phase < 2; phase++) begin
      fe_latency = (phase == 0) ? 4 : 1;
      $display("[%0d] epochs and time marks, front-end count latency %0d", cyc, fe_latency);
      fork
        run_marks(120);
        for (int e = 0; e < 30; e++) begin
          if (e % 10 == 5) ready_pct = 10;
          else ready_pct = 60;
          run_epoch((e < 2) ? e : 2, (e % 4 == 1) ? 1 : ((e % 4 == 3) ? 2 : 0));
          repeat ($urandom % 100) @(negedge clk);
        end
      join
      ready_pct = 60;
      repeat (200) @(negedge clk);
      check(exp_marks.size() == 0, "time mark records missing");
    end

    $display("[%0d] %0d epochs, %0d records, %0d marks, %0d dropped ticks", cyc, epochs_done,
             recs_seen, mark_recs_seen, drop_pulses);
    $display("[%0d] ticks on a strobe %0d, ticks before the count moved %0d", cyc, tick_on_strobe,
             tick_inflight);
    $display("[%0d] marks: random %0d, on a strobe %0d, one before %0d, one after %0d, two before %0d",
             cyc, mark_cover[0], mark_cover[1], mark_cover[2], mark_cover[3], mark_cover[4]);
    $display("[%0d] loop status moved %0d times between latch reports and %0d times before the first", cyc,
             status_moves, early_moves);
    check(tick_on_strobe > 0 && tick_inflight > 0, "tick timing cases");
    check(status_moves > 0 && early_moves > 0, "status moves after the tick");
    for (int k = 0; k < 5; k++) check(mark_cover[k] > 0, "time mark timing cases");
    check(done_pulses == epochs_done && mark_pulses == mark_recs_seen, "completion pulses");
    check(drop_pulses > 0 && drop_pending == 0, "dropped ticks");

    // Marks closer than the hold-off, with strobes stopped
    strobes_on = 0;
    repeat (100) @(negedge clk);
    check(exp_marks.size() == 0, "time mark records missing before the close marks");
    mark_direct = 1;
    for (int spacing = 2; spacing <= 6; spacing++) begin
      $display("[%0d] two marks %0d cycles apart", cyc, spacing);
      close_marks(spacing);
    end

    // A mark record goes ahead of an epoch record that waits with it
    $display("[%0d] time mark and epoch records waiting at one boundary", cyc);
    for (int trial = 0; trial < 3; trial++) mark_before_epoch(trial);

    // Marks across a reset
    $display("[%0d] mark held high through reset", cyc);
    mark_base = mark_recs_seen;
    reset_marks(1, 0);
    $display("[%0d] mark rising in the first cycle out of reset", cyc);
    reset_marks(0, 1);
    $display("[%0d] mark rising in the second cycle out of reset", cyc);
    early_mark();
    mark_direct = 0;
    check(rule_errors == 0, $sformatf("requests that meet: %0d rule checks failed", rule_errors));
    $display("[%0d] requests that meet: every rule held", cyc);
    $display("TEST PASSED");
    $finish;
  end

endmodule
