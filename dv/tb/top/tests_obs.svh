// Top-level tests of search variants, AGC, time marks, overruns, interrupts and reset

  // AGC and symbol sync registers
  localparam logic [15:0] REG_AGC_CFG = 16'h240;
  localparam logic [15:0] REG_AGC_STATUS = 16'h244;
  localparam logic [15:0] REG_AGC_I_HIST0 = 16'h260;
  localparam logic [15:0] REG_AGC_Q_HIST0 = 16'h280;
  localparam logic [15:0] REG_SYNC_CFG = 16'h0F0;

  // APB server: every access of these tests goes through one call of apb_access, which keeps the generated
  // simulator small because Verilator inlines a task at every call site. Callers wait on an event, because a
  // wait on an expression becomes one trigger per inlined call that is evaluated on every clock edge.
  typedef struct {
    bit write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
  } obs_req_t;
  obs_req_t obs_req_q[$];
  int obs_req_issued = 0;
  int obs_req_done = 0;
  logic [31:0] obs_rsp_data;
  logic obs_rsp_err;
  event obs_req_event;
  event obs_done_event;

  initial begin
    obs_req_t req;
    logic [31:0] rdata;
    logic err;
    forever begin
      while (obs_req_q.size() == 0) @(obs_req_event);
      req = obs_req_q.pop_front();
      apb_access(req.write, req.addr, req.data, req.strb, rdata, err);
      obs_rsp_data = rdata;
      obs_rsp_err = err;
      obs_req_done++;
      ->obs_done_event;
    end
  end

  task automatic obs_access(input logic write, input logic [15:0] addr, input logic [31:0] wdata, input logic [3:0] strb,
                            output logic [31:0] rdata, output logic err);
    int ticket;
    obs_req_issued++;
    ticket = obs_req_issued;
    obs_req_q.push_back('{write, addr, wdata, strb});
    ->obs_req_event;
    while (obs_req_done < ticket) @(obs_done_event);
    rdata = obs_rsp_data;
    err = obs_rsp_err;
  endtask

  task automatic obs_write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic err;
    obs_access(1'b1, addr, data, 4'hF, rdata, err);
    if (err) fail($sformatf("apb write %h <= %h answered with pslverr", addr, data));
  endtask

  task automatic obs_read(input logic [15:0] addr, output logic [31:0] data);
    logic err;
    obs_access(1'b0, addr, 32'h0, 4'h0, data, err);
    if (err) fail($sformatf("apb read %h answered with pslverr", addr));
  endtask

  task automatic obs_check(input logic [15:0] addr, input logic [31:0] want, input logic [31:0] mask, input string what);
    logic [31:0] data;
    obs_read(addr, data);
    if ((data & mask) !== (want & mask))
      fail($sformatf("%s at %h: read %h, expected %h under mask %h", what, addr, data, want, mask));
  endtask

  // Replay a file of "addr data" writes
  task automatic obs_script(input string path);
    int fd;
    int code;
    int addr, data;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%h %h\n", addr, data);
      if (code == 2) obs_write(addr[15:0], data);
    end
    $fclose(fd);
  endtask

  // Wait until a ring's write index reaches a count
  task automatic obs_ring_wait(input int ring, input int count, input int limit_cycles, output logic [31:0] index);
    int waited = 0;
    obs_read(REG_RING0 + 16'(32 * ring) + RING_WR, index);
    while (index[16:0] < 17'(count) && waited < limit_cycles) begin
      repeat (500) @(posedge clk);
      waited += 500;
      obs_read(REG_RING0 + 16'(32 * ring) + RING_WR, index);
    end
  endtask

  // Generate the C/A code of G2 state 0x3F0 into slot 0
  task automatic obs_code_slot0();
    logic [31:0] data;
    obs_write(REG_CODE_SLOT, 32'h0);
    obs_write(REG_CODE_GEN, 32'h8000_0000 | 32'h3F0);
    do obs_read(REG_CODE_STATUS, data); while (data[0]);
  endtask

  // Candidates seen at the search output, logged by the bound monitor
  localparam int OBS_CAND_MAX = 64;
  logic [319:0] obs_cand_log[OBS_CAND_MAX];
  int obs_cand_count = 0;

  // Compare the logged candidates with the model's packed candidates
  task automatic obs_check_candidates(input int count);
    int fd;
    int code;
    int index = 0;
    logic [319:0] want;
    fd = $fopen({vec_dir, "/candidates.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open candidates.hex");
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%h\n", want);
      if (code != 1) continue;
      if (index >= obs_cand_count) fail($sformatf("candidate %0d of the model never left the queue", index));
      else if (obs_cand_log[index] !== want)
        fail($sformatf("candidate %0d: model %h observed %h", index, want, obs_cand_log[index]));
      else $display("[%0t] candidate %0d matches the model", $time, index);
      index++;
    end
    $fclose(fd);
    if (index != count) fail($sformatf("%0d model candidates, %0d expected", index, count));
    if (obs_cand_count != index) fail($sformatf("%0d candidates left the queue, model %0d", obs_cand_count, index));
  endtask

  // Search variant against the model: snapshot tag, status, candidates and coarse-only records
  // Strobes come every 13 cycles whatever the nominal input rate, because the design cannot see the rate
  // and the capture of up to 65,536 output samples would otherwise take four times longer.
  task automatic obs_search();
    logic [31:0] data;
    logic [31:0] index;
    int candidates;
    logic [39:0] base = 40'h10_0000;
    do_reset(10);
    obs_cand_count = 0;
    load_expect({vec_dir, "/expect.txt"});
    candidates = int'(expected("candidates"));
    sample_period = 13.0;
    mem.aw_stall_pct = 30;
    mem.w_stall_pct = 30;
    mem.b_stall_pct = 30;
    $display("[%0t] %s: nominal %0d samples per second, %0d candidates expected", $time, test_name,
             expected("rate_sps"), candidates);
    load_samples({vec_dir, "/samples.hex"});
    obs_script({vec_dir, "/setup.apb"});
    samples_sent = 0;
    fork
      drive_samples(sample_i.size());
      begin
        obs_script({vec_dir, "/capture.apb"});
        do begin
          repeat (1000) @(posedge clk);
          obs_read(REG_SNAP_STATUS, data);
        end while (data[0] || !data[1]);
        $display("[%0t] snapshot captured after %0d samples", $time, samples_sent);
        obs_check(REG_SNAP_TAG_SAMPLE_LO, 32'(expected("tag_sample")), 32'hFFFF_FFFF, "SNAP_TAG_SAMPLE_LO");
        obs_check(REG_SNAP_TAG_PHASE, 32'(expected("tag_phase")), 32'hFFFF_FFFF, "SNAP_TAG_PHASE");

        obs_script({vec_dir, "/search.apb"});
        do begin
          repeat (2000) @(posedge clk);
          obs_read(REG_SRCH_STATUS, data);
        end while (data[0]);
        $display("[%0t] search done, SRCH_STATUS %h", $time, data);
        if (!data[1] || data[2] || data[3]) fail($sformatf("SRCH_STATUS %h, expected done only", data));
        if (data[15:8] != 8'(candidates)) fail($sformatf("%0d candidates queued, model %0d", data[15:8], candidates));
        if (data[31:16] != 16'd1) fail($sformatf("search id %0d, expected 1", data[31:16]));
        obs_read(REG_SRCH_CYCLES, data);
        $display("MEASURE %s_search_cycles %0d", test_name, data);
      end
    join

    obs_ring_wait(2, candidates, 200_000, index);
    if (index[16:0] != 17'(candidates))
      fail($sformatf("acquisition ring write index %0d, expected %0d", index[16:0], candidates));
    obs_check_candidates(candidates);
    check_acq_records(base, candidates);
    mem.aw_stall_pct = 0;
    mem.w_stall_pct = 0;
    mem.b_stall_pct = 0;
    $display("[%0t] %s done", $time, test_name);
  endtask

  // Strobe cycles and time-mark edges seen at the ports
  longint unsigned obs_strobe_cycle[$];
  bit obs_strobes_on = 1'b0;
  bit obs_record_strobes = 1'b0;

  longint unsigned obs_mark_cycle[$];
  logic obs_mark_q = 1'b0;

  always @(posedge clk) begin
    if (obs_record_strobes && rst_n && fe_strobe) obs_strobe_cycle.push_back(cycle);
    if (obs_record_strobes && time_mark && !obs_mark_q) obs_mark_cycle.push_back(cycle);
    obs_mark_q <= time_mark;
  end

  // Random samples every spacing cycles (or a random spacing of 12 to 40 when spacing is 0) until stopped
  task automatic obs_strobe_loop(input int spacing);
    while (obs_strobes_on) begin
      fe_strobe <= 1'b1;
      fe_i <= 4'($urandom);
      fe_q <= 4'($urandom);
      @(posedge clk);
      fe_strobe <= 1'b0;
      samples_sent++;
      repeat ((spacing > 0 ? spacing : $urandom_range(40, 12)) - 1) @(posedge clk);
    end
  endtask

  // Two strobes gap cycles apart, the second in the cycle that ends at the returned cycle number
  task automatic obs_strobe_pair(input int gap, output longint unsigned second);
    fe_strobe <= 1'b1;
    @(posedge clk);
    fe_strobe <= 1'b0;
    samples_sent++;
    repeat (gap - 1) @(posedge clk);
    fe_strobe <= 1'b1;
    @(posedge clk);
    second = cycle;
    fe_strobe <= 1'b0;
    samples_sent++;
  endtask

  // APB write that returns the number of the cycle in which the transfer completes
  task automatic obs_write_at(input logic [15:0] addr, input logic [31:0] data, output longint unsigned done);
    @(negedge clk);
    s_apb_psel = 1'b1;
    s_apb_pwrite = 1'b1;
    s_apb_paddr = addr;
    s_apb_pwdata = data;
    s_apb_pstrb = 4'hF;
    s_apb_penable = 1'b0;
    @(negedge clk);
    s_apb_penable = 1'b1;
    #0.2;
    while (!s_apb_pready) begin
      @(negedge clk);
      #0.2;
    end
    if (s_apb_pslverr) fail($sformatf("write %h <= %h answered with pslverr", addr, data));
    @(posedge clk);
    done = cycle;
    #0.1;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
  endtask

  // First cycle, at or after from, whose ending edge sees irq at the given level
  task automatic obs_irq_edge(input logic level, input int limit, output longint unsigned at);
    at = 0;
    for (int k = 0; k < limit; k++) begin
      @(posedge clk);
      if (irq === level) begin
        at = cycle;
        return;
      end
    end
  endtask

  // Register writes and checks queued by functions and replayed from one call site, which keeps the
  // generated simulator small because Verilator inlines every task call
  typedef struct {
    bit check;
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
  } obs_op_t;
  obs_op_t obs_ops[$];

  function automatic void op_write(input logic [15:0] addr, input logic [31:0] data);
    obs_ops.push_back('{1'b0, addr, data, 32'h0});
  endfunction

  function automatic void op_check(input logic [15:0] addr, input logic [31:0] want, input logic [31:0] mask);
    obs_ops.push_back('{1'b1, addr, want, mask});
  endfunction

  task automatic obs_apply(input string what);
    obs_op_t ops[$] = obs_ops;
    obs_ops.delete();
    foreach (ops[k]) begin
      if (ops[k].check) obs_check(ops[k].addr, ops[k].data, ops[k].mask, what);
      else obs_write(ops[k].addr, ops[k].data);
    end
  endtask

  // Disable a ring, then set it up again from index 0
  function automatic void op_ring(input int ring, input logic [39:0] base, input int log2_size);
    logic [15:0] regs = REG_RING0 + 16'(32 * ring);
    op_write(regs + RING_CTRL, 32'h0);
    op_write(regs + RING_BASE_LO, base[31:0]);
    op_write(regs + RING_BASE_HI, 32'(base[39:32]));
    op_write(regs + RING_SIZE, 32'(log2_size));
    op_write(regs + RING_RD, 32'h0);
    op_write(regs + RING_CTRL, 32'h1);
  endfunction

  // Front end and resampler for the short searches: 4-bit input, two input samples per output
  function automatic void op_front_end(input logic [31:0] ctrl);
    op_write(REG_FE_CFG, 32'h72);
    op_write(16'h030, 32'h6);
    op_write(16'h038, 32'h8000_0000);
    op_write(REG_CTRL, ctrl);
  endfunction

  // Start a host channel in hold mode on slot 0, one code period of 8,184 samples per block
  function automatic void op_hold_start(input int ch, input logic [63:0] carr_freq, input int chip, input longint start);
    op_write(ch_reg(ch, 16'h04), 32'h0000_0103);
    op_write(ch_reg(ch, 16'h08), 32'h0000_8040);
    op_write(ch_reg(ch, 16'h0C), carr_freq[31:0]);
    op_write(ch_reg(ch, 16'h10), carr_freq[63:32]);
    op_write(ch_reg(ch, 16'h14), 32'h0);
    op_write(ch_reg(ch, 16'h18), 32'h0);
    op_write(ch_reg(ch, 16'h1C), 32'h0);
    op_write(ch_reg(ch, 16'h20), 32'(chip));
    op_write(ch_reg(ch, 16'h24), 32'h0);
    op_write(ch_reg(ch, 16'h28), 32'(start));
    op_write(ch_reg(ch, 16'h2C), 32'(start >> 32));
    op_write(ch_reg(ch, 16'h30), HoldCodeFreq[31:0]);
    op_write(ch_reg(ch, 16'h34), HoldCodeFreq[63:32]);
    op_write(ch_reg(ch, CH_CTRL), 32'h1);
  endfunction

  // A search on slot 0 with a zero threshold, so every hypothesis is detected
  function automatic void op_search(input int log2n, input int blocks, input int hypotheses, input longint fine_start);
    op_write(REG_SRCH_CFG, 32'(log2n) << 6 | 32'(blocks) << 10 | 32'd1 << 18 | 32'd2 << 24);
    op_write(16'h064, 32'h0);
    op_write(16'h068, 32'h0001_0000);
    op_write(16'h06C, 32'(hypotheses));
    op_write(16'h070, 32'h0);
    op_write(16'h074, 32'h7FE0_0000);
    op_write(16'h078, 32'h0);
    op_write(16'h07C, 32'(fine_start));
    op_write(16'h080, 32'(fine_start >> 32));
    op_write(16'h084, 32'((1 << log2n) - 1) << 16);
    op_write(16'h0A0, 32'h0);
    op_write(16'h0A4, 32'h0001_0000);
    op_write(REG_SRCH_CTRL, 32'h1);
  endfunction

  // Reset values of the status registers, the rings and the first channels
  function automatic void op_reset_values();
    logic [15:0] zero[$] = '{REG_CTRL, REG_IRQ_RAW, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_FE_CFG, REG_FE_IF_FREQ,
                             REG_SAMPLE_LO, REG_SAMPLE_HI, REG_SNAP_STATUS, REG_SRCH_STATUS, REG_SRCH_CYCLES,
                             REG_MEAS_STATUS, REG_EPOCH_COUNT, REG_OVERRUN_LO, REG_OVERRUN_HI, REG_CODE_STATUS,
                             REG_OWN_FINE_LO, REG_OWN_HOST_LO, REG_OWN_HOST_HI};
    foreach (zero[k]) op_check(zero[k], 32'h0, 32'hFFFF_FFFF);
    op_check(REG_OWN_FREE_LO, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    op_check(REG_OWN_FREE_HI, 32'h0000_FFFF, 32'h0000_FFFF);
    for (int ring = 0; ring < 3; ring++)
      for (int offset = 0; offset <= 16'h18; offset += 4) op_check(REG_RING0 + 16'(32 * ring + offset), 32'h0, 32'hFFFF_FFFF);

    // Channel registers written before a reset read their reset value of zero as well
    for (int ch = 0; ch < 4; ch++)
      for (int offset = 4; offset <= 16'h3C; offset += 4) op_check(ch_reg(ch, 16'(offset)), 32'h0, 32'hFFFF_FFFF);
  endfunction

  // Capture words 8-sample words and wait until the snapshot is valid
  task automatic obs_capture(input int words);
    logic [31:0] data;
    obs_write(REG_SNAP_CTRL, 32'h8000_0000 | 32'(words));
    do begin
      repeat (200) @(posedge clk);
      obs_read(REG_SNAP_STATUS, data);
    end while (data[0] || !data[1]);
  endtask

  task automatic obs_search_wait(output logic [31:0] status);
    do begin
      repeat (500) @(posedge clk);
      obs_read(REG_SRCH_STATUS, status);
    end while (status[0]);
  endtask

  // Reset in the middle of traffic, then an access on every port in the first cycle after it
  task automatic obs_reset();
    logic [31:0] data;
    logic [31:0] index;
    bit busy_seen;
    bit active_seen;
    int outstanding;
    localparam logic [39:0] MeasBase = 40'h02_0000;
    localparam logic [39:0] AcqBase = 40'h06_0000;
    do_reset(10);
    obs_code_slot0();
    op_ring(0, MeasBase, 4);
    op_ring(2, AcqBase, 4);
    op_front_end(32'h5);
    op_write(REG_OWN_CLAIM_LO, 32'hF);
    obs_apply("setup");
    samples_sent = 0;
    obs_strobes_on = 1'b1;
    fork
      obs_strobe_loop(13);
      begin
        // Four channels tracking, a capture, then a search of 41 hypotheses on 2 blocks of 2,048
        for (int ch = 0; ch < 4; ch++) op_hold_start(ch, 64'(ch) << 52, 100 * ch, longint'(samples_sent) + 600);
        obs_apply("channel start");
        obs_capture(512);
        $display("[%0t] snapshot captured, %0d samples", $time, samples_sent);
        op_search(11, 2, 41, longint'(samples_sent) + 100_000);
        obs_apply("search");

        // Epoch ticks with the responses stalled, so records are outstanding at the reset
        mem.b_stall_pct = 97;
        mem.aw_stall_pct = 20;
        aw_accepted = 0;
        for (int t = 0; t < 3; t++) begin
          repeat (1500) @(posedge clk);
          pulse_epoch_tick();
        end
        wait (aw_accepted >= 2);
        obs_read(REG_SRCH_STATUS, data);
        busy_seen = data[0];
        obs_read(ch_reg(0, CH_STATUS), data);
        active_seen = data[5];
        outstanding = aw_accepted;
        if (!busy_seen) fail("search not busy when the reset was planned");
        if (!active_seen) fail("channel 0 not active when the reset was planned");
        $display("[%0t] reset with the search busy, channels active and %0d records addressed", $time, outstanding);

        // Reset at a random phase against the strobes, strobes and a time mark go on during it
        repeat ($urandom_range(12)) @(posedge clk);
        rst_n <= 1'b0;
        repeat (2) @(posedge clk);
        pulse_epoch_tick();
        repeat (3) @(posedge clk);
        obs_strobes_on = 1'b0;
      end
    join
    mem.b_stall_pct = 0;
    mem.aw_stall_pct = 0;

    // Release the reset, then a read, a strobe and an epoch tick in the first cycle
    fe_strobe <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    fork
      begin
        obs_read(REG_SRCH_STATUS, data);
        if (data !== 32'h0) fail($sformatf("SRCH_STATUS %h in the first access after the reset", data));
      end
      begin
        fe_strobe <= 1'b1;
        epoch_tick <= 1'b1;
        @(posedge clk);
        fe_strobe <= 1'b0;
        epoch_tick <= 1'b0;
      end
    join
    repeat (20) @(posedge clk);

    // The disabled front end and measurement ignore the strobe and the tick
    op_reset_values();
    obs_apply("after a reset in the middle of traffic");
    if (aw_accepted != outstanding) $display("[%0t] %0d more records addressed before the reset", $time, aw_accepted - outstanding);

    // Everything works again from reset values: epochs from index 0 and a search with id 1
    mem.clear_region(MeasBase, 32 * 16);
    mem.clear_region(AcqBase, 32 * 16);
    obs_code_slot0();
    op_ring(0, MeasBase, 4);
    op_ring(2, AcqBase, 4);
    op_front_end(32'h5);
    obs_apply("setup after the reset");
    samples_sent = 0;
    epoch_run(2, 40, 100);
    obs_ring_wait(0, 2, 20_000, index);
    if (index[16:0] != 2) fail($sformatf("measurement ring write index %0d after the reset, expected 2", index[16:0]));
    check_epoch_records(MeasBase, 2, 40, 100, "epoch after the reset");
    samples_sent = 0;
    obs_strobes_on = 1'b1;
    fork
      obs_strobe_loop(13);
      begin
        obs_capture(64);
        op_search(8, 2, 4, 0);
        obs_apply("search after the reset");
        obs_search_wait(data);
        obs_strobes_on = 1'b0;
      end
    join
    if (!data[1] || data[3] || data[31:16] != 16'd1)
      fail($sformatf("SRCH_STATUS %h of the first search after the reset, expected done with id 1", data));
    obs_ring_wait(2, int'(data[15:8]), 50_000, index);
    if (index[16:0] != 17'(data[15:8]) || data[15:8] == 0)
      fail($sformatf("acquisition ring write index %0d, %0d candidates", index[16:0], data[15:8]));
    $display("[%0t] obs_reset done", $time);
  endtask

  // Minimum reset length of the interface specification, in clock edges with rst_n low
  localparam int ResetMin = 1;
  localparam logic [39:0] RminAcqBase = 40'h10_0000;
  localparam logic [39:0] RminMeasBase = 40'h02_0000;

  int obs_fft_open = 0;
  int obs_fft_at_reset = 0;
  int rmin_search_cycles = 0;

  // Bursts addressed, bursts finished and beats of the open burst
  int rmin_aw = 0;
  int rmin_wlast = 0;
  int rmin_beats = 0;
  bit rmin_in_reset = 1'b0;
  bit rmin_burst_at_reset = 1'b0;
  bit rmin_apb_at_reset = 1'b0;
  always @(posedge clk) begin
    // Note what was open at the first edge of each reset
    if (!rst_n && !rmin_in_reset) begin
      rmin_burst_at_reset <= (rmin_aw > rmin_wlast) && (rmin_beats > 0);
      rmin_apb_at_reset <= s_apb_psel && s_apb_penable && !s_apb_pready;
    end
    rmin_in_reset <= !rst_n;
    if (!rst_n) begin
      rmin_aw <= 0;
      rmin_wlast <= 0;
      rmin_beats <= 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) rmin_aw <= rmin_aw + 1;
      if (m_axi_wvalid && m_axi_wready) begin
        rmin_wlast <= rmin_wlast + int'(m_axi_wlast);
        rmin_beats <= m_axi_wlast ? 0 : rmin_beats + 1;
      end
    end
  end

  // From the first reset edge until software enables a ring again, no request, no irq and quiet AGC ports
  bit rmin_quiet = 1'b0;
  bit rmin_armed = 1'b0;
  always @(posedge clk) begin
    if (rmin_quiet && rmin_armed) begin
      if (m_axi_awvalid || m_axi_wvalid) fail("AXI request after a reset before any ring was enabled");
      if (irq) fail("irq high after a reset before any interrupt was enabled");
      if (agc_valid || agc_i_hist !== '0 || agc_q_hist !== '0)
        fail("AGC ports away from their reset value after a reset");
    end
    rmin_armed <= rmin_quiet && (rmin_armed || !rst_n);
  end

  // Hold rst_n low for exactly the minimum, from one rising edge to the next
  // An APB transfer left open by the caller is dropped as reset ends, as a master reset with the block would.
  task automatic rmin_reset(input string what, input bit apb_open, input bit tick);
    @(posedge clk);
    $display("[%0t] %s: reset for %0d cycle(s)", $time, what, ResetMin);
    obs_fft_at_reset = 0;
    rmin_quiet = 1'b1;
    rst_n <= 1'b0;
    if (tick) epoch_tick <= 1'b1;
    repeat (ResetMin) @(posedge clk);
    rst_n <= 1'b1;
    epoch_tick <= 1'b0;
    if (apb_open) begin
      #0.1;
      s_apb_psel = 1'b0;
      s_apb_penable = 1'b0;
    end
  endtask

  // Read a register in the first cycle after reset and compare it with its reset value
  task automatic rmin_first_read(input string what, input logic [15:0] addr, input logic [31:0] want);
    logic [31:0] data;
    longint unsigned from = cycle;
    obs_read(addr, data);
    if (data !== want)
      fail($sformatf("%s: first access after reset read %h at %h, reset value %h", what, data, addr, want));
    else $display("[%0t] %s: read of %h in the first cycle after reset returned %h after %0d cycles", $time, what, addr,
                  data, cycle - from);
  endtask

  // Reset values, then the short search against the model
  task automatic rmin_recover(input string what);
    repeat (20) @(posedge clk);
    op_reset_values();
    op_check(REG_AGC_CFG, 32'd16, 32'hFFFF_FFFF);
    op_check(REG_AGC_STATUS, 32'h0, 32'hFFFF_FFFF);
    op_check(REG_OWN_FINE_HI, 32'h0, 32'h0000_FFFF);
    obs_apply(what);
    rmin_quiet = 1'b0;
    rmin_search(what);
  endtask

  // The generator's short search from a reset state: snapshot tag, status, candidates and coarse-only records
  task automatic rmin_search(input string what);
    logic [31:0] data;
    logic [31:0] index;
    int candidates = int'(expected("candidates"));
    obs_cand_count = 0;
    mem.clear_region(RminAcqBase, 32 * 64);
    load_samples({vec_dir, "/samples.hex"});
    obs_script({vec_dir, "/setup.apb"});
    samples_sent = 0;
    fork
      drive_samples(sample_i.size());
      begin
        obs_script({vec_dir, "/capture.apb"});
        do begin
          repeat (200) @(posedge clk);
          obs_read(REG_SNAP_STATUS, data);
        end while (data[0] || !data[1]);
        obs_check(REG_SNAP_TAG_SAMPLE_LO, 32'(expected("tag_sample")), 32'hFFFF_FFFF, {"SNAP_TAG_SAMPLE_LO ", what});
        obs_check(REG_SNAP_TAG_PHASE, 32'(expected("tag_phase")), 32'hFFFF_FFFF, {"SNAP_TAG_PHASE ", what});
        obs_script({vec_dir, "/search.apb"});
        obs_search_wait(data);
      end
    join
    if (!data[1] || data[2] || data[3] || data[15:8] != 8'(candidates) || data[31:16] != 16'd1)
      fail($sformatf("%s: SRCH_STATUS %h, expected done with %0d candidates and id 1", what, data, candidates));
    obs_read(REG_SRCH_CYCLES, data);
    rmin_search_cycles = int'(data);
    obs_ring_wait(2, candidates, 200_000, index);
    if (index[16:0] != 17'(candidates))
      fail($sformatf("%s: acquisition ring write index %0d, expected %0d", what, index[16:0], candidates));
    obs_check_candidates(candidates);
    check_acq_records(RminAcqBase, candidates);
    $display("[%0t] %s: search of %0d cycles equal to the model", $time, what, rmin_search_cycles);
  endtask

  // Replay the search script with another fine start
  task automatic rmin_search_from(input longint fine_start);
    int fd;
    int code;
    int addr, data;
    fd = $fopen({vec_dir, "/search.apb"}, "r");
    if (fd == 0) $fatal(1, "cannot open search.apb");
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%h %h\n", addr, data);
      if (code != 2) continue;
      if (addr == 32'h07C) data = int'(fine_start);
      if (addr == 32'h080) data = int'(fine_start >> 32);
      obs_write(addr[15:0], data);
    end
    $fclose(fd);
  endtask

  // Reset of the minimum length during a search, a record burst, tracking with a fine collection and an APB write
  task automatic obs_reset_min();
    logic [31:0] data;
    logic [31:0] fine;
    longint fine_start;
    longint unsigned first_cycle = cycle;
    string what;
    load_expect({vec_dir, "/expect.txt"});
    rmin_quiet = 1'b1;
    do_reset(ResetMin);
    rmin_first_read("power-up", REG_AGC_CFG, 32'd16);
    rmin_recover("after the power-up reset");

    for (int point = 0; point < 4; point++) begin
      mem.aw_stall_pct = 0;
      mem.w_stall_pct = 0;
      mem.b_stall_pct = 0;
      obs_strobes_on = 1'b1;
      fork
        obs_strobe_loop(13);
        begin
          case (point)
            0: begin
              // Search again on the held snapshot, reset with a search FFT job open
              what = "reset during a search";
              obs_script({vec_dir, "/search.apb"});
              wait (obs_fft_open > 0);
              repeat ($urandom_range(30)) @(posedge clk);
              wait (obs_fft_open > 0);
              rmin_reset(what, 1'b0, 1'b0);
              rmin_first_read(what, REG_SRCH_STATUS, 32'h0);
              $display("[%0t] %0d search FFT job(s) open at the reset edge", $time, obs_fft_at_reset);
              if (obs_fft_at_reset == 0) fail("no search FFT job open at the reset edge, the reset point is void");
            end
            1: begin
              // Epoch records into the measurement ring, reset inside a burst with its address taken
              what = "reset during a record burst";
              op_ring(0, RminMeasBase, 4);
              op_write(REG_CTRL, 32'h5);
              obs_apply("measurement ring");
              mem.w_stall_pct = 95;
              mem.b_stall_pct = 60;
              for (int tick = 0; tick < 100 && !(rmin_aw > rmin_wlast && rmin_beats > 0); tick++) begin
                pulse_epoch_tick();
                for (int k = 0; k < 200 && !(rmin_aw > rmin_wlast && rmin_beats > 0); k++) @(posedge clk);
              end
              if (!(rmin_aw > rmin_wlast && rmin_beats > 0)) fail("no record burst open, the reset point is void");
              $display("[%0t] %0d burst(s) addressed, %0d finished, %0d beat(s) of the open one taken", $time, rmin_aw,
                       rmin_wlast, rmin_beats);
              rmin_reset(what, 1'b0, 1'b1);
              rmin_first_read(what, REG_RING0 + RING_WR, 32'h0);
              if (!rmin_burst_at_reset) fail("no record burst open at the reset edge, the reset point is void");
            end
            2: begin
              // Four host channels in hold mode and candidates collecting in fine mode
              what = "reset during tracking and a fine collection";
              obs_code_slot0();
              op_write(REG_OWN_CLAIM_LO, 32'hF);
              for (int ch = 0; ch < 4; ch++)
                op_hold_start(ch, 64'(ch + 1) << 52, 100 * ch, longint'(samples_sent) + 600);
              obs_apply("channel start");
              obs_script({vec_dir, "/fine.apb"});
              fine_start = longint'(samples_sent) + longint'(rmin_search_cycles / 13) + 3000;
              rmin_search_from(fine_start);
              wait (longint'(samples_sent) >= fine_start + 2000);
              obs_read(REG_OWN_FINE_LO, fine);
              if (fine == 0) fail("no channel claimed by fine acquisition, the reset point is void");
              for (int ch = 0; ch < 32; ch++) begin
                if (fine[ch]) begin
                  obs_read(ch_reg(ch, CH_STATUS), data);
                  if (!data[5] || data[7:6] != 2'd1)
                    fail($sformatf("fine channel %0d status %h, expected active in fine mode", ch, data));
                  break;
                end
              end
              obs_read(ch_reg(0, CH_STATUS), data);
              if (!data[5]) fail($sformatf("channel 0 status %h, expected active", data));
              $display("[%0t] OWN_FINE_LO %h at sample %0d, fine start %0d", $time, fine, samples_sent, fine_start);
              rmin_reset(what, 1'b0, 1'b0);
              rmin_first_read(what, REG_OWN_FREE_LO, 32'hFFFF_FFFF);
            end
            default: begin
              // A code write waiting for the code memory, reset in the cycle after its access was taken
              what = "reset during an APB write";
              obs_write(REG_CODE_SLOT, 32'd5);
              @(negedge clk);
              s_apb_psel = 1'b1;
              s_apb_pwrite = 1'b1;
              s_apb_paddr = 16'h204;
              s_apb_pwdata = 32'hA5A5_5A5A;
              s_apb_pstrb = 4'hF;
              s_apb_penable = 1'b0;
              @(negedge clk);
              s_apb_penable = 1'b1;
              rmin_reset(what, 1'b1, 1'b0);
              rmin_first_read(what, REG_CODE_STATUS, 32'h0);
              if (!rmin_apb_at_reset)
                fail("no APB write waiting in its access phase at the reset edge, the reset point is void");
            end
          endcase
          obs_strobes_on = 1'b0;
        end
      join
      rmin_recover({"after the ", what});
    end
    $display("MEASURE obs_reset_min_cycles %0d", cycle - first_cycle);
    $display("[%0t] obs_reset_min done", $time);
  endtask

  // Raise one interrupt source and check raw, masked and enabled behaviour and the clear
  task automatic obs_irq_check(input int source, input string what);
    logic [31:0] data;
    repeat (20) @(posedge clk);
    obs_read(REG_IRQ_RAW, data);
    if (!data[source]) begin
      fail($sformatf("source %0d (%s) not raised, IRQ_RAW %h", source, what, data));
      return;
    end
    obs_write(REG_IRQ_ENABLE, 32'h0);
    repeat (2) @(posedge clk);
    if (irq) fail($sformatf("irq high with every source masked, source %0d set", source));
    obs_check(REG_IRQ_STATUS, 32'h0, 32'hFFFF_FFFF, $sformatf("IRQ_STATUS with source %0d masked", source));
    obs_write(REG_IRQ_ENABLE, 32'(1) << source);
    repeat (2) @(posedge clk);
    if (!irq) fail($sformatf("irq low with source %0d set and enabled", source));
    obs_check(REG_IRQ_STATUS, 32'(1) << source, 32'hFFFF_FFFF, $sformatf("IRQ_STATUS with source %0d enabled", source));
    obs_write(REG_IRQ_STATUS, 32'(1) << source);
    repeat (2) @(posedge clk);
    obs_read(REG_IRQ_RAW, data);
    if (data[source]) fail($sformatf("source %0d still set after its status bit was written with one", source));
    else if (irq) fail($sformatf("irq high after source %0d was cleared", source));
    obs_write(REG_IRQ_ENABLE, 32'h0);
    $display("[%0t] interrupt source %0d (%s) raised, masked, enabled and cleared", $time, source, what);
  endtask

  // Clear of a set bit in the same cycle as a new event of that source, swept over the relative timing
  // The event reaches the raw bit set_latency cycles after its cause and the clear clear_latency cycles after
  // the write completes, both measured on irq, so the event meets the clear when the two arrival cycles agree.
  task automatic obs_clear_race(input int source);
    longint unsigned cause;
    longint unsigned done;
    longint unsigned seen;
    longint signed set_latency;
    longint signed clear_latency;
    longint signed meet;
    logic [31:0] data;
    int met = 0;
    obs_write(REG_IRQ_ENABLE, 32'(1) << source);
    obs_write(REG_IRQ_RAW, 32'(1) << source);

    // Measure both latencies
    repeat (50) @(posedge clk);
    obs_prepare(source);
    fork
      obs_cause(source, cause);
      obs_irq_edge(1'b1, 200, seen);
    join
    set_latency = longint'(seen) - longint'(cause);
    repeat (50) @(posedge clk);
    fork
      obs_write_at(REG_IRQ_RAW, 32'(1) << source, done);
      obs_irq_edge(1'b0, 200, seen);
    join
    clear_latency = longint'(seen) - longint'(done);
    $display("[%0t] source %0d: event to irq %0d cycles, clear to irq %0d cycles", $time, source, set_latency,
             clear_latency);
    if (set_latency <= 0 || clear_latency <= 0) begin
      fail($sformatf("source %0d latencies %0d and %0d not measured", source, set_latency, clear_latency));
      return;
    end

    // Sweep the cause against the clear, the bit set beforehand. A negative delay holds back the cause.
    for (int delay = -8; delay < 16; delay++) begin
      repeat (50) @(posedge clk);
      obs_prepare(source);
      obs_cause(source, cause);
      repeat (50) @(posedge clk);
      obs_prepare(source);
      fork
        begin
          repeat (delay > 0 ? delay : 0) @(posedge clk);
          obs_write_at(REG_IRQ_RAW, 32'(1) << source, done);
        end
        begin
          repeat (delay < 0 ? -delay : 0) @(posedge clk);
          obs_cause(source, cause);
        end
      join
      repeat (50) @(posedge clk);
      meet = (longint'(cause) + set_latency) - (longint'(done) + clear_latency);
      obs_read(REG_IRQ_RAW, data);
      if (meet == 0) met++;
      if (data[source] !== (meet >= 0))
        fail($sformatf("source %0d: event %0d cycles after the clear, raw bit %0d, expected %0d", source, meet,
                       data[source], meet >= 0));
      obs_write(REG_IRQ_RAW, 32'(1) << source);
    end
    if (met == 0) fail($sformatf("source %0d: no event met its clear in the sweep", source));
    obs_write(REG_IRQ_ENABLE, 32'h0);
    $display("[%0t] source %0d: an event in the clear cycle keeps the bit, %0d such cases", $time, source, met);
  endtask

  // Bring a source to one step before its timed cause
  localparam logic [39:0] ObsMeasBase = 40'h02_0000;
  localparam logic [39:0] ObsBadBase = 40'h08_0000;

  task automatic obs_prepare(input int source);
    logic [31:0] data;
    case (source)
      16: begin
        // Restart a window of 256 samples and send all but its last sample
        obs_write(REG_AGC_CFG, 32'd8);
        repeat (4) @(posedge clk);
        drive_samples(255);
      end
      IRQ_MEAS_HALT: begin
        // Hold the responses, then queue an error response for the first record of a fresh ring
        mem.b_stall_pct = 100;
        mem.error_addr.delete();
        mem.error_addr.push_back(ObsBadBase);
        op_ring(0, ObsBadBase, 4);
        obs_apply("measurement ring on an error address");
        obs_strobes_resume();
        pulse_epoch_tick();
        for (int k = 0; k < 400 && mem.resp_queue.size() == 0; k++) repeat (50) @(posedge clk);
        obs_strobes_pause();
        if (mem.resp_queue.size() == 0) fail("no measurement record reached the memory with the responses held");
        repeat (100) @(posedge clk);
      end
      default: ;
    endcase
  endtask

  // Causes with exact timing: strobes 5 cycles apart, a tick while an epoch is open, the last sample of an
  // AGC window, the release of a held error response
  task automatic obs_cause(input int source, output longint unsigned at);
    case (source)
      IRQ_FE_ERROR: obs_strobe_pair(5, at);
      16: begin
        fe_strobe <= 1'b1;
        fe_i <= 4'($urandom);
        fe_q <= 4'($urandom);
        @(posedge clk);
        at = cycle;
        fe_strobe <= 1'b0;
        samples_sent++;
      end
      IRQ_MEAS_HALT: begin
        @(negedge clk);
        mem.b_stall_pct = 0;
        do @(posedge clk); while (!(m_axi_bvalid && m_axi_bready));
        at = cycle;
      end
      2: begin
        epoch_tick <= 1'b1;
        @(posedge clk);
        epoch_tick <= 1'b0;
        @(posedge clk);
        epoch_tick <= 1'b1;
        @(posedge clk);
        at = cycle;
        epoch_tick <= 1'b0;
      end
      default: $fatal(1, "no timed cause for source %0d", source);
    endcase
  endtask

  // Restart the background strobes after a pause
  task automatic obs_strobes_resume();
    obs_strobes_on = 1'b1;
    fork
      obs_strobe_loop(13);
    join_none
  endtask

  task automatic obs_strobes_pause();
    obs_strobes_on = 1'b0;
    repeat (60) @(posedge clk);
  endtask

  // Every interrupt source by its own cause, in an order that lets one cause prepare the next
  task automatic obs_irq();
    logic [31:0] data;
    logic [31:0] index;
    logic refused;
    longint unsigned at;
    string what;
    int sources[$] = '{0, 2, 14, 1, 12, 9, 3, 4, 5, 6, 11, 15, 8, 7, 16};
    localparam logic [39:0] MeasBase = 40'h02_0000;
    localparam logic [39:0] AcqBase = 40'h06_0000;
    localparam logic [39:0] BadBase = 40'h08_0000;
    do_reset(10);
    obs_code_slot0();
    op_ring(0, MeasBase, 4);
    op_ring(2, AcqBase, 6);
    op_front_end(32'h5);
    op_write(REG_OWN_CLAIM_LO, 32'h3);
    obs_apply("setup");
    samples_sent = 0;
    obs_strobes_resume();
    repeat (2000) @(posedge clk);

    foreach (sources[n]) begin
      int source = sources[n];
      case (source)
        0: begin
          what = "epoch records written";
          pulse_epoch_tick();
        end
        2: begin
          what = "epoch tick dropped";
          pulse_epoch_tick();
          pulse_epoch_tick();
        end
        14: begin
          what = "front-end error";
          obs_strobes_pause();
          obs_strobe_pair(5, at);
          obs_strobes_resume();
        end
        1: begin
          what = "time mark record";
          time_mark <= 1'b1;
          repeat (10) @(posedge clk);
          time_mark <= 1'b0;
        end
        12: begin
          what = "measurement record dropped";
          op_ring(0, MeasBase, 0);
          obs_apply("ring of one record");
          for (int t = 0; t < 3; t++) begin
            repeat (600) @(posedge clk);
            pulse_epoch_tick();
          end
        end
        9: begin
          what = "measurement ring halted";
          op_ring(0, BadBase, 4);
          obs_apply("ring on an error address");
          mem.error_addr.push_back(BadBase);
          pulse_epoch_tick();
        end
        3: begin
          what = "capture done";
          obs_capture(64);
        end
        4: begin
          what = "capture refused";
          op_search(8, 2, 4, 0);
          obs_apply("search");
          obs_access(1'b1, REG_SNAP_CTRL, 32'h8000_0010, 4'hF, data, refused);
          $display("[%0t] capture go during the search answered with pslverr %0d", $time, refused);
        end
        5: begin
          what = "search done";
          obs_search_wait(data);
        end
        6: begin
          what = "acquisition record";
          obs_ring_wait(2, 1, 50_000, index);
        end
        11: begin
          what = "acquisition ring halted";
          op_ring(2, BadBase + 40'h1000, 4);
          op_write(REG_SRCH_CTRL, 32'h1);
          obs_apply("search into an error address");
          mem.error_addr.push_back(BadBase + 40'h1000);
          obs_search_wait(data);
          repeat (2000) @(posedge clk);
        end
        15: begin
          // Fine acquisition enabled and the fine start already passed
          what = "fine acquisition error";
          op_ring(2, AcqBase, 6);
          op_write(16'h0B0, 32'd20 | 32'd1 << 10 | 32'd1 << 15 | 32'd5 << 22);
          op_write(REG_CTRL, 32'h7);
          op_search(8, 2, 2, 0);
          obs_apply("late search");
          obs_search_wait(data);
          repeat (5000) @(posedge clk);
        end
        8: begin
          what = "commit applied";
          op_write(REG_CTRL, 32'h5);
          op_hold_start(0, 64'h0, 0, longint'(samples_sent) + 200);
          obs_apply("channel start");
          repeat (3000) @(posedge clk);
          op_write(ch_reg(0, 16'h24), 32'h4000_0000);
          op_write(ch_reg(0, CH_CTRL), 32'h2);
          obs_apply("commit");
          for (int k = 0; k < 100; k++) begin
            repeat (5000) @(posedge clk);
            obs_read(ch_reg(0, CH_STATUS), data);
            if (!data[2]) break;
          end
        end
        7: begin
          what = "channel overrun";
          op_hold_start(1, 64'h0, 0, 0);
          obs_apply("channel start in the past");
          repeat (3000) @(posedge clk);
        end
        16: begin
          // Windows of 256 samples until one ends, then the longest window, so no other ends during the check
          what = "AGC window completed";
          obs_write(REG_IRQ_RAW, 32'(1) << 16);
          obs_write(REG_AGC_CFG, 32'd8);
          for (int k = 0; k < 40; k++) begin
            repeat (500) @(posedge clk);
            obs_read(REG_IRQ_RAW, data);
            if (data[16]) break;
          end
          obs_write(REG_AGC_CFG, 32'd20);
        end
        default: what = "";
      endcase
      obs_irq_check(source, what);

      // Undo the error rings
      if (source == 9 || source == 11) begin
        mem.error_addr.delete();
        op_ring(source == 9 ? 0 : 2, source == 9 ? MeasBase : AcqBase, source == 9 ? 4 : 6);
        obs_apply("ring restored");
      end
    end
    obs_strobes_pause();

    // An event in the cycle of its clear wins
    obs_clear_race(IRQ_FE_ERROR);
    obs_clear_race(2);

    // Stop channel 0 with the strobes running, so later epochs close without it
    obs_strobes_resume();
    obs_write(ch_reg(0, CH_CTRL), 32'h3);
    for (int k = 0; k < 100; k++) begin
      repeat (5000) @(posedge clk);
      obs_read(ch_reg(0, CH_STATUS), data);
      if (!data[5]) break;
    end
    if (data[5]) fail($sformatf("channel 0 still active after its stop, status %h", data));
    repeat (20000) @(posedge clk);
    obs_strobes_pause();

    obs_clear_race(16);
    obs_write(REG_AGC_CFG, 32'd20);
    obs_clear_race(IRQ_MEAS_HALT);
    mem.error_addr.delete();
    mem.b_stall_pct = 0;

    obs_read(REG_IRQ_RAW, data);
    $display("[%0t] IRQ_RAW %h at the end", $time, data);
    $display("[%0t] sources 10, 13 and 17 are raised by obs_irq_sync and obs_irq_drop", $time);
    $display("[%0t] obs_irq done", $time);
  endtask

  // Channel overrun and front-end overrun
  task automatic obs_overrun();
    logic [31:0] data;
    do_reset(10);
    obs_code_slot0();
    op_front_end(32'h1);
    op_write(REG_OWN_CLAIM_LO, 32'h0000_0006);
    op_write(REG_OWN_CLAIM_HI, 32'h0000_8000);
    obs_apply("setup");
    samples_sent = 0;

    // Front end: strobes 1 to 11 cycles apart raise the error, and every sample still counts
    drive_samples(20);
    for (int gap = 1; gap < 12; gap++) begin
      obs_write(REG_IRQ_RAW, 32'(1) << IRQ_FE_ERROR);
      obs_strobe_pair(gap, data);
      repeat (20) @(posedge clk);
      obs_read(REG_IRQ_RAW, data);
      if (!data[IRQ_FE_ERROR]) fail($sformatf("strobes %0d cycles apart did not raise the front-end error", gap));
    end
    obs_write(REG_IRQ_RAW, 32'(1) << IRQ_FE_ERROR);
    obs_strobe_pair(12, data);
    repeat (20) @(posedge clk);
    obs_read(REG_IRQ_RAW, data);
    if (data[IRQ_FE_ERROR]) fail("strobes 12 cycles apart raised the front-end error");
    obs_check(REG_SAMPLE_LO, 32'(samples_sent), 32'hFFFF_FFFF, "SAMPLE_LO after strobes closer than 12 cycles");

    // Channels: a start sample older than the ring, the lanes cannot fall behind through the ports
    obs_strobes_on = 1'b1;
    fork
      obs_strobe_loop(13);
      begin
        wait (samples_sent > 6000);
        op_hold_start(1, 64'h0, 0, 0);
        op_hold_start(2, 64'h0, 0, longint'(samples_sent) + 300);
        op_hold_start(47, 64'h0, 0, 100);
        obs_apply("channel start");
        repeat (3000) @(posedge clk);
        obs_read(REG_IRQ_RAW, data);
        if (!data[IRQ_OVERRUN]) fail($sformatf("IRQ_RAW %h lacks the channel overrun", data));
        obs_check(REG_OVERRUN_LO, 32'h2, 32'hFFFF_FFFF, "OVERRUN_LO with channel 1 started in the past");
        obs_check(REG_OVERRUN_HI, 32'h8000, 32'hFFFF_FFFF, "OVERRUN_HI with channel 47 started in the past");
        obs_read(ch_reg(1, CH_STATUS), data);
        if (!data[4] || data[5]) fail($sformatf("channel 1 status %h, expected overrun and stopped", data));
        obs_read(ch_reg(2, CH_STATUS), data);
        if (data[4] || !data[5]) fail($sformatf("channel 2 status %h, expected active without overrun", data));

        // Clear one flag, the other stays, the channel restarts
        obs_write(REG_OVERRUN_LO, 32'h2);
        obs_check(REG_OVERRUN_LO, 32'h0, 32'hFFFF_FFFF, "OVERRUN_LO after the clear");
        obs_check(REG_OVERRUN_HI, 32'h8000, 32'hFFFF_FFFF, "OVERRUN_HI after clearing channel 1");
        obs_read(ch_reg(1, CH_STATUS), data);
        if (data[4]) fail($sformatf("channel 1 status %h after the clear", data));
        op_hold_start(1, 64'h0, 0, longint'(samples_sent) + 300);
        obs_apply("channel restart");
        repeat (3000) @(posedge clk);
        obs_read(ch_reg(1, CH_STATUS), data);
        if (data[4] || !data[5]) fail($sformatf("channel 1 status %h after the restart, expected active", data));
        obs_strobes_on = 1'b0;
      end
    join
    $display("[%0t] obs_overrun done", $time);
  endtask

  // Drive the time mark at a falling clock edge, so the rising edge samples it without doubt
  task automatic obs_mark_level(input logic level, input int cycles);
    @(negedge clk);
    time_mark = level;
    repeat (cycles - 1) @(negedge clk);
  endtask

  // Two or three rises with the given high and low lengths in cycles, then low for a while
  task automatic obs_mark_group(input int high0, input int low0, input int high1, input int low1, input int high2);
    obs_mark_level(1'b1, high0);
    obs_mark_level(1'b0, low0);
    obs_mark_level(1'b1, high1);
    if (high2 > 0) begin
      obs_mark_level(1'b0, low1);
      obs_mark_level(1'b1, high2);
    end
    obs_mark_level(1'b0, $urandom_range(160, 100));
  endtask

  // Time marks at random phases against the strobes, then close rises at sampled edges
  task automatic obs_time_mark();
    logic [31:0] data;
    logic [31:0] index;
    logic [255:0] record;
    longint unsigned edge_cycle[$];
    longint unsigned counted[$];
    longint unsigned want_index;
    longint unsigned want_offset;
    int marks = 24;
    int ignored = 0;
    int found;
    localparam logic [39:0] MeasBase = 40'h02_0000;
    do_reset(10);

    // A mark that rises as reset is asserted and stays high after it is ignored
    time_mark <= 1'b1;
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);
    time_mark <= 1'b0;
    repeat (10) @(posedge clk);

    op_ring(0, MeasBase, 6);
    op_front_end(32'h1);
    obs_apply("setup");
    samples_sent = 0;
    obs_strobe_cycle.delete();
    obs_mark_cycle.delete();
    obs_record_strobes = 1'b1;
    obs_strobes_on = 1'b1;
    fork
      obs_strobe_loop(0);
      begin
        repeat (300) @(posedge clk);
        for (int m = 0; m < marks; m++) begin
          // Rise at a random point of a cycle, away from the edges
          @(posedge clk);
          #(0.2 + 0.02 * $urandom_range(90));
          time_mark = 1'b1;
          @(posedge clk);
          if (m == marks - 1) begin
            // Low for less than a cycle between the edges, so the synchronizer sees one rise
            repeat (3) @(posedge clk);
            #0.5 time_mark = 1'b0;
            #0.8 time_mark = 1'b1;
          end
          repeat ($urandom_range(8, 3)) @(posedge clk);
          time_mark = 1'b0;
          repeat ($urandom_range(120, 20)) @(posedge clk);
        end

        // Second rises 2 and 3 cycles after a counted one are ignored, 5 cycles after are counted
        obs_mark_group(1, 1, 3, 0, 0);
        obs_mark_group(1, 2, 3, 0, 0);
        obs_mark_group(2, 1, 3, 0, 0);
        obs_mark_group(2, 3, 3, 0, 0);
        obs_mark_group(3, 2, 2, 0, 0);

        // An ignored rise does not restart the hold-off: rises at 0, 2 and 5
        obs_mark_group(1, 1, 2, 1, 3);

        // One-cycle pulses at 0, 2 and 6, the middle one ignored, twice in a row
        obs_mark_group(1, 1, 1, 3, 1);
        obs_mark_group(1, 1, 1, 3, 1);
        repeat (200) @(posedge clk);
        obs_strobes_on = 1'b0;
      end
    join
    obs_record_strobes = 1'b0;
    repeat (500) @(posedge clk);
    edge_cycle = obs_mark_cycle;
    if (edge_cycle.size() < marks) fail($sformatf("%0d rising edges seen at the port, at least %0d driven", edge_cycle.size(), marks));

    // Counted edges by the rule of the interface: an edge less than 4 cycles after the last counted one is ignored
    foreach (edge_cycle[k]) begin
      if (counted.size() > 0 && edge_cycle[k] - counted[$] < 4) begin
        ignored++;
        $display("[%0t] edge at cycle %0d is %0d cycles after the counted edge at %0d, ignored", $time, edge_cycle[k],
                 edge_cycle[k] - counted[$], counted[$]);
      end else counted.push_back(edge_cycle[k]);
    end
    $display("[%0t] %0d rising edges seen at the port, %0d counted, %0d ignored", $time, edge_cycle.size(), counted.size(),
             ignored);
    if (ignored != 6) fail($sformatf("%0d edges closer than 4 cycles seen at the port, 6 driven", ignored));

    // Compare each record with the strobe schedule, numbers from 0 after the reset
    obs_read(REG_RING0 + RING_WR, index);
    $display("[%0t] %0d time mark records", $time, index[16:0]);
    if (index[16:0] != 17'(counted.size())) fail($sformatf("%0d time mark records, expected %0d", index[16:0], counted.size()));
    for (int m = 0; m < counted.size() && m < int'(index[16:0]); m++) begin
      record = ring_record(MeasBase, m);
      found = -1;
      foreach (obs_strobe_cycle[k]) if (obs_strobe_cycle[k] <= counted[m]) found = k;
      want_index = found < 0 ? 0 : longint'(found);
      want_offset = found < 0 ? 16'hFFFF : counted[m] - obs_strobe_cycle[found];
      if (want_offset > 16'hFFFF) want_offset = 16'hFFFF;
      if (record[7:0] != 8'h03 || record[8] || record[63:32] != 32'(m) || record[64+:48] != 48'(want_index) ||
          record[128+:16] != 16'(want_offset))
        fail($sformatf("mark %0d: record %h, expected number %0d, index %0d, offset %0d", m, record, m, want_index,
                       want_offset));
    end
    obs_check(REG_MEAS_STATUS, 32'h0, 32'h4, "MEAS_STATUS mark lost");
    $display("[%0t] obs_time_mark done", $time);
  endtask

  // Epoch ticks seen at the port, for the enable cases
  longint unsigned obs_tick_cycle[$];

  always @(posedge clk) begin
    if (obs_record_strobes && rst_n && epoch_tick) obs_tick_cycle.push_back(cycle);
  end

  // Strobes 12 to 17 cycles apart, ending after the strobe that finds obs_strobes_on low
  task automatic mark_strobe_loop();
    while (1'b1) begin
      fe_strobe <= 1'b1;
      fe_i <= 4'($urandom);
      fe_q <= 4'($urandom);
      @(posedge clk);
      fe_strobe <= 1'b0;
      samples_sent++;
      if (!obs_strobes_on) break;
      repeat ($urandom_range(17, 12) - 1) @(posedge clk);
    end
  endtask

  // Index of the last accepted strobe at or before a cycle (-1 for none) and the first one at or after it
  function automatic int mark_last_at(input longint unsigned accepted[$], input longint unsigned at);
    int found = -1;
    foreach (accepted[k]) if (accepted[k] <= at) found = k;
    return found;
  endfunction

  function automatic int mark_first_from(input longint unsigned accepted[$], input longint unsigned at);
    foreach (accepted[k]) if (accepted[k] >= at) return k;
    return accepted.size();
  endfunction

  // Strobes from the first cycle after reset with CTRL = 0, then the enable. The first accepted strobe is
  // sample 0 in cycle t and a mark rises with its edge in cycle t + 2. tick_at places an epoch tick:
  // -1 none, 0 between the enable and t, 1 in cycle t, 2 in cycle t + 1.
  task automatic mark_enable_trial(input logic [31:0] ctrl, input int tick_at);
    localparam logic [39:0] MeasBase = 40'h02_0000;
    longint unsigned accepted[$];
    longint unsigned last_ignored;
    longint unsigned done;
    longint unsigned t;
    int gap;
    int lead_room;
    int records;
    int marks_seen = 0;
    int epochs_seen = 0;
    logic [31:0] index;
    logic [255:0] record;
    string what = $sformatf("CTRL %0h, tick case %0d", ctrl, tick_at);

    mem.clear_region(MeasBase, 32 * 16);
    time_mark = 1'b0;
    epoch_tick <= 1'b0;
    obs_record_strobes = 1'b0;
    do_reset(10);
    obs_strobe_cycle.delete();
    obs_mark_cycle.delete();
    obs_tick_cycle.delete();
    obs_record_strobes = 1'b1;

    // Ignored strobes while the ring is set up
    obs_strobes_on = 1'b1;
    fork
      mark_strobe_loop();
      begin
        op_ring(0, MeasBase, 4);
        obs_apply("ring setup");
        repeat ($urandom_range(200, 120)) @(posedge clk);
        obs_strobes_on = 1'b0;
      end
    join
    last_ignored = cycle;

    // Enable, then the first accepted strobe a normal spacing after the last ignored one
    obs_write_at(REG_CTRL, ctrl, done);
    gap = $urandom_range(17, 12);
    t = last_ignored + longint'(gap);
    lead_room = int'(t - done) - 1;
    if (tick_at == 0) begin
      int lead = $urandom_range(lead_room - 1, 0);
      repeat (lead) @(posedge clk);
      epoch_tick <= 1'b1;
      @(posedge clk);
      epoch_tick <= 1'b0;
      repeat (lead_room - lead - 1) @(posedge clk);
    end else begin
      repeat (lead_room) @(posedge clk);
    end
    fe_strobe <= 1'b1;
    fe_i <= 4'($urandom);
    fe_q <= 4'($urandom);
    if (tick_at == 1) epoch_tick <= 1'b1;
    @(posedge clk);
    fe_strobe <= 1'b0;
    samples_sent++;
    epoch_tick <= (tick_at == 2);

    // Mark edge two cycles after the strobe
    @(negedge clk);
    @(posedge clk);
    epoch_tick <= 1'b0;
    @(negedge clk);
    time_mark = 1'b1;
    repeat (3) @(negedge clk);
    time_mark = 1'b0;

    // Later strobes and a second mark once the count has moved
    obs_strobes_on = 1'b1;
    fork
      begin
        repeat ($urandom_range(17, 12) - 5) @(posedge clk);
        mark_strobe_loop();
      end
      begin
        repeat ($urandom_range(40, 25)) @(negedge clk);
        time_mark = 1'b1;
        repeat (3) @(negedge clk);
        time_mark = 1'b0;
        repeat (60) @(posedge clk);
        obs_strobes_on = 1'b0;
      end
    join
    repeat (20) @(posedge clk);
    obs_record_strobes = 1'b0;

    // Expected values from the strobe schedule: only strobes after the enable count
    foreach (obs_strobe_cycle[k]) begin
      if (obs_strobe_cycle[k] > last_ignored && obs_strobe_cycle[k] <= done)
        fail($sformatf("%s: strobe in cycle %0d inside the enable write", what, obs_strobe_cycle[k]));
      if (obs_strobe_cycle[k] > done) accepted.push_back(obs_strobe_cycle[k]);
    end
    if (accepted.size() < 2 || accepted[0] != t)
      fail($sformatf("%s: first accepted strobe in cycle %0d, planned %0d", what, accepted.size() > 0 ? accepted[0] : 0, t));
    if (obs_mark_cycle.size() != 2 || obs_mark_cycle[0] != t + 2)
      fail($sformatf("%s: %0d mark edges, the first in cycle %0d, planned %0d", what, obs_mark_cycle.size(),
                     obs_mark_cycle.size() > 0 ? obs_mark_cycle[0] : 0, t + 2));
    $display("[%0t] %s: enable write done in cycle %0d, sample 0 in cycle %0d, %0d strobes accepted, marks at %0d and %0d",
             $time, what, done, t, accepted.size(), obs_mark_cycle.size() > 0 ? obs_mark_cycle[0] : 0,
             obs_mark_cycle.size() > 1 ? obs_mark_cycle[1] : 0);
    obs_check(REG_SAMPLE_LO, 32'(accepted.size()), 32'hFFFF_FFFF, {what, ": SAMPLE_LO"});

    // Records: two marks and, with a tick, one epoch
    records = 2 + (tick_at >= 0 ? 1 : 0);
    obs_ring_wait(0, records, 5_000, index);
    if (index[16:0] != 17'(records)) fail($sformatf("%s: %0d records, expected %0d", what, index[16:0], records));
    for (int r = 0; r < records && r < int'(index[16:0]); r++) begin
      record = ring_record(MeasBase, r);
      if (record[7:0] == 8'h03 && marks_seen < obs_mark_cycle.size()) begin
        longint unsigned edge_cycle = obs_mark_cycle[marks_seen];
        int last = mark_last_at(accepted, edge_cycle);
        longint unsigned want_offset = last < 0 ? 0 : edge_cycle - accepted[last];
        if (last < 0) fail($sformatf("%s: mark %0d before the first accepted strobe", what, marks_seen));
        else if (record[63:32] != 32'(marks_seen) || record[64+:48] != 48'(last) || record[128+:16] != 16'(want_offset))
          fail($sformatf("%s: mark %0d record %h, expected index %0d and offset %0d", what, marks_seen, record, last,
                         want_offset));
        else
          $display("[%0t] %s: mark %0d at index %0d, offset %0d", $time, what, marks_seen, last, want_offset);
        marks_seen++;
      end else if (record[7:0] == 8'h01 && epochs_seen == 0 && obs_tick_cycle.size() == 1) begin
        int want_se = mark_first_from(accepted, obs_tick_cycle[0]);
        if (record[63:32] != 32'd0 || record[64+:48] != 48'(want_se) || record[8])
          fail($sformatf("%s: epoch record %h for the tick in cycle %0d, expected epoch 0 at S_e %0d", what, record,
                         obs_tick_cycle[0], want_se));
        else
          $display("[%0t] %s: tick in cycle %0d, S_e %0d", $time, what, obs_tick_cycle[0], want_se);
        epochs_seen++;
      end else begin
        fail($sformatf("%s: unexpected record %0d: %h", what, r, record));
      end
    end
    if (obs_tick_cycle.size() != (tick_at >= 0 ? 1 : 0))
      fail($sformatf("%s: %0d ticks seen at the port", what, obs_tick_cycle.size()));
  endtask

  // Sample 0 accepted, then a disable whose write takes effect delay cycles later, so that for short delays the
  // sample is still in the front end. After the next enable the first strobe is sample 0 again, and a mark edge
  // two cycles after it must read index 0.
  task automatic mark_disable_trial(input int delay);
    localparam logic [39:0] MeasBase = 40'h02_0000;
    longint unsigned first;
    longint unsigned off_done;
    longint unsigned on_done;
    longint unsigned accepted[$];
    logic [31:0] index;
    logic [255:0] record;
    string what = $sformatf("disable %0d cycles after sample 0", delay);

    mem.clear_region(MeasBase, 32 * 16);
    time_mark = 1'b0;
    obs_record_strobes = 1'b0;
    do_reset(10);
    op_ring(0, MeasBase, 4);
    op_write(REG_CTRL, 32'h1);
    obs_apply("ring setup");
    repeat (10) @(posedge clk);
    obs_strobe_cycle.delete();
    obs_mark_cycle.delete();
    obs_record_strobes = 1'b1;

    // Sample 0, then the disable, which takes effect at the end of the first access cycle
    fe_strobe <= 1'b1;
    @(posedge clk);
    fe_strobe <= 1'b0;
    samples_sent++;
    first = cycle;
    repeat (delay) @(posedge clk);
    obs_write_at(REG_CTRL, 32'h0, off_done);
    repeat (12) @(posedge clk);

    // Enable again and strobe a normal spacing later, with a mark edge two cycles after the strobe
    obs_write_at(REG_CTRL, 32'h1, on_done);
    repeat (8) @(posedge clk);
    obs_strobes_on = 1'b1;
    fork
      mark_strobe_loop();
      begin
        repeat (3) @(negedge clk);
        time_mark = 1'b1;
        repeat (3) @(negedge clk);
        time_mark = 1'b0;
        repeat (40) @(posedge clk);
        obs_strobes_on = 1'b0;
      end
    join
    repeat (20) @(posedge clk);
    obs_record_strobes = 1'b0;

    foreach (obs_strobe_cycle[k]) if (obs_strobe_cycle[k] > on_done) accepted.push_back(obs_strobe_cycle[k]);
    if (obs_strobe_cycle.size() == 0 || obs_strobe_cycle[0] != first || accepted.size() < 2 ||
        obs_mark_cycle.size() != 1 || obs_mark_cycle[0] != accepted[0] + 2)
      fail($sformatf("%s: strobes %p, marks %p, second enable done in cycle %0d", what, obs_strobe_cycle,
                     obs_mark_cycle, on_done));
    $display("[%0t] %s: sample 0 in cycle %0d, disable done in cycle %0d, enable done in cycle %0d, mark at %0d", $time,
             what, first, off_done, on_done, obs_mark_cycle.size() > 0 ? obs_mark_cycle[0] : 0);
    obs_check(REG_SAMPLE_LO, 32'(accepted.size()), 32'hFFFF_FFFF, {what, ": SAMPLE_LO"});
    obs_ring_wait(0, 1, 5_000, index);
    record = ring_record(MeasBase, 0);
    if (index[16:0] != 17'd1 || record[7:0] != 8'h03 || record[63:32] != 32'd0 || record[64+:48] != 48'd0 ||
        record[128+:16] != 16'd2)
      fail($sformatf("%s: %0d records, the first %h, expected mark 0 at index 0 and offset 2", what, index[16:0],
                     record));
  endtask

  // Time marks and epoch ticks right after a front-end enable that followed ignored strobes, and after a disable
  // that discarded sample 0
  task automatic obs_mark_enable();
    for (int trial = 0; trial < 2; trial++) begin
      mark_enable_trial(32'h1, -1);
      mark_enable_trial(32'h5, 0);
      mark_enable_trial(32'h5, 1);
      mark_enable_trial(32'h5, 2);
    end
    for (int delay = 0; delay <= 6; delay++) mark_disable_trial(delay);
    $display("[%0t] obs_mark_enable done", $time);
  endtask

  // Dropped ticks whose epoch record is loaded in the cycle of the drop, from the drop monitor
  int obs_drop_at_load = 0;

  // A second tick 1 to 16 cycles after the first, with no channel running. A dropped tick is reported once,
  // in the epoch record or in MEAS_STATUS[1] until the next epoch record carries it.
  task automatic obs_drop_load();
    localparam logic [39:0] MeasBase = 40'h02_0000;
    logic [31:0] raw;
    logic [31:0] status;
    logic [31:0] index;
    logic [255:0] first;
    logic [255:0] second;
    string outcome_name[3] = '{"in the epoch record", "in MEAS_STATUS", "accepted"};
    int outcome;
    int phase = 0;
    int outcomes[3] = '{0, 0, 0};
    obs_drop_at_load = 0;
    for (int gap = 1; gap <= 16; gap++) begin
      mem.clear_region(MeasBase, 32 * 16);
      do_reset(5);
      op_ring(0, MeasBase, 4);
      op_write(REG_CTRL, 32'h5);
      obs_apply("drop sweep setup");
      repeat (20) @(posedge clk);

      // Ticks in cycles t and t + gap
      epoch_tick <= 1'b1;
      @(posedge clk);
      epoch_tick <= 1'b0;
      repeat (gap - 1) @(posedge clk);
      epoch_tick <= 1'b1;
      @(posedge clk);
      epoch_tick <= 1'b0;
      repeat (200) @(posedge clk);

      obs_read(REG_IRQ_RAW, raw);
      obs_read(REG_MEAS_STATUS, status);
      obs_read(REG_RING0 + RING_WR, index);
      first = ring_record(MeasBase, 0);
      second = ring_record(MeasBase, 1);
      if (first[7:0] != 8'h01 || first[63:32] != 32'd0)
        fail($sformatf("gap %0d: first record %h, expected epoch 0", gap, first));
      if (status[0]) fail($sformatf("gap %0d: MEAS_STATUS %h, epoch still open", gap, status));
      if (!raw[2]) begin
        outcome = 2;
        if (index[16:0] != 17'd2 || first[8] || second[7:0] != 8'h01 || second[63:32] != 32'd1 || second[8] ||
            status[1])
          fail($sformatf("gap %0d: tick not dropped, but %0d records, %h and %h, MEAS_STATUS %h", gap, index[16:0],
                         first, second, status));
      end else begin
        outcome = first[8] ? 0 : 1;
        if (index[16:0] != 17'd1) fail($sformatf("gap %0d: tick dropped, but %0d records", gap, index[16:0]));
        if (first[8] == status[1])
          fail($sformatf("gap %0d: dropped tick in the record %0d times and in MEAS_STATUS %0d times, expected once",
                         gap, first[8], status[1]));

        // The next epoch record carries a flag left in MEAS_STATUS and clears it
        pulse_epoch_tick();
        repeat (200) @(posedge clk);
        obs_read(REG_MEAS_STATUS, status);
        obs_read(REG_RING0 + RING_WR, index);
        second = ring_record(MeasBase, 1);
        if (index[16:0] != 17'd2 || second[7:0] != 8'h01 || second[63:32] != 32'd1 || second[8] != (outcome == 1) ||
            status[1])
          fail($sformatf("gap %0d: after a third tick %0d records, second %h (bit 8 expected %0d), MEAS_STATUS %h", gap,
                         index[16:0], second, outcome == 1, status));
      end
      $display("[%0t] gap %0d: second tick %s", $time, gap, outcome_name[outcome]);
      if (outcome < phase) fail($sformatf("gap %0d: second tick %s after a shorter gap gave %s", gap,
                                          outcome_name[outcome], outcome_name[phase]));
      phase = outcome;
      outcomes[outcome]++;
    end
    $display("[%0t] %0d gaps with the drop in the record, %0d in MEAS_STATUS, %0d accepted, %0d drops in the load cycle",
             $time, outcomes[0], outcomes[1], outcomes[2], obs_drop_at_load);
    if (outcomes[0] == 0 || outcomes[2] == 0) fail("the sweep did not span the open epoch");
    if (obs_drop_at_load == 0) fail("no tick was dropped in the cycle in which its epoch record was loaded");
    $display("[%0t] obs_drop_load done", $time);
  endtask

  // AGC statistics model: counts of the open window, expected windows in order
  bit agc_on = 1'b0;
  int agc_bits = 4;
  int agc_log2w = 16;
  int agc_count_i[8];
  int agc_count_q[8];
  int agc_filled = 0;
  int agc_windows = 0;
  int agc_pulses = 0;
  logic [167:0] agc_expect_i[$];
  logic [167:0] agc_expect_q[$];
  logic [167:0] agc_last_i = '0;
  logic [167:0] agc_last_q = '0;

  function automatic int agc_level(input logic [3:0] raw, input int bits);
    int x = int'(raw) & ((1 << bits) - 1);
    if (x >= (1 << (bits - 1))) x -= 1 << bits;
    return x >= 0 ? x : -x - 1;
  endfunction

  function automatic logic [63:0] agc_port(input logic [167:0] counts, input int log2w);
    logic [63:0] port = '0;
    for (int k = 0; k < 8; k++) begin
      int value;
      value = int'(counts[21*k+:21]) >> (log2w - 8);
      port[8*k+:8] = 8'(value > 255 ? 255 : value);
    end
    return port;
  endfunction

  // Discard the open window, the next accepted sample starts a new one
  task automatic agc_restart();
    foreach (agc_count_i[k]) begin
      agc_count_i[k] = 0;
      agc_count_q[k] = 0;
    end
    agc_filled = 0;
  endtask

  // Count every accepted sample, close windows, and check the ports when agc_valid pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      agc_restart();
      agc_expect_i.delete();
      agc_expect_q.delete();
    end else begin
      if (agc_on && fe_strobe) begin
        agc_count_i[agc_level(fe_i, agc_bits)]++;
        agc_count_q[agc_level(fe_q, agc_bits)]++;
        agc_filled++;
        if (agc_filled == (1 << agc_log2w)) begin
          logic [167:0] counts_i;
          logic [167:0] counts_q;
          for (int k = 0; k < 8; k++) begin
            counts_i[21*k+:21] = 21'(agc_count_i[k]);
            counts_q[21*k+:21] = 21'(agc_count_q[k]);
          end
          agc_expect_i.push_back(counts_i);
          agc_expect_q.push_back(counts_q);
          agc_last_i = counts_i;
          agc_last_q = counts_q;
          agc_windows++;
          agc_restart();
        end
      end
      // Check the ports only while the AGC test has armed the model, other tests leave the AGC running
      if (agc_valid && agc_on) begin
        agc_pulses++;
        if (agc_expect_i.size() == 0) fail("agc_valid with no window completed in the model");
        else begin
          // Assign the expected window apart from the declaration. Variables of an always block are static,
          // so an initializer would run once at time zero and never pop the queue.
          logic [167:0] want_i;
          logic [167:0] want_q;
          want_i = agc_expect_i.pop_front();
          want_q = agc_expect_q.pop_front();
          if (agc_i_hist !== agc_port(want_i, agc_log2w) || agc_q_hist !== agc_port(want_q, agc_log2w))
            fail($sformatf("AGC window %0d: ports I %h Q %h, model I %h Q %h", agc_pulses, agc_i_hist, agc_q_hist,
                           agc_port(want_i, agc_log2w), agc_port(want_q, agc_log2w)));
          else if (agc_pulses <= 3 || agc_pulses % 4 == 0)
            $display("[%0t] AGC window %0d: ports I %h Q %h match the model", $time, agc_pulses, agc_i_hist, agc_q_hist);
        end
      end
    end
  end

  // Write an AGC or front-end setting with the strobes stopped, and restart the model's window
  task automatic agc_setup(input int bits, input int log2w, input bit enable);
    repeat (30) @(posedge clk);
    agc_on = 1'b0;
    op_write(REG_CTRL, 32'h0);
    op_write(REG_FE_CFG, 32'(bits - 2));
    op_write(REG_AGC_CFG, 32'(log2w));
    if (enable) op_write(REG_CTRL, 32'h1);
    obs_apply("AGC setup");
    agc_bits = bits;
    agc_log2w = log2w;
    agc_restart();
    agc_on = enable;
    repeat (5) @(posedge clk);
  endtask

  // Samples with gaps from min_gap to max_gap cycles, random or at full scale
  task automatic agc_drive(input int count, input int min_gap, input int max_gap, input bit full_scale);
    for (int n = 0; n < count; n++) begin
      fe_strobe <= 1'b1;
      if (full_scale) begin
        fe_i <= 4'(n[0] ? (1 << (agc_bits - 1)) - 1 : 1 << (agc_bits - 1)) | 4'($urandom) << agc_bits;
        fe_q <= 4'(n[0] ? 1 << (agc_bits - 1) : (1 << (agc_bits - 1)) - 1) | 4'($urandom) << agc_bits;
      end else begin
        fe_i <= 4'($urandom);
        fe_q <= 4'($urandom);
      end
      @(posedge clk);
      fe_strobe <= 1'b0;
      repeat ($urandom_range(max_gap, min_gap) - 1) @(posedge clk);
    end
  endtask

  // Registers against the model after the last window has settled
  task automatic agc_check_registers(input string when);
    logic [31:0] first;
    logic [31:0] data;
    repeat (40) @(posedge clk);
    if (agc_pulses != agc_windows) fail($sformatf("%s: %0d agc_valid pulses, %0d windows in the model", when, agc_pulses, agc_windows));
    obs_read(REG_AGC_STATUS, first);
    if (first[15:0] != 16'(agc_windows)) fail($sformatf("%s: AGC_STATUS %0d, model %0d windows", when, first[15:0], agc_windows));
    for (int k = 0; k < 8; k++) begin
      obs_check(REG_AGC_I_HIST0 + 16'(4 * k), 32'(agc_last_i[21*k+:21]), 32'h001F_FFFF, $sformatf("%s: AGC_I_HIST%0d", when, k));
      obs_check(REG_AGC_Q_HIST0 + 16'(4 * k), 32'(agc_last_q[21*k+:21]), 32'h001F_FFFF, $sformatf("%s: AGC_Q_HIST%0d", when, k));
    end
    obs_check(REG_AGC_STATUS, first, 32'h0000_FFFF, $sformatf("%s: AGC_STATUS after the histogram reads", when));
  endtask

  // AGC histograms on the ports and over APB against the model of the specification
  task automatic obs_agc();
    logic [31:0] data;
    logic err;
    do_reset(10);
    agc_windows = 0;
    agc_pulses = 0;
    obs_access(1'b0, REG_AGC_CFG, 32'h0, 4'h0, data, err);
    if (!err && data[4:0] != 5'd16) fail($sformatf("AGC_CFG %h after reset, expected 16", data));
    if (!err) obs_access(1'b1, REG_AGC_CFG, 32'd8, 4'hF, data, err);
    if (err) begin
      known("AGC_CFG answered with pslverr, the AGC statistics of the specification are not in the design");
      return;
    end
    if (agc_i_hist !== '0 || agc_q_hist !== '0) fail("AGC ports not zero after reset");

    // Shortest window at every input width, random gaps down to one cycle, then a full-scale window
    for (int bits = 2; bits <= 4; bits++) begin
      agc_setup(bits, 8, 1'b1);
      agc_drive(3 * 256, 1, 40, 1'b0);
      agc_drive(256, 12, 14, 1'b1);
      agc_drive(40, 1, 40, 1'b0);
      agc_check_registers($sformatf("%0d-bit input", bits));
    end

    // A partial window is discarded by a width change and by a disable
    agc_drive(100, 12, 20, 1'b0);
    agc_setup(3, 9, 1'b1);
    agc_drive(2 * 512 + 17, 12, 16, 1'b0);
    agc_check_registers("after a width change");

    // Longest window once: one strobe every cycle, which the front end accepts and counts
    agc_setup(4, 20, 1'b1);
    fe_strobe <= 1'b1;
    for (int n = 0; n < (1 << 20) + 8; n++) begin
      fe_i <= 4'($urandom);
      fe_q <= 4'($urandom);
      @(posedge clk);
    end
    fe_strobe <= 1'b0;
    agc_check_registers("window of 2^20 samples");

    // Reset in the middle of a window, then a read in the first cycle after it
    agc_setup(4, 8, 1'b1);
    agc_drive(100, 12, 20, 1'b0);
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    agc_on = 1'b0;
    obs_read(REG_AGC_CFG, data);
    if (data[4:0] != 5'd16) fail($sformatf("AGC_CFG %h in the first access after reset, expected 16", data));
    obs_check(REG_AGC_STATUS, 32'h0, 32'hFFFF_FFFF, "AGC_STATUS after reset");
    obs_check(REG_AGC_I_HIST0, 32'h0, 32'hFFFF_FFFF, "AGC_I_HIST0 after reset");
    if (agc_i_hist !== '0 || agc_q_hist !== '0) fail("AGC ports not zero after the reset in a window");
    $display("[%0t] obs_agc done, %0d windows", $time, agc_windows);
  endtask

  // Navigation sources by their own causes: channels in hold mode on a synthetic signal with a 128-chip code
  // at 60/256 chip per sample (546.13 samples per period) and alternating data bits of 20 periods. The bit edge
  // lies at period 0 mod 20 and moves to 10 mod 20 at period NavMovePeriod, where the sign does not change.
  localparam logic [39:0] NavBadBase = 40'h0A_0000;
  localparam logic [63:0] NavCodeFreq = 64'h3C00_0000_0000_0000;
  localparam int NavChannels = 4;
  localparam longint NavMovePeriod = 70;
  logic [127:0] nav_code;
  // obs_irq_drop_short and rules_nav_order send the code times the three-chip secondary code of slot 1 (mask 0x1,
  // index 0 at the channels' start) without data bits. A two-chip code would never lock without data, because its
  // shift by one chip is its inverse.
  localparam int NavSecLen = 3;
  localparam logic [31:0] NavSecMask = 32'h1;
  bit nav_sec = 1'b0;
  bit nav_on = 1'b0;
  longint nav_start = -1;

  function automatic void nav_sample(input longint n, output logic [3:0] i, output logic [3:0] q);
    longint pos;
    longint period;
    longint bit_index;
    q = n[0] ? 4'hF : 4'h0;
    if (nav_start < 0 || n < nav_start) begin
      i = 4'($urandom);
      return;
    end
    pos = (n - nav_start) * 60;
    period = pos >>> 15;
    bit_index = (period - (period >= NavMovePeriod ? 10 : 0)) / 20;
    i = (nav_code[(pos >>> 8) % 128] ^ (nav_sec ? NavSecMask[period%NavSecLen] : bit_index[0])) ? 4'h8 : 4'h7;
  endfunction

  function automatic longint nav_period();
    if (nav_start < 0 || longint'(samples_sent) < nav_start) return -1;
    return ((longint'(samples_sent) - nav_start) * 60) >>> 15;
  endfunction

  // Strobe the synthetic signal every 12 cycles until stopped
  task automatic nav_strobe_loop();
    logic [3:0] i;
    logic [3:0] q;
    while (nav_on) begin
      nav_sample(longint'(samples_sent), i, q);
      fe_strobe <= 1'b1;
      fe_i <= i;
      fe_q <= q;
      @(posedge clk);
      fe_strobe <= 1'b0;
      samples_sent++;
      repeat (11) @(posedge clk);
    end
  endtask

  task automatic nav_resume();
    nav_on = 1'b1;
    fork
      nav_strobe_loop();
    join_none
  endtask

  task automatic nav_pause();
    nav_on = 1'b0;
    repeat (40) @(posedge clk);
  endtask

  // Start a channel in hold mode on slot 1 with one-period prompts at the signal's code phase 0
  function automatic void op_nav_start(input int ch, input longint start);
    op_write(ch_reg(ch, 16'h04), 32'h0000_0107);
    op_write(ch_reg(ch, 16'h08), 32'h0000_8040);
    for (int offset = 16'h0C; offset <= 16'h24; offset += 4) op_write(ch_reg(ch, 16'(offset)), 32'h0);
    op_write(ch_reg(ch, 16'h28), 32'(start));
    op_write(ch_reg(ch, 16'h2C), 32'(start >> 32));
    op_write(ch_reg(ch, 16'h30), NavCodeFreq[31:0]);
    op_write(ch_reg(ch, 16'h34), NavCodeFreq[63:32]);
    op_write(ch_reg(ch, CH_CTRL), 32'h1);
  endfunction

  // Poll a bit of a register every step cycles, with the signal running
  task automatic nav_wait_bit(input logic [15:0] addr, input int index, input int limit, input string what);
    logic [31:0] data;
    int waited = 0;
    obs_read(addr, data);
    while (!data[index] && waited < limit) begin
      repeat (5000) @(posedge clk);
      waited += 5000;
      obs_read(addr, data);
    end
    if (!data[index]) fail($sformatf("%s not seen within %0d cycles, register %h reads %h", what, limit, addr, data));
    else $display("[%0t] %s at code period %0d", $time, what, nav_period());
  endtask

  // Sources 17 and 10, and with drop set source 13: sync, a moved edge, a loss that closes the partial groups
  // into records, an error response that halts the ring, and full FIFOs behind the halted ring
  task automatic obs_irq_nav(input bit drop);
    logic [31:0] data;
    logic [31:0] index;
    int dropped;
    do_reset(10);
    nav_code = {$urandom, $urandom, $urandom, $urandom};
    op_write(REG_CODE_SLOT, 32'h1);
    for (int w = 0; w < 4; w++) op_write(16'h204, nav_code[32*w+:32]);
    op_write(REG_CODE_LEN, 32'd128);
    mem.error_addr.delete();
    mem.error_addr.push_back(NavBadBase);
    op_ring(1, NavBadBase, 4);
    op_write(REG_SYNC_CFG, 32'h0000_0F01);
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
    $display("[%0t] %0d channels start at sample %0d, bit sync lead 1, edge moves at period %0d", $time, NavChannels,
             nav_start, NavMovePeriod);

    // Bit sync, then the loss after the edge has moved
    nav_wait_bit(ch_reg(0, CH_STATUS), 11, 1_500_000, "bit sync on channel 0");
    nav_wait_bit(REG_IRQ_RAW, 17, 4_000_000, "symbol sync lost (source 17)");
    nav_wait_bit(REG_IRQ_RAW, 10, 400_000, "navigation ring halted (source 10)");
    nav_pause();
    for (int ch = 0; ch < NavChannels; ch++) begin
      obs_read(ch_reg(ch, CH_STATUS), data);
      $display("[%0t] channel %0d status %h", $time, ch, data);
      if (!data[13] || !data[5]) fail($sformatf("channel %0d status %h, expected active with the loss flag", ch, data));
    end
    obs_read(REG_RING0 + 16'(32 * 1) + RING_STATUS, data);
    obs_read(REG_RING0 + 16'(32 * 1) + RING_WR, index);
    if (!data[0] || index[16:0] != 0)
      fail($sformatf("navigation ring status %h, write index %0d, expected halted at 0", data, index[16:0]));
    if (mem.bursts_written == 0) fail("no navigation record reached the memory");
    if (!drop) begin
      obs_irq_check(17, "symbol synchronization lost");
      obs_irq_check(10, "navigation ring halted");
      $display("[%0t] obs_irq_sync done", $time);
      return;
    end

    // Symbols go on behind the halted ring until a channel FIFO overflows
    nav_resume();
    nav_wait_bit(REG_IRQ_RAW, 13, 12_000_000, "navigation symbol dropped (source 13)");
    nav_pause();
    dropped = 0;
    for (int ch = 0; ch < NavChannels; ch++) begin
      obs_read(ch_reg(ch, CH_STATUS), data);
      $display("[%0t] channel %0d status %h, %0d symbols dropped", $time, ch, data, data[31:24]);
      dropped += int'(data[31:24]);
    end
    if (dropped == 0) fail("source 13 raised, but no channel counts a dropped symbol");
    obs_irq_check(13, "navigation symbol dropped");
    $display("[%0t] obs_irq_drop done", $time);
  endtask

  // obs_irq_drop_short, the CI twin of obs_irq_drop: the channel FIFOs fill behind the navigation ring halted by
  // an error response until a symbol is dropped (source 13), on a slot with a three-chip secondary code that the
  // signal carries. The prompts follow the signal's secondary chips, secondary sync locks and a symbol ends every
  // three code periods instead of every 20.
  task automatic obs_irq_drop_sec();
    logic [31:0] data;
    logic [31:0] index;
    int dropped = 0;
    do_reset(10);
    nav_sec = 1'b1;
    nav_code = {$urandom, $urandom, $urandom, $urandom};
    op_write(REG_CODE_SLOT, 32'h1);
    for (int w = 0; w < 4; w++) op_write(16'h204, nav_code[32*w+:32]);
    op_write(REG_CODE_LEN, 32'd128);
    op_write(16'h210, 32'(NavSecLen));
    op_write(16'h214, NavSecMask);
    mem.error_addr.delete();
    mem.error_addr.push_back(NavBadBase);
    op_ring(1, NavBadBase, 4);
    // Secondary-code sync on, no mismatch allowed, no loss check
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
    $display("[%0t] %0d channels start at sample %0d on a three-chip secondary code", $time, NavChannels, nav_start);
    nav_wait_bit(REG_IRQ_RAW, 10, 2_000_000, "navigation ring halted (source 10)");
    nav_wait_bit(REG_IRQ_RAW, 13, 4_000_000, "navigation symbol dropped (source 13)");
    nav_pause();
    for (int ch = 0; ch < NavChannels; ch++) begin
      obs_read(ch_reg(ch, CH_STATUS), data);
      $display("[%0t] channel %0d status %h, secondary-code lock %0d, %0d symbols dropped", $time, ch, data, data[12],
               data[31:24]);
      dropped += int'(data[31:24]);
    end
    obs_read(REG_RING0 + 16'(32 * 1) + RING_STATUS, data);
    obs_read(REG_RING0 + 16'(32 * 1) + RING_WR, index);
    if (!data[0] || index[16:0] != 0)
      fail($sformatf("navigation ring status %h, write index %0d, expected halted at 0", data, index[16:0]));
    if (dropped == 0) fail("source 13 raised, but no channel counts a dropped symbol");
    obs_irq_check(13, "navigation symbol dropped");
    nav_sec = 1'b0;
    $display("[%0t] obs_irq_drop_short done", $time);
  endtask

  `include "tests_cov.svh"

  task automatic run_obs_test(input string name, output bit handled);
    handled = 1'b1;
    case (name)
      "obs_boc16k_width", "obs_boc16k_power", "obs_boc_two", "obs_boc_ssb_lo", "obs_boc_ssb_hi", "obs_boc_dsb",
      "obs_ca_r32", "obs_boc_r8", "obs_boc_r32":
      obs_search();
      "obs_reset": obs_reset();
      "obs_reset_min": obs_reset_min();
      "obs_irq": obs_irq();
      "obs_irq_sync": obs_irq_nav(1'b0);
      "obs_irq_drop": obs_irq_nav(1'b1);
      "obs_irq_drop_short": obs_irq_drop_sec();
      "obs_overrun": obs_overrun();
      "obs_time_mark": obs_time_mark();
      "obs_mark_enable": obs_mark_enable();
      "obs_drop_load": obs_drop_load();
      "obs_agc": obs_agc();
      "obs_fine_boc_r2": obs_fine_boc_r2();
      "obs_fine_abort": obs_fine_abort();
      default: handled = 1'b0;
    endcase
  endtask
