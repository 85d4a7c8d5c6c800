// Full rings, ring wrap and queued channel commands

  localparam logic [39:0] RingAcqBase = 40'h10_0000;
  localparam logic [39:0] RingMeasBase = 40'h02_0000;
  localparam logic [39:0] RingNavBase = 40'h03_0000;

  // Loop engine job of a track update (itz_loop unit document), the bound of a command behind a waiting start
  localparam int LoopJobCycles = 119;

  // Poll a ring's write index until it reads a value, modulo twice the ring size
  task automatic ring_wait_index(input int ring, input int want, input int limit_cycles, output logic [31:0] index);
    int waited = 0;
    ring_read(ring, RING_WR, index);
    while (index[16:0] != 17'(want) && waited < limit_cycles) begin
      repeat (200) @(posedge clk);
      waited += 200;
      ring_read(ring, RING_WR, index);
    end
  endtask

  // Check a ring's write index and status: full flag and drop count
  task automatic ring_expect(input int ring, input int index_want, input bit full, input int dropped, input string what);
    logic [31:0] index;
    logic [31:0] status;
    ring_read(ring, RING_WR, index);
    ring_read(ring, RING_STATUS, status);
    $display("[%0t] %s: ring %0d write index %0d, RING_STATUS %h", $time, what, ring, index[16:0], status);
    if (index[16:0] != 17'(index_want))
      fail($sformatf("%s: ring %0d write index %0d, expected %0d", what, ring, index[16:0], index_want));
    if (status[1] != full || status[31:16] != 16'(dropped) || status[0])
      fail($sformatf("%s: ring %0d RING_STATUS %h, expected full %0d, %0d dropped, not halted", what, ring, status, full,
                     dropped));
  endtask

  // Epoch tick between two strobes at a sample
  task automatic ring_tick_at(input longint sample);
    if (longint'(samples_sent) >= sample) begin
      fail($sformatf("epoch tick due at sample %0d, already at %0d", sample, samples_sent));
      return;
    end
    wait (longint'(samples_sent) == sample);
    repeat (5) @(posedge clk);
    pulse_epoch_tick();
  endtask

  // Epoch record with no channel, at one slot of the measurement ring
  task automatic ring_check_epoch(input int slot, input logic [31:0] number, input longint sample, input string what);
    logic [255:0] record = ring_record(RingMeasBase, slot);
    if (record[7:0] != 8'h01 || record[63:32] != number || record[64+:48] != 48'(sample) || record[255:128] != 0)
      fail($sformatf("%s: slot %0d holds %h, expected epoch %0d at S_e %0d", what, slot, record, number, sample));
    else $display("[%0t] %s: epoch %0d at sample %0d in slot %0d", $time, what, number, sample, slot);
  endtask

  // Acquisition ring of two records held full by 15 coarse-only records, measurement ring of one record
  task automatic test_ring_full();
    logic [31:0] data;
    logic [31:0] index;
    logic [255:0] model[$];
    logic [255:0] value;
    logic [31:0] first_epoch;
    int candidates;
    int written = 2;
    int read = 0;
    int fd;
    bit done = 1'b0;
    longint tick;
    do_reset(10);
    load_expect({vec_dir, "/expect.txt"});
    candidates = int'(expected("candidates"));
    fd = $fopen({vec_dir, "/acq_records.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open acq_records.hex");
    while ($fscanf(fd, "%h\n", value) == 1) model.push_back(value);
    $fclose(fd);
    if (model.size() != candidates || candidates < 9)
      fail($sformatf("%0d model records for %0d candidates, the case needs at least 9", model.size(), candidates));
    sample_period = 13.0;
    load_samples({vec_dir, "/samples.hex"});
    mem.aw_stall_pct = 20;
    mem.w_stall_pct = 20;
    mem.b_stall_pct = 30;
    mem.clear_region(RingAcqBase, 32 * 64);
    mem.clear_region(RingMeasBase, 32 * 2);
    apb_script({vec_dir, "/setup.apb"});
    ring_setup(2, RingAcqBase, 1);
    ring_setup(0, RingMeasBase, 0);
    apb_write(REG_CTRL, 32'h5);
    samples_sent = 0;
    fork
      begin
        while (!done) drive_samples(512);
      end
      begin
        apb_script({vec_dir, "/capture.apb"});
        do begin
          repeat (500) @(posedge clk);
          apb_read(REG_SNAP_STATUS, data);
        end while (data[0] || !data[1]);
        apb_script({vec_dir, "/search.apb"});
        do begin
          repeat (500) @(posedge clk);
          apb_read(REG_SRCH_STATUS, data);
        end while (data[0]);
        $display("[%0t] search done, SRCH_STATUS %h", $time, data);
        if (!data[1] || data[15:8] != 8'(candidates))
          fail($sformatf("SRCH_STATUS %h, expected done with %0d candidates", data, candidates));

        // Two records fill the ring, the others wait without a drop
        ring_wait_index(2, 2, 400_000, index);
        repeat (20_000) @(posedge clk);
        ring_expect(2, 2, 1'b1, 0, "acquisition ring held full");

        // Read one or two records at a time, the index wraps at four
        while (read < candidates) begin
          int step;
          for (int k = read; k < written; k++) begin
            logic [255:0] record = ring_record(RingAcqBase, k % 2);
            if (record !== model[k]) fail($sformatf("acquisition record %0d in slot %0d: model %h observed %h", k, k % 2,
                                                    model[k], record));
            else $display("[%0t] acquisition record %0d in slot %0d matches the model", $time, k, k % 2);
          end
          step = (read % 3 == 0) ? 1 : 2;
          if (step > written - read) step = written - read;
          read += step;
          apb_write(REG_RING0 + 16'(32 * 2) + RING_RD, 32'(read % 4));
          written = (read + 2 < candidates) ? read + 2 : candidates;
          ring_wait_index(2, written % 4, 200_000, index);
          repeat (3000) @(posedge clk);
          ring_expect(2, written % 4, written - read == 2, 0, $sformatf("after reading %0d records", read));
        end
        apb_read(REG_IRQ_RAW, data);
        if (!data[IRQ_ACQ_RECORD] || data[IRQ_ACQ_HALT] || data[12])
          fail($sformatf("IRQ_RAW %h, expected acquisition records accepted, no halt and no drop", data));
        $display("[%0t] %0d acquisition records through a ring of two, index wrapped %0d times", $time, candidates,
                 candidates / 4);

        // One-record measurement ring: first epoch kept, two dropped, the index wraps at two
        apb_write(REG_IRQ_RAW, 32'hFFFF_FFFF);
        tick = longint'(samples_sent) + 100;
        ring_tick_at(tick);
        ring_wait_index(0, 1, 50_000, index);
        value = ring_record(RingMeasBase, 0);
        first_epoch = value[63:32];
        ring_check_epoch(0, first_epoch, tick, "first epoch");
        ring_tick_at(tick + 1000);
        ring_tick_at(tick + 2000);
        repeat (2000) @(posedge clk);
        ring_expect(0, 1, 1'b1, 2, "two epochs into a full ring");
        apb_read(REG_IRQ_RAW, data);
        if (!data[12]) fail($sformatf("IRQ_RAW %h lacks the measurement record dropped event", data));
        apb_write(REG_IRQ_RAW, 32'h0000_1000);
        apb_write(REG_RING0 + RING_RD, 32'd1);
        ring_tick_at(tick + 3000);
        ring_wait_index(0, 0, 50_000, index);
        ring_expect(0, 0, 1'b1, 2, "wrapped write index");
        ring_check_epoch(0, first_epoch + 3, tick + 3000, "epoch after the read");
        ring_tick_at(tick + 4000);
        repeat (2000) @(posedge clk);
        ring_expect(0, 0, 1'b1, 3, "third drop");
        apb_read(REG_IRQ_RAW, data);
        if (!data[12]) fail($sformatf("IRQ_RAW %h lacks the second measurement record dropped event", data));
        apb_write(REG_RING0 + RING_RD, 32'd0);
        ring_tick_at(tick + 5000);
        ring_wait_index(0, 1, 50_000, index);
        ring_expect(0, 1, 1'b1, 3, "second wrap");
        ring_check_epoch(0, first_epoch + 5, tick + 5000, "epoch after the second read");
        done = 1'b1;
      end
    join
    mem.aw_stall_pct = 0;
    mem.w_stall_pct = 0;
    mem.b_stall_pct = 0;
    $display("MEASURE ring_full_cycles %0d", cycle);
  endtask

  // Expected measurement record of a navigation test channel, hold mode from chip 0 at nav_start
  function automatic logic [255:0] nav_hold_record(input int ch, input longint sample, input logic [31:0] epoch);
    logic [255:0] record = '0;
    logic [127:0] code_pos = 128'(NavCodeFreq) * 128'(sample - nav_start);
    record[7:0] = 8'h02;
    record[13:8] = 6'(ch);
    record[16] = 1'b1;
    record[21:20] = 2'd3;
    record[63:32] = epoch;
    record[95:64] = code_pos[63:32];
    record[107:96] = 12'((code_pos >> 64) % 128);
    return record;
  endfunction

  // Navigation record of the synthetic signal: symbol 0 starts on a bit edge, signs follow the bits
  task automatic nav_check_record(input logic [255:0] record, input int number, inout bit [3:0] seen);
    int ch = int'(record[13:8]);
    int count = int'(record[19:16]);
    longint start = longint'(record[64+:48]);
    longint period = ((start - nav_start) * 60) >>> 15;
    longint edge_sample = nav_start + (period * 32768 + 59) / 60;
    int polarity = -1;
    $display("[%0t] navigation record %0d: channel %0d, %0d symbols from symbol %0d, start sample %0d (period %0d)", $time,
             number, ch, count, record[63:32], start, period);
    if (record[7:0] != 8'h04 || ch >= NavChannels || seen[ch % 4] || count < 2 || count > 8) begin
      fail($sformatf("navigation record %0d: %h, expected one record of two or more symbols for each of channels 0 to %0d", number, record,
                     NavChannels - 1));
      return;
    end
    seen[ch] = 1'b1;
    if (start != edge_sample || period % 20 != 0)
      fail($sformatf("navigation record %0d starts at sample %0d, not at a bit edge of the signal", number, start));
    for (int s = 0; s < count; s++) begin
      logic signed [15:0] symbol_value = record[128+16*s+:16];
      int sign = symbol_value < 0 ? 1 : 0;
      int bit_value = int'(((period / 20) + s) % 2);
      if (polarity < 0) polarity = sign ^ bit_value;
      if (symbol_value == 0 || (sign ^ bit_value) != polarity)
        fail($sformatf("navigation record %0d symbol %0d is %0d, the bits alternate", number, s, symbol_value));
    end
  endtask

  // Navigation ring of one record: four records wait behind it and come out as software reads
  task automatic obs_ring_nav();
    logic [31:0] data;
    logic [31:0] index;
    logic [255:0] epoch_record;
    logic [255:0] record;
    bit [3:0] seen = '0;
    longint tick;
    longint sync_period;
    longint stop_period;
    do_reset(10);
    nav_code = {$urandom, $urandom, $urandom, $urandom};
    op_write(REG_CODE_SLOT, 32'h1);
    for (int w = 0; w < 4; w++) op_write(16'h204, nav_code[32*w+:32]);
    op_write(REG_CODE_LEN, 32'd128);
    mem.error_addr.delete();
    mem.clear_region(RingNavBase, 32 * 2);
    mem.clear_region(RingMeasBase, 32 * 2);
    op_ring(1, RingNavBase, 0);
    op_ring(0, RingMeasBase, 1);
    op_write(REG_SYNC_CFG, 32'h0000_0F01);
    op_front_end(32'h5);
    op_write(REG_OWN_CLAIM_LO, 32'((1 << NavChannels) - 1));
    obs_apply("setup");
    samples_sent = 0;
    nav_start = -1;
    nav_resume();
    repeat (2000) @(posedge clk);
    nav_start = longint'(samples_sent) + 600;
    for (int ch = 0; ch < NavChannels; ch++) op_nav_start(ch, nav_start);
    obs_apply("channel start");
    for (int ch = 0; ch < NavChannels; ch++)
      nav_wait_bit(ch_reg(ch, CH_STATUS), 11, 1_500_000, $sformatf("bit sync on channel %0d", ch));
    sync_period = nav_period();

    // An epoch of four channels into a ring of two: the epoch and one channel record, three dropped
    tick = longint'(samples_sent) + 200;
    ring_tick_at(tick);
    obs_ring_wait(0, 2, 100_000, index);
    repeat (5000) @(posedge clk);
    obs_read(REG_RING0 + RING_WR, index);
    obs_read(REG_RING0 + RING_STATUS, data);
    $display("[%0t] measurement ring after an epoch of four channels: write index %0d, RING_STATUS %h", $time,
             index[16:0], data);
    if (index[16:0] != 2 || !data[1] || data[31:16] != 16'd3)
      fail($sformatf("measurement ring write index %0d, RING_STATUS %h, expected 2, full and 3 dropped", index[16:0], data));
    epoch_record = ring_record(RingMeasBase, 0);
    record = ring_record(RingMeasBase, 1);
    if (epoch_record[7:0] != 8'h01 || epoch_record[64+:48] != 48'(tick) || epoch_record[192+:48] != 48'hF)
      fail($sformatf("epoch record %h, expected S_e %0d with channels 0 to 3 active", epoch_record, tick));
    if (record[7:0] != 8'h02 || record[13:8] >= 6'(NavChannels) ||
        (record & ~256'hFF0E_0000) !== nav_hold_record(int'(record[13:8]), tick, epoch_record[63:32]))
      fail($sformatf("channel record %h, expected %h (lock and C/N0 fields ignored)", record,
                     nav_hold_record(int'(record[13:8]), tick, epoch_record[63:32])));
    else $display("[%0t] channel %0d record kept and equal to the NCO arithmetic", $time, record[13:8]);
    obs_read(REG_IRQ_RAW, data);
    if (!data[12]) fail($sformatf("IRQ_RAW %h lacks the measurement record dropped event", data));

    // Stop every channel after two whole symbols, which closes each partial group into a record
    stop_period = 20 * (sync_period / 20 + 3) + 2;
    $display("[%0t] bit sync by period %0d, channels stop at period %0d", $time, sync_period, stop_period);
    if (stop_period >= NavMovePeriod + 20) fail($sformatf("bit sync at period %0d is too late for the case", sync_period));
    while (nav_period() < stop_period) @(posedge clk);
    for (int ch = 0; ch < NavChannels; ch++) op_write(ch_reg(ch, CH_CTRL), 32'h3);
    obs_apply("stop");

    // Three records wait behind the first, no symbol is dropped
    obs_ring_wait(1, 1, 400_000, index);
    repeat (20_000) @(posedge clk);
    obs_read(REG_RING0 + 16'(32 * 1) + RING_WR, index);
    obs_read(REG_RING0 + 16'(32 * 1) + RING_STATUS, data);
    $display("[%0t] navigation ring held: write index %0d, RING_STATUS %h", $time, index[16:0], data);
    if (index[16:0] != 1 || !data[1] || data[31:16] != 0 || data[0])
      fail($sformatf("navigation ring write index %0d, RING_STATUS %h, expected 1, full, nothing dropped", index[16:0], data));
    for (int k = 0; k < NavChannels; k++) begin
      nav_check_record(ring_record(RingNavBase, 0), k, seen);
      if (k == NavChannels - 1) break;
      obs_write(REG_RING0 + 16'(32 * 1) + RING_RD, 32'((k + 1) % 2));
      obs_ring_wait_index(1, (k + 2) % 2, 100_000);
      repeat (2000) @(posedge clk);
      obs_read(REG_RING0 + 16'(32 * 1) + RING_WR, index);
      obs_read(REG_RING0 + 16'(32 * 1) + RING_STATUS, data);
      if (index[16:0] != 17'((k + 2) % 2) || !data[1] || data[31:16] != 0)
        fail($sformatf("navigation ring write index %0d, RING_STATUS %h after %0d reads", index[16:0], data, k + 1));
    end
    if (seen != 4'hF) fail($sformatf("navigation records seen for channels %b, expected all four", seen));
    obs_read(REG_IRQ_RAW, data);
    if (data[13] || data[10]) fail($sformatf("IRQ_RAW %h reports a dropped symbol or a halted navigation ring", data));
    for (int ch = 0; ch < NavChannels; ch++) obs_check(ch_reg(ch, CH_STATUS), 32'h0, 32'hFF00_0020, "channel stopped, no symbol dropped");
    nav_pause();
    $display("MEASURE obs_ring_nav_cycles %0d", cycle);
  endtask

  task automatic obs_ring_wait_index(input int ring, input int want, input int limit_cycles);
    logic [31:0] index;
    int waited = 0;
    obs_read(REG_RING0 + 16'(32 * ring) + RING_WR, index);
    while (index[16:0] != 17'(want) && waited < limit_cycles) begin
      repeat (200) @(posedge clk);
      waited += 200;
      obs_read(REG_RING0 + 16'(32 * ring) + RING_WR, index);
    end
  endtask

  // Shadow fields of a hold-mode start on slot 0, without the command
  task automatic ring_hold_fields(input int ch, input int chip, input longint start);
    apb_write(ch_reg(ch, 16'h04), 32'h0000_0103);
    apb_write(ch_reg(ch, 16'h08), 32'h0000_8040);
    for (int offset = 16'h0C; offset <= 16'h1C; offset += 4) apb_write(ch_reg(ch, 16'(offset)), 32'h0);
    apb_write(ch_reg(ch, 16'h20), 32'(chip));
    apb_write(ch_reg(ch, 16'h24), 32'h0);
    apb_write(ch_reg(ch, 16'h28), 32'(start));
    apb_write(ch_reg(ch, 16'h2C), 32'(start >> 32));
    apb_write(ch_reg(ch, 16'h30), HoldCodeFreq[31:0]);
    apb_write(ch_reg(ch, 16'h34), HoldCodeFreq[63:32]);
  endtask

  // A commit written while a start of another channel waits for the loop engine, which is busy with a dump
  task automatic test_cmd_wait();
    localparam int Background = 40;
    localparam int Rounds = 3;
    localparam longint Start = 4096;
    localparam int Chip = 1000;
    localparam longint StartA = 30_000;
    localparam int ChipA = 600;
    localparam int ChipB = 500;
    localparam int Bound = APB_WAIT_MAX + LoopJobCycles;
    logic [31:0] data;
    logic [31:0] index;
    logic [255:0] epoch_record;
    logic [63:0] freqs[Rounds];
    longint commit_at[Rounds];
    int waits[Rounds];
    int start_waits[Rounds];
    int reached = 0;
    int wait_max = 0;
    bit done = 1'b0;
    longint tick;
    sample_period = 12.0;
    do_reset(10);
    apb_write(REG_FE_CFG, 32'h0000_0002);
    mem.clear_region(RingMeasBase, 32 * 64);
    ring_setup(0, RingMeasBase, 6);
    apb_write(REG_CTRL, 32'h5);
    samples_sent = 0;
    apb_write(REG_OWN_CLAIM_LO, 32'hFFFF_FFFF);
    apb_write(REG_OWN_CLAIM_HI, 32'h0000_FFFF);
    code_slot0();
    for (int r = 0; r < Rounds; r++) freqs[r] = 64'(longint'(1000.0 * (r + 1) / 8.184e6 * 18446744073709551616.0));
    fork
      begin
        while (!done) drive_samples(512);
      end
      begin
        // Background channels dump in one block, so the engine runs a burst of jobs every period
        for (int ch = 0; ch < Background; ch++) hold_start(ch, 1, 64'h0, Chip, 32'h0, Start);
        for (int r = 0; r < Rounds; r++) begin
          hold_start(44 + r, 1, 64'h0, ChipB, 32'h0, Start);
          ring_hold_fields(40 + r, ChipA, StartA);
        end
        $display("[%0t] %0d background and %0d commit channels started, setup done at sample %0d", $time, Background,
                 Rounds, samples_sent);
        wait (longint'(samples_sent) >= Start + HoldPeriod + 1000);
        // Name the code frequency as well, or the update derives it from the new carrier frequency
        for (int r = 0; r < Rounds; r++) begin
          apb_write(ch_reg(44 + r, 16'h0C), freqs[r][31:0]);
          apb_write(ch_reg(44 + r, 16'h10), freqs[r][63:32]);
          apb_write(ch_reg(44 + r, 16'h30), HoldCodeFreq[31:0]);
          apb_write(ch_reg(44 + r, 16'h34), HoldCodeFreq[63:32]);
        end

        // Start written a few cycles into a dump job, then a commit of another channel
        for (int r = 0; r < Rounds; r++) begin
          int taken = e2e_probe_pkg::dumps_taken;
          while (e2e_probe_pkg::dumps_taken == taken) @(posedge clk);
          repeat (r * 40) @(posedge clk);
          apb_write(ch_reg(40 + r, CH_CTRL), 32'h1);
          apb_wait_allow = Bound + 64;
          apb_write(ch_reg(44 + r, CH_CTRL), 32'h2);
          waits[r] = apb_last_waits;
          apb_wait_allow = 0;
          start_waits[r] = e2e_probe_pkg::start_wait_last;
          $display("[%0t] round %0d: start of channel %0d written %0d cycles into a dump job waited %0d cycles, commit of channel %0d waited %0d cycles",
                   $time, r, 40 + r, r * 40, start_waits[r], 44 + r, waits[r]);
          if (waits[r] > APB_WAIT_MAX && start_waits[r] > 0) reached++;
          if (waits[r] > wait_max) wait_max = waits[r];
          if (waits[r] > Bound)
            fail($sformatf("commit behind a waiting start took %0d wait cycles, bound %0d (one loop job of %0d and %0d)",
                           waits[r], Bound, LoopJobCycles, APB_WAIT_MAX));
        end
        $display("MEASURE cmd_wait_cycles_max %0d", wait_max);
        $display("MEASURE cmd_wait_bound %0d", Bound);
        $display("MEASURE start_wait_cycles_max %0d", e2e_probe_pkg::start_wait_max);
        if (reached == 0) fail("no commit waited behind a start, the case does not reach its corner");

        // Starts and commits took effect: active channels, commits at a boundary of their channel
        wait (longint'(samples_sent) >= StartA + 2 * HoldPeriod);
        for (int r = 0; r < Rounds; r++) begin
          apb_read(ch_reg(40 + r, CH_STATUS), data);
          if (data[1:0] != 2'd2 || data[2] || !data[5] || data[7:6] != 2'd3)
            fail($sformatf("started channel %0d status %h, expected host owned, active in hold mode", 40 + r, data));
          apb_read(ch_reg(44 + r, CH_STATUS), data);
          if (data[2] || data[3] || !data[5]) fail($sformatf("channel %0d status %h, expected its commit applied", 44 + r, data));
          apb_read(ch_reg(44 + r, 16'h3C), data);
          commit_at[r] = longint'(data);
          $display("[%0t] commit of channel %0d took effect at sample %0d", $time, 44 + r, commit_at[r]);
          if ((commit_at[r] - Start - 8 * (1023 - ChipB)) % HoldPeriod != 0 || commit_at[r] <= Start + HoldPeriod)
            fail($sformatf("commit of channel %0d at sample %0d, not a later dump boundary", 44 + r, commit_at[r]));
        end
        apb_read(REG_IRQ_RAW, data);
        if (data[IRQ_OVERRUN] || data[12]) fail($sformatf("IRQ_RAW %h reports an overrun or a dropped record", data));

        // One epoch: every started and committed channel against the NCO arithmetic
        tick = 512 * (longint'(samples_sent) / 512 + 1) + 100;
        ring_tick_at(tick);
        ring_wait(0, 1, 100_000, index);
        epoch_record = ring_record(RingMeasBase, 0);
        ring_wait(0, 1 + Background + 2 * Rounds, 200_000, index);
        if (index[16:0] != 17'(1 + Background + 2 * Rounds))
          fail($sformatf("measurement ring write index %0d, expected %0d", index[16:0], 1 + Background + 2 * Rounds));
        for (int k = 1; k < int'(index[16:0]); k++) begin
          logic [255:0] record = ring_record(RingMeasBase, k);
          logic [255:0] want;
          logic [127:0] carr_pos;
          int ch = int'(record[13:8]);
          if (ch < 40) continue;
          if (ch < 44) want = hold_record(ch, StartA, ChipA, 32'h0, 64'h0, tick, epoch_record[63:32]);
          else begin
            want = hold_record(ch, Start, ChipB, 32'h0, 64'h0, tick, epoch_record[63:32]);
            carr_pos = 128'(signed'(freqs[ch-44])) * 128'(tick - commit_at[ch-44]);
            want[159:128] = carr_pos[63:32];
            want[191:160] = carr_pos[95:64];
            want[255:192] = freqs[ch-44];
          end
          if ((record & ~256'hFF0E_0000) !== want)
            fail($sformatf("channel %0d record %h, expected %h (lock and C/N0 fields ignored)", ch, record, want));
          else $display("[%0t] channel %0d record matches the NCO arithmetic", $time, ch);
        end
        done = 1'b1;
      end
    join
    $display("MEASURE cmd_wait_cycles %0d", cycle);
  endtask

  task automatic run_ring_test(input string name, output bit handled);
    handled = 1'b1;
    case (name)
      "ring_full": test_ring_full();
      "obs_ring_nav": obs_ring_nav();
      "cmd_wait": test_cmd_wait();
      default: handled = 1'b0;
    endcase
  endtask
