// Requests that meet: code loading, epoch mask, navigation order, loop sets and commits

  localparam logic [39:0] RulesMeasBase = 40'h06_0000;
  localparam logic [39:0] RulesNavBase = 40'h07_0000;
  localparam int RulesMeasLog2 = 7;
  localparam logic [15:0] REG_CODE_DATA = 16'h204;
  localparam logic [15:0] REG_CODE_SEC_LEN = 16'h210;
  localparam logic [15:0] REG_NOM_CODE_FREQ_LO = 16'h0C4;
  localparam logic [15:0] REG_NOM_CODE_FREQ_HI = 16'h0C8;
  localparam logic [15:0] REG_LOOP_SET0 = 16'h100;
  // 15/64 chip per sample, below the lane limit of 0.24, so a 1,023-chip period lasts 4,364.8 samples
  localparam logic [63:0] RulesFastCodeFreq = 64'h3C00_0000_0000_0000;
  localparam int RulesFastPeriod = 4365;
  // Period of a 128-chip slot at HoldCodeFreq, in samples and in cycles of the 12-cycle strobe
  localparam int RulesShortPeriod = 1024;
  localparam int RulesStrobe = 12;

  // Input: noise, or from rules_code_start a C/A code at RulesFastCodeFreq with noisy magnitudes on I
  bit rules_on = 1'b0;
  bit rules_code_on = 1'b0;
  longint rules_code_start = 0;
  bit [1022:0] rules_chips;
  int rules_meas_count = 0;

  function automatic bit [1022:0] rules_ca_chips(input logic [9:0] g2_word);
    logic [9:0] g1 = '1;
    logic [9:0] g2 = g2_word;
    bit [1022:0] chips;
    for (int k = 0; k < 1023; k++) begin
      chips[k] = g1[9] ^ g2[9];
      g1 = {g1[8:0], g1[2] ^ g1[9]};
      g2 = {g2[8:0], g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]};
    end
    return chips;
  endfunction

  task automatic rules_strobe_loop();
    while (rules_on) begin
      longint n = longint'(samples_sent);
      logic [3:0] i = 4'($urandom);
      logic [3:0] q = 4'($urandom);
      if (rules_code_on && n >= rules_code_start) begin
        int chip = int'(((n - rules_code_start) * 15 / 64) % 1023);
        i = rules_chips[chip] ? {1'b1, ~i[2:0]} : {1'b0, i[2:0]};
      end
      fe_strobe <= 1'b1;
      fe_i <= i;
      fe_q <= q;
      @(posedge clk);
      fe_strobe <= 1'b0;
      samples_sent++;
      repeat (RulesStrobe - 1) @(posedge clk);
    end
  endtask

  task automatic rules_stop_strobes();
    rules_on = 1'b0;
    repeat (2 * RulesStrobe) @(posedge clk);
  endtask

  // Reset, front end, measurement ring and every channel claimed by the host, then strobes from sample 0
  task automatic rules_setup(input logic [31:0] fe_cfg, input logic [31:0] ctrl);
    do_reset(10);
    apb_write(REG_FE_CFG, fe_cfg);
    mem.clear_region(RulesMeasBase, 32 * (1 << RulesMeasLog2));
    ring_setup(0, RulesMeasBase, RulesMeasLog2);
    rules_meas_count = 0;
    apb_write(REG_OWN_CLAIM_LO, 32'hFFFF_FFFF);
    apb_write(REG_OWN_CLAIM_HI, 32'h0000_FFFF);
    apb_write(REG_CTRL, ctrl);
    samples_sent = 0;
    rules_code_on = 1'b0;
    rules_on = 1'b1;
    fork
      rules_strobe_loop();
    join_none
  endtask

  // Fill a slot with 128 random chips
  task automatic rules_short_slot(input int slot);
    apb_write(REG_CODE_SLOT, 32'(slot));
    for (int w = 0; w < 4; w++) apb_write(REG_CODE_DATA, $urandom);
    apb_write(REG_CODE_LEN, 32'd128);
  endtask

  // Shadow registers of a start, without the command
  task automatic rules_shadows(input int ch, input int mode, input int slot, input int periods, input int set,
                               input logic [63:0] carr_freq, input int chip, input logic [63:0] code_freq,
                               input longint start);
    apb_write(ch_reg(ch, CH_MODE), 32'(set) << 13 | 32'(periods) << 8 | 32'(slot) << 2 | 32'(mode));
    apb_write(ch_reg(ch, 16'h08), 32'h0000_8040);
    apb_write(ch_reg(ch, 16'h0C), carr_freq[31:0]);
    apb_write(ch_reg(ch, 16'h10), carr_freq[63:32]);
    for (int offset = 16'h14; offset <= 16'h1C; offset += 4) apb_write(ch_reg(ch, 16'(offset)), 32'h0);
    apb_write(ch_reg(ch, 16'h20), 32'(chip));
    apb_write(ch_reg(ch, 16'h24), 32'h0);
    apb_write(ch_reg(ch, 16'h28), 32'(start));
    apb_write(ch_reg(ch, 16'h2C), 32'(start >> 32));
    apb_write(ch_reg(ch, 16'h30), code_freq[31:0]);
    apb_write(ch_reg(ch, 16'h34), code_freq[63:32]);
  endtask

  // Poll a channel until no command is pending, return its status
  task automatic rules_wait_idle_command(input int ch, output logic [31:0] status);
    int waited = 0;
    apb_read(ch_reg(ch, CH_STATUS), status);
    while (status[2] && waited < 400_000) begin
      repeat (100) @(posedge clk);
      waited += 100;
      apb_read(ch_reg(ch, CH_STATUS), status);
    end
    if (status[2]) fail($sformatf("channel %0d command still pending, status %h", ch, status));
  endtask

  task automatic rules_stop(input int ch);
    logic [31:0] status;
    apb_write(ch_reg(ch, CH_CTRL), 32'h3);
    rules_wait_idle_command(ch, status);
    if (status[5]) fail($sformatf("channel %0d status %h after its stop, expected inactive", ch, status));
  endtask

  // Tick with S_e at a sample and collect the records of that epoch, at most one per channel
  task automatic rules_epoch(input longint sample, output logic [255:0] epoch_record, output logic [255:0] records[int]);
    logic [31:0] data;
    logic [31:0] index;
    int waited = 0;
    int count;
    records.delete();
    epoch_record = '0;
    apb_write(REG_IRQ_RAW, 32'h1 << IRQ_EPOCH);
    track_tick(sample);

    // Leave the port free for commands raced against the tick
    repeat (1000) @(posedge clk);
    apb_read(REG_IRQ_RAW, data);
    while (!data[IRQ_EPOCH] && waited < 300_000) begin
      repeat (500) @(posedge clk);
      waited += 500;
      apb_read(REG_IRQ_RAW, data);
    end
    if (!data[IRQ_EPOCH]) fail($sformatf("no epoch interrupt for the tick at sample %0d", sample));
    repeat (500) @(posedge clk);
    ring_read(0, RING_WR, index);
    count = (int'(index[16:0]) - rules_meas_count) & ((2 << RulesMeasLog2) - 1);
    for (int j = 0; j < count; j++) begin
      int k = rules_meas_count + j;
      logic [255:0] record = ring_record(RulesMeasBase, k % (1 << RulesMeasLog2));
      if (record[7:0] == 8'h01) begin
        if (epoch_record[7:0] == 8'h01) fail($sformatf("a second epoch record for the tick at sample %0d", sample));
        epoch_record = record;
      end else if (record[7:0] == 8'h02) begin
        int ch = int'(record[13:8]);
        if (records.exists(ch)) fail($sformatf("two records of channel %0d for the tick at sample %0d", ch, sample));
        records[ch] = record;
      end else fail($sformatf("record %0d of type %h in the measurement ring", k, record[7:0]));
    end
    rules_meas_count = int'(index[16:0]);
    apb_write(REG_RING0 + RING_RD, index);
    if (epoch_record[7:0] != 8'h01 || epoch_record[64+:48] != 48'(sample))
      fail($sformatf("epoch record %h for the tick at sample %0d", epoch_record, sample));
    foreach (records[ch])
      if (records[ch][63:32] != epoch_record[63:32])
        fail($sformatf("channel %0d record of epoch %0d in epoch %0d", ch, records[ch][63:32], epoch_record[63:32]));
  endtask

  // Length after CODE_GEN, which the specification sets to 1,023 with the subcarrier flag kept
  task automatic rules_check_gen_len(input logic [31:0] written, input string what);
    logic [31:0] data;
    apb_read(REG_CODE_LEN, data);
    if (data == {15'd0, written[16], 3'd0, 13'd1023}) $display("[%0t] %s: CODE_LEN reads 1023", $time, what);
    else fail($sformatf("%s: CODE_LEN reads %h, expected 1023 with the subcarrier flag %0d", what, data, written[16]));
  endtask

  // Code writes that meet a start waiting for the loop engine, and a generator that meets a start on its slot
  task automatic rules_code_write();
    localparam int Background = 40;
    localparam int Rounds = 4;
    localparam int RaceCh = 44;
    localparam int RaceSlot = 3;
    localparam int CleanCh = 45;
    localparam int GenCh = 46;
    localparam int OtherCh = 47;
    localparam int WaitCh = 43;
    logic [31:0] data;
    logic [31:0] sec_len;
    logic err;
    int before_take = 0;
    longint start;
    int cn0[3];
    rules_setup(32'h0000_0062, 32'h1);

    // Slots: 128 chips for the background and the raced writes, C/A codes for the generator case
    rules_short_slot(1);
    rules_short_slot(RaceSlot);
    code_slot0();
    rules_short_slot(2);
    rules_short_slot(5);

    // Generator with no channel on the slot, the length goes from 128 to 1,023
    rules_short_slot(4);
    apb_write(REG_CODE_GEN, 32'h8000_0000 | 32'h0DF);
    do apb_read(REG_CODE_STATUS, data); while (data[0]);
    rules_check_gen_len(32'd128, "generator on a free slot");

    // C/N0 over windows of two dumps
    apb_write(REG_LOOP_SET0 + 16'h1C, 32'h0000_0011);
    for (int ch = 0; ch < Background; ch++) begin
      rules_shadows(ch, 3, 1, 1, 0, 64'h0, 0, HoldCodeFreq, 4096);
      apb_write(ch_reg(ch, CH_CTRL), 32'h1);
    end
    $display("[%0t] %0d background channels dump together every %0d samples", $time, Background, RulesShortPeriod);
    wait (longint'(samples_sent) >= 4096 + 2 * RulesShortPeriod);

    // Code write right behind a start of a channel on the slot, while the start waits for the engine
    for (int r = 0; r < Rounds; r++) begin
      int taken = e2e_probe_pkg::dumps_taken;
      int starts = e2e_probe_pkg::starts_taken;
      longint issue;
      start = longint'(samples_sent) + 2000;
      rules_shadows(RaceCh, 3, RaceSlot, 1, 0, 64'h0, 0, HoldCodeFreq, start);
      apb_write(REG_CODE_SLOT, 32'(RaceSlot));
      apb_read(REG_CODE_SEC_LEN, sec_len);
      while (e2e_probe_pkg::dumps_taken == taken) @(posedge clk);
      repeat (r * 30) @(posedge clk);
      apb_wait_allow = APB_WAIT_MAX + LoopJobCycles;
      apb_write(ch_reg(RaceCh, CH_CTRL), 32'h1);
      apb_wait_allow = 0;
      issue = e2e_probe_pkg::probe_cycle;
      apb_access(1'b1, REG_CODE_SEC_LEN, sec_len ^ 32'h1, 4'hF, data, err);
      rules_wait_idle_command(RaceCh, data);
      if (e2e_probe_pkg::starts_taken != starts + 1) fail($sformatf("round %0d: start of channel %0d not seen", r, RaceCh));
      $display("[%0t] round %0d: code write issued %0d cycles before the engine took the start, %s", $time, r,
               e2e_probe_pkg::start_taken_cycle - issue, err ? "refused" : "accepted");
      if (e2e_probe_pkg::start_taken_cycle > issue + 3) begin
        before_take++;
        if (err) fail($sformatf("round %0d: code write refused although the start had not reached the engine", r));
      end
      apb_check(REG_CODE_SEC_LEN, err ? sec_len : sec_len ^ 32'h1, 32'h7F, $sformatf("CODE_SEC_LEN after round %0d", r));
      if (!data[5]) fail($sformatf("round %0d: channel %0d status %h, expected active", r, RaceCh, data));

      // Once the channel is active the slot is in use
      apb_read(REG_CODE_SEC_LEN, sec_len);
      apb_expect_error(1'b1, REG_CODE_SEC_LEN, sec_len ^ 32'h1, "code write to a slot in use");
      apb_check(REG_CODE_SEC_LEN, sec_len, 32'h7F, "CODE_SEC_LEN after a refused write");
      rules_stop(RaceCh);
    end
    $display("MEASURE rules_code_before_take %0d", before_take);
    if (before_take == 0) fail("no code write reached the slot before the engine took the start");

    // Generator on slot 2 with a start on that slot while it runs, C/A 0x3F0 on slots 0 and 2, 0x0DF on slot 4
    start = longint'(samples_sent) + 1500;
    rules_shadows(CleanCh, 3, 0, 1, 0, 64'h0, 0, RulesFastCodeFreq, start);
    rules_shadows(GenCh, 3, 2, 1, 0, 64'h0, 0, RulesFastCodeFreq, start);
    rules_shadows(OtherCh, 3, 4, 1, 0, 64'h0, 0, RulesFastCodeFreq, start);
    rules_shadows(WaitCh, 3, 5, 1, 0, 64'h0, 0, HoldCodeFreq, start);
    apb_wait_allow = APB_WAIT_MAX + LoopJobCycles;
    apb_write(ch_reg(CleanCh, CH_CTRL), 32'h1);
    apb_write(ch_reg(OtherCh, CH_CTRL), 32'h1);
    apb_wait_allow = 0;
    apb_write(REG_CODE_SLOT, 32'd2);
    apb_write(REG_CODE_GEN, 32'h8000_0000 | 32'h3F0);
    apb_wait_allow = APB_WAIT_MAX + LoopJobCycles;
    apb_write(ch_reg(GenCh, CH_CTRL), 32'h1);
    apb_wait_allow = 0;
    apb_read(REG_CODE_STATUS, data);
    if (!data[0]) fail("generator finished before the start on its slot, the case missed its aim");
    do apb_read(ch_reg(GenCh, CH_STATUS), data); while (!data[5]);
    apb_read(REG_CODE_STATUS, sec_len);
    $display("[%0t] channel %0d status %h with the generator %s", $time, GenCh, data, sec_len[0] ? "busy" : "done");
    do apb_read(REG_CODE_STATUS, data); while (data[0]);
    rules_check_gen_len(32'd128, "generator that met a start on its slot");

    // A write that waits for the generator meets the in-use check of a channel started meanwhile
    apb_write(REG_CODE_SLOT, 32'd5);
    apb_write(REG_CODE_GEN, 32'h8000_0000 | 32'h155);
    apb_wait_allow = APB_WAIT_MAX + LoopJobCycles;
    apb_write(ch_reg(WaitCh, CH_CTRL), 32'h1);
    apb_wait_allow = 0;
    do apb_read(ch_reg(WaitCh, CH_STATUS), data); while (!data[5]);
    apb_read(REG_CODE_STATUS, sec_len);
    if (!sec_len[0]) fail("generator finished before the channel on its slot was active, the case missed its aim");
    apb_access(1'b1, REG_CODE_LEN, 32'd256, 4'hF, data, err);
    $display("[%0t] CODE_LEN write behind the generator waited %0d cycles, %s", $time, apb_last_waits,
             err ? "refused" : "accepted");
    if (!err) fail("CODE_LEN write to a slot with an active channel accepted");
    do apb_read(REG_CODE_STATUS, data); while (data[0]);
    rules_check_gen_len(32'd128, "generator and a refused CODE_LEN write of 256");

    // Correlation of the three channels on one C/A signal
    rules_chips = rules_ca_chips(10'h3F0);
    rules_code_start = start;
    rules_code_on = 1'b1;
    wait (longint'(samples_sent) >= start + 6 * RulesFastPeriod);
    foreach (cn0[k]) begin
      apb_read(ch_reg(CleanCh + k, CH_STATUS), data);
      cn0[k] = int'(data[23:16]);
      if (!data[5] || data[4]) fail($sformatf("channel %0d status %h, expected active without overrun", CleanCh + k, data));
    end
    $display("MEASURE rules_code_cn0_clean %0d", cn0[0]);
    $display("MEASURE rules_code_cn0_generated %0d", cn0[1]);
    $display("MEASURE rules_code_cn0_other %0d", cn0[2]);
    if (cn0[0] < cn0[2] + 10) fail($sformatf("C/N0 %0d on the code and %0d on another code, the signal does not tell them apart", cn0[0], cn0[2]));
    if (cn0[1] + 3 < cn0[0]) fail($sformatf("C/N0 %0d on the slot filled during the start, %0d on the clean slot", cn0[1], cn0[0]));
    apb_read(REG_IRQ_RAW, data);
    if (data[IRQ_OVERRUN]) fail($sformatf("IRQ_RAW %h reports an overrun", data));
    rules_stop_strobes();
    $display("MEASURE rules_code_write_cycles %0d", cycle);
  endtask

  // Starts and stops written around an epoch tick against word 3 of the epoch record
  task automatic rules_epoch_mask();
    // Cycles from the tick to the start of the command writes, the first trial waits for both commands
    int offsets[$] = '{-100_000, -26, -18, -12, -8, -5, -2, 0, 3, 8, 300};
    localparam int Reference = 30;
    localparam int Future = 31;
    logic [255:0] epoch_record;
    logic [255:0] records[int];
    logic [31:0] data;
    logic [63:0] freqs[32];
    int chips[32];
    longint starts[32];
    int racing_in[2] = '{0, 0};
    int racing_out[2] = '{0, 0};
    rules_setup(32'h0000_0002, 32'h5);
    code_slot0();
    foreach (freqs[ch]) begin
      freqs[ch] = 64'(longint'((ch - 15.5) * 100.0 / 8.184e6 * 18446744073709551616.0));
      chips[ch] = 17 * ch + 5;
    end

    // Channels to be stopped, a reference that runs throughout, one whose first sample is far ahead
    for (int t = 0; t < offsets.size(); t++) starts[2 * t + 1] = 2048;
    starts[Reference] = 2048;
    starts[Future] = 10_000_000;
    for (int ch = 0; ch < 32; ch++) begin
      if (ch != Reference && ch != Future && (ch % 2 == 0 || ch >= 2 * offsets.size())) continue;
      rules_shadows(ch, 3, 0, 1, 0, freqs[ch], chips[ch], HoldCodeFreq, starts[ch]);
      apb_write(ch_reg(ch, CH_CTRL), 32'h1);
    end
    wait (longint'(samples_sent) >= 4096);

    foreach (offsets[t]) begin
      int start_ch = 2 * t;
      int stop_ch = 2 * t + 1;
      longint tick = 512 * ((longint'(samples_sent) + 1500) / 512 + 1) + 300;
      logic [47:0] active;
      logic [47:0] valid;
      bit settled = offsets[t] < -10_000;
      bit after = offsets[t] >= 100;
      starts[start_ch] = tick - 1;
      rules_shadows(start_ch, 3, 0, 1, 0, freqs[start_ch], chips[start_ch], HoldCodeFreq, starts[start_ch]);
      if (settled) begin
        apb_write(ch_reg(start_ch, CH_CTRL), 32'h1);
        apb_write(ch_reg(stop_ch, CH_CTRL), 32'h3);
        rules_wait_idle_command(start_ch, data);
        rules_wait_idle_command(stop_ch, data);
        if (data[5]) fail($sformatf("channel %0d status %h, stopped before the tick", stop_ch, data));
      end
      fork
        rules_epoch(tick, epoch_record, records);
        if (!settled) begin
          wait (longint'(samples_sent) == tick - 2);
          repeat (2 * RulesStrobe + 2 + offsets[t]) @(posedge clk);
          apb_write(ch_reg(start_ch, CH_CTRL), 32'h1);
          apb_write(ch_reg(stop_ch, CH_CTRL), 32'h3);
        end
      join
      active = epoch_record[192+:48];
      valid = epoch_record[128+:48];
      $display("[%0t] trial %0d, commands %0d cycles from the tick at sample %0d: start channel %0d %s, stop channel %0d %s (valid %0d)",
               $time, t, offsets[t], tick, start_ch, active[start_ch] ? "in" : "out", stop_ch,
               active[stop_ch] ? "in" : "out", valid[stop_ch]);

      // Membership fixed by the rule, either outcome for a command pending at the tick
      if (settled && (!active[start_ch] || active[stop_ch]))
        fail($sformatf("trial %0d: commands answered before the tick, word 3 %h", t, active));
      if (after && (active[start_ch] || !active[stop_ch]))
        fail($sformatf("trial %0d: commands written after the tick, word 3 %h", t, active));
      if (!settled && !after) begin
        if (active[start_ch]) racing_in[0]++;
        else racing_out[0]++;
        if (active[stop_ch]) racing_in[1]++;
        else racing_out[1]++;
      end
      if (!active[Reference] || !valid[Reference]) fail($sformatf("trial %0d: reference channel missing, words 2 and 3 %h %h", t, valid, active));
      if (active[Future]) fail($sformatf("trial %0d: channel %0d with its first sample ahead in word 3", t, Future));
      if ((valid & ~active) != 0) fail($sformatf("trial %0d: word 2 %h outside word 3 %h", t, valid, active));

      // One record for each channel of word 3 and no other, valid as in word 2, equal to the NCO arithmetic
      for (int ch = 0; ch < 48; ch++) begin
        if (active[ch] != records.exists(ch)) begin
          fail($sformatf("trial %0d: channel %0d in word 3 %0d, record present %0d", t, ch, active[ch], records.exists(ch)));
          continue;
        end
        if (!active[ch]) continue;
        if (records[ch][16] != valid[ch]) fail($sformatf("trial %0d: channel %0d record valid %0d, word 2 %0d", t, ch, records[ch][16], valid[ch]));
        else if (valid[ch]) begin
          logic [255:0] want = hold_record(ch, starts[ch], chips[ch], 32'h0, freqs[ch], tick, epoch_record[63:32]);
          if ((records[ch] & ~256'hFF0E_0000) !== want)
            fail($sformatf("trial %0d: channel %0d record %h, expected %h (lock and C/N0 fields ignored)", t, ch, records[ch], want));
        end
      end

      // Every start and stop took effect in the end
      rules_wait_idle_command(start_ch, data);
      if (!data[5]) fail($sformatf("trial %0d: channel %0d status %h, expected active", t, start_ch, data));
      rules_wait_idle_command(stop_ch, data);
      if (data[5]) fail($sformatf("trial %0d: channel %0d status %h, expected stopped", t, stop_ch, data));
    end
    $display("MEASURE rules_mask_racing_start_in %0d", racing_in[0]);
    $display("MEASURE rules_mask_racing_start_out %0d", racing_out[0]);
    $display("MEASURE rules_mask_racing_stop_in %0d", racing_in[1]);
    $display("MEASURE rules_mask_racing_stop_out %0d", racing_out[1]);
    apb_read(REG_IRQ_RAW, data);
    if (data[IRQ_OVERRUN] || data[12]) fail($sformatf("IRQ_RAW %h reports an overrun or a dropped record", data));
    rules_stop_strobes();
    $display("MEASURE rules_epoch_mask_cycles %0d", cycle);
  endtask

  // Records of four channels held behind a disabled navigation ring, then written round robin
  task automatic rules_nav_order();
    logic [31:0] data;
    logic [31:0] index;
    logic [31:0] last;
    longint synced;
    int served[$];
    int order[$];
    int left[int];
    int next_symbol[int];
    int total = 0;
    do_reset(10);
    nav_sec = 1'b1;
    nav_code = {$urandom, $urandom, $urandom, $urandom};
    op_write(REG_CODE_SLOT, 32'h1);
    for (int w = 0; w < 4; w++) op_write(REG_CODE_DATA, nav_code[32*w+:32]);
    op_write(REG_CODE_LEN, 32'd128);
    op_write(REG_CODE_SEC_LEN, 32'(NavSecLen));
    op_write(16'h214, NavSecMask);
    mem.error_addr.delete();
    mem.clear_region(RulesNavBase, 32 * 32);
    op_write(REG_SYNC_CFG, 32'h0004_0F01);
    op_front_end(32'h1);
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
      nav_wait_bit(ch_reg(ch, CH_STATUS), 12, 2_000_000, $sformatf("secondary-code sync on channel %0d", ch));

    // Eleven symbols, then stops that close the partial groups, eight symbols later on channel 2
    synced = nav_period();
    while (nav_period() < synced + 11 * NavSecLen) @(posedge clk);
    for (int ch = 0; ch < NavChannels; ch++) if (ch != 2) op_write(ch_reg(ch, CH_CTRL), 32'h3);
    obs_apply("stop");
    while (nav_period() < synced + 19 * NavSecLen) @(posedge clk);
    op_write(ch_reg(2, CH_CTRL), 32'h3);
    obs_apply("stop");
    repeat (20_000) @(posedge clk);
    nav_pause();
    for (int ch = 0; ch < NavChannels; ch++)
      obs_check(ch_reg(ch, CH_STATUS), 32'h0, 32'hFF00_0020, "channel stopped, no symbol dropped");

    // Open the ring and wait until the write index settles
    op_ring(1, RulesNavBase, 5);
    obs_apply("navigation ring");
    last = 32'hFFFF_FFFF;
    obs_read(REG_RING0 + 16'(32 * 1) + RING_WR, index);
    while (index != last) begin
      last = index;
      repeat (5000) @(posedge clk);
      obs_read(REG_RING0 + 16'(32 * 1) + RING_WR, index);
    end
    $display("[%0t] %0d navigation records written after the ring was enabled", $time, index[16:0]);

    // Symbol numbers of each channel follow on, nothing lost or repeated
    for (int k = 0; k < int'(index[16:0]); k++) begin
      logic [255:0] record = ring_record(RulesNavBase, k);
      int ch = int'(record[13:8]);
      int count = int'(record[19:16]);
      $display("[%0t] navigation record %0d: channel %0d, %0d symbols from symbol %0d", $time, k, ch, count, record[63:32]);
      if (record[7:0] != 8'h04 || ch >= NavChannels || count < 1 || count > 8) begin
        fail($sformatf("navigation record %0d: %h", k, record));
        continue;
      end
      if (next_symbol.exists(ch) && int'(record[63:32]) != next_symbol[ch])
        fail($sformatf("navigation record %0d of channel %0d starts at symbol %0d, expected %0d", k, ch, record[63:32],
                       next_symbol[ch]));
      next_symbol[ch] = int'(record[63:32]) + count;
      served.push_back(ch);
      left[ch] = left.exists(ch) ? left[ch] + 1 : 1;
      total += count;
    end
    $display("MEASURE rules_nav_records %0d", served.size());
    $display("MEASURE rules_nav_symbols %0d", total);
    for (int ch = 0; ch < NavChannels; ch++)
      if (!left.exists(ch) || left[ch] < 2)
        fail($sformatf("channel %0d has %0d records, the case needs two on every channel", ch, left.exists(ch) ? left[ch] : 0));

    // One record of each channel per turn, in a fixed cyclic order taken from the first turn
    for (int k = 0; k < NavChannels && k < served.size(); k++) order.push_back(served[k]);
    for (int k = 0; k < order.size(); k++)
      for (int j = 0; j < k; j++)
        if (order[j] == order[k]) fail($sformatf("channel %0d served twice in the first turn %p", order[k], order));
    begin
      int position = 0;
      int want_order[$];
      while (want_order.size() < served.size()) begin
        int ch = order[position % order.size()];
        if (left.exists(ch) && left[ch] > 0) begin
          want_order.push_back(ch);
          left[ch]--;
        end
        position++;
        if (position > 64 * NavChannels) break;
      end
      $display("[%0t] channel order %p, round robin in the order %p", $time, served, order);
      if (want_order != served) fail($sformatf("channel order %p, round robin gives %p", served, want_order));
    end
    obs_read(REG_IRQ_RAW, data);
    if (data[13]) fail($sformatf("IRQ_RAW %h reports a dropped symbol", data));
    nav_sec = 1'b0;
    $display("MEASURE rules_nav_order_cycles %0d", cycle);
  endtask

  // Loop tests: 128-chip slot 1 at HoldCodeFreq, the same nominal code rate, epochs on ring 0
  task automatic rules_loop_setup();
    rules_setup(32'h0000_0002, 32'h5);
    apb_write(REG_NOM_CODE_FREQ_LO, HoldCodeFreq[31:0]);
    apb_write(REG_NOM_CODE_FREQ_HI, HoldCodeFreq[63:32]);
    rules_short_slot(1);
  endtask

  // Wait for a dump of a channel taken by the loop engine, return the probe cycle
  task automatic rules_next_dump(input int ch, output longint unsigned at);
    do begin
      longint unsigned pops = track_probe_pkg::dump_pops;
      wait (track_probe_pkg::dump_pops > pops);
    end while (track_probe_pkg::taken_ch[track_probe_pkg::taken_ch.size()-1] != ch);
    at = track_probe_pkg::last_pop_cycle;
  endtask

  // Carrier frequency of one channel at two epochs from a sample on
  task automatic rules_two_freqs(input int ch, input longint from, input int spacing, output logic [63:0] freq[2]);
    logic [255:0] epoch_record;
    logic [255:0] records[int];
    for (int k = 0; k < 2; k++) begin
      rules_epoch(from + k * spacing, epoch_record, records);
      freq[k] = records.exists(ch) && records[ch][16] ? records[ch][255:192] : 64'hx;
      if (!records.exists(ch) || !records[ch][16]) fail($sformatf("no valid record of channel %0d at sample %0d", ch, from + k * spacing));
    end
  endtask

  // Writes to the coefficient set of a track-mode channel timed into its updates, then a move to another set
  task automatic rules_coef_write();
    localparam int Ch = 5;
    localparam logic [63:0] StartFreq = 64'h0001_2345_6789_ABCD;
    localparam logic [31:0] GainA = 32'h0000_1000;
    localparam logic [31:0] GainB = 32'h0000_0C00;
    // Offsets into the update job, which takes 119 cycles from the dump
    int offsets[$] = '{20, 70, 115};
    logic [31:0] gains[$] = '{32'h0, GainB, 32'h0};
    logic [63:0] freq[2];
    logic [31:0] data;
    logic err;
    longint unsigned dump_at;
    rules_loop_setup();

    // Set 1 closes the loop with K1p alone, so the frequency is the start value plus K1p times the phase error
    apb_write(REG_LOOP_SET0 + 16'h20, GainA);
    apb_write(REG_LOOP_SET0 + 16'h3C, 32'h0000_0010);
    apb_write(REG_LOOP_SET0 + 16'h5C, 32'h0000_0010);
    rules_shadows(Ch, 2, 1, 1, 1, StartFreq, 0, HoldCodeFreq, 2048);
    apb_write(ch_reg(Ch, CH_CTRL), 32'h1);
    rules_two_freqs(Ch, 2048 + 4 * RulesShortPeriod + 300, RulesShortPeriod, freq);
    $display("[%0t] K1p %h: frequency %h and %h, start value %h", $time, GainA, freq[0], freq[1], StartFreq);
    if (freq[0] === StartFreq || freq[1] === StartFreq) fail("frequency at its start value with K1p set, the loop is open");

    // An update that meets a write may mix old and new values, every later one uses the new set
    foreach (offsets[t]) begin
      rules_next_dump(Ch, dump_at);
      while (track_probe_pkg::probe_cycle < dump_at + longint'(offsets[t]) - 2) @(posedge clk);
      apb_write(REG_LOOP_SET0 + 16'h20, gains[t]);
      rules_two_freqs(Ch, longint'(samples_sent) + 2 * RulesShortPeriod + 200, RulesShortPeriod, freq);
      $display("[%0t] K1p %h written %0d cycles after a dump: frequency %h and %h", $time, gains[t], offsets[t], freq[0], freq[1]);
      if (gains[t] == 0 && (freq[0] !== StartFreq || freq[1] !== StartFreq))
        fail($sformatf("write %0d: K1p 0, frequencies %h %h, expected the start value %h", t, freq[0], freq[1], StartFreq));
      if (gains[t] != 0 && (freq[0] === StartFreq || freq[1] === StartFreq))
        fail($sformatf("write %0d: K1p %h, frequency back at the start value", t, gains[t]));
    end

    // A set that no channel uses, then a commit of the set field moves the channel to it
    apb_write(REG_LOOP_SET0 + 16'h40, GainA);
    rules_two_freqs(Ch, longint'(samples_sent) + 2 * RulesShortPeriod + 200, RulesShortPeriod, freq);
    if (freq[0] !== StartFreq || freq[1] !== StartFreq)
      fail($sformatf("set 2 written while unused: frequencies %h %h, expected %h", freq[0], freq[1], StartFreq));
    apb_access(1'b1, ch_reg(Ch, CH_MODE), 32'd2 << 13 | 32'd1 << 8, 4'b0010, data, err);
    if (err) fail("CH_MODE byte 1 write refused");
    apb_write(ch_reg(Ch, CH_CTRL), 32'h2);
    rules_wait_idle_command(Ch, data);
    if (data[3]) fail($sformatf("set commit cancelled, status %h", data));
    apb_read(ch_reg(Ch, 16'h3C), data);
    $display("[%0t] set 2 committed at sample %0d", $time, data);
    rules_two_freqs(Ch, longint'(samples_sent) + 2 * RulesShortPeriod + 200, RulesShortPeriod, freq);
    $display("[%0t] on set 2: frequency %h and %h", $time, freq[0], freq[1]);
    if (freq[0] === StartFreq || freq[1] === StartFreq) fail("frequency at its start value after the move to set 2");
    apb_read(REG_IRQ_RAW, data);
    if (data[IRQ_OVERRUN]) fail($sformatf("IRQ_RAW %h reports an overrun", data));
    rules_stop_strobes();
    $display("MEASURE rules_coef_write_cycles %0d", cycle);
  endtask

  // Frequency commits of a track-mode channel around its dumps: the committed value holds from CH_COMMIT_AT
  task automatic rules_commit_track();
    localparam int Ch = 6;
    localparam int Periods = 2;
    localparam int DumpCycles = Periods * RulesShortPeriod * RulesStrobe;
    // Frequencies below 2^24 get no code aiding, so the dumps keep the nominal code period and their cycle
    localparam logic [63:0] StartFreq = 64'h0000_0000_0080_0000;
    // Cycles from the expected dump to the command, the update job takes 119
    int offsets[$] = '{-6, -1, 2, 40, 117};
    logic [63:0] freq[2];
    logic [31:0] data;
    longint unsigned dump_at;
    longint unsigned write_cycle;
    int matched = 0;
    int early = 0;
    int during = 0;
    rules_loop_setup();

    // Set 1: small K1p and K2p, so the loop moves its own frequency at every update and keeps it below 2^24
    apb_write(REG_LOOP_SET0 + 16'h20, 32'h1200_0001);
    apb_write(REG_LOOP_SET0 + 16'h24, 32'h1600_0001);
    apb_write(REG_LOOP_SET0 + 16'h3C, 32'h0000_0010);
    rules_shadows(Ch, 2, 1, Periods, 1, StartFreq, 0, HoldCodeFreq, 2048);
    apb_write(ch_reg(Ch, CH_CTRL), 32'h1);
    rules_two_freqs(Ch, 2048 + 4 * Periods * RulesShortPeriod + 300, Periods * RulesShortPeriod, freq);
    $display("[%0t] closed loop: frequency %h and %h, start value %h", $time, freq[0], freq[1], StartFreq);
    if (freq[0] === StartFreq || freq[1] === StartFreq) fail("frequency at its start value, the loop is open");

    foreach (offsets[t]) begin
      logic [63:0] commit_freq = StartFreq + 64'(t + 1) * 64'h0000_0000_0010_0000;
      logic [255:0] epoch_record;
      logic [255:0] records[int];
      longint commit_at;
      longint tick;
      longint offset;
      bit boundary = 1'b0;

      // Frequency, rate and jerk, and the code rate so that no code term is derived
      apb_write(ch_reg(Ch, 16'h0C), commit_freq[31:0]);
      apb_write(ch_reg(Ch, 16'h10), commit_freq[63:32]);
      apb_write(ch_reg(Ch, 16'h14), 32'h0);
      apb_write(ch_reg(Ch, 16'h18), 32'h0);
      apb_write(ch_reg(Ch, 16'h30), HoldCodeFreq[31:0]);
      apb_write(ch_reg(Ch, 16'h34), HoldCodeFreq[63:32]);
      rules_next_dump(Ch, dump_at);
      while (track_probe_pkg::probe_cycle < dump_at + DumpCycles + longint'(offsets[t]) - 2) @(posedge clk);
      write_cycle = track_probe_pkg::probe_cycle + 2;
      apb_write(ch_reg(Ch, CH_CTRL), 32'h2);

      // The channel is alone, so every dump taken is its own
      if (track_probe_pkg::last_pop_cycle > dump_at) offset = longint'(write_cycle) - longint'(track_probe_pkg::last_pop_cycle);
      else begin
        rules_next_dump(Ch, dump_at);
        offset = longint'(write_cycle) - longint'(dump_at);
      end
      $display("[%0t] commit %0d: access cycle %0d cycles from the dump", $time, t, offset);
      if (offset < 0 && offset >= -16) early++;
      if (offset >= 0 && offset < LoopJobCycles) during++;
      rules_wait_idle_command(Ch, data);
      if (data[3]) fail($sformatf("commit %0d cancelled, status %h", t, data));
      apb_read(ch_reg(Ch, 16'h3C), data);
      commit_at = longint'(data);
      foreach (track_probe_pkg::taken_ch[d])
        if (track_probe_pkg::taken_ch[d] == Ch && track_probe_pkg::taken_sample[d][31:0] == data) boundary = 1'b1;
      if (!boundary) fail($sformatf("commit %0d: CH_COMMIT_AT %0d is no dump boundary of the channel", t, commit_at));

      // S_e inside the integration that starts at the boundary
      tick = longint'(samples_sent) + 150;
      if (tick < commit_at + 300) tick = commit_at + 300;
      if (tick > commit_at + Periods * RulesShortPeriod - 300) begin
        fail($sformatf("commit %0d at sample %0d learned at sample %0d, too late for an epoch before the next boundary", t,
                       commit_at, samples_sent));
        continue;
      end
      rules_epoch(tick, epoch_record, records);
      if (!records.exists(Ch) || !records[Ch][16]) fail($sformatf("commit %0d: no valid record at sample %0d", t, tick));
      else if (records[Ch][255:192] !== commit_freq)
        fail($sformatf("commit %0d applied at sample %0d: frequency %h at sample %0d, committed %h", t, commit_at,
                       records[Ch][255:192], tick, commit_freq));
      else begin
        matched++;
        $display("[%0t] commit %0d applied at sample %0d: frequency at sample %0d equals the committed value", $time, t,
                 commit_at, tick);
      end
    end
    $display("MEASURE rules_commit_track_matched %0d", matched);
    if (early == 0 || during == 0)
      fail($sformatf("commit timing missed its aim: %0d commits just before a dump and %0d during its update", early, during));
    apb_read(REG_IRQ_RAW, data);
    if (data[IRQ_OVERRUN]) fail($sformatf("IRQ_RAW %h reports an overrun", data));
    rules_stop_strobes();
    $display("MEASURE rules_commit_track_cycles %0d", cycle);
  endtask

  // Short searches on noise: 4-bit input, two input samples per output, acquisition records on ring 2
  localparam logic [39:0] RulesAcqBase = 40'h08_0000;

  task automatic rules_search_setup(input logic [31:0] ctrl);
    logic [31:0] data;
    rules_setup(32'h0000_0072, ctrl);
    apb_write(REG_OWN_RELEASE_LO, 32'hFFFF_FFFF);
    apb_write(REG_OWN_RELEASE_HI, 32'h0000_FFFF);
    apb_write(16'h030, 32'h6);
    apb_write(16'h038, 32'h8000_0000);
    mem.clear_region(RulesAcqBase, 32 * 64);
    ring_setup(2, RulesAcqBase, 6);
    apb_write(REG_SNAP_CTRL, 32'h8000_0010);
    do begin
      repeat (200) @(posedge clk);
      apb_read(REG_SNAP_STATUS, data);
    end while (data[0] || !data[1]);
    $display("[%0t] snapshot of 128 samples captured", $time);
  endtask

  // Search registers for one hypothesis with a zero threshold, so exactly one candidate, without the go
  task automatic rules_search(input int slot, input longint fine_start);
    apb_write(REG_SRCH_CFG, 32'(slot) | 32'd6 << 6 | 32'd1 << 10 | 32'd1 << 18);
    apb_write(16'h064, 32'h0);
    apb_write(16'h068, 32'h0001_0000);
    apb_write(16'h06C, 32'h1);
    apb_write(16'h070, 32'h0);
    apb_write(16'h074, 32'h7FE0_0000);
    apb_write(16'h078, 32'h0);
    apb_write(16'h07C, 32'(fine_start));
    apb_write(16'h080, 32'(fine_start >> 32));
    apb_write(16'h084, 32'd63 << 16);
    apb_write(16'h0A0, 32'h0);
    apb_write(16'h0A4, 32'h0);
  endtask

  // Outcome of a code write raced against a channel start on its slot. The write is issued at cycle
  // issue (first access cycle issue + 2). Before the start is taken it must be accepted, from three
  // cycles after the channel shows active it must be refused, and in between either outcome is allowed.
  function automatic int rules_race_class(input longint issue, input longint taken, input longint active);
    if (taken > issue + 3) return 0;
    if (active >= 0 && issue >= active + 3) return 2;
    return 1;
  endfunction

  // Code write of one kind to the selected slot: 0 CODE_SEC_LEN, 1 CODE_LEN, 2 CODE_DATA word 0
  task automatic rules_code_access(input int kind, input logic [31:0] value, output logic err);
    logic [31:0] data;
    logic [15:0] addr = kind == 0 ? REG_CODE_SEC_LEN : kind == 1 ? REG_CODE_LEN : REG_CODE_DATA;
    apb_access(1'b1, addr, value, 4'hF, data, err);
  endtask

  // Code writes swept across the fine start of the candidate of a search on their slot
  task automatic rules_fine_code();
    localparam int Slot = 0;
    localparam string Kinds[3] = '{"CODE_SEC_LEN", "CODE_LEN", "CODE_DATA"};
    logic [31:0] data;
    logic [31:0] index;
    logic [31:0] previous;
    logic [31:0] value;
    logic err;
    bit [1022:0] chips = rules_ca_chips(10'h3F0);
    int offsets[$];
    int counts[3] = '{0, 0, 0};
    int delay = 0;
    int search_cycles = 0;
    int latest_accept = -1000;
    int earliest_refuse = 1000;
    rules_search_setup(32'h3);

    // T = 20 ms, N_B = 1, one rate bin, N_f = 64, zero Doppler, code rate 15/64 chip per sample
    apb_write(REG_FA_CFG, 32'd20 | 32'd1 << 10 | 32'd1 << 15 | 32'd6 << 22);
    apb_write(REG_NOM_CODE_FREQ_LO, RulesFastCodeFreq[31:0]);
    apb_write(REG_NOM_CODE_FREQ_HI, RulesFastCodeFreq[63:32]);
    code_slot0();

    for (int round = 0; round < 19; round++) begin
      int kind = round % 3;
      int ch;
      int offset = round == 0 ? 300 : offsets[round - 1];
      int cls;
      longint go;
      longint issue;
      longint taken;
      longint active;
      int starts = e2e_probe_pkg::fine_starts_taken;
      longint fine_start = longint'(samples_sent) + (round == 0 ? 2000 : (delay + 6000) / RulesStrobe);

      // Slot as loaded, then the search with the raced write prepared
      apb_write(REG_CODE_SLOT, 32'(Slot));
      apb_write(REG_CODE_LEN, 32'd1023);
      apb_write(REG_CODE_SEC_LEN, 32'h0);
      apb_read(kind == 0 ? REG_CODE_SEC_LEN : REG_CODE_LEN, previous);
      value = kind == 0 ? 32'h1 : kind == 1 ? 32'd1023 | 32'h1_0000 : chips[31:0];
      rules_search(Slot, fine_start);
      apb_write(REG_CODE_SLOT, 32'(Slot));
      apb_write(REG_SRCH_CTRL, 32'h1);
      go = e2e_probe_pkg::probe_cycle;

      // The first round measures the delay from the go to the fine start
      if (round == 0) begin
        while (e2e_probe_pkg::fine_starts_taken == starts && e2e_probe_pkg::probe_cycle < go + 100_000) @(posedge clk);
        if (e2e_probe_pkg::fine_starts_taken == starts) begin
          fail("no fine start within 100,000 cycles of the go");
          return;
        end
        delay = int'(e2e_probe_pkg::fine_start_cycle - go);
        apb_read(REG_SRCH_CYCLES, data);
        search_cycles = int'(data);
        $display("[%0t] fine start taken %0d cycles after the go, the search took %0d cycles", $time, delay, search_cycles);
        offsets = '{-72, -48, -32, -16, -8, -3, 0, 2, 4, 6, 8, 10, 12, 14, 16, 18, 20, 24};
      end
      while (e2e_probe_pkg::probe_cycle < go + longint'(delay + offset)) @(posedge clk);
      issue = e2e_probe_pkg::probe_cycle;
      rules_code_access(kind, value, err);
      while (e2e_probe_pkg::fine_starts_taken == starts && e2e_probe_pkg::probe_cycle < go + 100_000) @(posedge clk);
      if (e2e_probe_pkg::fine_starts_taken == starts) begin
        fail($sformatf("round %0d: no fine start", round));
        continue;
      end
      ch = e2e_probe_pkg::fine_start_ch;
      if (e2e_probe_pkg::fine_start_slot != Slot) fail($sformatf("round %0d: fine start on slot %0d", round, e2e_probe_pkg::fine_start_slot));
      repeat (20) @(posedge clk);
      taken = e2e_probe_pkg::fine_start_cycle;
      active = e2e_probe_pkg::active_rise_cycle[ch] >= taken ? e2e_probe_pkg::active_rise_cycle[ch] : -1;
      cls = rules_race_class(issue, taken, active);
      counts[cls]++;
      if (!err && int'(issue - taken) > latest_accept) latest_accept = int'(issue - taken);
      if (err && issue > go + longint'(search_cycles) + 40 && int'(issue - taken) < earliest_refuse)
        earliest_refuse = int'(issue - taken);
      $display("[%0t] round %0d: %s write issued %0d cycles from the fine start of channel %0d (active %0d cycles after it), %s",
               $time, round, Kinds[kind], issue - taken, ch, active - taken, err ? "refused" : "accepted");
      if (cls == 0 && issue > go + longint'(search_cycles) + 40 && err)
        fail($sformatf("round %0d: %s write refused %0d cycles before the fine start", round, Kinds[kind], taken - issue));
      if (cls == 2 && !err)
        fail($sformatf("round %0d: %s write accepted %0d cycles after channel %0d was active", round, Kinds[kind],
                       issue - active, ch));

      // Accepted writes read back, refused ones change nothing
      if (kind != 2) apb_check(kind == 0 ? REG_CODE_SEC_LEN : REG_CODE_LEN, err ? previous : value,
                               kind == 0 ? 32'h7F : 32'h1_1FFF, $sformatf("%s after round %0d", Kinds[kind], round));
      apb_read(ch_reg(ch, CH_STATUS), data);
      if (!data[5] || data[1:0] != 2'd1) fail($sformatf("round %0d: channel %0d status %h, expected active and fine", round, ch, data));

      // A write well after the start meets the active channel
      if (round == 0) begin
        apb_write(REG_CODE_SLOT, 32'(Slot));
        apb_read(REG_CODE_SEC_LEN, previous);
        apb_expect_error(1'b1, REG_CODE_SEC_LEN, previous ^ 32'h1, "code write to the slot of a fine channel");
        apb_check(REG_CODE_SEC_LEN, previous, 32'h7F, "CODE_SEC_LEN after a refused write");
      end

      // Release the channel, which ends the candidate with an aborted record
      apb_write(ch < 32 ? REG_OWN_RELEASE_LO : REG_OWN_RELEASE_HI, 32'(1) << (ch % 32));
      do begin
        repeat (500) @(posedge clk);
        apb_read(ch_reg(ch, CH_STATUS), data);
      end while (data[5] && longint'(samples_sent) < fine_start + 3 * RulesFastPeriod);
      if (data[5]) fail($sformatf("round %0d: channel %0d still active after its release", round, ch));
      ring_wait(2, round + 1, 100_000, index);
      if (index[16:0] != 17'(round + 1)) fail($sformatf("round %0d: acquisition ring index %0d", round, index[16:0]));
      else begin
        logic [255:0] record = ring_record(RulesAcqBase, round);
        if (record[7:0] != 8'h05 || record[10:8] != 3'd3 || record[27:22] != 6'(Slot))
          fail($sformatf("round %0d: record %h, expected an aborted handover record of slot %0d", round, record, Slot));
      end
    end
    $display("MEASURE rules_fine_code_before %0d", counts[0]);
    $display("MEASURE rules_fine_code_between %0d", counts[1]);
    $display("MEASURE rules_fine_code_after %0d", counts[2]);
    $display("MEASURE rules_fine_code_latest_accept %0d", latest_accept);
    $display("MEASURE rules_fine_code_earliest_refuse %0d", earliest_refuse);
    if (counts[0] == 0 || counts[2] == 0)
      fail($sformatf("sweep missed its aim: %0d writes before the fine start, %0d after the channel was active", counts[0], counts[2]));
    apb_read(REG_IRQ_RAW, data);
    if (data[IRQ_FINE_ERROR]) fail($sformatf("IRQ_RAW %h reports a late candidate", data));
    rules_stop_strobes();
    $display("MEASURE rules_fine_code_cycles %0d", cycle);
  endtask

  // A search started on a slot while the generator fills it
  task automatic rules_search_gen();
    localparam int Slot = 2;
    logic [31:0] data;
    logic [31:0] gen;
    logic [31:0] index;
    logic [31:0] tag;
    logic err;
    longint go;
    int waits;
    rules_search_setup(32'h1);
    rules_short_slot(Slot);
    apb_read(REG_SNAP_TAG_SAMPLE_LO, tag);
    rules_search(Slot, longint'(tag));

    // Generator, then the go at once
    apb_write(REG_CODE_SLOT, 32'(Slot));
    apb_write(REG_CODE_GEN, 32'h8000_0000 | 32'h3F0);
    go = e2e_probe_pkg::probe_cycle;
    apb_access(1'b1, REG_SRCH_CTRL, 32'h1, 4'hF, data, err);
    waits = apb_last_waits;
    apb_read(REG_CODE_STATUS, gen);
    $display("[%0t] go written with the generator %s, %0d wait cycles, %s", $time, gen[0] ? "busy" : "done", waits,
             err ? "pslverr" : "no pslverr");
    if (!gen[0]) fail("generator finished before the go, the case missed its aim");
    if (err) fail("search go on a slot being generated answered with pslverr");

    // The go is not refused and the search runs to its end
    do begin
      repeat (100) @(posedge clk);
      apb_read(REG_SRCH_STATUS, data);
    end while (data[0] && e2e_probe_pkg::probe_cycle < go + 2_000_000);
    $display("[%0t] SRCH_STATUS %h", $time, data);
    if (data[0] || !data[1] || data[2] || data[3] || data[15:8] != 8'd1 || data[31:16] != 16'd1)
      fail($sformatf("SRCH_STATUS %h, expected done, not refused, one candidate, search id 1", data));
    do apb_read(REG_CODE_STATUS, gen); while (gen[0] && e2e_probe_pkg::probe_cycle < go + 2000);
    if (gen[0]) fail("generator still busy 2,000 cycles after its write");
    rules_check_gen_len(32'd128, "generator met by a search");

    // Coarse-only record: the code phase at the snapshot tag is -n1 chips of the search rate, reduced
    // modulo the length the search read, 128 before the generator or 1,023 after
    ring_wait(2, 1, 200_000, index);
    if (index[16:0] != 17'd1) fail($sformatf("acquisition ring index %0d, expected one record", index[16:0]));
    else begin
      logic [255:0] record = ring_record(RulesAcqBase, 0);
      string length = "neither length";
      int fits = 0;
      int lengths[2] = '{128, 1023};
      if (record[7:0] != 8'h05 || record[10:8] != 3'd4 || record[27:22] != 6'(Slot) || record[64+:48] != 48'(tag))
        fail($sformatf("record %h, expected a coarse-only record of slot %0d at sample %0d", record, Slot, tag));
      for (int n1 = 0; n1 < 64; n1++) begin
        logic [63:0] phi = -(64'(n1) * 64'h7FE0_0000);
        if (phi[31:0] != record[128+:32]) continue;
        foreach (lengths[k]) begin
          longint len = lengths[k];
          longint whole = longint'($signed(phi) >>> 32);
          longint chip = ((whole % len) + len) % len;
          if (chip == longint'(record[160+:12])) begin
            fits++;
            length = $sformatf("%0d chips (offset %0d)", len, n1);
          end
        end
      end
      $display("[%0t] coarse-only record code chip %0d fraction %h: searched with %s", $time, record[160+:12],
               record[128+:32], fits > 1 ? "both lengths alike" : length);
      if (fits == 0) fail($sformatf("record code phase %0d.%h fits neither slot length", record[160+:12], record[128+:32]));
    end
    rules_stop_strobes();
    $display("MEASURE rules_search_gen_cycles %0d", cycle);
  endtask

  // Code writes swept behind a host start that waits for the loop engine, across the take
  task automatic rules_start_sweep();
    localparam int Background = 16;
    localparam int RaceCh = 44;
    localparam int RaceSlot = 3;
    logic [31:0] data;
    logic [31:0] sec_len;
    logic err;
    int counts[3] = '{0, 0, 0};
    int just_after = 0;
    rules_setup(32'h0000_0062, 32'h1);
    rules_short_slot(1);
    rules_short_slot(RaceSlot);
    for (int ch = 0; ch < Background; ch++) begin
      rules_shadows(ch, 3, 1, 1, 0, 64'h0, 0, HoldCodeFreq, 4096);
      apb_write(ch_reg(ch, CH_CTRL), 32'h1);
    end
    $display("[%0t] %0d background channels dump together every %0d samples", $time, Background, RulesShortPeriod);
    wait (longint'(samples_sent) >= 4096 + 2 * RulesShortPeriod);

    for (int round = 0; round < 24; round++) begin
      int taken_dumps = e2e_probe_pkg::dumps_taken;
      int starts = e2e_probe_pkg::starts_taken;
      int cls;
      longint issue;
      longint taken;
      longint active;
      longint start = longint'(samples_sent) + 2000;
      rules_shadows(RaceCh, 3, RaceSlot, 1, 0, 64'h0, 0, HoldCodeFreq, start);
      apb_write(REG_CODE_SLOT, 32'(RaceSlot));
      apb_read(REG_CODE_SEC_LEN, sec_len);

      // Start right behind a dump, then the write 0 to 105 cycles later, or 1 to 31 cycles after the take
      while (e2e_probe_pkg::dumps_taken == taken_dumps) @(posedge clk);
      apb_wait_allow = APB_WAIT_MAX + LoopJobCycles;
      apb_write(ch_reg(RaceCh, CH_CTRL), 32'h1);
      apb_wait_allow = 0;
      if (round < 8) repeat (round * 15) @(posedge clk);
      else begin
        while (e2e_probe_pkg::starts_taken == starts) @(posedge clk);
        repeat (2 * (round - 8)) @(posedge clk);
      end
      issue = e2e_probe_pkg::probe_cycle;
      apb_access(1'b1, REG_CODE_SEC_LEN, sec_len ^ 32'h1, 4'hF, data, err);
      rules_wait_idle_command(RaceCh, data);
      if (e2e_probe_pkg::starts_taken != starts + 1) fail($sformatf("round %0d: start of channel %0d not seen", round, RaceCh));
      taken = e2e_probe_pkg::start_taken_cycle;
      active = e2e_probe_pkg::active_rise_cycle[RaceCh] >= taken ? e2e_probe_pkg::active_rise_cycle[RaceCh] : -1;
      cls = rules_race_class(issue, taken, active);
      counts[cls]++;
      if (cls == 2 && issue <= active + 40) just_after++;
      $display("[%0t] round %0d: code write issued %0d cycles from the take (channel active %0d cycles after the take), %s",
               $time, round, issue - taken, active - taken, err ? "refused" : "accepted");
      if (cls == 0 && err) fail($sformatf("round %0d: code write refused %0d cycles before the start was taken", round, taken - issue));
      if (cls == 2 && !err) fail($sformatf("round %0d: code write accepted %0d cycles after the channel was active", round, issue - active));
      apb_check(REG_CODE_SEC_LEN, err ? sec_len : sec_len ^ 32'h1, 32'h7F, $sformatf("CODE_SEC_LEN after round %0d", round));
      if (!data[5]) fail($sformatf("round %0d: channel %0d status %h, expected active", round, RaceCh, data));
      rules_stop(RaceCh);
    end
    $display("MEASURE rules_start_sweep_before %0d", counts[0]);
    $display("MEASURE rules_start_sweep_between %0d", counts[1]);
    $display("MEASURE rules_start_sweep_after %0d", counts[2]);
    if (counts[0] == 0 || just_after == 0)
      fail($sformatf("sweep missed its aim: %0d writes before the take, %0d within 40 cycles after the channel was active",
                     counts[0], just_after));
    apb_read(REG_IRQ_RAW, data);
    if (data[IRQ_OVERRUN]) fail($sformatf("IRQ_RAW %h reports an overrun", data));
    rules_stop_strobes();
    $display("MEASURE rules_start_sweep_cycles %0d", cycle);
  endtask

  task automatic run_rules_test(input string name, output bit handled);
    handled = 1'b1;
    case (name)
      "rules_code_write": rules_code_write();
      "rules_epoch_mask": rules_epoch_mask();
      "rules_nav_order": rules_nav_order();
      "rules_coef_write": rules_coef_write();
      "rules_commit_track": rules_commit_track();
      "rules_fine_code": rules_fine_code();
      "rules_search_gen": rules_search_gen();
      "rules_start_sweep": rules_start_sweep();
      default: handled = 1'b0;
    endcase
  endtask
