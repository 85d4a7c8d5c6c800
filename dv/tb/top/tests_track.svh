// Top-level tracking tests

  localparam logic [39:0] TrackMeasBase = 40'h04_0000;
  localparam logic [39:0] TrackNavBase = 40'h06_0000;
  localparam int TrackMeasLog2 = 8;
  localparam int TrackNavLog2 = 6;
  localparam logic [63:0] TrackHoldCodeFreq = 64'h2000_0000_0000_0000;

  typedef struct {
    int epoch;
    int ch;
    logic [63:0] code;
    logic [63:0] code_tol;
    logic [63:0] carr;
    logic [63:0] carr_tol;
    logic [63:0] freq;
    logic [63:0] freq_tol;
    bit has_model;
    logic [63:0] model_code;
    logic [63:0] model_carr;
    logic [63:0] model_freq;
  } track_meas_t;

  typedef struct {
    int ch;
    longint start;
    logic [63:0] code;
    logic [63:0] phase;
    logic [63:0] carr_freq;
    logic [63:0] code_freq;
  } track_hold_t;

  longint track_param[string];
  int track_chans[$];
  int track_restart_chans[$];
  longint track_epochs[$];
  track_meas_t track_expect[$];
  track_hold_t track_holds[$];
  int track_edge_ch[$];
  longint track_edge_sample[$];
  int track_edge_bit[$];
  longint track_boundaries[$];
  int track_dump_ch[$];
  longint track_dump_sample[$];
  longint track_lock_sample[int];
  logic [1:0] track_flags[int];
  int track_meas_count = 0;
  real track_rate = 8.184e6;
  real track_worst_code = 0.0;
  real track_worst_carr = 0.0;
  real track_worst_freq = 0.0;

  // Read the expectations written by gen_track.py
  task automatic track_load();
    int fd;
    string line;
    string key;
    string name;
    longint value;
    track_meas_t entry;
    track_hold_t hold;
    int ch, prn, slot, bit_value;
    longint sample;
    fd = $fopen({vec_dir, "/track.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/track.txt", vec_dir);
    while ($fgets(line, fd)) begin
      if ($sscanf(line, "%s", key) != 1) continue;
      case (key)
        "param": if ($sscanf(line, "param %s %d", name, value) == 2) track_param[name] = value;
        "chan": if ($sscanf(line, "chan %d %d %d %d", ch, prn, slot, sample) == 4) track_chans.push_back(ch);
        "restart": if ($sscanf(line, "restart %d %d %d %d", ch, prn, slot, sample) == 4) track_restart_chans.push_back(ch);
        "epoch": if ($sscanf(line, "epoch %d %d", ch, sample) == 2) track_epochs.push_back(sample);
        "meas": begin
          // Read the model words when the line has them, the scan gives -1 when it runs out of input
          int fields = $sscanf(line, "meas %d %d %h %h %h %h %h %h %h %h %h", entry.epoch, entry.ch, entry.code,
                               entry.code_tol, entry.carr, entry.carr_tol, entry.freq, entry.freq_tol,
                               entry.model_code, entry.model_carr, entry.model_freq);
          entry.has_model = (fields == 11);
          if (!entry.has_model)
            fields = $sscanf(line, "meas %d %d %h %h %h %h %h %h", entry.epoch, entry.ch, entry.code,
                             entry.code_tol, entry.carr, entry.carr_tol, entry.freq, entry.freq_tol);
          if (fields == 8 || fields == 11) track_expect.push_back(entry);
          else $fatal(1, "unparsed line in track.txt: %s", line);
        end
        "hold": begin
          if ($sscanf(line, "hold %d %d %h %h %h %h", hold.ch, hold.start, hold.code, hold.phase, hold.carr_freq,
                      hold.code_freq) == 6)
            track_holds.push_back(hold);
          else $fatal(1, "unparsed line in track.txt: %s", line);
        end
        "edge": begin
          if ($sscanf(line, "edge %d %d %d", ch, sample, bit_value) == 3) begin
            track_edge_ch.push_back(ch);
            track_edge_sample.push_back(sample);
            track_edge_bit.push_back(bit_value);
          end else $fatal(1, "unparsed line in track.txt: %s", line);
        end
        "boundary": if ($sscanf(line, "boundary %d %d", ch, sample) == 2) track_boundaries.push_back(sample);
        "dump": begin
          if ($sscanf(line, "dump %d %d", ch, sample) == 2) begin
            track_dump_ch.push_back(ch);
            track_dump_sample.push_back(sample);
          end else $fatal(1, "unparsed line in track.txt: %s", line);
        end
        "flags": begin
          int epoch, lock, slip;
          if ($sscanf(line, "flags %d %d %d %d", epoch, ch, lock, slip) == 4) track_flags[epoch * 64 + ch] = {1'(lock), 1'(slip)};
          else $fatal(1, "unparsed line in track.txt: %s", line);
        end
        default: $fatal(1, "unknown line in track.txt: %s", line);
      endcase
    end
    $fclose(fd);
    $display("[%0t] track: %0d channels, %0d epochs, %0d measurement expectations, %0d bit edges", $time,
             track_chans.size(), track_epochs.size(), track_expect.size(), track_edge_ch.size());
  endtask

  function automatic longint track_get(input string name);
    if (!track_param.exists(name)) $fatal(1, "track.txt has no parameter %s", name);
    return track_param[name];
  endfunction

  // Reset, global setup, rings, front end, samples and host starts
  task automatic track_begin();
    track_load();
    track_rate = real'(track_get("rate_sps"));
    sample_period = real'(track_get("strobe_milli")) / 1000.0;
    load_samples({vec_dir, "/samples.txt"});
    do_reset(10);
    apb_script({vec_dir, "/setup.apb"});
    ring_setup(0, TrackMeasBase, TrackMeasLog2);
    ring_setup(1, TrackNavBase, TrackNavLog2);
    apb_write(REG_IRQ_RAW, 32'h3_FFFF);
    apb_write(REG_CTRL, 32'h1);
    apb_write(REG_CTRL, 32'h5);
    samples_sent = 0;
    track_meas_count = 0;
  endtask

  task automatic track_start_channels(input string file);
    apb_script({vec_dir, "/", file});
    $display("[%0t] track: channels started from %s", $time, file);
  endtask

  // Read every channel's status and note the first sample with PLL lock
  task automatic track_poll_lock(input int chans[$]);
    logic [31:0] data;
    foreach (chans[k]) begin
      apb_read(ch_reg(chans[k], CH_STATUS), data);
      if (data[8] && !track_lock_sample.exists(chans[k])) begin
        track_lock_sample[chans[k]] = longint'(samples_sent);
        $display("[%0t] track: channel %0d PLL lock at sample %0d, C/N0 %0d dB-Hz", $time, chans[k], samples_sent,
                 data[23:16]);
      end
    end
  endtask

  task automatic track_poll_until(input longint sample, input int chans[$]);
    while (longint'(samples_sent) + 300 < sample) begin
      track_poll_lock(chans);
      wait_samples(256);
    end
  endtask

  // Tick so that S_e is exactly the given sample
  task automatic track_tick(input longint sample);
    if (longint'(samples_sent) > sample) begin
      fail($sformatf("epoch sample %0d already passed (%0d samples sent)", sample, samples_sent));
      return;
    end
    wait (longint'(samples_sent) == sample);
    repeat (2) @(posedge clk);
    pulse_epoch_tick();
  endtask

  function automatic longint track_signed(input logic [63:0] value);
    return longint'(value);
  endfunction

  // Compare one channel record with the expectation of its epoch
  task automatic track_check_channel(input logic [255:0] record, input int epoch);
    int ch = int'(record[13:8]);
    bit found = 1'b0;
    foreach (track_expect[k]) begin
      if (track_expect[k].epoch == epoch && track_expect[k].ch == ch) begin
        track_meas_t want = track_expect[k];
        longint modulus = (track_param.exists("code_len") ? track_param["code_len"] : longint'(1023)) << 32;
        longint code_meas = longint'({record[107:96], record[95:64]});
        longint code_error = (code_meas - longint'(want.code)) % modulus;
        longint carr_error = track_signed(record[191:128] - want.carr);
        longint freq_error = track_signed(record[255:192] - want.freq);
        real code_chips, carr_cycles, freq_hz;
        found = 1'b1;
        if (code_error < 0) code_error += modulus;
        if (code_error >= modulus / 2) code_error -= modulus;
        code_chips = real'(code_error) / 4294967296.0;
        carr_cycles = real'(carr_error) / 4294967296.0;
        freq_hz = real'(freq_error) / 18446744073709551616.0 * track_rate;
        $display("[%0t] track: epoch %0d channel %0d errors code %0.4f chip (bound %0.4f), carrier %0.4f cycle (bound %0.4f), Doppler %0.3f Hz (bound %0.3f), C/N0 %0d dB-Hz, lock %b%b",
                 $time, epoch, ch, code_chips, real'(want.code_tol) / 4294967296.0, carr_cycles,
                 real'(want.carr_tol) / 4294967296.0, freq_hz,
                 real'(want.freq_tol) / 18446744073709551616.0 * track_rate, record[31:24], record[17], record[18]);
        if ((code_error < 0 ? -code_error : code_error) > longint'(want.code_tol))
          fail($sformatf("epoch %0d channel %0d code phase off by %0.4f chip", epoch, ch, code_chips));
        if ((carr_error < 0 ? -carr_error : carr_error) > longint'(want.carr_tol))
          fail($sformatf("epoch %0d channel %0d carrier phase off by %0.4f cycle (cycle count %0d, expected %0d)",
                         epoch, ch, carr_cycles, $signed(record[191:160]), $signed(want.carr[63:32])));
        if ((freq_error < 0 ? -freq_error : freq_error) > longint'(want.freq_tol))
          fail($sformatf("epoch %0d channel %0d Doppler off by %0.3f Hz", epoch, ch, freq_hz));
        if (want.has_model) begin
          longint code_step = longint'({record[107:96], record[95:64]}) - longint'(want.model_code[43:0]);
          if (code_step != 0)
            $display("[%0t] track: epoch %0d channel %0d code phase %0d units of 2^-32 chip from the model", $time,
                     epoch, ch, code_step);
          if (code_step != 0 || record[191:128] !== want.model_carr ||
              record[255:192] !== want.model_freq)
            fail($sformatf("epoch %0d channel %0d record chip %0d frac %h carrier %h freq %h, model chip %0d frac %h carrier %h freq %h",
                           epoch, ch, record[107:96], record[95:64], record[191:128], record[255:192],
                           want.model_code[43:32], want.model_code[31:0], want.model_carr, want.model_freq));
          else $display("[%0t] track: epoch %0d channel %0d record equal to the closed-loop model", $time, epoch, ch);
        end
        if (track_flags.exists(epoch * 64 + ch)) begin
          // Lock and slip as the model has them
          if (!record[16] || record[21:20] != 2'd2 || {record[17], record[19]} != track_flags[epoch * 64 + ch])
            fail($sformatf("epoch %0d channel %0d record flags valid %b mode %0d PLL lock %b slip %b, model lock %b slip %b",
                           epoch, ch, record[16], record[21:20], record[17], record[19], track_flags[epoch * 64 + ch][1],
                           track_flags[epoch * 64 + ch][0]));
        end else if (!record[16] || record[21:20] != 2'd2 || !record[17] || record[19])
          fail($sformatf("epoch %0d channel %0d record flags valid %b mode %0d PLL lock %b slip %b", epoch, ch,
                         record[16], record[21:20], record[17], record[19]));
        if (code_chips < 0) code_chips = -code_chips;
        if (carr_cycles < 0) carr_cycles = -carr_cycles;
        if (freq_hz < 0) freq_hz = -freq_hz;
        if (code_chips > track_worst_code) track_worst_code = code_chips;
        if (carr_cycles > track_worst_carr) track_worst_carr = carr_cycles;
        if (freq_hz > track_worst_freq) track_worst_freq = freq_hz;
      end
    end
    if (!found) fail($sformatf("epoch %0d: record of channel %0d, which has no expectation", epoch, ch));
  endtask

  // Latch one epoch, wait for its records and check them against the generator truth
  task automatic track_epoch(input int epoch, input int chans[$]);
    logic [31:0] index;
    logic [255:0] record;
    longint sample = track_epochs[epoch];
    int expected_count = 1 + chans.size();
    logic [47:0] active = '0;
    foreach (chans[k]) active[chans[k]] = 1'b1;
    track_tick(sample);
    ring_wait(0, track_meas_count + expected_count, 200_000, index);
    if (int'(index[16:0]) != track_meas_count + expected_count) begin
      fail($sformatf("epoch %0d: measurement ring index %0d, expected %0d", epoch, index[16:0],
                     track_meas_count + expected_count));
      track_meas_count = int'(index[16:0]);
      return;
    end
    for (int k = track_meas_count; k < track_meas_count + expected_count; k++) begin
      record = ring_record(TrackMeasBase, k % (1 << TrackMeasLog2));
      if (record[7:0] == 8'h01) begin
        if (record[64+:48] != 48'(sample)) fail($sformatf("epoch %0d: S_e %0d, expected %0d", epoch, record[64+:48], sample));
        if (record[192+:48] != active || record[128+:48] != active)
          fail($sformatf("epoch %0d: valid %h and active %h, expected %h", epoch, record[128+:48], record[192+:48], active));
      end else if (record[7:0] == 8'h02) begin
        track_check_channel(record, epoch);
      end else fail($sformatf("epoch %0d: record of type %h in the measurement ring", epoch, record[7:0]));
    end
    track_meas_count += expected_count;
  endtask

  // No overrun flag, status bit or interrupt
  task automatic track_check_no_overrun(input int chans[$]);
    logic [31:0] data;
    apb_read(REG_OVERRUN_LO, data);
    if (data != 0) fail($sformatf("overrun on channels %h (low)", data));
    apb_read(REG_OVERRUN_HI, data);
    if (data[15:0] != 0) fail($sformatf("overrun on channels %h (high)", data));
    apb_read(REG_IRQ_RAW, data);
    if (data[IRQ_OVERRUN] || data[IRQ_FE_ERROR]) fail($sformatf("IRQ_RAW %h reports an overrun or strobe error", data));
    foreach (chans[k]) begin
      apb_read(ch_reg(chans[k], CH_STATUS), data);
      if (data[4]) fail($sformatf("channel %0d status %h shows an overrun", chans[k], data));
    end
  endtask

  task automatic track_stop_all(input int chans[$]);
    logic [31:0] data;
    foreach (chans[k]) apb_write(ch_reg(chans[k], CH_CTRL), 32'h3);
    foreach (chans[k]) begin
      do begin
        repeat (200) @(posedge clk);
        apb_read(ch_reg(chans[k], CH_STATUS), data);
      end while (data[5] || data[2]);
    end
    $display("[%0t] track: %0d channels stopped at sample %0d", $time, chans.size(), samples_sent);
  endtask

  // Navigation symbols against the generated bits
  task automatic track_check_nav(input int chans[$]);
    logic [31:0] index;
    logic [255:0] record;
    int next_symbol[int];
    int edge_index[int];
    int symbols[int];
    repeat (20_000) @(posedge clk);
    ring_read(1, RING_WR, index);
    $display("[%0t] track: %0d navigation records", $time, index[16:0]);
    for (int k = 0; k < int'(index[16:0]); k++) begin
      int ch, count, number;
      longint first;
      record = ring_record(TrackNavBase, k);
      ch = int'(record[13:8]);
      count = int'(record[19:16]);
      number = int'(record[63:32]);
      first = longint'(record[64+:48]);
      if (record[7:0] != 8'h04 || count < 1 || count > 8 || record[20]) begin
        fail($sformatf("navigation record %0d: type %h, count %0d, edge flag %b", k, record[7:0], count, record[20]));
        continue;
      end
      if (!next_symbol.exists(ch)) begin
        int best = -1;
        if (number != 0) fail($sformatf("channel %0d: first symbol number %0d, expected 0", ch, number));
        foreach (track_edge_ch[e]) begin
          longint distance = track_edge_sample[e] - first;
          if (track_edge_ch[e] == ch && distance >= -2 && distance <= 2) best = e;
        end
        if (best < 0) begin
          fail($sformatf("channel %0d: symbol 0 starts at sample %0d, which is no bit edge", ch, first));
          continue;
        end
        $display("[%0t] track: channel %0d symbol 0 starts at sample %0d, bit edge at %0d", $time, ch, first,
                 track_edge_sample[best]);
        next_symbol[ch] = 0;
        edge_index[ch] = best;
        symbols[ch] = 0;
      end
      if (number != next_symbol[ch]) fail($sformatf("channel %0d: record starts at symbol %0d, expected %0d", ch,
                                                     number, next_symbol[ch]));
      for (int s = 0; s < count; s++) begin
        logic signed [15:0] soft_value = record[128+16*s+:16];
        int e = edge_index[ch];
        int want_bit;
        while (e < track_edge_ch.size() && track_edge_ch[e] != ch) e++;
        if (e >= track_edge_ch.size()) begin
          fail($sformatf("channel %0d: symbol %0d beyond the generated bits", ch, number + s));
          break;
        end
        want_bit = track_edge_bit[e];
        if (soft_value == 0 || (soft_value < 0) != (want_bit == 1))
          fail($sformatf("channel %0d: symbol %0d soft value %0d, generated bit %0d", ch, number + s, soft_value, want_bit));
        edge_index[ch] = e + 1;
        symbols[ch]++;
      end
      next_symbol[ch] = number + count;
    end
    foreach (chans[k]) begin
      if (!symbols.exists(chans[k])) fail($sformatf("channel %0d: no navigation symbol", chans[k]));
      else $display("[%0t] track: channel %0d, %0d symbols match the generated bits", $time, chans[k], symbols[chans[k]]);
    end
  endtask

  task automatic track_report();
    foreach (track_lock_sample[ch])
      $display("MEASURE track_lock_ms_ch%0d %0.2f", ch, real'(track_lock_sample[ch]) / track_rate * 1000.0);
    $display("MEASURE track_worst_code_chip %0.4f", track_worst_code);
    $display("MEASURE track_worst_carrier_cycle %0.4f", track_worst_carr);
    $display("MEASURE track_worst_doppler_hz %0.3f", track_worst_freq);
    $display("MEASURE sim_cycles %0d", cycle);
  endtask

  // Lock, measurement records and navigation symbols of several channels
  task automatic test_track_lock();
    bit done = 1'b0;
    track_begin();
    fork
      drive_samples(track_get("run_samples"));
      begin
        track_start_channels("start.apb");
        foreach (track_epochs[k]) begin
          track_poll_until(track_epochs[k], track_chans);
          track_epoch(k, track_chans);
        end
        foreach (track_chans[k])
          if (!track_lock_sample.exists(track_chans[k])) fail($sformatf("channel %0d never showed PLL lock", track_chans[k]));
        if (track_get("nav") != 0) begin
          track_poll_until(track_get("stop_sample"), track_chans);
          track_stop_all(track_chans);
          track_check_nav(track_chans);
        end
        track_check_no_overrun(track_chans);
        done = 1'b1;
      end
    join_any
    if (!done) fail("sample file ended before the test");
    disable fork;
    track_report();
  endtask

  // Hold-mode NCO state at a sample, from the start terms
  function automatic logic [255:0] track_hold_record(input track_hold_t hold, input longint sample);
    logic [255:0] record = '0;
    logic [127:0] code_pos;
    logic [127:0] carr_pos;
    longint elapsed = sample - hold.start;
    code_pos = (128'(hold.code) << 32) + 128'(hold.code_freq) * 128'(elapsed);
    carr_pos = (128'(hold.phase[31:0]) << 32) + 128'(signed'(hold.carr_freq)) * 128'(elapsed);
    record[95:64] = code_pos[63:32];
    record[107:96] = 12'((code_pos >> 64) % track_get("code_len"));
    record[159:128] = carr_pos[63:32];
    record[191:160] = carr_pos[95:64];
    record[255:192] = hold.carr_freq;
    return record;
  endfunction

  // Epochs one sample around code period ends inside 20 ms hold-mode integrations
  task automatic test_track_code_wrap();
    bit done = 1'b0;
    logic [31:0] data;
    track_begin();
    fork
      drive_samples(track_get("run_samples"));
      begin
        logic [31:0] index;
        track_start_channels("start.apb");
        foreach (track_epochs[k]) begin
          track_poll_until(track_epochs[k], track_chans);
          track_tick(track_epochs[k]);
          ring_wait(0, track_meas_count + 1 + track_chans.size(), 200_000, index);
          for (int r = track_meas_count; r < track_meas_count + 1 + track_chans.size(); r++) begin
            logic [255:0] record = ring_record(TrackMeasBase, r % (1 << TrackMeasLog2));
            if (record[7:0] == 8'h01) begin
              if (record[64+:48] != 48'(track_epochs[k])) fail($sformatf("S_e %0d, expected %0d", record[64+:48], track_epochs[k]));
            end else if (record[7:0] == 8'h02) begin
              bit found = 1'b0;
              foreach (track_holds[h]) begin
                if (track_holds[h].ch == int'(record[13:8])) begin
                  logic [255:0] want = track_hold_record(track_holds[h], track_epochs[k]);
                  found = 1'b1;
                  if (record[255:64] !== want[255:64] || record[54+64:48+64] != 0)
                    fail($sformatf("epoch at %0d channel %0d: chip %0d frac %h cycles %h phase %h freq %h, expected chip %0d frac %h cycles %h phase %h freq %h",
                                   track_epochs[k], record[13:8], record[107:96], record[95:64], record[191:160],
                                   record[159:128], record[255:192], want[107:96], want[95:64], want[191:160],
                                   want[159:128], want[255:192]));
                  else $display("[%0t] track: epoch at sample %0d, channel %0d at chip %0d frac %h matches the NCO arithmetic",
                                $time, track_epochs[k], record[13:8], record[107:96], record[95:64]);
                  if (!record[16] || record[21:20] != 2'd3) fail($sformatf("channel %0d record valid %b mode %0d",
                                                                            record[13:8], record[16], record[21:20]));
                end
              end
              if (!found) fail($sformatf("record of channel %0d", record[13:8]));
            end else fail($sformatf("record type %h in the measurement ring", record[7:0]));
          end
          track_meas_count += 1 + track_chans.size();
        end

        // Two whole 20-period integrations have been correlated across code period ends
        wait (longint'(samples_sent) >= track_get("lock_check_sample"));
        track_poll_lock(track_chans);
        foreach (track_chans[k]) begin
          apb_read(ch_reg(track_chans[k], CH_STATUS), data);
          $display("[%0t] track: channel %0d status %h after two 20-period integrations", $time, track_chans[k], data);
          if (!data[8]) fail($sformatf("channel %0d without PLL lock after two 20-period hold integrations", track_chans[k]));
        end
        track_check_no_overrun(track_chans);
        done = 1'b1;
      end
    join_any
    if (!done) fail("sample file ended before the test");
    disable fork;
  endtask

  // Stop or release channels while their dumps wait in the FIFO and in the loop engine, then restart them
  task automatic test_track_restart(input bit reassign);
    bit done = 1'b0;
    track_begin();
    fork
      drive_samples(track_get("run_samples"));
      begin
        longint unsigned at_pushes[$];
        longint unsigned at_pops[$];
        longint unsigned at_updates[$];
        string action = reassign ? "release" : "stop";
        int in_engine = 0;
        int in_fifo = 0;
        logic [63:0] mask = '0;
        logic [31:0] data;
        track_start_channels("start.apb");
        track_poll_until(track_get("batch_sample"), track_chans);
        foreach (track_chans[k]) mask[track_chans[k]] = 1'b1;

        // Wait for a batch of dumps, then act once the engine has answered the first of them
        wait (track_probe_pkg::dump_pushes >= track_probe_pkg::updates + 4);
        begin
          longint unsigned answered = track_probe_pkg::updates;
          wait (track_probe_pkg::updates > answered);
        end
        wait (track_probe_pkg::dump_pops > track_probe_pkg::updates);
        foreach (track_chans[k]) begin
          at_pushes.push_back(track_probe_pkg::dump_pushes);
          at_pops.push_back(track_probe_pkg::dump_pops);
          at_updates.push_back(track_probe_pkg::updates);
          if (!reassign) apb_write(ch_reg(track_chans[k], CH_CTRL), 32'h3);
        end
        if (reassign) begin
          apb_write(REG_OWN_RELEASE_LO, mask[31:0]);
          apb_write(REG_OWN_RELEASE_HI, {16'h0, mask[47:32]});
        end
        $display("[%0t] track: %s at sample %0d with %0d dumps pushed, %0d taken by the loop engine, %0d answered",
                 $time, action, samples_sent, at_pushes[0], at_pops[0], at_updates[0]);

        // Wait for the stops, then see where each channel's dump was
        foreach (track_chans[k]) begin
          do begin
            repeat (200) @(posedge clk);
            apb_read(ch_reg(track_chans[k], CH_STATUS), data);
          end while (data[5] || data[2]);
        end
        foreach (track_chans[k]) begin
          int position = -1;
          for (int u = int'(at_updates[k]); u < track_probe_pkg::update_ch.size(); u++) begin
            if (track_probe_pkg::update_ch[u] == track_chans[k]) begin
              position = u;
              break;
            end
          end
          if (position == int'(at_updates[k]) && at_pops[k] > at_updates[k]) begin
            in_engine++;
            $display("[%0t] track: channel %0d had its dump in the loop engine at its %s", $time, track_chans[k], action);
          end else if (position >= int'(at_pops[k]) && position < int'(at_pushes[k])) begin
            in_fifo++;
            $display("[%0t] track: channel %0d had its dump in the FIFO at its %s", $time, track_chans[k], action);
          end else $display("[%0t] track: channel %0d had no dump in flight at its %s", $time, track_chans[k], action);
        end
        if (in_engine == 0 || in_fifo == 0)
          fail($sformatf("scenario missed its aim: %0d dumps in the engine and %0d in the FIFO at the %s", in_engine,
                         in_fifo, action));

        // Restart, on other signals for a reassignment
        if (reassign) begin
          apb_check(REG_OWN_FREE_LO, mask[31:0], mask[31:0], "released channels free");
          apb_write(REG_OWN_CLAIM_LO, mask[31:0]);
          apb_write(REG_OWN_CLAIM_HI, {16'h0, mask[47:32]});
        end
        apb_read(REG_SAMPLE_LO, data);
        if (longint'(data) + 200 > track_get("restart_sample"))
          fail($sformatf("restart written at sample %0d, too close to its start %0d", data, track_get("restart_sample")));
        track_start_channels("restart.apb");
        track_lock_sample.delete();
        foreach (track_epochs[k]) begin
          track_poll_until(track_epochs[k], track_restart_chans);
          track_epoch(k, track_restart_chans);
        end
        foreach (track_restart_chans[k])
          if (!track_lock_sample.exists(track_restart_chans[k]))
            fail($sformatf("channel %0d never showed PLL lock after the restart", track_restart_chans[k]));
        track_check_no_overrun(track_restart_chans);
        done = 1'b1;
      end
    join_any
    if (!done) fail("sample file ended before the test");
    disable fork;
    track_report();
  endtask

  // Commit of the integration length alone on a locked channel
  task automatic test_track_commit_len();
    bit done = 1'b0;
    track_begin();
    fork
      drive_samples(track_get("run_samples"));
      begin
        int ch;
        logic [31:0] data;
        logic [31:0] err_data;
        logic err;
        longint commit_at;
        longint written_at;
        longint lost = -1;
        int epoch = 0;
        track_start_channels("start.apb");
        ch = track_chans[0];
        track_poll_until(track_epochs[0], track_chans);
        track_epoch(0, track_chans);
        epoch = 1;
        track_poll_until(track_get("commit_sample"), track_chans);
        apb_read(ch_reg(ch, CH_STATUS), data);
        if (!data[8]) fail($sformatf("channel %0d not locked before the commit, status %h", ch, data));

        // Write byte 1 of CH_MODE alone: the new length in code periods, loop set unchanged
        apb_access(1'b1, ch_reg(ch, 16'h04), 32'(track_get("commit_len")) << 8, 4'b0010, err_data, err);
        if (err) fail("CH_MODE byte 1 write refused");
        written_at = longint'(samples_sent);
        apb_write(ch_reg(ch, CH_CTRL), 32'h2);
        do begin
          wait_samples(64);
          apb_read(ch_reg(ch, CH_STATUS), data);
          if (!data[8] && lost < 0) begin
            lost = longint'(samples_sent);
            fail($sformatf("channel %0d lost PLL lock at sample %0d with the commit pending, status %h", ch, lost, data));
          end
        end while (data[2]);
        apb_read(ch_reg(ch, 16'h3C), data);
        commit_at = longint'(data);
        $display("[%0t] track: integration length commit written at sample %0d took effect at sample %0d", $time,
                 written_at, commit_at);
        begin
          bit boundary = 1'b0;
          foreach (track_boundaries[k])
            if (commit_at >= track_boundaries[k] - 1 && commit_at <= track_boundaries[k] + 1) boundary = 1'b1;
          if (!boundary || commit_at <= written_at)
            fail($sformatf("CH_COMMIT_AT %0d is not a code period boundary after the write at %0d", commit_at, written_at));
        end
        apb_read(ch_reg(ch, CH_STATUS), data);
        if (data[3]) fail($sformatf("channel %0d commit cancelled, status %h", ch, data));
        apb_check(ch_reg(ch, 16'h04), 32'h0000_0002 | (32'(track_get("commit_len")) << 8), 32'h0000_7F03,
                  "CH_MODE after the commit");

        // Lock must hold through the long integrations
        for (int k = epoch; k < track_epochs.size(); k++) begin
          while (longint'(samples_sent) + 300 < track_epochs[k]) begin
            foreach (track_chans[c]) begin
              apb_read(ch_reg(track_chans[c], CH_STATUS), data);
              if (!data[8] && lost < 0) begin
                lost = longint'(samples_sent);
                fail($sformatf("channel %0d lost PLL lock at sample %0d, status %h", track_chans[c], samples_sent, data));
              end
            end
            wait_samples(512);
          end
          track_epoch(k, track_chans);
        end
        if (lost < 0) $display("[%0t] track: channel %0d kept PLL lock through the commit and %0d samples of %0d ms integrations",
                               $time, ch, samples_sent - commit_at, track_get("commit_len"));
        track_check_no_overrun(track_chans);
        done = 1'b1;
      end
    join_any
    if (!done) fail("sample file ended before the test");
    disable fork;
    track_report();
  endtask

  // Hold-mode state that the commit race test follows
  typedef struct {
    longint ref_sample;
    logic [127:0] code;
    logic [127:0] carr;
    logic [63:0] freq;
    logic [63:0] code_freq;
  } track_nco_t;

  function automatic track_nco_t track_advance(input track_nco_t nco, input longint sample);
    track_nco_t next = nco;
    longint elapsed = sample - nco.ref_sample;
    logic [127:0] modulus = 128'(1023) << 64;
    next.code = (nco.code + 128'(nco.code_freq) * 128'(elapsed)) % modulus;
    next.carr = nco.carr + 128'(signed'(nco.freq)) * 128'(elapsed);
    next.ref_sample = sample;
    return next;
  endfunction

  function automatic longint track_next_boundary(input track_nco_t nco, input longint from_sample);
    track_nco_t now = track_advance(nco, from_sample);
    logic [127:0] modulus = 128'(1023) << 64;
    logic [127:0] steps = (modulus - now.code + 128'(nco.code_freq) - 1) / 128'(nco.code_freq);
    return from_sample + longint'(steps);
  endfunction

  // Wait for the lane dispatch of the block that holds a boundary, return the cycle at which its dump is due
  task automatic track_dump_due(input int ch, input longint boundary, input longint base, output longint unsigned due,
                                output longint unsigned dispatched);
    longint block_end = 512 * (boundary / 512 + 1);
    longint unsigned seen;
    wait (longint'(samples_sent) >= block_end - 1);
    seen = track_probe_pkg::last_dispatch_cycle;
    while (1) begin
      wait (track_probe_pkg::last_dispatch_cycle != seen);
      seen = track_probe_pkg::last_dispatch_cycle;
      if (track_probe_pkg::dispatch_ch == ch) break;
    end
    dispatched = seen;
    due = longint'(seen) + base + (boundary % 512);
  endtask

  // Commits written a few cycles before and after the dump that precedes a boundary
  task automatic test_track_commit_race();
    bit done = 1'b0;
    int ch;
    int lead_cycles[$] = '{-24, -8, -4, -2, -1, 0, 1, 2, 4, 8, 24};
    track_begin();
    ch = track_chans[0];
    fork
      drive_samples(track_get("run_samples"));
      begin
        track_nco_t nco;
        logic [31:0] data;
        longint start = 2048;
        int chip0 = 300;
        longint base;
        longint boundary;
        longint unsigned due;
        longint unsigned dispatched;
        longint unsigned pops;
        int early_count = 0;
        int late_count = 0;
        code_slot0();
        hold_start(ch, 1, 64'h0000_0123_4567_89AB, chip0, 32'h1000_0000, start);
        nco.ref_sample = start;
        nco.code = 128'(chip0) << 64;
        nco.carr = 128'(32'h1000_0000) << 32;
        nco.freq = 64'h0000_0123_4567_89AB;
        nco.code_freq = TrackHoldCodeFreq;

        // Learn the cycles from the dispatch of a boundary's block to its dump
        boundary = track_next_boundary(nco, start + 1);
        pops = track_probe_pkg::dump_pops;
        track_dump_due(ch, boundary, 0, due, dispatched);
        wait (track_probe_pkg::dump_pops > pops);
        base = longint'(track_probe_pkg::last_pop_cycle) - longint'(dispatched) - (boundary % 512);
        $display("[%0t] track: dump of boundary %0d taken %0d cycles after its block was dispatched", $time, boundary,
                 track_probe_pkg::last_pop_cycle - dispatched);

        foreach (lead_cycles[trial]) begin
          logic [31:0] step_phase = 32'h4000_0000 + 32'(trial) * 32'h0123_4567;
          logic [43:0] step_code = {12'(trial + 1), 32'h2000_0000 * 32'(trial)};
          logic [63:0] new_freq = 64'h0000_0123_4567_89AB + 64'(trial) * 64'h0000_0010_0000_0000;
          logic [63:0] new_code_freq = TrackHoldCodeFreq + 64'(trial) * 64'h0000_0001_0000_0000;
          longint unsigned write_cycle;
          longint commit_at;
          longint epoch_sample;
          longint offset;
          logic [31:0] index;
          logic [255:0] record;
          track_nco_t at_boundary;

          // Shadows first, then the command timed against the next dump
          apb_write(ch_reg(ch, 16'h24), step_phase);
          apb_write(ch_reg(ch, 16'h1C), step_code[31:0]);
          apb_write(ch_reg(ch, 16'h20), 32'(step_code[43:32]));
          apb_write(ch_reg(ch, 16'h0C), new_freq[31:0]);
          apb_write(ch_reg(ch, 16'h10), new_freq[63:32]);
          apb_write(ch_reg(ch, 16'h30), new_code_freq[31:0]);
          apb_write(ch_reg(ch, 16'h34), new_code_freq[63:32]);
          boundary = track_next_boundary(nco, longint'(samples_sent) + 600);
          pops = track_probe_pkg::dump_pops;
          track_dump_due(ch, boundary, base, due, dispatched);
          while (longint'(track_probe_pkg::probe_cycle) < longint'(due) + lead_cycles[trial] - 2) @(posedge clk);
          write_cycle = track_probe_pkg::probe_cycle + 2;
          apb_write(ch_reg(ch, CH_CTRL), 32'h2);
          wait (track_probe_pkg::dump_pops > pops);
          offset = longint'(write_cycle) - longint'(track_probe_pkg::last_pop_cycle);
          $display("[%0t] track: trial %0d, commit access cycle %0d cycles from the dump of boundary %0d", $time, trial,
                   offset, boundary);
          if (offset < 0 && offset >= -16) early_count++;
          if (offset >= 0 && offset <= 16) late_count++;
          do begin
            wait_samples(256);
            apb_read(ch_reg(ch, CH_STATUS), data);
          end while (data[2]);
          if (data[3]) fail($sformatf("trial %0d: commit cancelled, status %h", trial, data));
          apb_read(ch_reg(ch, 16'h3C), data);
          commit_at = longint'(data);

          // The boundary must be a code period end of the state before the commit
          at_boundary = track_advance(nco, commit_at);
          if (at_boundary.code[63:0] >= nco.code_freq || (at_boundary.code >> 64) != 0 || commit_at < boundary)
            fail($sformatf("trial %0d: CH_COMMIT_AT %0d is no code period boundary after %0d", trial, commit_at,
                           boundary));
          nco = at_boundary;
          nco.code = (nco.code + (128'(step_code) << 32)) % (128'(1023) << 64);
          nco.carr = nco.carr + (128'(signed'(64'(signed'(step_phase)))) << 32);
          nco.freq = new_freq;
          nco.code_freq = new_code_freq;
          $display("[%0t] track: trial %0d applied at boundary %0d, %0d code periods after the raced one", $time, trial,
                   commit_at, int'((commit_at - boundary + 4000) / 8184));

          // Latch an epoch after the boundary and compare with all fields applied there
          epoch_sample = longint'(samples_sent) + 700;
          track_tick(epoch_sample);
          ring_wait(0, track_meas_count + 2, 200_000, index);
          record = ring_record(TrackMeasBase, (track_meas_count + 1) % (1 << TrackMeasLog2));
          track_meas_count += 2;
          begin
            track_nco_t want = track_advance(nco, epoch_sample);
            logic [127:0] chip = want.code >> 64;
            if (record[7:0] != 8'h02 || record[95:64] != want.code[63:32] || record[107:96] != chip[11:0] ||
                record[191:128] != want.carr[95:32] || record[255:192] != want.freq)
              fail($sformatf("trial %0d, boundary %0d: record chip %0d frac %h carrier %h freq %h, expected chip %0d frac %h carrier %h freq %h",
                             trial, commit_at, record[107:96], record[95:64], record[191:128], record[255:192],
                             chip[11:0], want.code[63:32], want.carr[95:32], want.freq));
            else $display("[%0t] track: trial %0d, every field applied at boundary %0d", $time, trial, commit_at);
          end
        end
        if (early_count == 0 || late_count == 0)
          fail($sformatf("commit timing missed its aim: %0d trials just before and %0d just after a dump", early_count, late_count));
        track_check_no_overrun('{ch});
        done = 1'b1;
      end
    join_any
    if (!done) fail("sample file ended before the test");
    disable fork;
  endtask

  // Dumps taken by the loop engine: no short one, and the samples of the model
  task automatic track_check_dumps(input int chans[$]);
    longint min_dump = track_get("min_dump");
    foreach (chans[k]) begin
      longint want[$];
      longint got[$];
      longint last;
      foreach (track_dump_ch[d]) if (track_dump_ch[d] == chans[k]) want.push_back(track_dump_sample[d]);
      if (want.size() == 0) begin
        fail($sformatf("channel %0d: no model dumps", chans[k]));
        continue;
      end
      last = want[want.size()-1];
      foreach (track_probe_pkg::taken_ch[d])
        if (track_probe_pkg::taken_ch[d] == chans[k]) got.push_back(track_probe_pkg::taken_sample[d]);
      for (int d = 1; d < got.size(); d++) begin
        if (got[d] - got[d-1] < min_dump) begin
          fail($sformatf("channel %0d: dump at sample %0d holds %0d samples, a whole one at least %0d", chans[k],
                         got[d], got[d] - got[d-1], min_dump));
        end
      end
      // Compare up to the last dump that both have, the run ends before the model
      if (got.size() > 0 && got[got.size()-1] < last) last = got[got.size()-1];
      while (got.size() > 0 && got[got.size()-1] > last) void'(got.pop_back());
      while (want.size() > 0 && want[want.size()-1] > last) void'(want.pop_back());
      if (got != want) begin
        int d = 0;
        while (d < got.size() && d < want.size() && got[d] == want[d]) d++;
        fail($sformatf("channel %0d: %0d dumps, model %0d, first difference at dump %0d (sample %0d, model %0d)",
                       chans[k], got.size(), want.size(), d, d < got.size() ? got[d] : -1,
                       d < want.size() ? want[d] : -1));
      end else
        $display("[%0t] track: channel %0d, %0d dumps at the samples of the model", $time, chans[k], got.size());
    end
  endtask

  // Code phase steps back by a host commit and by a bump-jump of the loop
  task automatic test_track_code_step();
    bit done = 1'b0;
    track_begin();
    fork
      drive_samples(track_get("run_samples"));
      begin
        int ch = int'(track_get("commit_ch"));
        logic [31:0] data;
        logic [31:0] err_data;
        logic err;
        longint written_at;
        track_start_channels("start.apb");
        track_poll_until(track_epochs[0], track_chans);
        track_epoch(0, track_chans);

        // Chip bytes only, so the secondary index is not committed
        apb_write(ch_reg(ch, 16'h1C), 32'(track_get("commit_frac")));
        apb_access(1'b1, ch_reg(ch, 16'h20), 32'(track_get("commit_chip")), 4'b0011, err_data, err);
        if (err) fail("CH_CODE_CHIP write refused");
        if (longint'(samples_sent) > track_get("commit_sample"))
          fail($sformatf("commit sample %0d passed before the write", track_get("commit_sample")));
        wait (longint'(samples_sent) >= track_get("commit_sample"));
        written_at = longint'(samples_sent);
        apb_write(ch_reg(ch, CH_CTRL), 32'h2);

        // Epoch 1 falls between the write and the boundary where the step applies
        track_poll_until(track_epochs[1], track_chans);
        track_epoch(1, track_chans);
        do begin
          wait_samples(256);
          apb_read(ch_reg(ch, CH_STATUS), data);
        end while (data[2]);
        if (data[3]) fail($sformatf("channel %0d step commit cancelled, status %h", ch, data));
        apb_read(ch_reg(ch, 16'h3C), data);
        $display("[%0t] track: step of chip %0d frac %h written at sample %0d took effect at sample %0d", $time,
                 track_get("commit_chip"), track_get("commit_frac"), written_at, data);
        if (longint'(data) != track_get("commit_at"))
          fail($sformatf("CH_COMMIT_AT %0d, the model applies the step at %0d", data, track_get("commit_at")));
        for (int k = 2; k < track_epochs.size(); k++) begin
          track_poll_until(track_epochs[k], track_chans);
          track_epoch(k, track_chans);
        end
        track_check_dumps(track_chans);
        track_check_no_overrun(track_chans);
        done = 1'b1;
      end
    join_any
    if (!done) fail("sample file ended before the test");
    disable fork;
    track_report();
  endtask

  // Lock and C/N0 that the model holds at the tick of each epoch, by epoch * 64 + channel
  logic [9:0] track_held[int];
  logic [9:0] track_held_late[int];

  task automatic track_held_load();
    int fd;
    string line;
    int epoch, ch, pll, code, cn0, late_pll, late_code, late_cn0;
    fd = $fopen({vec_dir, "/held.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/held.txt", vec_dir);
    while ($fgets(line, fd)) begin
      if ($sscanf(line, "held %d %d %d %d %d %d %d %d", epoch, ch, pll, code, cn0, late_pll, late_code,
                  late_cn0) == 8) begin
        track_held[epoch * 64 + ch] = {8'(cn0), 1'(code), 1'(pll)};
        track_held_late[epoch * 64 + ch] = {8'(late_cn0), 1'(late_code), 1'(late_pll)};
      end else if (line.len() > 1) $fatal(1, "unparsed line in held.txt: %s", line);
    end
    $fclose(fd);
    $display("[%0t] track: %0d held status expectations", $time, track_held.num());
  endtask

  // PLL lock, code lock and C/N0 of the channel records of one epoch against the model at its tick
  task automatic track_check_held(input int epoch, input int first, input int count);
    int differ = 0;
    for (int k = first; k < first + count; k++) begin
      logic [255:0] record = ring_record(TrackMeasBase, k % (1 << TrackMeasLog2));
      int key = epoch * 64 + int'(record[13:8]);
      logic [9:0] got = {record[31:24], record[18], record[17]};
      if (record[7:0] != 8'h02) continue;
      if (!track_held.exists(key)) begin
        fail($sformatf("epoch %0d channel %0d has no held status expectation", epoch, record[13:8]));
        continue;
      end
      if (track_held[key] != track_held_late[key]) differ++;
      if (got !== track_held[key])
        fail($sformatf("epoch %0d channel %0d PLL lock %b code lock %b C/N0 %0d, model at the tick %b %b %0d (at the last dump before S_e %b %b %0d)",
                       epoch, record[13:8], got[0], got[1], got[9:2], track_held[key][0], track_held[key][1],
                       track_held[key][9:2], track_held_late[key][0], track_held_late[key][1],
                       track_held_late[key][9:2]));
      else
        $display("[%0t] track: epoch %0d channel %0d PLL lock %b code lock %b C/N0 %0d as held at the tick", $time,
                 epoch, record[13:8], got[0], got[1], got[9:2]);
    end
    $display("[%0t] track: epoch %0d, %0d channels held at the tick with another status than their last dump before S_e",
             $time, epoch, differ);
  endtask

  // Records whose lock and C/N0 change in the sample block of S_e, so that they differ at the record build
  task automatic test_track_lock_latch();
    bit done = 1'b0;
    track_begin();
    track_held_load();
    fork
      drive_samples(track_get("run_samples"));
      begin
        track_start_channels("start.apb");
        foreach (track_epochs[k]) begin
          int first = track_meas_count;
          track_poll_until(track_epochs[k], track_chans);
          track_epoch(k, track_chans);
          track_check_held(k, first, 1 + track_chans.size());
        end
        track_check_no_overrun(track_chans);
        done = 1'b1;
      end
    join_any
    if (!done) fail("sample file ended before the test");
    disable fork;
    track_report();
  endtask

  task automatic run_track_test(input string name, output bit handled);
    handled = 1'b1;
    case (name)
      "track_lock_r8", "track_lock_r8_short", "track_lock_r32", "track_boc_lock", "track_boc_lock_short":
        test_track_lock();
      "track_code_wrap", "track_code_wrap_short": test_track_code_wrap();
      "track_stop": test_track_restart(1'b0);
      "track_reassign": test_track_restart(1'b1);
      "track_commit_len", "track_commit_len_short": test_track_commit_len();
      "track_commit_race": test_track_commit_race();
      "track_code_step": test_track_code_step();
      "track_code_step_fwd": test_track_code_step();
      "track_lock_latch", "track_lock_latch_short": test_track_lock_latch();
      "track_cn0_35": test_track_lock();
      default: handled = 1'b0;
    endcase
  endtask
