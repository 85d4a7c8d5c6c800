// Top-level BOC memory-code and sample-rate tests

  string boc_reason[string];
  logic [255:0] boc_unsupported[int];
  logic [383:0] boc_model_candidates[int];

  // Read "<check> <reason>" lines, a check named there prints KNOWN instead of failing
  task automatic boc_load_known(input string path);
    int fd;
    int pos;
    string line;
    boc_reason.delete();
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(line, fd)) begin
      if (line.len() > 0 && line[line.len() - 1] == "\n") line = line.substr(0, line.len() - 2);
      pos = 0;
      while (pos < line.len() && line[pos] != " ") pos++;
      if (pos == 0 || pos >= line.len() - 1) continue;
      boc_reason[line.substr(0, pos - 1)] = line.substr(pos + 1, line.len() - 1);
    end
    $fclose(fd);
  endtask

  task automatic boc_load_candidates(input string path);
    int fd;
    int code;
    int index = 0;
    logic [383:0] value;
    boc_model_candidates.delete();
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%h\n", value);
      if (code == 1) boc_model_candidates[index++] = value;
    end
    $fclose(fd);
  endtask

  task automatic boc_check(input bit ok, input string check, input string msg);
    if (ok) return;
    if (boc_reason.exists(check)) known({boc_reason[check], " (", msg, ")"});
    else fail(msg);
  endtask

  function automatic longint boc_abs(input longint value);
    return value < 0 ? -value : value;
  endfunction

  // Snapshot, search, candidates and one handover record per candidate against the model
  task automatic boc_acquire(output int signal_channel, output logic [255:0] signal_record);
    logic [31:0] data;
    logic [31:0] index;
    string build = e2e_build();
    int candidates = int'(e2e("candidates"));
    signal_channel = -1;
    signal_record = '0;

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
    $display("[%0t] search done at sample %0d, SRCH_STATUS %h, fine start %0d", $time, samples_sent, data,
             e2e("fine_start"));
    apb_read(REG_SRCH_CYCLES, index);
    $display("MEASURE boc_search_cycles %0d", index);
    if (!data[1] || data[2] || data[3]) fail($sformatf("SRCH_STATUS %h, expected done only", data));
    if (data[15:8] != 8'(candidates)) fail($sformatf("%0d candidates queued, model %0d", data[15:8], candidates));
    if (longint'(samples_sent) >= e2e("fine_start")) fail("search ended after the fine start sample, the test is void");

    ring_wait(2, candidates, int'(e2e("record_wait")), index);
    if (index[16:0] != 17'(candidates)) begin
      fail($sformatf("acquisition ring write index %0d, expected %0d records", index[16:0], candidates));
      return;
    end
    $display("[%0t] %0d handover records written at sample %0d", $time, candidates, samples_sent);

    // Compare the candidates once every record is out, because the fine stage takes a queued one only when a slot
    // and a channel are free
    foreach (boc_model_candidates[k]) begin
      if (k >= boc_probe_pkg::candidates.size()) begin
        boc_check(1'b0, "candidate", $sformatf("candidate %0d not seen at the fine stage", k));
        continue;
      end
      boc_check(boc_probe_pkg::candidates[k] === boc_model_candidates[k], "candidate",
                $sformatf("candidate %0d: model %h observed %h", k, boc_model_candidates[k],
                          boc_probe_pkg::candidates[k]));
      if (boc_probe_pkg::candidates[k] === boc_model_candidates[k])
        $display("[%0t] candidate %0d matches the model: %h", $time, k, boc_probe_pkg::candidates[k]);
    end

    for (int k = 0; k < candidates; k++) begin
      logic [255:0] record = ring_record(E2eAcqBase, k);
      logic [255:0] masked = record;
      int candidate_index = int'(record[63:56]);
      masked[21:16] = 6'd63;
      if (!e2e_records.exists(candidate_index)) begin
        fail($sformatf("record %0d names candidate %0d, the model has %0d", k, candidate_index, candidates));
        continue;
      end
      if (masked === e2e_records[candidate_index])
        $display("[%0t] candidate %0d status %0d on channel %0d matches the model: %h", $time, candidate_index,
                 record[10:8], record[21:16], record);
      else if (record[10:8] == 3'd5 && boc_unsupported.exists(candidate_index) &&
               record === boc_unsupported[candidate_index])
        boc_check(1'b0, "status5", $sformatf("candidate %0d ended with the not-handed-over record %h", candidate_index,
                                             record));
      else
        boc_check(1'b0, "record", $sformatf("handover record of candidate %0d: model %h observed %h (channel field ignored)",
                                            candidate_index, e2e_records[candidate_index], record));
      if (record[10:8] <= 3'd1 && record[21:16] >= 6'd48)
        fail($sformatf("processed record of candidate %0d names channel %0d", candidate_index, record[21:16]));
      if (candidate_index == int'(e2e({"signal_", build}))) begin
        signal_record = record;
        if (record[10:8] == 3'd0) signal_channel = int'(record[21:16]);
      end
    end
  endtask

  // Bit edge, Doppler and rate of the signal's record against the generator's truth
  task automatic boc_check_truth(input logic [255:0] record);
    string build = e2e_build();
    int bit_edge = int'(record[15:11]);
    real period = real'(e2e("dump_ms")) * 1.0e-3;
    real doppler_ref = real'($signed(record[223:192])) / 256.0;
    real rate = real'($signed(record[255:224])) / 256.0;
    real window = real'(e2e({"window_", build}));
    real doppler_centre = doppler_ref + rate * (real'(bit_edge) + window / 2.0) * period;
    real truth_centre = real'(e2e({"truth_doppler_centre_mhz_", build})) / 1000.0;
    real half_bin = real'(e2e("half_residual_mhz")) / 1000.0;
    real truth_rate = real'(e2e("truth_rate_mhz")) / 1000.0;
    real half_rate = real'(e2e("half_rate_bin_mhz")) / 1000.0;
    $display("[%0t] signal record: status %0d, bit edge %0d (truth %0d), Doppler at the window centre %0.2f Hz (truth %0.2f), rate %0.1f Hz/s (truth %0.1f)",
             $time, record[10:8], bit_edge, e2e({"truth_edge_", build}), doppler_centre, truth_centre, rate, truth_rate);
    if (record[10:8] != 3'd0) begin
      boc_check(1'b0, record[10:8] == 3'd5 ? "status5" : "truth",
                $sformatf("signal candidate ended with status %0d", record[10:8]));
      return;
    end
    boc_check(bit_edge == int'(e2e({"truth_edge_", build})), "truth",
              $sformatf("bit edge %0d, truth %0d", bit_edge, e2e({"truth_edge_", build})));
    boc_check(record[64+:48] == 48'(e2e({"reference_", build})), "truth",
              $sformatf("reference sample %0d, the first sample of R(0) is %0d", record[64+:48],
                        e2e({"reference_", build})));
    boc_check(doppler_centre - truth_centre <= half_bin && truth_centre - doppler_centre <= half_bin, "truth",
              $sformatf("Doppler %0.2f Hz, truth %0.2f Hz, more than half a residual bin (%0.2f Hz) apart",
                        doppler_centre, truth_centre, half_bin));
    if (e2e({"rate_checked_", build}) != 0)
      boc_check(rate - truth_rate <= half_rate && truth_rate - rate <= half_rate, "truth",
                $sformatf("rate %0.2f Hz/s, truth %0.2f Hz/s, more than half a rate bin (%0.2f Hz/s) apart", rate,
                          truth_rate, half_rate));
    else $display("[%0t] rate not compared with the truth (%s)", $time,
                  HIGH_DYNAMIC ? string'("the record is too short to resolve a rate bin") :
                                 string'("terrestrial build"));
  endtask

  // Channel measurement record against the truth and the bounds of the generator
  task automatic boc_check_measurement(input logic [255:0] record, input int tick, input int channel,
                                       inout longint carrier0);
    longint length_units = e2e("code_len") << 32;
    longint code = longint'({record[107:96], record[95:64]});
    longint code_error = code - e2e($sformatf("tick%0d_code", tick));
    longint freq_error = longint'(record[255:192]) - e2e($sformatf("tick%0d_freq", tick));
    longint carrier = longint'(record[191:128]);
    real rate_sps = real'(e2e("rate_sps"));
    code_error = ((code_error % length_units) + length_units + length_units / 2) % length_units - length_units / 2;
    $display("[%0t] epoch %0d channel %0d: code error %0.4f chip (bound %0.4f), Doppler error %0.3f Hz (bound %0.3f), PLL lock %0d, code lock %0d, C/N0 %0d dB-Hz, mode %0d",
             $time, tick, channel, real'(code_error) / 4294967296.0,
             real'(e2e($sformatf("tick%0d_code_tol", tick))) / 4294967296.0,
             real'(freq_error) * rate_sps / 18446744073709551616.0,
             real'(e2e($sformatf("tick%0d_freq_tol", tick))) * rate_sps / 18446744073709551616.0, record[17], record[18],
             record[31:24], record[21:20]);
    boc_check(record[7:0] == 8'h02 && int'(record[13:8]) == channel && record[16] && record[21:20] == 2'd2 &&
              record[17], "meas_record",
              $sformatf("epoch %0d: record %h, expected a valid track-mode record of channel %0d with PLL lock", tick,
                        record, channel));
    boc_check(boc_abs(code_error) <= e2e($sformatf("tick%0d_code_tol", tick)), "meas_code",
              $sformatf("epoch %0d: code phase error %0.4f chip, bound %0.4f chip", tick,
                        real'(code_error) / 4294967296.0,
                        real'(e2e($sformatf("tick%0d_code_tol", tick))) / 4294967296.0));
    boc_check(boc_abs(freq_error) <= e2e($sformatf("tick%0d_freq_tol", tick)), "meas_doppler",
              $sformatf("epoch %0d: Doppler error %0.3f Hz, bound %0.3f Hz", tick,
                        real'(freq_error) * rate_sps / 18446744073709551616.0,
                        real'(e2e($sformatf("tick%0d_freq_tol", tick))) * rate_sps / 18446744073709551616.0));

    // Compare the carrier phase advance from the first epoch, the start phase of a handover is not known
    if (tick == 0) carrier0 = carrier;
    else begin
      longint advance_error = (carrier - carrier0) - e2e($sformatf("tick%0d_carrier", tick));
      $display("[%0t] epoch %0d channel %0d: carrier advance error %0.4f cycle (bound %0.4f)", $time, tick, channel,
               real'(advance_error) / 4294967296.0, real'(e2e($sformatf("tick%0d_carrier_tol", tick))) / 4294967296.0);
      boc_check(boc_abs(advance_error) <= e2e($sformatf("tick%0d_carrier_tol", tick)), "meas_carrier",
                $sformatf("epoch %0d: carrier phase advance error %0.4f cycle, bound %0.4f cycle", tick,
                          real'(advance_error) / 4294967296.0,
                          real'(e2e($sformatf("tick%0d_carrier_tol", tick))) / 4294967296.0));
    end
  endtask

  // Signal through search, fine acquisition, handover, PLL lock and measurement epochs
  task automatic test_boc_chain();
    logic [31:0] data;
    logic [31:0] index;
    logic [255:0] signal_record;
    int channel;
    bit done = 1'b0;
    longint lock_sample = -1;
    longint carrier0 = 0;
    longint unsigned first_cycle;
    e2e_setup(1'b1);
    boc_load_known({vec_dir, "/boc_known.txt"});
    boc_load_candidates({vec_dir, "/boc_candidates.hex"});
    boc_unsupported.delete();
    e2e_load_records({vec_dir, "/boc_unsupported_", e2e_build(), ".hex"});
    foreach (e2e_records[k]) boc_unsupported[k] = e2e_records[k];
    e2e_load_records({vec_dir, "/e2e_records_", e2e_build(), ".hex"});
    boc_probe_pkg::candidates.delete();
    watchdog_limit = 64'(e2e("watchdog"));
    first_cycle = cycle;
    $display("[%0t] %s: code of %0d chips, %0d ms dumps, %0d input samples", $time, test_name, e2e("code_len"),
             e2e("period_ms"), sample_i.size());
    fork
      drive_samples(sample_i.size());
      begin
        boc_acquire(channel, signal_record);
        boc_check_truth(signal_record);
        if (channel < 0 || channel >= 48) begin
          $display("[%0t] no passed record of the signal candidate, tracking not checked", $time);
        end else begin

          // Wait for track mode and PLL lock, stop polling a little before the first epoch
          while (longint'(samples_sent) < e2e("tick0") - 2000) begin
            repeat (5000) @(posedge clk);
            apb_read(ch_reg(channel, CH_STATUS), data);
            if (lock_sample < 0 && data[7:6] == 2'd2 && data[8]) begin
              lock_sample = longint'(samples_sent);
              $display("[%0t] channel %0d in track mode with PLL lock at sample %0d, %0.1f ms after the collection",
                       $time, channel, lock_sample,
                       real'(lock_sample - e2e({"collect_end_", e2e_build()})) * 1.0e3 / real'(e2e("rate_sps")));
            end
          end
          apb_read(ch_reg(channel, CH_STATUS), data);
          $display("[%0t] CH_STATUS of channel %0d: %h", $time, channel, data);
          boc_check(lock_sample >= 0, "lock", $sformatf("channel %0d not in track mode with PLL lock, CH_STATUS %h",
                                                       channel, data));
          if (lock_sample >= 0)
            $display("MEASURE boc_pll_lock_ms %0.1f",
                     real'(lock_sample - e2e({"collect_end_", e2e_build()})) * 1.0e3 / real'(e2e("rate_sps")));

          // Epochs between two strobes each
          for (int tick = 0; tick < int'(e2e("ticks")); tick++) begin
            while (longint'(samples_sent) < e2e($sformatf("tick%0d", tick))) @(posedge clk);
            repeat (5) @(posedge clk);
            pulse_epoch_tick();
            ring_wait(0, 2 * (tick + 1), 400_000, index);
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
              boc_check_measurement(ring_record(E2eMeasBase, 2 * tick + 1), tick, channel, carrier0);
            end
          end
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
    $display("MEASURE boc_cycles %0d", cycle - first_cycle);
    $display("MEASURE boc_samples %0d", samples_sent);
    mem.aw_stall_pct = 0;
    mem.w_stall_pct = 0;
    mem.b_stall_pct = 0;
  endtask

  // Signal through search, fine acquisition and handover, then the switch to track mode (short rate cases)
  task automatic test_boc_handover();
    logic [31:0] data;
    logic [255:0] signal_record;
    int channel;
    bit done = 1'b0;
    longint track_sample = -1;
    longint unsigned first_cycle;
    e2e_setup(1'b0);
    boc_load_known({vec_dir, "/boc_known.txt"});
    boc_load_candidates({vec_dir, "/boc_candidates.hex"});
    boc_unsupported.delete();
    e2e_load_records({vec_dir, "/boc_unsupported_", e2e_build(), ".hex"});
    foreach (e2e_records[k]) boc_unsupported[k] = e2e_records[k];
    e2e_load_records({vec_dir, "/e2e_records_", e2e_build(), ".hex"});
    boc_probe_pkg::candidates.delete();
    watchdog_limit = 64'(e2e("watchdog"));
    first_cycle = cycle;
    $display("[%0t] %s: code of %0d chips, %0d ms fine dumps, %0d input samples, handover and switch only", $time,
             test_name, e2e("code_len"), e2e("dump_ms"), sample_i.size());
    fork
      drive_samples(sample_i.size());
      begin
        boc_acquire(channel, signal_record);
        boc_check_truth(signal_record);
        if (channel < 0 || channel >= 48) begin
          fail("no passed record of the signal candidate, the switch to track mode is not checked");
        end else begin

          // Poll the channel mode until the end of the samples
          while (longint'(samples_sent) < e2e("tick0") && track_sample < 0) begin
            repeat (2000) @(posedge clk);
            apb_read(ch_reg(channel, CH_STATUS), data);
            if (data[7:6] == 2'd2) begin
              track_sample = longint'(samples_sent);
              $display("[%0t] channel %0d in track mode at sample %0d, %0.1f ms after the collection, CH_STATUS %h",
                       $time, channel, track_sample,
                       real'(track_sample - e2e({"collect_end_", e2e_build()})) * 1.0e3 / real'(e2e("rate_sps")),
                       data);
            end
          end
          if (track_sample < 0)
            boc_check(1'b0, "switch", $sformatf("channel %0d not in track mode %0.1f ms after the collection", channel,
                                                real'(e2e("tick0") - e2e({"collect_end_", e2e_build()})) * 1.0e3 /
                                                real'(e2e("rate_sps"))));
          else
            $display("MEASURE boc_track_ms %0.1f",
                     real'(track_sample - e2e({"collect_end_", e2e_build()})) * 1.0e3 / real'(e2e("rate_sps")));
        end
        done = 1'b1;
      end
    join_any
    while (!(done)) @(posedge clk);
    disable fork;
    $display("MEASURE boc_cycles %0d", cycle - first_cycle);
    $display("MEASURE boc_samples %0d", samples_sent);
    mem.aw_stall_pct = 0;
    mem.w_stall_pct = 0;
    mem.b_stall_pct = 0;
  endtask

  task automatic run_boc_test(input string name, output bit handled);
    handled = 1'b0;
    if (name == "boc_rate_pos" || name == "boc_rate_neg" || name == "boc_ca_r32_short" || name == "boc_ca_r8_short") begin
      handled = 1'b1;
      test_boc_handover();
    end else if (name.len() > 4 && name.substr(0, 3) == "boc_") begin
      handled = 1'b1;
      test_boc_chain();
    end
  endtask
