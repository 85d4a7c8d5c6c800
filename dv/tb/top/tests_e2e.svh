// Top-level end-to-end acquisition tests

  localparam logic [39:0] E2eAcqBase = 40'h10_0000;
  localparam logic [39:0] E2eMeasBase = 40'h02_0000;
  localparam logic [39:0] E2eNavBase = 40'h03_0000;
  localparam real E2eRate = 8.184e6;
  localparam real E2ePeriod = 8184.0;

  longint e2e_value[string];
  logic [255:0] e2e_records[int];
  logic [255:0] e2e_late[int];
  int e2e_bits[longint];

  // Read "key value" lines with signed values
  task automatic e2e_load(input string path);
    int fd;
    int code;
    string key;
    longint value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%s %d\n", key, value);
      if (code == 2) e2e_value[key] = value;
    end
    $fclose(fd);
  endtask

  function automatic longint e2e(input string key);
    if (!e2e_value.exists(key)) $fatal(1, "expected value %s missing", key);
    return e2e_value[key];
  endfunction

  function automatic string e2e_build();
    return HIGH_DYNAMIC ? "hd" : "terr";
  endfunction

  task automatic e2e_load_records(input string path);
    int fd;
    int code;
    int index = 0;
    logic [255:0] value;
    e2e_records.delete();
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%h\n", value);
      if (code == 1) e2e_records[index++] = value;
    end
    $fclose(fd);
  endtask

  task automatic e2e_load_bits(input string path);
    int fd;
    int code;
    longint sample;
    int bit_value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%d %d\n", sample, bit_value);
      if (code == 2) e2e_bits[sample] = bit_value;
    end
    $fclose(fd);
  endtask

  // Data bit of the signal at an input sample, from the generator's table
  function automatic int e2e_bit_at(input longint sample);
    longint step = e2e("bit_step");
    longint key = (sample / step) * step;
    if (!e2e_bits.exists(key)) return -1;
    return e2e_bits[key];
  endfunction

  // Reset, registers, rings and fine-acquisition settings of the build
  task automatic e2e_setup(input bit epochs);
    string build = e2e_build();
    do_reset(10);
    e2e_value.delete();
    e2e_load({vec_dir, "/e2e_expect.txt"});
    e2e_load_records({vec_dir, "/e2e_records_", build, ".hex"});
    // Strobe at the closest spacing, the design sees only sample indices
    sample_period = 12.0;
    mem.aw_stall_pct = 20;
    mem.w_stall_pct = 20;
    mem.b_stall_pct = 20;
    mem.clear_region(E2eAcqBase, 32 * 16);
    mem.clear_region(E2eMeasBase, 32 * 16);
    mem.clear_region(E2eNavBase, 32 * 16);
    load_samples({vec_dir, "/samples.hex"});
    apb_script({vec_dir, "/setup.apb"});
    ring_setup(0, E2eMeasBase, 4);
    ring_setup(1, E2eNavBase, 4);
    apb_write(REG_FA_CFG, 32'(e2e({"fa_cfg_", build})));
    apb_write(16'h0B4, 32'(e2e({"rate_thr_", build})));
    apb_write(16'h0B8, 32'(e2e({"res_thr_", build})));

    // Soft symbols shifted by 6, lead 10 for bit sync from signs
    apb_write(16'h0F0, 32'h0000_060A);
    $display("[%0t] fine acquisition FA_CFG %h, rate threshold %0.3f, residual threshold %0.3f (chi-square, Pfa 1e-3)",
             $time, e2e({"fa_cfg_", build}), real'(e2e({"rate_thr_", build})) / 256.0,
             real'(e2e({"res_thr_", build})) / 256.0);
    apb_write(REG_CTRL, 32'h3);
    if (epochs) apb_write(REG_CTRL, 32'h7);
    samples_sent = 0;
  endtask

  // Snapshot and search, then wait for one handover record per candidate
  task automatic e2e_acquire(output int signal_channel);
    logic [31:0] data;
    logic [31:0] index;
    string build = e2e_build();
    int candidates = int'(e2e("candidates"));
    longint fine_start = e2e("fine_start");
    signal_channel = -1;

    apb_script({vec_dir, "/capture.apb"});
    do begin
      repeat (1000) @(posedge clk);
      apb_read(REG_SNAP_STATUS, data);
    end while (data[0] || !data[1]);
    $display("[%0t] snapshot captured after %0d samples", $time, samples_sent);
    apb_check(REG_SNAP_TAG_SAMPLE_LO, 32'(e2e("tag_sample")), 32'hFFFF_FFFF, "SNAP_TAG_SAMPLE_LO");
    apb_check(REG_SNAP_TAG_PHASE, 32'(e2e("tag_phase")), 32'hFFFF_FFFF, "SNAP_TAG_PHASE");

    apb_script({vec_dir, "/search.apb"});
    do begin
      repeat (2000) @(posedge clk);
      apb_read(REG_SRCH_STATUS, data);
    end while (data[0]);
    $display("[%0t] search done at sample %0d, SRCH_STATUS %h, fine start %0d", $time, samples_sent, data, fine_start);
    if (!data[1] || data[2] || data[3]) fail($sformatf("SRCH_STATUS %h, expected done only", data));
    if (data[15:8] != 8'(candidates)) fail($sformatf("%0d candidates queued, model %0d", data[15:8], candidates));
    if (longint'(samples_sent) >= fine_start) fail("search ended after the fine start sample, the test is void");

    // Collection takes T + 2 N_B - 1 dumps after the fine start
    ring_wait(2, candidates, 12_000_000, index);
    if (index[16:0] != 17'(candidates)) begin
      fail($sformatf("acquisition ring write index %0d, expected %0d records", index[16:0], candidates));
      return;
    end
    $display("[%0t] %0d handover records written at sample %0d", $time, candidates, samples_sent);

    for (int k = 0; k < candidates; k++) begin
      logic [255:0] record = ring_record(E2eAcqBase, k);
      logic [255:0] masked = record;
      int candidate_index = int'(record[63:56]);
      masked[21:16] = 6'd63;
      if (!e2e_records.exists(candidate_index)) begin
        fail($sformatf("record %0d names candidate %0d, the model has %0d", k, candidate_index, candidates));
        continue;
      end
      if (masked !== e2e_records[candidate_index])
        fail($sformatf("handover record of candidate %0d: model %h observed %h (channel field ignored)", candidate_index,
                       e2e_records[candidate_index], record));
      else
        $display("[%0t] candidate %0d status %0d on channel %0d matches the model: %h", $time, candidate_index,
                 record[10:8], record[21:16], record);
      if (record[10:8] <= 3'd1 && record[21:16] >= 6'd48)
        fail($sformatf("processed record of candidate %0d names channel %0d", candidate_index, record[21:16]));
      if (e2e_value.exists({"signal_sequence_", build}) && candidate_index == int'(e2e({"signal_sequence_", build})))
        begin
        signal_channel = int'(record[21:16]);
        e2e_check_truth(record);
      end
    end
  endtask

  // Bit bit_edge, Doppler and rate of the signal's record against the generator's truth
  task automatic e2e_check_truth(input logic [255:0] record);
    string build = e2e_build();
    int bit_edge = int'(record[15:11]);
    real doppler_ref = real'($signed(record[223:192])) / 256.0;
    real rate = real'($signed(record[255:224])) / 256.0;
    real window = real'(e2e({"window_", build}));
    real doppler_centre = doppler_ref + rate * (real'(bit_edge) + window / 2.0) * 1.0e-3;
    real truth_centre = real'(e2e({"truth_doppler_centre_mhz_", build})) / 1000.0;
    real half_bin = real'(e2e("half_residual_mhz")) / 1000.0;
    real truth_rate = real'(e2e("truth_rate_mhz")) / 1000.0;
    if (record[10:8] != 3'd0) fail($sformatf("signal candidate ended with status %0d", record[10:8]));
    if (bit_edge != int'(e2e({"truth_edge_", build})))
      fail($sformatf("bit edge %0d, truth %0d", bit_edge, e2e({"truth_edge_", build})));
    if (record[64+:48] != 48'(e2e({"reference_", build})))
      fail($sformatf("reference sample %0d, the first sample of R(0) is %0d", record[64+:48], e2e({"reference_", build})));
    $display("[%0t] signal: bit edge %0d, Doppler at the window centre %0.2f Hz (truth %0.2f), rate %0.1f Hz/s (truth %0.1f)",
             $time, bit_edge, doppler_centre, truth_centre, rate, truth_rate);
    if (doppler_centre - truth_centre > half_bin || truth_centre - doppler_centre > half_bin)
      fail($sformatf("Doppler %0.2f Hz, truth %0.2f Hz, more than half a residual bin (%0.2f Hz) apart",
                     doppler_centre, truth_centre, half_bin));

    // A 20 ms record cannot resolve the rate, and the terrestrial build has none
    if (HIGH_DYNAMIC && (e2e({"fa_cfg_", build}) & 32'h3FF) > 20) begin
      if (rate - truth_rate > real'(e2e("half_rate_bin_mhz")) / 1000.0 ||
          truth_rate - rate > real'(e2e("half_rate_bin_mhz")) / 1000.0)
        fail($sformatf("rate %0.1f Hz/s, truth %0.1f Hz/s, more than half a rate bin apart", rate, truth_rate));
    end else $display("[%0t] rate not compared with the truth at T = 20 ms", $time);
  endtask

  // Channel measurement record against the signal truth
  task automatic e2e_check_measurement(input logic [255:0] record, input int tick, input int channel);
    real chip = real'(record[107:96]) + real'(record[95:64]) / 4294967296.0;
    real truth_chip = real'(e2e($sformatf("tick%0d_chip_ppm", tick))) / 1.0e6;
    real chip_error = chip - truth_chip;
    real doppler = real'($signed(record[255:192])) * E2eRate / 18446744073709551616.0;
    real truth_doppler = real'(e2e($sformatf("tick%0d_doppler_mhz", tick))) / 1000.0;
    real code_bound = real'(e2e("code_bound_ppm")) / 1.0e6;
    real doppler_bound = real'(e2e("doppler_bound_mhz")) / 1000.0;
    if (chip_error > 511.5) chip_error -= 1023.0;
    if (chip_error < -511.5) chip_error += 1023.0;
    $display("[%0t] epoch %0d channel %0d: code %0.4f chip (error %0.4f), Doppler %0.2f Hz (error %0.2f), PLL lock %0d, code lock %0d, C/N0 %0d dB-Hz, carrier phase %0.3f cycle",
             $time, tick, channel, chip, chip_error, doppler, doppler - truth_doppler, record[17], record[18],
             record[31:24], real'(record[159:128]) / 4294967296.0);
    if (record[7:0] != 8'h02 || int'(record[13:8]) != channel || !record[16])
      fail($sformatf("measurement record %h, expected a valid record of channel %0d", record, channel));
    if (record[21:20] != 2'd2) fail($sformatf("channel %0d in mode %0d at the epoch, expected track", channel, record[21:20]));
    if (!record[17]) fail($sformatf("channel %0d without PLL lock at epoch %0d", channel, tick));
    if (!record[18]) fail($sformatf("channel %0d without code lock at epoch %0d", channel, tick));

    // Bounds of the measurement accuracy table for the programmed bandwidths, from the generator
    if (chip_error > code_bound || chip_error < -code_bound)
      fail($sformatf("code phase error %0.4f chip at epoch %0d, bound %0.4f chip", chip_error, tick, code_bound));
    if (doppler - truth_doppler > doppler_bound || truth_doppler - doppler > doppler_bound)
      fail($sformatf("Doppler error %0.2f Hz at epoch %0d, bound %0.2f Hz", doppler - truth_doppler, tick, doppler_bound));
  endtask

  // Navigation after the release of the handed-over channel
  int e2e_nav_problems;
  bit e2e_nav_copy;

  task automatic e2e_nav_fail(input string msg);
    e2e_nav_problems++;
    if (e2e_nav_copy) $display("[%0t] deliberate test bug detected: %s", $time, msg);
    else fail({"navigation after the release: ", msg});
  endtask

  // Navigation records of the tracked channel against the generated bits
  // A symbol that starts before the first PLL lock read from CH_STATUS is checked for its place in the
  // records only, because the carrier phase may still move by half a cycle during the pull-in. The
  // locked symbols share one sign against the bits, taken from the first of them.
  task automatic e2e_nav_verdict(input logic [255:0] nav[int], input int channel, input longint lock_sample);
    int symbols = 0;
    int locked = 0;
    int agreeing = 0;
    int polarity = -1;
    longint next_number = 0;
    int min_symbols = e2e_value.exists("min_symbols") ? int'(e2e("min_symbols")) : 2;
    e2e_nav_problems = 0;
    for (int k = 0; k < nav.size(); k++) begin
      logic [255:0] record = nav[k];
      int count = int'(record[19:16]);
      longint start = longint'(record[64+:48]);
      longint number = longint'(record[63:32]);
      if (record[7:0] != 8'h04 || int'(record[13:8]) != channel) begin
        e2e_nav_fail($sformatf("navigation record %0d: %h, expected type 04 for channel %0d", k, record, channel));
        continue;
      end
      if (!record[20]) e2e_nav_fail($sformatf("navigation record %0d does not carry the fine-acquisition bit_edge flag", k));
      if (count < 1 || count > 8) e2e_nav_fail($sformatf("navigation record %0d has symbol count %0d", k, count));
      if (number != next_number)
        e2e_nav_fail($sformatf("navigation record %0d starts at symbol %0d, expected %0d", k, number, next_number));
      next_number = number + count;
      $display("[%0t] navigation record %0d: %0d symbols from symbol %0d, start sample %0d", $time, k, count,
               number, start);
      for (int s = 0; s < count && s < 8; s++) begin
        logic signed [15:0] symbol_value = record[128 + 16 * s +: 16];
        longint symbol_start = start + longint'(real'(s) * 20.0 * E2ePeriod);
        int truth = e2e_bit_at(symbol_start + longint'(10.0 * E2ePeriod));
        int sign = symbol_value < 0 ? 1 : 0;
        if (truth < 0) begin
          e2e_nav_fail($sformatf("symbol %0d of record %0d lies outside the generated bits", s, k));
          continue;
        end
        symbols++;
        if (lock_sample < 0 || symbol_start < lock_sample) begin
          $display("[%0t]   symbol %0d: %0d, generated bit %0d, starts before PLL lock (sign not compared)", $time, s,
                   symbol_value, truth);
          continue;
        end
        if (polarity < 0) polarity = sign ^ truth;
        locked++;
        if ((sign ^ truth) == polarity) agreeing++;
        $display("[%0t]   symbol %0d: %0d, generated bit %0d%s", $time, s, symbol_value, truth,
                 (sign ^ truth) == polarity ? "" : ", other sign");
      end
    end
    if (!e2e_nav_copy) begin
      $display("MEASURE nav_symbols %0d", symbols);
      $display("MEASURE nav_symbols_locked %0d", locked);
    end
    if (locked < min_symbols)
      e2e_nav_fail($sformatf("%0d of %0d navigation symbols start after PLL lock, expected at least %0d", locked,
                             symbols, min_symbols));
    if (agreeing != locked)
      e2e_nav_fail($sformatf("%0d of %0d symbols after PLL lock agree with the generated bits (one common sign allowed)",
                             agreeing, locked));
  endtask

  // Check the ring's records, then a copy with one symbol inverted when +nav_flip_locked=<n> asks for it
  // The copy is a deliberate test bug that shows the check fails on a wrong stream. Symbol n counts from the
  // first symbol that starts after PLL lock.
  task automatic e2e_check_navigation(input int records, input int channel, input longint lock_sample);
    logic [255:0] nav[int];
    int flip;
    int seen = 0;
    bit flipped = 1'b0;
    for (int k = 0; k < records; k++) nav[k] = ring_record(E2eNavBase, k);
    e2e_nav_copy = 1'b0;
    e2e_nav_verdict(nav, channel, lock_sample);
    if (!$value$plusargs("nav_flip_locked=%d", flip)) return;

    // Invert the chosen symbol of a copy
    for (int k = 0; k < records && !flipped; k++) begin
      for (int s = 0; s < int'(nav[k][19:16]) && s < 8 && !flipped; s++) begin
        longint symbol_start = longint'(nav[k][64+:48]) + longint'(real'(s) * 20.0 * E2ePeriod);
        if (lock_sample < 0 || symbol_start < lock_sample) continue;
        if (seen++ == flip) begin
          nav[k][128 + 16 * s +: 16] = ~nav[k][128 + 16 * s +: 16];
          $display("[%0t] deliberate test bug: symbol %0d of navigation record %0d inverted in a copy", $time, s, k);
          flipped = 1'b1;
        end
      end
    end
    if (!flipped) begin
      fail($sformatf("no symbol %0d after PLL lock to invert for the deliberate test bug", flip));
      return;
    end
    e2e_nav_copy = 1'b1;
    e2e_nav_verdict(nav, channel, lock_sample);
    e2e_nav_copy = 1'b0;
    if (e2e_nav_problems == 0) fail("the navigation check passed the copy with an inverted symbol");
    else $display("[%0t] the navigation check failed the copy with an inverted symbol, as it must", $time);
  endtask

  // Generated signal through acquisition, handover, tracking and every record ring
  task automatic test_e2e_ca();
    logic [31:0] data;
    logic [31:0] index;
    int channel;
    bit done = 1'b0;
    longint lock_sample = -1;
    e2e_setup(1'b1);
    e2e_load_bits({vec_dir, "/bits.txt"});
    fork
      drive_samples(sample_i.size());
      begin
        e2e_acquire(channel);
        if (channel < 0 || channel >= 48) begin
          fail("no passed record of the signal candidate, tracking not checked");
        end else begin
          e2e_probe_pkg::watch_channel = channel;

          // Wait for track mode and PLL lock, stop polling a little before the first tick
          while (longint'(samples_sent) < e2e("tick0") - 2000) begin
            repeat (5000) @(posedge clk);
            apb_read(ch_reg(channel, CH_STATUS), data);
            if (lock_sample < 0 && data[7:6] == 2'd2 && data[8]) begin
              lock_sample = longint'(samples_sent);
              $display("[%0t] channel %0d in track mode with PLL lock at sample %0d, %0.1f ms after the collection",
                       $time, channel, lock_sample, real'(lock_sample - e2e({"collect_end_", e2e_build()})) / E2ePeriod);
            end
          end
          apb_read(ch_reg(channel, CH_STATUS), data);
          $display("[%0t] CH_STATUS of channel %0d: %h", $time, channel, data);
          if (lock_sample < 0) fail($sformatf("channel %0d not in track mode with PLL lock, CH_STATUS %h", channel, data));
          if (lock_sample >= 0)
            $display("MEASURE e2e_pll_lock_ms %0.1f", real'(lock_sample - e2e({"collect_end_", e2e_build()})) / E2ePeriod);

          // Three epochs (or the generator's count), one tick between two strobes each
          for (int tick = 0; tick < (e2e_value.exists("ticks") ? int'(e2e("ticks")) : 3); tick++) begin
            while (longint'(samples_sent) < e2e($sformatf("tick%0d", tick))) @(posedge clk);
            repeat (5) @(posedge clk);
            pulse_epoch_tick();
            ring_wait(0, 2 * (tick + 1), 200_000, index);
            if (index[16:0] != 17'(2 * (tick + 1))) begin
              fail($sformatf("measurement ring write index %0d after epoch %0d", index[16:0], tick));
              continue;
            end
            begin
              logic [255:0] epoch_record = ring_record(E2eMeasBase, 2 * tick);
              if (epoch_record[7:0] != 8'h01 || epoch_record[64+:48] != 48'(e2e($sformatf("tick%0d", tick))) ||
                  epoch_record[192+:48] != 48'(1) << channel)
                fail($sformatf("epoch record %h, expected S_e %0d with channel %0d active", epoch_record,
                               e2e($sformatf("tick%0d", tick)), channel));
              e2e_check_measurement(ring_record(E2eMeasBase, 2 * tick + 1), tick, channel);
            end
          end

          // Release the channel, which closes its partial symbol group
          while (!(longint'(samples_sent) >= e2e("release"))) @(posedge clk);
          apb_write(channel < 32 ? REG_OWN_RELEASE_LO : REG_OWN_RELEASE_HI, 32'(1) << (channel % 32));
          ring_wait(1, 1, 400_000, index);
          $display("[%0t] navigation ring write index %0d after the release", $time, index[16:0]);
          apb_read(ch_reg(channel, CH_STATUS), data);
          $display("[%0t] CH_STATUS of channel %0d after the release: %h, owner %0d, active %0d", $time, channel, data,
                   data[1:0], data[5]);
          if (index[16:0] == 0) e2e_nav_fail("no navigation record");
          else e2e_check_navigation(int'(index[16:0]), channel, lock_sample);
          apb_read(REG_IRQ_RAW, data);
          $display("[%0t] IRQ_RAW %h", $time, data);
          if (data[IRQ_OVERRUN] || data[IRQ_FE_ERROR] || data[IRQ_ACQ_HALT] || data[IRQ_MEAS_HALT])
            fail($sformatf("IRQ_RAW %h reports an error", data));
        end
        done = 1'b1;
      end
    join_any
    while (!(done)) @(posedge clk);
    disable fork;
    e2e_probe_pkg::watch_channel = -1;
    mem.aw_stall_pct = 0;
    mem.w_stall_pct = 0;
    mem.b_stall_pct = 0;
  endtask

  // Noise candidates fail at the chi-square thresholds, the signal candidate passes
  task automatic test_e2e_noise();
    int channel;
    int passed = 0;
    int failed = 0;
    bit done = 1'b0;
    e2e_setup(1'b0);
    fork
      drive_samples(sample_i.size());
      begin
        e2e_acquire(channel);
        for (int k = 0; k < int'(e2e("candidates")); k++) begin
          logic [255:0] record = ring_record(E2eAcqBase, k);
          if (record[10:8] == 3'd0) passed++;
          if (record[10:8] == 3'd1) failed++;
        end
        $display("MEASURE e2e_noise_failed %0d", failed);
        $display("MEASURE e2e_noise_passed %0d", passed);
        if (passed != 1 || failed != int'(e2e("candidates")) - 1)
          fail($sformatf("%0d passed and %0d failed records, expected the signal alone to pass", passed, failed));
        done = 1'b1;
      end
    join_any
    while (!(done)) @(posedge clk);
    disable fork;
  endtask

  // Target search with the residual jobs of earlier candidates on the shared FFT
  // The first search has no fine thresholds, so every processed candidate issues its six residual jobs.
  task automatic test_e2e_search_fine();
    logic [31:0] data;
    logic [31:0] index;
    int candidates;
    int late_count = 0;
    int processed_count = 0;
    int jobs_at_go;
    int jobs_during;
    longint unsigned go_cycle;
    bit done = 1'b0;
    e2e_setup(1'b0);
    candidates = int'(e2e("candidates"));
    e2e_load_records({vec_dir, "/e2e_late_", e2e_build(), ".hex"});
    e2e_late = e2e_records;
    e2e_load_records({vec_dir, "/e2e_records_", e2e_build(), ".hex"});
    fork
      drive_samples(sample_i.size());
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
        $display("[%0t] first search done at sample %0d, SRCH_STATUS %h", $time, samples_sent, data);
        if (data[15:8] != 8'(candidates)) fail($sformatf("%0d candidates queued, model %0d", data[15:8], candidates));

        // Capture the target snapshot at a fixed sample, the model tag holds for one sample either way
        while (!(longint'(samples_sent) == e2e("capture_go"))) @(posedge clk);
        apb_script({vec_dir, "/capture2.apb"});
        do begin
          repeat (1000) @(posedge clk);
          apb_read(REG_SNAP_STATUS, data);
        end while (data[0] || !data[1]);
        apb_check(REG_SNAP_TAG_SAMPLE_LO, 32'(e2e("tag_sample2")), 32'hFFFF_FFFF, "tag of the target snapshot");
        $display("[%0t] target snapshot captured at sample %0d, waiting for the first residual job", $time,
                 samples_sent);

        // Start the target search as soon as the first fine job is accepted
        while (!(e2e_probe_pkg::fine_jobs > 0)) @(posedge clk);
        jobs_at_go = e2e_probe_pkg::fine_jobs;
        apb_script({vec_dir, "/search2.apb"});
        go_cycle = cycle;
        do begin
          repeat (1000) @(posedge clk);
          apb_read(REG_SRCH_STATUS, data);
        end while (data[0]);
        jobs_during = e2e_probe_pkg::fine_jobs - jobs_at_go + 1;
        $display("[%0t] target search done, SRCH_STATUS %h, %0d cycles after the go write", $time, data, cycle - go_cycle);
        if (!data[1] || data[2] || data[3]) fail($sformatf("SRCH_STATUS %h, expected done only", data));
        if (data[31:16] != 16'd2) fail($sformatf("search id %0d, expected 2", data[31:16]));
        if (data[15:8] != 8'(e2e("candidates2")))
          fail($sformatf("%0d candidates from the target search, model %0d", data[15:8], e2e("candidates2")));
        apb_read(REG_SRCH_CYCLES, data);
        $display("MEASURE search_cycles_with_fine %0d", data);
        $display("MEASURE fine_jobs_during_search %0d", jobs_during);
        if (data > 32'd2_000_000) fail($sformatf("search took %0d cycles with fine jobs running, target 2,000,000", data));
        if (jobs_during < 2) fail($sformatf("%0d fine jobs during the target search, the measurement is void", jobs_during));

        // One record per candidate of the first search, processed and late ones as the model has them
        ring_wait(2, candidates, 2_000_000, index);
        if (index[16:0] < 17'(candidates))
          fail($sformatf("acquisition ring write index %0d, expected %0d", index[16:0], candidates));
        for (int k = 0; k < candidates && k < int'(index[16:0]); k++) begin
          logic [255:0] record = ring_record(E2eAcqBase, k);
          logic [255:0] masked = record;
          int candidate_index = int'(record[63:56]);
          masked[21:16] = 6'd63;
          if (candidate_index >= candidates || record[47:32] != 16'd1) begin
            fail($sformatf("record %0d %h does not belong to the first search", k, record));
            continue;
          end
          if (record[10:8] == 3'd2) begin
            late_count++;
            if (record !== e2e_late[candidate_index])
              fail($sformatf("late record of candidate %0d: model %h observed %h", candidate_index, e2e_late[candidate_index], record));
          end else begin
            processed_count++;
            if (masked !== e2e_records[candidate_index])
              fail($sformatf("record of candidate %0d: model %h observed %h (channel field ignored)", candidate_index,
                             e2e_records[candidate_index], record));
            else $display("[%0t] candidate %0d status %0d matches the model", $time, candidate_index, record[10:8]);
          end
        end
        $display("[%0t] %0d processed and %0d late records", $time, processed_count, late_count);
        if (processed_count != (candidates < 8 ? candidates : 8))
          fail($sformatf("%0d processed records, expected %0d", processed_count, candidates < 8 ? candidates : 8));
        done = 1'b1;
      end
    join_any
    while (!(done)) @(posedge clk);
    disable fork;
    mem.aw_stall_pct = 0;
    mem.w_stall_pct = 0;
    mem.b_stall_pct = 0;
  endtask

  // One handover with the epoch latched on both sides of the boundary where track mode starts
  // With pause set, the strobes stop one sample before the block that ends the next fine dump,
  // so the handover arrives just before that dump. Otherwise it follows the last collected dump.
  task automatic e2e_ho_pass(input bit pause);
    logic [31:0] index;
    int channel;
    int handovers_before;
    bit done = 1'b0;
    string build = e2e_build();
    longint collect_end;
    longint next_dump;
    longint switch_sample;
    longint ticks[2];
    longint hold;
    longint ho_sample = -1;
    e2e_setup(1'b1);
    handovers_before = e2e_probe_pkg::handovers;
    collect_end = e2e({"collect_end_", build});
    next_dump = e2e({"next_dump_", build});
    switch_sample = 2 * next_dump - collect_end;
    ticks[0] = switch_sample - 1200;
    ticks[1] = switch_sample + 300;
    hold = 512 * ((next_dump - 1) / 512 + 1) - 1;
    $display("[%0t] %s: last collected dump at %0d, next dump at %0d, track mode expected from sample %0d", $time,
             pause ? "handover just before a dump" : "handover just after a dump", collect_end, next_dump,
             switch_sample);
    fork
      begin
        if (pause) begin
          drive_samples(hold);
          $display("[%0t] strobes held at sample %0d", $time, samples_sent);
          while (!(e2e_probe_pkg::handovers > handovers_before)) @(posedge clk);
          repeat (100) @(posedge clk);
        end
        drive_samples(sample_i.size());
      end
      begin
        while (!(e2e_probe_pkg::handovers > handovers_before)) @(posedge clk);
        ho_sample = longint'(samples_sent);
        $display("[%0t] handover accepted at sample %0d, %0d samples after the block that ends the dump at %0d",
                 $time, ho_sample, ho_sample - 512 * ((collect_end + 511) / 512), collect_end);
        if (ho_sample > hold) fail("handover after the next dump, the case is void");
        if (pause && ho_sample != hold) fail("handover before the strobes were held, the case is void");
      end
      begin
        e2e_acquire(channel);
        if (channel < 0 || channel >= 48) fail("no passed record, the handover is not checked");
        else begin
          for (int tick = 0; tick < 2; tick++) begin
            logic [255:0] record;
            logic [63:0] want;
            while (longint'(samples_sent) < ticks[tick]) @(posedge clk);
            repeat (5) @(posedge clk);
            pulse_epoch_tick();
            ring_wait(0, 2 * (tick + 1), 200_000, index);
            if (index[16:0] != 17'(2 * (tick + 1))) begin
              fail($sformatf("measurement ring write index %0d after epoch %0d", index[16:0], tick));
              continue;
            end
            record = ring_record(E2eMeasBase, 2 * tick + 1);
            if (tick == 0) want = 64'(e2e({"fine_freq_", build}));
            else want = 64'(e2e({"ho_freq_", build})) + 64'(ticks[tick] - e2e({"reference_", build})) *
                        64'(e2e({"ho_rate_", build}));
            $display("[%0t] epoch at sample %0d: mode %0d, carrier frequency %h, expected mode %0d and %h", $time,
                     ticks[tick], record[21:20], record[255:192], tick == 0 ? 1 : 2, want);
            if (record[7:0] != 8'h02 || int'(record[13:8]) != channel || !record[16])
              fail($sformatf("measurement record %h, expected a valid record of channel %0d", record, channel));
            if (record[21:20] != (tick == 0 ? 2'd1 : 2'd2) || record[255:192] !== want)
              fail($sformatf("%s the switch: mode %0d and frequency %h, expected mode %0d and %h",
                             tick == 0 ? "before" : "after", record[21:20], record[255:192], tick == 0 ? 1 : 2, want));
          end
        end
        done = 1'b1;
      end
    join_any
    while (!(done)) @(posedge clk);
    disable fork;
  endtask

  // The handover follows the last collected dump by a few thousand cycles, and the next dump comes at
  // least 98,000 cycles later, so holding the strobes cannot place a lone candidate's handover just
  // before a dump. e2e_ho_before places one there behind other candidates.
  task automatic test_e2e_ho_edge();
    e2e_ho_pass(1'b0);
    mem.aw_stall_pct = 0;
    mem.w_stall_pct = 0;
    mem.b_stall_pct = 0;
  endtask

  // Measurement records of two channels from the epoch that starts at a ring index
  task automatic e2e_epoch_channel(input longint tick, input int first, input int channel, input int other,
                                   output logic [255:0] record, output logic [255:0] other_record);
    logic [31:0] index;
    logic [255:0] epoch_record;
    int active = 0;
    record = '0;
    other_record = '0;
    while (longint'(samples_sent) < tick) @(posedge clk);
    repeat (5) @(posedge clk);
    pulse_epoch_tick();
    ring_wait(0, first + 1, 200_000, index);
    epoch_record = ring_record(E2eMeasBase, first);
    if (index[16:0] < 17'(first + 1) || epoch_record[7:0] != 8'h01 || epoch_record[64+:48] != 48'(tick)) begin
      fail($sformatf("no epoch record at ring index %0d for S_e %0d: %h", first, tick, epoch_record));
      return;
    end
    for (int ch = 0; ch < 48; ch++) active += int'(epoch_record[192+ch]);
    ring_wait(0, first + 1 + active, 200_000, index);
    for (int k = first + 1; k <= first + active; k++) begin
      logic [255:0] candidate_record = ring_record(E2eMeasBase, k);
      if (candidate_record[7:0] == 8'h02 && int'(candidate_record[13:8]) == channel) record = candidate_record;
      if (candidate_record[7:0] == 8'h02 && int'(candidate_record[13:8]) == other) other_record = candidate_record;
    end
    if (record == '0) fail($sformatf("no measurement record of channel %0d among %0d after S_e %0d", channel, active, tick));
    if (other_record == '0)
      fail($sformatf("no measurement record of channel %0d among %0d after S_e %0d", other, active, tick));
  endtask

  // Identical candidates from repeated searches queue for the fine engine. The first handover follows the
  // last collected dump. The strobes stop one sample before the block that ends the next dump, so a later
  // handover lands just before that dump. Both channels are checked on both sides of the switch.
  task automatic test_e2e_ho_before();
    logic [31:0] data;
    logic [31:0] index;
    string build = e2e_build();
    int candidates;
    int held_handovers = -1;
    int channel = -1;
    int first = 0;
    int handovers_before;
    int early_channel = -1;
    longint early_sample = -1;
    bit done = 1'b0;
    bit landed = 1'b0;
    longint collect_end;
    longint next_dump;
    longint switch_sample;
    longint hold;
    longint ho_sample = -1;
    longint ho_cycle = -1;
    e2e_setup(1'b1);
    ring_setup(0, E2eMeasBase, 6);
    mem.clear_region(E2eMeasBase, 32 * 64);
    candidates = int'(e2e("candidates"));
    handovers_before = e2e_probe_pkg::handovers;
    collect_end = e2e({"collect_end_", build});
    next_dump = e2e({"next_dump_", build});
    switch_sample = e2e({"switch_", build});
    hold = 512 * ((next_dump - 1) / 512 + 1) - 1;
    $display("[%0t] %0d searches of one hypothesis, last collected dump at %0d, next dump at %0d in the block ending at %0d, switch at %0d",
             $time, int'(e2e("searches")), e2e({"collect_end_", build}), next_dump, hold, switch_sample);
    fork
      begin
        drive_samples(hold);
        held_handovers = e2e_probe_pkg::handovers;
        $display("[%0t] strobes held at sample %0d with %0d of %0d handovers taken", $time, samples_sent,
                 held_handovers, candidates);
        if (held_handovers >= candidates) fail("every handover arrived before the hold, the placement is not reached");
        else begin
          for (int waited = 0; waited < 3_000_000 && e2e_probe_pkg::handovers == held_handovers; waited++)
            @(posedge clk);
          if (e2e_probe_pkg::handovers > held_handovers) begin
            landed = 1'b1;
            ho_sample = longint'(samples_sent);
            ho_cycle = e2e_probe_pkg::last_ho_cycle;
            channel = e2e_probe_pkg::last_ho_ch;
          end else fail("no handover within 3,000,000 cycles of the hold");
        end
        drive_samples(sample_i.size());
      end
      begin
        while (e2e_probe_pkg::handovers == handovers_before) @(posedge clk);
        early_sample = longint'(samples_sent);
        early_channel = e2e_probe_pkg::last_ho_ch;
        $display("[%0t] first handover on channel %0d at sample %0d, %0d samples after the block that ends the dump at %0d",
                 $time, early_channel, early_sample, early_sample - 512 * ((collect_end + 511) / 512), collect_end);
        $display("MEASURE ho_first_after_block_samples %0d", early_sample - 512 * ((collect_end + 511) / 512));
      end
      begin
        apb_script({vec_dir, "/capture.apb"});
        do begin
          repeat (1000) @(posedge clk);
          apb_read(REG_SNAP_STATUS, data);
        end while (data[0] || !data[1]);
        apb_check(REG_SNAP_TAG_SAMPLE_LO, 32'(e2e("tag_sample")), 32'hFFFF_FFFF, "SNAP_TAG_SAMPLE_LO");
        for (int search = 1; search <= int'(e2e("searches")); search++) begin
          apb_script({vec_dir, $sformatf("/search%0d.apb", search)});
          do begin
            repeat (500) @(posedge clk);
            apb_read(REG_SRCH_STATUS, data);
          end while (data[0]);
          if (!data[1] || data[15:8] != 8'd1 || data[31:16] != 16'(search))
            fail($sformatf("search %0d: SRCH_STATUS %h, expected done with one candidate", search, data));
        end
        $display("[%0t] searches done at sample %0d, fine start %0d", $time, samples_sent, e2e("fine_start"));
        if (longint'(samples_sent) >= e2e("fine_start")) fail("searches ended after the fine start sample, the test is void");

        // Placement: the channel's first dump taken after the handover must be the one at the next dump
        while (!landed && held_handovers < candidates && errors == 0) @(posedge clk);
        if (landed) begin
          while (e2e_probe_pkg::dump_cycle[channel] <= ho_cycle) @(posedge clk);
          $display("MEASURE ho_before_dump_samples %0d", hold + 1 - ho_sample);
          $display("MEASURE ho_after_boundary_samples %0d", ho_sample - next_dump);
          $display("MEASURE ho_to_dump_cycles %0d", e2e_probe_pkg::dump_cycle[channel] - ho_cycle);
          $display("[%0t] handover of channel %0d taken at sample %0d, %0d handovers before it; its next dump ends at %0d",
                   $time, channel, ho_sample, held_handovers, e2e_probe_pkg::dump_sample[channel]);
          if (ho_sample != hold) fail($sformatf("handover at sample %0d, not at the hold %0d", ho_sample, hold));
          if (e2e_probe_pkg::dump_sample[channel] != next_dump)
            fail($sformatf("first dump after the handover ends at %0d, expected %0d", e2e_probe_pkg::dump_sample[channel],
                           next_dump));

          // The first handover must come after the last collected dump and before the next one
          if (early_channel < 0 || early_channel == channel || early_sample > hold || early_sample < collect_end)
            fail($sformatf("first handover on channel %0d at sample %0d, not between the dumps at %0d and %0d, the case is void",
                           early_channel, early_sample, collect_end, hold));

          // Fine frequency before the switch, handover frequency with its rate after it, on both channels
          for (int tick = 0; tick < 2; tick++) begin
            logic [255:0] records[2];
            logic [63:0] want;
            longint tick_sample = switch_sample + (tick == 0 ? -1200 : 300);
            ring_read(0, RING_WR, index);
            first = int'(index[16:0]);
            e2e_epoch_channel(tick_sample, first, channel, early_channel, records[0], records[1]);
            if (tick == 0) want = 64'(e2e({"fine_freq_", build}));
            else want = 64'(e2e({"ho_freq_", build})) + 64'(tick_sample - e2e({"reference_", build})) *
                        64'(e2e({"ho_rate_", build}));
            for (int side = 0; side < 2; side++) begin
              logic [255:0] record = records[side];
              $display("[%0t] epoch at sample %0d, handover %s the dump: channel %0d mode %0d, carrier frequency %h, expected mode %0d and %h",
                       $time, tick_sample, side == 0 ? "before" : "after", record[13:8], record[21:20], record[255:192],
                       tick == 0 ? 1 : 2, want);
              if (!record[16]) fail($sformatf("measurement record %h is not valid", record));
              if (record[21:20] != (tick == 0 ? 2'd1 : 2'd2) || record[255:192] !== want)
                fail($sformatf("%s the switch: mode %0d and frequency %h, expected mode %0d and %h",
                               tick == 0 ? "before" : "after", record[21:20], record[255:192], tick == 0 ? 1 : 2, want));
            end
          end
        end

        // Every handover record against the model, channel field aside
        ring_wait(2, candidates, 4_000_000, index);
        if (index[16:0] != 17'(candidates))
          fail($sformatf("acquisition ring write index %0d, expected %0d records", index[16:0], candidates));
        for (int k = 0; k < candidates && k < int'(index[16:0]); k++) begin
          logic [255:0] record = ring_record(E2eAcqBase, k);
          logic [255:0] masked = record;
          int search = int'(record[47:32]);
          masked[21:16] = 6'd63;
          if (search < 1 || search > candidates) fail($sformatf("record %0d names search %0d", k, search));
          else if (masked !== e2e_records[search - 1])
            fail($sformatf("handover record of search %0d: model %h observed %h (channel field ignored)", search,
                           e2e_records[search - 1], record));
          else $display("[%0t] record %0d of search %0d on channel %0d matches the model", $time, k, search,
                        record[21:16]);
        end
        done = 1'b1;
      end
    join_any
    while (!(done)) @(posedge clk);
    disable fork;
    $display("MEASURE e2e_ho_before_cycles %0d", cycle);
    mem.aw_stall_pct = 0;
    mem.w_stall_pct = 0;
    mem.b_stall_pct = 0;
  endtask

  // One run of the repeat scenario from reset, its processed records against the lane and fine models
  task automatic test_e2e_repeat(input int poll_cycles, input int stall_pct);
    logic [255:0] records[int];
    logic [31:0] noise = 32'h1D2C_3B4A;
    bit filling = 1'b0;
    int differences = 0;

    // Continue the file with the shift register of the repeat test, the model uses the same stream
    fork
      forever begin
        @(posedge clk);
        if (!filling && sample_i.size() > 100) filling = 1'b1;
        while (filling && sample_i.size() < 64) begin
          noise = {noise[30:0], noise[31] ^ noise[21] ^ noise[1] ^ noise[0]};
          sample_i.push_back(noise[3:0]);
          sample_q.push_back(noise[7:4]);
        end
      end
    join_none
    e2e_load_records({vec_dir, "/e2e_records_hd.hex"});
    late_run(poll_cycles, stall_pct, records);
    foreach (records[k]) begin
      logic [255:0] masked = records[k];
      masked[21:16] = 6'd63;
      if (records[k][10:8] > 3'd1) continue;
      if (!e2e_records.exists(k)) fail($sformatf("processed record of candidate %0d, the model has none", k));
      else if (masked !== e2e_records[k]) begin
        differences++;
        $display("[%0t] candidate %0d: model %h observed %h", $time, k, e2e_records[k], records[k]);
      end else $display("[%0t] candidate %0d: processed record matches the model", $time, k);
    end
    $display("MEASURE repeat_model_differences %0d", differences);
    if (differences > 0) fail($sformatf("%0d processed records differ from the model", differences));
  endtask

  task automatic run_e2e_test(input string name, output bit handled);
    handled = 1'b1;
    case (name)
      // e2e_ca_short: the same chain with a short record and early epochs, the CI twin of e2e_ca
      "e2e_ca", "e2e_ca_short", "e2e_ca_noise", "e2e_ca_edge": test_e2e_ca();
      "e2e_noise": test_e2e_noise();
      "e2e_search_fine": test_e2e_search_fine();
      "e2e_ho_edge": test_e2e_ho_edge();
      "e2e_ho_before": test_e2e_ho_before();
      "e2e_repeat_fast": test_e2e_repeat(500, 0);
      "e2e_repeat_slow": test_e2e_repeat(1733, 40);
      default: handled = 1'b0;
    endcase
  endtask
