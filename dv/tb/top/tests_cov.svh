// Top-level tests of handover records that end without processing

  localparam logic [15:0] REG_OWN_FINE_HI = 16'h0F1C;
  localparam logic [39:0] CovAcqBase = 40'h10_0000;

  // Read one 256-bit record a line
  task automatic cov_load_records(input string path, output logic [255:0] records[$]);
    int fd;
    int code;
    logic [255:0] value;
    records.delete();
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%h\n", value);
      if (code == 1) records.push_back(value);
    end
    $fclose(fd);
  endtask

  // Check the owner registers: every channel free, or every channel free but the given ones in the fine state
  task automatic cov_check_owners(input logic [47:0] fine, input string what);
    logic [31:0] low;
    logic [31:0] high;
    obs_read(REG_OWN_FREE_LO, low);
    obs_read(REG_OWN_FREE_HI, high);
    if ({high[15:0], low} !== ~fine) fail($sformatf("%s: OWN_FREE %h, expected %h", what, {high[15:0], low}, ~fine));
    obs_read(REG_OWN_FINE_LO, low);
    obs_read(REG_OWN_FINE_HI, high);
    if ({high[15:0], low} !== fine) fail($sformatf("%s: OWN_FINE %h, expected %h", what, {high[15:0], low}, fine));
  endtask

  // Claim channels for the host and release them again
  task automatic cov_claim_release(input logic [47:0] channels, input string what);
    logic [31:0] low;
    logic [31:0] high;
    obs_write(REG_OWN_CLAIM_LO, channels[31:0]);
    obs_write(REG_OWN_CLAIM_HI, 32'(channels[47:32]));
    obs_read(REG_OWN_HOST_LO, low);
    obs_read(REG_OWN_HOST_HI, high);
    if ({high[15:0], low} !== channels) fail($sformatf("%s: OWN_HOST %h after the claim, expected %h", what, {high[15:0], low}, channels));
    obs_write(REG_OWN_RELEASE_LO, channels[31:0]);
    obs_write(REG_OWN_RELEASE_HI, 32'(channels[47:32]));
    obs_read(REG_OWN_HOST_LO, low);
    obs_read(REG_OWN_HOST_HI, high);
    if ({high[15:0], low} !== '0) fail($sformatf("%s: OWN_HOST %h after the release", what, {high[15:0], low}));
  endtask

  // BOC candidates of a 2.048 Msps search with fine acquisition enabled end with status 5 and hold no channel
  task automatic obs_fine_boc_r2();
    logic [31:0] data;
    logic [31:0] index;
    int candidates;
    obs_search();
    candidates = int'(expected("candidates"));

    // Exactly one record each, no channel held, every channel can be claimed
    repeat (20_000) @(posedge clk);
    obs_read(REG_RING0 + 16'(32 * 2) + RING_WR, index);
    if (index[16:0] != 17'(candidates))
      fail($sformatf("acquisition ring write index %0d some time after the records, expected %0d", index[16:0], candidates));
    for (int k = 0; k < candidates; k++) begin
      logic [255:0] record = ring_record(CovAcqBase, k);
      if (record[10:8] != 3'd5 || record[21:16] != 6'd63)
        fail($sformatf("record %0d: status %0d channel %0d, expected status 5 without a channel", k, record[10:8], record[21:16]));
    end
    cov_check_owners('0, "after the not-handed-over records");
    cov_claim_release({48{1'b1}}, "after the not-handed-over records");
    obs_read(REG_IRQ_RAW, data);
    $display("[%0t] IRQ_RAW %h", $time, data);
    if (!data[IRQ_ACQ_RECORD] || data[IRQ_FINE_ERROR] || data[IRQ_ACQ_HALT])
      fail($sformatf("IRQ_RAW %h, expected acquisition records without a fine-acquisition error", data));
    $display("[%0t] obs_fine_boc_r2 done, %0d candidates retired with status 5", $time, candidates);
  endtask

  // Wait for a bit of a register to reach a level, with the samples running
  task automatic cov_wait_bit(input logic [15:0] addr, input int index, input logic level, input int limit,
                              output logic [31:0] data);
    int waited = 0;
    obs_read(addr, data);
    while (data[index] !== level && waited < limit) begin
      repeat (200) @(posedge clk);
      waited += 200;
      obs_read(addr, data);
    end
  endtask

  // Aborted record against the model of its candidate
  task automatic cov_check_aborted(input logic [255:0] record, input logic [255:0] aborted[$], input int channel);
    int number = int'(record[63:56]);
    if (number >= aborted.size()) fail($sformatf("aborted record %h names candidate %0d", record, number));
    else cov_check_record(record, aborted[number], channel, $sformatf("aborted record of candidate %0d", number));
  endtask

  // Compare an aborted or processed record with the model, the channel field apart
  task automatic cov_check_record(input logic [255:0] record, input logic [255:0] want, input int channel,
                                  input string what);
    logic [255:0] masked = record;
    masked[21:16] = 6'd63;
    if (masked !== want) fail($sformatf("%s: model %h observed %h (channel field ignored)", what, want, record));
    else if (int'(record[21:16]) != channel)
      fail($sformatf("%s: channel %0d, expected %0d", what, record[21:16], channel));
    else $display("[%0t] %s on channel %0d matches the model: %h", $time, what, channel, record);
  endtask

  // Host releases of fine channels before and after the fine start, then a candidate processed on the channel
  // released in fine mode. The host holds every other channel, so the waiting candidate claims that channel
  // again within 64 cycles of the release, while its released use may still be stopping.
  task automatic obs_fine_abort();
    logic [31:0] data;
    logic [31:0] index;
    logic [255:0] aborted[$];
    logic [255:0] processed[$];
    longint fine_start1;
    longint fine_start2;
    longint unsigned first_cycle;
    int running = -1;
    int waiting = -1;
    logic [47:0] others;
    longint unsigned released;
    longint unsigned stopped;
    longint unsigned claimed;
    bit done = 1'b0;
    do_reset(10);
    load_expect({vec_dir, "/expect.txt"});
    fine_start1 = longint'(expected("fine_start1"));
    fine_start2 = longint'(expected("fine_start2"));
    cov_load_records({vec_dir, "/abort_records.hex"}, aborted);
    cov_load_records({vec_dir, "/fine_records.hex"}, processed);
    load_samples({vec_dir, "/samples.hex"});
    sample_period = 12.0;
    mem.aw_stall_pct = 20;
    mem.w_stall_pct = 20;
    mem.b_stall_pct = 20;
    mem.clear_region(CovAcqBase, 32 * 16);
    obs_script({vec_dir, "/setup.apb"});
    obs_write(REG_CTRL, 32'h3);
    samples_sent = 0;
    first_cycle = cycle;
    fork
      drive_samples(sample_i.size());
      begin
        obs_script({vec_dir, "/capture.apb"});
        do begin
          repeat (200) @(posedge clk);
          obs_read(REG_SNAP_STATUS, data);
        end while (data[0] || !data[1]);
        obs_check(REG_SNAP_TAG_SAMPLE_LO, 32'(expected("tag_sample")), 32'hFFFF_FFFF, "SNAP_TAG_SAMPLE_LO");
        obs_check(REG_SNAP_TAG_PHASE, 32'(expected("tag_phase")), 32'hFFFF_FFFF, "SNAP_TAG_PHASE");

        // Both candidates of the first search claim a channel
        obs_script({vec_dir, "/search1.apb"});
        for (int k = 0; k < 200; k++) begin
          repeat (200) @(posedge clk);
          obs_read(REG_OWN_FINE_LO, data);
          if ($countones(data) == 2) break;
        end
        for (int ch = 0; ch < 32; ch++) if (data[ch]) begin
          if (running < 0) running = ch;
          else waiting = ch;
        end
        $display("[%0t] first search: channels %0d and %0d in the fine state at sample %0d, fine start %0d", $time,
                 running, waiting, samples_sent, fine_start1);
        if (waiting < 0) begin
          fail($sformatf("OWN_FINE_LO %h, expected two channels claimed by fine acquisition", data));
          done = 1'b1;
        end else begin

          // Release the higher channel before the fine start
          if (longint'(samples_sent) >= fine_start1 - 500) fail("claims came after the planned release, the test is void");
          obs_write(REG_OWN_RELEASE_LO, 32'(1) << waiting);
          $display("[%0t] channel %0d released at sample %0d, before its fine start", $time, waiting, samples_sent);

          // The aborted record of the early release, then the host takes every other channel
          obs_ring_wait(2, 1, 200_000, index);
          if (index[16:0] != 17'd1) fail($sformatf("acquisition ring write index %0d after the first release, expected 1", index[16:0]));
          cov_check_aborted(ring_record(CovAcqBase, 0), aborted, waiting);
          cov_wait_bit(ch_reg(waiting, CH_STATUS), 5, 1'b0, 20_000, data);
          if (data[5]) fail($sformatf("channel %0d status %h, released before its fine start but active", waiting, data));
          cov_check_owners(48'(1) << running, "after the first aborted record");
          others = ~(48'(1) << running);
          obs_write(REG_OWN_CLAIM_LO, others[31:0]);
          obs_write(REG_OWN_CLAIM_HI, 32'(others[47:32]));
          obs_read(REG_OWN_HOST_LO, data);
          obs_read(REG_OWN_HOST_HI, index);
          if ({index[15:0], data} !== others) fail($sformatf("OWN_HOST %h, expected %h", {index[15:0], data}, others));

          // The candidate of the second search waits for a channel
          obs_script({vec_dir, "/search2.apb"});
          do begin
            repeat (500) @(posedge clk);
            obs_read(REG_SRCH_STATUS, data);
          end while (data[0]);
          if (data[15:8] != 8'd1) fail($sformatf("SRCH_STATUS %h after the second search, expected one candidate", data));
          repeat (2000) @(posedge clk);
          obs_read(REG_OWN_FINE_LO, data);
          obs_read(REG_OWN_FINE_HI, index);
          if ({index[15:0], data} !== 48'(1) << running)
            fail($sformatf("OWN_FINE %h with the second candidate waiting, expected channel %0d alone", {index[15:0], data}, running));

          // Release the lower channel while it runs in fine mode, the waiting candidate claims it again
          while (longint'(samples_sent) < fine_start1 + 1500) @(posedge clk);
          obs_read(ch_reg(running, CH_STATUS), data);
          if (!data[5] || data[7:6] != 2'd1) fail($sformatf("channel %0d status %h at sample %0d, expected active in fine mode",
                                                          running, data, samples_sent));
          obs_write(REG_OWN_RELEASE_LO, 32'(1) << running);
          released = cycle;
          $display("[%0t] channel %0d released at sample %0d in fine mode", $time, running, samples_sent);
          stopped = 0;
          claimed = 0;
          for (int k = 0; k < 2000 && (stopped == 0 || claimed == 0); k++) begin
            obs_read(ch_reg(running, CH_STATUS), data);
            if (!data[5] && stopped == 0) stopped = cycle;
            obs_read(REG_OWN_FINE_LO, data);
            if (data[running] && claimed == 0) claimed = cycle;
          end
          if (claimed == 0) fail($sformatf("channel %0d not claimed again after its release", running));
          else $display("[%0t] channel %0d claimed again %0d cycles after its release", $time, running, claimed - released);
          if (stopped == 0 || stopped > claimed)
            $display("[%0t] channel %0d not seen inactive between its release and the new claim", $time, running);
          else $display("[%0t] channel %0d seen inactive %0d cycles after its release, before the new claim", $time, running,
                        stopped - released);
          if (longint'(samples_sent) >= fine_start2 - 500) fail("second claim came after its fine start, the test is void");

          obs_ring_wait(2, 2, 200_000, index);
          if (index[16:0] != 17'd2) fail($sformatf("acquisition ring write index %0d after the second release, expected 2", index[16:0]));
          cov_check_aborted(ring_record(CovAcqBase, 1), aborted, running);

          // The processed record and the return of the channel
          obs_ring_wait(2, 3, int'((expected("collect_end") - longint'(samples_sent)) * 13) + 400_000, index);
          $display("[%0t] acquisition ring write index %0d at sample %0d, last dump of the record at %0d", $time,
                   index[16:0], samples_sent, expected("collect_end"));
          if (index[16:0] != 17'd3) fail($sformatf("acquisition ring write index %0d, expected 3", index[16:0]));
          else cov_check_record(ring_record(CovAcqBase, 2), processed[0], running, "record of the second search");
          cov_wait_bit(REG_OWN_FREE_LO, running, 1'b1, 20_000, data);
          obs_read(REG_OWN_FREE_HI, index);
          if ({index[15:0], data} !== 48'(1) << running)
            fail($sformatf("OWN_FREE %h after the fail record, expected channel %0d alone", {index[15:0], data}, running));
          obs_write(REG_OWN_RELEASE_LO, others[31:0]);
          obs_write(REG_OWN_RELEASE_HI, 32'(others[47:32]));
          cov_check_owners('0, "after the host release");
          obs_read(REG_IRQ_RAW, data);
          $display("[%0t] IRQ_RAW %h", $time, data);
          if (data[IRQ_OVERRUN] || data[IRQ_FINE_ERROR] || data[IRQ_ACQ_HALT])
            fail($sformatf("IRQ_RAW %h reports an overrun, a late candidate or a halted ring", data));
          done = 1'b1;
        end
      end
    join_any
    while (!done) @(posedge clk);
    disable fork;
    fe_strobe <= 1'b0;
    mem.aw_stall_pct = 0;
    mem.w_stall_pct = 0;
    mem.b_stall_pct = 0;
    $display("MEASURE obs_fine_abort_cycles %0d", cycle - first_cycle);
    $display("[%0t] obs_fine_abort done", $time);
  endtask
