// Top-level secondary-code sync tests on signals that carry their secondary code

  localparam logic [39:0] SecNavBase = 40'h05_0000;
  localparam int SecNavLog2 = 4;
  // Samples from a secondary lock at the lane output to the status read, two 512-sample blocks
  localparam longint SecLatency = 1024;
  // Start samples of a symbol and of its secondary period differ by at most half a chip at 8.184 Msps
  localparam longint SecEdgeSlack = 4;

  longint sec_edge[$];
  int sec_bit[$];
  logic [255:0] sec_model[$];
  // Per channel: sample where secondary lock was first seen and where it was first gone after that, and the
  // status bits seen set in any read
  longint sec_lock_at[int];
  longint sec_lost_at[int];
  logic [31:0] sec_seen[int];

  task automatic sec_load_truth(input string path);
    int fd;
    longint sample;
    int bit_value;
    sec_edge.delete();
    sec_bit.delete();
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%d %d\n", sample, bit_value) == 2) begin
      sec_edge.push_back(sample);
      sec_bit.push_back(bit_value);
    end
    $fclose(fd);
  endtask

  task automatic sec_load_model(input string path);
    int fd;
    logic [255:0] value;
    sec_model.delete();
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%h\n", value) == 1) sec_model.push_back(value);
    $fclose(fd);
  endtask

  // Symbols of one channel's navigation records against the secondary periods of the signal: each symbol
  // starts on a period of the signal's index 0, follows on from the one before, carries the period's data
  // sign (times one polarity for all when any_polarity is set) and lies within half of the nominal size
  task automatic sec_check_symbols(input logic [39:0] base, input int ch, input int records, input longint after,
                                   input bit any_polarity, input longint nominal, output int checked);
    int next_number = -1;
    int polarity = any_polarity ? -1 : 0;
    checked = 0;
    for (int k = 0; k < records; k++) begin
      logic [255:0] record = ring_record(base, k);
      int count = int'(record[19:16]);
      int number = int'(record[63:32]);
      longint first = longint'(record[64+:48]);
      int period = -1;
      if (int'(record[13:8]) != ch) continue;
      if (record[7:0] != 8'h04 || count < 1 || count > 8 || record[20]) begin
        fail($sformatf("channel %0d navigation record %0d: %h", ch, k, record));
        continue;
      end
      if (next_number >= 0 && number != next_number)
        fail($sformatf("channel %0d record %0d starts at symbol %0d, expected %0d", ch, k, number, next_number));
      next_number = number + count;
      foreach (sec_edge[e])
        if (first - sec_edge[e] <= SecEdgeSlack && sec_edge[e] - first <= SecEdgeSlack) period = e;
      if (period < 0) begin
        fail($sformatf("channel %0d symbol %0d starts at sample %0d, not at index 0 of the signal's secondary code",
                       ch, number, first));
        continue;
      end
      for (int s = 0; s < count; s++) begin
        logic signed [15:0] value = record[128+16*s+:16];
        longint size = value < 0 ? -longint'(value) : longint'(value);
        int sign = value < 0 ? 1 : 0;
        if (period + s >= sec_edge.size()) begin
          fail($sformatf("channel %0d symbol %0d lies beyond the signal's periods", ch, number + s));
          break;
        end
        if (sec_edge[period+s] < after) continue;
        if (polarity < 0) polarity = sign ^ sec_bit[period+s];
        $display("[%0t] channel %0d symbol %0d from sample %0d: %0d, data bit %0d", $time, ch, number + s,
                 sec_edge[period+s], value, sec_bit[period+s]);
        if ((sign ^ sec_bit[period+s]) != polarity || value == 0)
          fail($sformatf("channel %0d symbol %0d is %0d, the data bit of its secondary period is %0d%s", ch,
                         number + s, value, sec_bit[period+s], any_polarity ? " (one polarity for all)" : ""));
        if (2 * size < nominal || 2 * size > 3 * nominal)
          fail($sformatf("channel %0d symbol %0d is %0d, more than half the nominal %0d away", ch, number + s, value,
                         nominal));
        checked++;
      end
    end
  endtask

  // Read the status of the channels until a sample count, note where secondary lock is first seen
  task automatic sec_poll(input int chans[$], input longint last_sample);
    logic [31:0] data;
    while (longint'(samples_sent) < last_sample) begin
      foreach (chans[k]) begin
        int ch = chans[k];
        apb_read(ch_reg(ch, CH_STATUS), data);
        sec_seen[ch] = sec_seen.exists(ch) ? sec_seen[ch] | data : data;
        if (data[12] && !sec_lock_at.exists(ch)) begin
          sec_lock_at[ch] = longint'(samples_sent);
          $display("[%0t] channel %0d secondary-code lock seen at sample %0d, CH_STATUS %h", $time, ch, samples_sent,
                   data);
        end
        if (!data[12] && sec_lock_at.exists(ch) && !sec_lost_at.exists(ch)) begin
          sec_lost_at[ch] = longint'(samples_sent);
          $display("[%0t] channel %0d secondary-code lock gone at sample %0d, CH_STATUS %h", $time, ch, samples_sent,
                   data);
        end
      end
      repeat (1000) @(posedge clk);
    end
  endtask

  // Host start in hold mode on a 128-chip code with a five-chip secondary code, at the signal's terms, with the
  // channel's secondary index equal to the signal's or off by a number of chips, and data that stays constant
  // over the search (sec_host_aligned, sec_host_offset) or changes within it (sec_host_data)
  task automatic test_sec_host();
    logic [31:0] data;
    logic [31:0] index;
    int chans[$];
    longint start_cycle;
    e2e_value.delete();
    e2e_load({vec_dir, "/sec_expect.txt"});
    sec_load_truth({vec_dir, "/sec_truth.txt"});
    sec_load_model({vec_dir, "/sec_records.hex"});
    for (int k = 0; k < int'(e2e("channels")); k++) chans.push_back(int'(e2e($sformatf("ch%0d", k))));
    sec_lock_at.delete();
    sec_lost_at.delete();
    sec_seen.delete();
    load_samples({vec_dir, "/samples.hex"});
    sample_period = 12.0;
    do_reset(10);
    mem.clear_region(SecNavBase, 32 * (1 << SecNavLog2));
    apb_script({vec_dir, "/setup.apb"});
    ring_setup(1, SecNavBase, SecNavLog2);
    apb_write(REG_CTRL, 32'h1);
    samples_sent = 0;
    apb_script({vec_dir, "/start.apb"});
    start_cycle = longint'(cycle);
    $display("[%0t] %s: %0d channels started at sample %0d, %0d model records, %0d secondary periods", $time,
             test_name, chans.size(), e2e("start"), sec_model.size(), sec_edge.size());

    fork
      drive_samples(e2e("run_samples"));
      begin
        sec_poll(chans, e2e("stop_sample"));
        foreach (chans[k]) apb_write(ch_reg(chans[k], CH_CTRL), 32'h3);
        $display("[%0t] channels stopped at sample %0d", $time, samples_sent);
      end
    join
    repeat (20_000) @(posedge clk);

    // Lock within the bound of prompts, never before the model's prompt of lock, and held
    foreach (chans[k]) begin
      longint bound = e2e($sformatf("lock_bound%0d", k)) + SecLatency;
      $display("[%0t] channel %0d, secondary index off by %0d: lock seen at sample %0d, model lock at %0d, bound %0d",
               $time, chans[k], e2e($sformatf("offset%0d", k)), sec_lock_at.exists(chans[k]) ? sec_lock_at[chans[k]] : -1,
               e2e($sformatf("lock_model%0d", k)), bound);
      if (!sec_lock_at.exists(chans[k])) fail($sformatf("channel %0d never showed secondary-code lock", chans[k]));
      else if (sec_lock_at[chans[k]] > bound || sec_lock_at[chans[k]] < e2e($sformatf("lock_model%0d", k)))
        fail($sformatf("channel %0d secondary-code lock at sample %0d, expected from sample %0d to %0d", chans[k],
                       sec_lock_at[chans[k]], e2e($sformatf("lock_model%0d", k)), bound));
      if (sec_lost_at.exists(chans[k])) fail($sformatf("channel %0d lost its secondary-code lock", chans[k]));
      if (sec_seen[chans[k]][11] || sec_seen[chans[k]][13])
        fail($sformatf("channel %0d status bits %h, expected no bit sync and no loss", chans[k], sec_seen[chans[k]]));
      apb_read(ch_reg(chans[k], CH_STATUS), data);
      if (data[5] || data[12] || data[31:24] != 0)
        fail($sformatf("channel %0d status %h after the stop, expected inactive, no lock, nothing dropped", chans[k],
                       data));
    end

    // Records equal to the model's, each channel's in its order
    ring_read(1, RING_WR, index);
    $display("[%0t] %0d navigation records, model %0d", $time, index[16:0], sec_model.size());
    if (index[16:0] != 17'(sec_model.size()))
      fail($sformatf("%0d navigation records written, the model has %0d", index[16:0], sec_model.size()));
    foreach (chans[k]) begin
      int ch = chans[k];
      int checked;
      logic [255:0] want[$];
      logic [255:0] got[$];
      foreach (sec_model[m]) if (int'(sec_model[m][13:8]) == ch) want.push_back(sec_model[m]);
      for (int r = 0; r < int'(index[16:0]); r++) begin
        logic [255:0] record = ring_record(SecNavBase, r);
        if (int'(record[13:8]) == ch) got.push_back(record);
      end
      foreach (want[m]) begin
        if (m >= got.size()) fail($sformatf("channel %0d model record %0d missing: %h", ch, m, want[m]));
        else if (got[m] !== want[m]) fail($sformatf("channel %0d record %0d: model %h observed %h", ch, m, want[m], got[m]));
        else $display("[%0t] channel %0d record %0d matches the model: %0d symbols from symbol %0d", $time, ch, m,
                      got[m][19:16], got[m][63:32]);
      end
      if (got.size() > want.size()) fail($sformatf("channel %0d has %0d records, the model %0d", ch, got.size(), want.size()));

      sec_check_symbols(SecNavBase, ch, int'(index[16:0]), 0, 1'b0, e2e("symbol_nominal"), checked);
      $display("[%0t] channel %0d: %0d symbols carry the data of their secondary periods", $time, ch, checked);
      if (checked < int'(e2e("symbols")))
        fail($sformatf("channel %0d delivered %0d symbols, expected at least %0d", ch, checked, e2e("symbols")));
    end
    $display("MEASURE %s_cycles %0d", test_name, longint'(cycle) - start_cycle);
  endtask

  // Search, fine acquisition and handover of a 4,092-chip BOC(1,1) code whose signal carries a secondary code at a
  // random phase, then secondary-code sync in track mode, and the symbols closed by the release
  task automatic test_sec_boc();
    logic [31:0] data;
    logic [31:0] index;
    logic [255:0] signal_record;
    int channel;
    int checked;
    bit done = 1'b0;
    bit locked = 1'b0;
    bit pll = 1'b0;
    logic [31:0] seen = '0;
    longint track_at = -1;
    longint pll_at = -1;
    longint rise_at = -1;
    int rises = 0;
    longint unsigned first_cycle;
    e2e_setup(1'b0);
    e2e_load({vec_dir, "/sec_expect.txt"});
    sec_load_truth({vec_dir, "/sec_truth.txt"});
    apb_write(REG_SYNC_CFG, 32'(e2e("sync_word")));
    boc_load_known({vec_dir, "/boc_known.txt"});
    boc_load_candidates({vec_dir, "/boc_candidates.hex"});
    boc_unsupported.delete();
    e2e_load_records({vec_dir, "/boc_unsupported_", e2e_build(), ".hex"});
    foreach (e2e_records[k]) boc_unsupported[k] = e2e_records[k];
    e2e_load_records({vec_dir, "/e2e_records_", e2e_build(), ".hex"});
    boc_probe_pkg::candidates.delete();
    watchdog_limit = 64'(e2e("watchdog"));
    first_cycle = cycle;
    $display("[%0t] %s: %0d-chip code with a %0d-chip secondary code at phase %0d, SYNC_CFG %h, %0d input samples",
             $time, test_name, e2e("code_len"), e2e("sec_len"), e2e("sec_phase"), e2e("sync_word"), sample_i.size());
    fork
      drive_samples(sample_i.size());
      begin
        boc_acquire(channel, signal_record);
        boc_check_truth(signal_record);
        if (channel < 0 || channel >= 48) begin
          fail("no passed record of the signal candidate, secondary-code sync is not checked");
        end else begin

          // Track mode, PLL lock and secondary lock until the release
          while (longint'(samples_sent) < e2e("release")) begin
            repeat (3000) @(posedge clk);
            apb_read(ch_reg(channel, CH_STATUS), data);
            seen |= data;
            if (track_at < 0 && data[7:6] == 2'd2) track_at = longint'(samples_sent);
            if (data[7:6] == 2'd2 && data[8] && !pll) pll_at = longint'(samples_sent);
            pll = data[7:6] == 2'd2 && data[8];
            if (data[12] && !locked) begin
              rise_at = longint'(samples_sent);
              rises++;
              $display("[%0t] channel %0d secondary-code lock at sample %0d, %0.1f ms after the collection, CH_STATUS %h",
                       $time, channel, rise_at, real'(rise_at - e2e({"collect_end_", e2e_build()})) * 1.0e3 /
                       real'(e2e("rate_sps")), data);
            end else if (!data[12] && locked)
              $display("[%0t] channel %0d secondary-code lock gone at sample %0d, CH_STATUS %h", $time, channel,
                       samples_sent, data);
            locked = data[12];
          end
          $display("[%0t] channel %0d: track mode from sample %0d, PLL lock from %0d, %0d secondary locks, CH_STATUS %h",
                   $time, channel, track_at, pll_at, rises, data);
          if (!locked || !pll)
            fail($sformatf("channel %0d without secondary-code or PLL lock at the release, CH_STATUS %h", channel, data));
          if (pll_at >= 0)
            $display("MEASURE %s_pll_lock_ms %0.1f", test_name, real'(pll_at - e2e({"collect_end_", e2e_build()})) *
                     1.0e3 / real'(e2e("rate_sps")));
          if (seen[11]) fail($sformatf("channel %0d reported bit sync on a slot with a secondary code", channel));
          if (seen[13]) $display("[%0t] channel %0d lost a secondary lock before the last one", $time, channel);
          if (rise_at >= 0)
            $display("MEASURE %s_sec_lock_ms %0.1f", test_name, real'(rise_at - e2e({"collect_end_", e2e_build()})) *
                     1.0e3 / real'(e2e("rate_sps")));

          // Release, which closes the partial group, then the symbols from the last secondary and PLL lock on
          apb_write(channel < 32 ? REG_OWN_RELEASE_LO : REG_OWN_RELEASE_HI, 32'(1) << (channel % 32));
          repeat (20_000) @(posedge clk);
          ring_read(1, RING_WR, index);
          $display("[%0t] %0d navigation records after the release", $time, index[16:0]);
          sec_check_symbols(E2eNavBase, channel, int'(index[16:0]),
                            locked && pll ? (rise_at > pll_at ? rise_at : pll_at) : longint'(samples_sent), 1'b1,
                            e2e("symbol_nominal"), checked);
          $display("[%0t] channel %0d: %0d symbols after both locks carry the data of their secondary periods", $time,
                   channel, checked);
          if (checked < int'(e2e("symbols")))
            fail($sformatf("channel %0d delivered %0d symbols after both locks, expected at least %0d", channel,
                           checked, e2e("symbols")));
          apb_read(REG_IRQ_RAW, data);
          if (data[IRQ_OVERRUN] || data[IRQ_FE_ERROR] || data[IRQ_ACQ_HALT] || data[IRQ_MEAS_HALT] || data[10])
            fail($sformatf("IRQ_RAW %h reports an error", data));
        end
        done = 1'b1;
      end
    join_any
    while (!done) @(posedge clk);
    disable fork;
    $display("MEASURE %s_cycles %0d", test_name, cycle - first_cycle);
    mem.aw_stall_pct = 0;
    mem.w_stall_pct = 0;
    mem.b_stall_pct = 0;
  endtask

  task automatic run_sec_test(input string name, output bit handled);
    handled = 1'b1;
    case (name)
      "sec_host_aligned", "sec_host_offset", "sec_host_data": test_sec_host();
      "sec_boc3", "sec_boc25_long": test_sec_boc();
      default: handled = 1'b0;
    endcase
  endtask
