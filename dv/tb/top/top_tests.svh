// Top-level test cases

  // Keep every output quiet in each cycle after a clock edge with rst_n low, the first cycle after reset included
  logic reset_edge = 1'b0;
  always @(posedge clk) begin
    if (reset_edge) begin
      if (m_axi_awvalid || m_axi_wvalid) fail("AXI valid asserted after a reset edge");
      if (s_apb_pready) fail("PREADY high after a reset edge");
      if (irq) fail("irq high after a reset edge");
    end
    reset_edge <= !rst_n;
  end

  // Check the fixed AXI id
  always @(negedge clk) begin
    if (rst_n && cycle > 2) begin
      if (m_axi_awvalid && m_axi_awid !== 4'd0) fail($sformatf("AWID %h, expected 0", m_axi_awid));
    end
  end

  // Count AXI traffic for the reset tests
  int aw_accepted = 0;
  always @(posedge clk) if (rst_n && m_axi_awvalid && m_axi_awready) aw_accepted <= aw_accepted + 1;

  // Register reset values and read-write registers
  typedef struct {
    logic [15:0] addr;
    logic [31:0] mask;
  } reg_field_t;

  task automatic check_reset_values(input string when);
    logic [31:0] data;
    apb_check(REG_CTRL, 32'h0, 32'hFFFF_FFFF, {"CTRL ", when});
    apb_check(REG_IRQ_RAW, 32'h0, 32'hFFFF_FFFF, {"IRQ_RAW ", when});
    apb_check(REG_IRQ_ENABLE, 32'h0, 32'hFFFF_FFFF, {"IRQ_ENABLE ", when});
    apb_check(REG_IRQ_STATUS, 32'h0, 32'hFFFF_FFFF, {"IRQ_STATUS ", when});
    apb_check(REG_FE_CFG, 32'h0, 32'hFFFF_FFFF, {"FE_CFG ", when});
    apb_check(REG_FE_IF_FREQ, 32'h0, 32'hFFFF_FFFF, {"FE_IF_FREQ ", when});
    apb_check(REG_SAMPLE_LO, 32'h0, 32'hFFFF_FFFF, {"SAMPLE_LO ", when});
    apb_check(REG_SAMPLE_HI, 32'h0, 32'hFFFF_FFFF, {"SAMPLE_HI ", when});
    apb_check(REG_SNAP_STATUS, 32'h0, 32'hFFFF_FFFF, {"SNAP_STATUS ", when});
    apb_check(REG_SRCH_STATUS, 32'h0, 32'hFFFF_FFFF, {"SRCH_STATUS ", when});
    apb_check(REG_SRCH_CYCLES, 32'h0, 32'hFFFF_FFFF, {"SRCH_CYCLES ", when});
    apb_check(REG_MEAS_STATUS, 32'h0, 32'hFFFF_FFFF, {"MEAS_STATUS ", when});
    apb_check(REG_EPOCH_COUNT, 32'h0, 32'hFFFF_FFFF, {"EPOCH_COUNT ", when});
    apb_check(REG_OVERRUN_LO, 32'h0, 32'hFFFF_FFFF, {"OVERRUN_LO ", when});
    apb_check(REG_OVERRUN_HI, 32'h0, 32'hFFFF_FFFF, {"OVERRUN_HI ", when});
    apb_check(REG_CODE_STATUS, 32'h0, 32'hFFFF_FFFF, {"CODE_STATUS ", when});
    apb_check(REG_OWN_FREE_LO, 32'hFFFF_FFFF, 32'hFFFF_FFFF, {"OWN_FREE_LO ", when});
    apb_check(REG_OWN_FREE_HI, 32'h0000_FFFF, 32'h0000_FFFF, {"OWN_FREE_HI ", when});
    apb_check(REG_OWN_FINE_LO, 32'h0, 32'hFFFF_FFFF, {"OWN_FINE_LO ", when});
    apb_check(REG_OWN_HOST_LO, 32'h0, 32'hFFFF_FFFF, {"OWN_HOST_LO ", when});
    apb_check(REG_OWN_HOST_HI, 32'h0, 32'h0000_FFFF, {"OWN_HOST_HI ", when});
    for (int ring = 0; ring < 3; ring++) begin
      for (int offset = 0; offset <= 16'h18; offset += 4) begin
        apb_check(REG_RING0 + 16'(32 * ring + offset), 32'h0, 32'hFFFF_FFFF,
                  $sformatf("ring %0d register +%02h %s", ring, offset, when));
      end
    end
    apb_check(REG_CH0 + CH_STATUS, 32'h0, 32'hFFFF_FFFF, {"CH_STATUS of channel 0 ", when});
    apb_check(REG_CH0 + 16'(47 * 64) + CH_STATUS, 32'h0, 32'hFFFF_FFFF, {"CH_STATUS of channel 47 ", when});
  endtask

  // Write two complementary patterns to every read-write register and read them back
  task automatic check_read_write();
    reg_field_t fields[$];
    logic [31:0] patterns[2] = '{32'hA5C3_5A3C, 32'h5A3C_A5C3};
    fields.push_back('{16'h008, 32'h0000_0007});
    fields.push_back('{16'h014, 32'h0003_FFFF});
    fields.push_back('{16'h020, 32'h0000_00F3});
    fields.push_back('{16'h024, 32'hFFFF_FFFF});
    fields.push_back('{16'h030, 32'h0000_000F});
    fields.push_back('{16'h034, 32'hFFFF_FFFF});
    fields.push_back('{16'h038, 32'hFFFF_FFFF});
    fields.push_back('{16'h060, 32'h0F1F_FFFF});
    fields.push_back('{16'h064, 32'hFFFF_FFFF});
    fields.push_back('{16'h068, 32'hFFFF_FFFF});
    fields.push_back('{16'h06C, 32'h0000_00FF});
    fields.push_back('{16'h070, 32'h0000_FFFF});
    fields.push_back('{16'h074, 32'hFFFF_FFFF});
    fields.push_back('{16'h078, 32'h0000_3FFF});
    fields.push_back('{16'h07C, 32'hFFFF_FFFF});
    fields.push_back('{16'h080, 32'h0000_FFFF});
    for (int m = 0; m < 4; m++) fields.push_back('{16'h084 + 16'(4 * m), 32'h3FFF_3FFF});
    fields.push_back('{16'h0A0, 32'hFFFF_FFFF});
    fields.push_back('{16'h0A4, 32'hFFFF_FFFF});
    fields.push_back('{16'h0B0, 32'h03FF_FFFF});
    fields.push_back('{16'h0B4, 32'h0000_FFFF});
    fields.push_back('{16'h0B8, 32'h0000_FFFF});
    fields.push_back('{16'h0BC, 32'hFFFF_FFFF});
    fields.push_back('{16'h0C0, 32'hFFFF_FFFF});
    fields.push_back('{16'h0C4, 32'hFFFF_FFFF});
    fields.push_back('{16'h0C8, 32'hFFFF_FFFF});
    fields.push_back('{16'h0F0, 32'h1FFC_0F7F});
    for (int k = 0; k < 32; k++) fields.push_back('{16'h100 + 16'(4 * k), (k % 8 < 3) ? 32'h3FFF_FFFF : 32'hFFFF_FFFF});
    for (int ring = 0; ring < 3; ring++) begin
      fields.push_back('{REG_RING0 + 16'(32 * ring) + RING_BASE_LO, 32'hFFFF_FFE0});
      fields.push_back('{REG_RING0 + 16'(32 * ring) + RING_BASE_HI, 32'h0000_00FF});
      fields.push_back('{REG_RING0 + 16'(32 * ring) + RING_RD, 32'h0001_FFFF});
    end
    fields.push_back('{16'h200, 32'h0000_003F});
    foreach (patterns[p]) begin
      foreach (fields[f]) apb_write(fields[f].addr, patterns[p]);
      foreach (fields[f]) apb_check(fields[f].addr, patterns[p], fields[f].mask, "read-write register");
    end

    // All ones read back as the defined bits only
    foreach (fields[f]) apb_write(fields[f].addr, 32'hFFFF_FFFF);
    foreach (fields[f]) apb_check(fields[f].addr, fields[f].mask, 32'hFFFF_FFFF, "read-write register after all ones");

    // Ring size over its whole range
    for (int size = 0; size <= 16; size += 4) begin
      apb_write(REG_RING0 + RING_SIZE, 32'(size));
      apb_check(REG_RING0 + RING_SIZE, 32'(size), 32'h0000_001F, "RING_SIZE");
    end

    // Code length and subcarrier flag of a slot that no channel uses
    apb_write(REG_CODE_SLOT, 32'd5);
    apb_write(REG_CODE_LEN, 32'h0001_03E8);
    apb_check(REG_CODE_LEN, 32'h0001_03E8, 32'h0001_1FFF, "CODE_LEN");
    apb_expect_error(1'b1, REG_CODE_LEN, 32'd127, "code length below the range");
    apb_expect_error(1'b1, REG_CODE_LEN, 32'd4093, "code length above the range");
    apb_check(REG_CODE_LEN, 32'h0001_03E8, 32'h0001_1FFF, "CODE_LEN after refused writes");
    apb_write(16'h210, 32'd100);
    apb_check(16'h210, 32'd100, 32'h0000_007F, "CODE_SEC_LEN");
    apb_write(REG_CTRL, 32'h0);
    apb_write(REG_IRQ_ENABLE, 32'h0);
    $display("[%0t] read-write registers checked", $time);
  endtask

  // Byte strobes on a plain register
  task automatic check_strobes();
    logic [31:0] data;
    logic [31:0] expected_value;
    logic err;
    apb_write(REG_FE_IF_FREQ, 32'h1234_5678);
    expected_value = 32'h1234_5678;
    for (int strb = 0; strb < 16; strb++) begin
      logic [31:0] value = 32'hA0B1_C2D3 ^ {4{8'(strb * 17)}};
      apb_access(1'b1, REG_FE_IF_FREQ, value, 4'(strb), data, err);
      if (err) fail($sformatf("strobed write %b answered with pslverr", 4'(strb)));
      for (int b = 0; b < 4; b++) if (strb[b]) expected_value[8*b+:8] = value[8*b+:8];
      apb_check(REG_FE_IF_FREQ, expected_value, 32'hFFFF_FFFF, $sformatf("FE_IF_FREQ after strobe %b", 4'(strb)));
    end
    $display("[%0t] byte strobes checked", $time);
  endtask

  // Unmapped addresses and read-only registers
  task automatic check_errors();
    logic [31:0] prior_value;
    logic [15:0] unmapped[$] = '{16'h001C, 16'h005C, 16'h00AC, 16'h00CC, 16'h00DC, 16'h00EC, 16'h00F4,
                                 16'h00FC, 16'h019C, 16'h01BC, 16'h01DC, 16'h01E0, 16'h0228, 16'h0F28, 16'h0F2C,
                                 16'h0E00, 16'h1C00, 16'h1FFC, 16'h7FFC, 16'hFFFC};
    logic [15:0] read_only[$] = '{REG_ID, REG_BUILD, REG_VERSION, REG_SAMPLE_LO, REG_SAMPLE_HI, REG_SNAP_STATUS,
                                  REG_SNAP_TAG_EPOCH, REG_SNAP_TAG_SAMPLE_LO, REG_SNAP_TAG_SAMPLE_HI,
                                  REG_SNAP_TAG_PHASE, REG_SRCH_STATUS, REG_SRCH_CYCLES, REG_MEAS_STATUS,
                                  REG_EPOCH_COUNT, REG_LANE_BUSY, REG_RING0 + RING_WR, REG_RING0 + RING_STATUS,
                                  16'h01CC, 16'h01D8, REG_CODE_STATUS, REG_OWN_FREE_LO, REG_OWN_FREE_HI,
                                  REG_OWN_FINE_LO, 16'h0F1C, REG_OWN_HOST_LO, REG_OWN_HOST_HI,
                                  REG_CH0 + CH_STATUS, REG_CH0 + 16'h3C};
    foreach (unmapped[k]) begin
      apb_expect_error(1'b0, unmapped[k], 32'h0, "unmapped address");
      apb_expect_error(1'b1, unmapped[k], 32'hFFFF_FFFF, "unmapped address");
    end
    foreach (read_only[k]) begin
      apb_read(read_only[k], prior_value);
      apb_expect_error(1'b1, read_only[k], ~prior_value, "read-only register");
      if (read_only[k] != REG_LANE_BUSY)
        apb_check(read_only[k], prior_value, 32'hFFFF_FFFF, "read-only register after a refused write");
    end
    $display("[%0t] unmapped and read-only addresses checked", $time);
  endtask

  // A command starts only when the byte that holds its go bit is written
  task automatic check_partial_commands();
    logic [31:0] data;
    logic err;
    apb_write(REG_SRCH_CFG, 32'h0);
    apb_access(1'b1, REG_SRCH_CTRL, 32'h0000_0001, 4'b1110, data, err);
    if (err) fail("SRCH_CTRL write without byte 0 answered with pslverr");
    repeat (4) @(posedge clk);
    apb_check(REG_SRCH_STATUS, 32'h0, 32'hFFFF_FFFF, "SRCH_STATUS after a go without its byte");

    // The configuration is out of range, so a go with byte 0 is refused and counts no search
    apb_access(1'b1, REG_SRCH_CTRL, 32'h0000_0001, 4'b0001, data, err);
    repeat (4) @(posedge clk);
    apb_read(REG_SRCH_STATUS, data);
    if (!data[3] || data[0]) fail($sformatf("go with byte 0 and log2 N of 0 not refused, SRCH_STATUS %h", data));
    if (data[31:16] != 0) fail($sformatf("refused search counted, search id %0d", data[31:16]));

    // Every field is in range, but no snapshot has been captured since reset
    apb_write(REG_SRCH_CFG, 32'd8 << 6 | 32'd2 << 10 | 32'd1 << 18);
    apb_write(16'h06C, 32'd4);
    apb_access(1'b1, REG_SRCH_CTRL, 32'h0000_0001, 4'hF, data, err);
    if (err) fail("SRCH_CTRL go without a snapshot answered with pslverr");
    repeat (4) @(posedge clk);
    apb_read(REG_SRCH_STATUS, data);
    if (!data[3] || data[0] || data[31:16] != 0)
      fail($sformatf("go without a snapshot not refused, SRCH_STATUS %h", data));
    apb_read(REG_IRQ_RAW, data);
    if (data[5]) fail($sformatf("go without a snapshot raised the search interrupt, raw %h", data));
    $display("[%0t] go without a snapshot refused", $time);

    apb_access(1'b1, REG_SNAP_CTRL, 32'h8000_0001, 4'b0111, data, err);
    if (err) fail("SNAP_CTRL write without byte 3 answered with pslverr");
    repeat (4) @(posedge clk);
    apb_check(REG_SNAP_STATUS, 32'h0, 32'hFFFF_FFFF, "SNAP_STATUS after a go without its byte");
    $display("[%0t] partial command writes checked", $time);
  endtask

  // Interrupt raw, enable, status and write-one-to-clear, raised by strobes closer than 12 cycles
  task automatic check_interrupts();
    logic [31:0] data;
    apb_write(REG_CTRL, 32'h1);
    @(posedge clk);
    fe_strobe <= 1'b1;
    @(posedge clk);
    fe_strobe <= 1'b0;
    repeat (4) @(posedge clk);
    fe_strobe <= 1'b1;
    @(posedge clk);
    fe_strobe <= 1'b0;
    repeat (8) @(posedge clk);
    apb_read(REG_IRQ_RAW, data);
    if (!data[IRQ_FE_ERROR]) fail($sformatf("strobes 5 cycles apart did not set IRQ_RAW bit 14, raw %h", data));
    if (irq) fail("irq high with no source enabled");
    apb_write(REG_IRQ_ENABLE, 32'(1 << IRQ_FE_ERROR));
    repeat (4) @(posedge clk);
    if (!irq) fail("irq low with the front-end error enabled and set");
    apb_check(REG_IRQ_STATUS, 32'(1 << IRQ_FE_ERROR), 32'hFFFF_FFFF, "IRQ_STATUS");

    // Writing zero clears nothing
    apb_write(REG_IRQ_STATUS, 32'h0);
    apb_check(REG_IRQ_RAW, 32'(1 << IRQ_FE_ERROR), 32'(1 << IRQ_FE_ERROR), "IRQ_RAW after a zero write");
    apb_write(REG_IRQ_STATUS, 32'(1 << IRQ_FE_ERROR));
    repeat (4) @(posedge clk);
    if (irq) fail("irq high after its status bit was cleared");
    apb_check(REG_IRQ_RAW, 32'h0, 32'(1 << IRQ_FE_ERROR), "IRQ_RAW after the clear");

    // Clear through IRQ_RAW as well
    fe_strobe <= 1'b1;
    @(posedge clk);
    fe_strobe <= 1'b0;
    repeat (3) @(posedge clk);
    fe_strobe <= 1'b1;
    @(posedge clk);
    fe_strobe <= 1'b0;
    repeat (8) @(posedge clk);
    if (!irq) fail("irq low after a second front-end error");
    apb_write(REG_IRQ_RAW, 32'(1 << IRQ_FE_ERROR));
    repeat (4) @(posedge clk);
    if (irq) fail("irq high after IRQ_RAW was cleared");
    apb_write(REG_IRQ_ENABLE, 32'h0);
    apb_write(REG_CTRL, 32'h0);
    $display("[%0t] interrupts checked", $time);
  endtask

  // Claim and release, and channel writes refused unless the host owns the channel
  task automatic check_ownership();
    logic [31:0] data;
    logic err;
    apb_write(REG_OWN_CLAIM_LO, 32'h0000_000F);
    apb_write(REG_OWN_CLAIM_HI, 32'h0000_8000);
    apb_check(REG_OWN_HOST_LO, 32'h0000_000F, 32'hFFFF_FFFF, "OWN_HOST_LO after claim");
    apb_check(REG_OWN_HOST_HI, 32'h0000_8000, 32'h0000_FFFF, "OWN_HOST_HI after claim");
    apb_check(REG_OWN_FREE_LO, 32'hFFFF_FFF0, 32'hFFFF_FFFF, "OWN_FREE_LO after claim");
    apb_check(REG_OWN_FREE_HI, 32'h0000_7FFF, 32'h0000_FFFF, "OWN_FREE_HI after claim");
    apb_check(REG_CH0 + 16'(2 * 64) + CH_STATUS, 32'h2, 32'h3, "owner field of channel 2");
    apb_check(REG_CH0 + 16'(47 * 64) + CH_STATUS, 32'h2, 32'h3, "owner field of channel 47");
    apb_write(REG_OWN_RELEASE_LO, 32'h0000_0003);
    apb_check(REG_OWN_HOST_LO, 32'h0000_000C, 32'hFFFF_FFFF, "OWN_HOST_LO after release");
    apb_check(REG_OWN_FREE_LO, 32'hFFFF_FFF3, 32'hFFFF_FFFF, "OWN_FREE_LO after release");

    // Free channel refuses, host channel accepts
    apb_expect_error(1'b1, REG_CH0 + CH_MODE, 32'h0000_0102, "shadow write to a free channel");
    apb_write(REG_CH0 + 16'(2 * 64) + CH_MODE, 32'h0000_0502);
    apb_check(REG_CH0 + 16'(2 * 64) + CH_MODE, 32'h0000_0502, 32'h0000_7FFF, "CH_MODE of channel 2");
    apb_access(1'b1, REG_CH0 + 16'(2 * 64) + CH_MODE, 32'h0000_0000, 4'b0001, data, err);
    apb_check(REG_CH0 + 16'(2 * 64) + CH_MODE, 32'h0000_0500, 32'h0000_7FFF, "CH_MODE after a byte write");
    apb_write(REG_OWN_RELEASE_LO, 32'h0000_000C);
    apb_write(REG_OWN_RELEASE_HI, 32'h0000_8000);
    apb_check(REG_OWN_FREE_LO, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "OWN_FREE_LO after releasing all");
    $display("[%0t] channel ownership checked", $time);
  endtask

  // Front-end enable, sample count and its captured high half
  task automatic check_sample_count();
    apb_write(REG_CTRL, 32'h1);
    sample_period = 13.0;
    drive_samples(100);
    repeat (4) @(posedge clk);
    apb_check(REG_SAMPLE_LO, 32'd100, 32'hFFFF_FFFF, "SAMPLE_LO after 100 samples");
    apb_check(REG_SAMPLE_HI, 32'd0, 32'hFFFF_FFFF, "SAMPLE_HI after 100 samples");
    apb_write(REG_CTRL, 32'h0);
  endtask

  // Epoch records with no active channel, one tick between two strobes
  task automatic epoch_run(input int ticks, input int first_tick_sample, input int tick_interval);
    fork
      drive_samples(longint'(first_tick_sample + ticks * tick_interval + 40));
      begin
        for (int t = 0; t < ticks; t++) begin
          wait (samples_sent == longint'(first_tick_sample + t * tick_interval));
          repeat (5) @(posedge clk);
          pulse_epoch_tick();
        end
      end
    join
  endtask

  task automatic check_epoch_records(input logic [39:0] base, input int count, input int first_tick_sample,
                                     input int tick_interval, input string what);
    logic [255:0] record;
    logic [31:0] first_number;
    for (int k = 0; k < count; k++) begin
      record = ring_record(base, k);
      if (k == 0) begin
        first_number = record[63:32];
        $display("[%0t] first epoch record has epoch number %0d", $time, first_number);
      end
      if (record[7:0] != 8'h01) fail($sformatf("%s record %0d type %h, expected 01", what, k, record[7:0]));
      if (record[63:32] != first_number + 32'(k))
        fail($sformatf("%s record %0d epoch number %0d, expected %0d", what, k, record[63:32], first_number + k));
      if (record[64+:48] != 48'(first_tick_sample + k * tick_interval))
        fail($sformatf("%s record %0d S_e %0d, expected %0d", what, k, record[64+:48],
                       first_tick_sample + k * tick_interval));
      if (record[255:128] != 0) fail($sformatf("%s record %0d channel sets %h, expected none", what, k, record[255:128]));
    end
  endtask

  // A full measurement ring drops and counts records, then wraps once software reads
  task automatic check_ring_full();
    logic [31:0] data;
    logic [31:0] index;
    logic [255:0] record;
    localparam logic [39:0] Base = 40'h04_0000;
    do_reset(5);
    mem.clear_region(Base, 32 * 4);
    ring_setup(0, Base, 1);
    apb_write(REG_CTRL, 32'h5);
    samples_sent = 0;
    epoch_run(4, 30, 60);
    ring_wait(0, 2, 10_000, index);
    repeat (2000) @(posedge clk);
    ring_read(0, RING_WR, index);
    if (index[16:0] != 2) fail($sformatf("ring of two records has write index %0d after four epochs", index[16:0]));
    ring_read(0, RING_STATUS, data);
    if (!data[1] || data[31:16] != 16'd2)
      fail($sformatf("RING_STATUS %h after two records dropped, expected full and a count of 2", data));
    apb_read(REG_IRQ_RAW, data);
    if (!data[12]) fail($sformatf("IRQ_RAW %h lacks the measurement record dropped event", data));
    check_epoch_records(Base, 2, 30, 60, "epoch into a full ring");

    // Reading two records frees the ring, and the next record wraps to slot 0
    apb_write(REG_RING0 + RING_RD, 32'd2);
    epoch_run(1, 350, 60);
    ring_wait(0, 3, 10_000, index);
    if (index[16:0] != 3) fail($sformatf("write index %0d after the ring was read, expected 3", index[16:0]));
    record = ring_record(Base, 0);
    if (record[7:0] != 8'h01 || record[63:32] != 32'd4 || record[64+:48] != 48'd350)
      fail($sformatf("wrapped record %h, expected epoch 4 at sample 350 in slot 0", record));
    ring_read(0, RING_STATUS, data);
    if (data[1] || data[31:16] != 16'd2) fail($sformatf("RING_STATUS %h after the wrap, expected not full, count 2", data));
    apb_write(REG_RING0 + RING_CTRL, 32'h0);
    ring_read(0, RING_STATUS, data);
    if (data[31:16] != 0) fail($sformatf("RING_STATUS %h after disable, expected the drop count cleared", data));
    $display("[%0t] full ring, drop count and wrap checked", $time);
  endtask

  task automatic test_regs();
    logic [31:0] data;
    logic err;
    logic [31:0] index;
    int outstanding_at_reset;

    // Hold an access open during reset
    s_apb_psel = 1'b1;
    s_apb_paddr = REG_ID;
    do_reset(20);

    // Access in the first cycle after reset
    apb_read(REG_ID, data);
    if (data !== 32'h495A4731) fail($sformatf("ID read %h after reset", data));
    apb_read(REG_BUILD, data);
    if (data[0] !== HIGH_DYNAMIC[0]) fail("BUILD register does not report the build");
    if (data[15:8] != 8'd48 || data[23:16] != 8'd8) fail($sformatf("BUILD fields %h", data));
    apb_read(REG_VERSION, data);
    if (data !== 32'h0000_0100) fail($sformatf("VERSION read %h, expected major 1 and minor 0", data));
    check_reset_values("after the first reset");
    $display("[%0t] reset values checked", $time);

    check_read_write();
    check_strobes();
    check_errors();
    check_partial_commands();
    check_interrupts();
    check_ownership();

    // Reset, then samples, epoch records and the sample count from a clean state
    do_reset(5);
    check_sample_count();
    do_reset(5);
    ring_setup(0, 40'h02_0000, 3);
    apb_write(REG_CTRL, 32'h5);
    samples_sent = 0;
    sample_period = 13.0;
    epoch_run(3, 40, 60);
    ring_wait(0, 3, 20_000, index);
    if (index[16:0] != 3) fail($sformatf("measurement ring write index %0d after three epochs", index[16:0]));
    check_epoch_records(40'h02_0000, 3, 40, 60, "epoch");
    apb_check(REG_EPOCH_COUNT, 32'd3, 32'hFFFF_FFFF, "EPOCH_COUNT after three epochs");
    apb_read(REG_IRQ_RAW, data);
    if (!data[IRQ_EPOCH]) fail($sformatf("IRQ_RAW bit 0 clear after epoch records, raw %h", data));
    $display("[%0t] epoch records before the traffic reset checked", $time);

    // Reset in the middle of traffic: an APB write in its access phase, samples, ticks and stalled records
    mem.b_stall_pct = 97;
    mem.aw_stall_pct = 50;
    aw_accepted = 0;

    // Enable the epoch interrupt, so irq is high when the reset arrives
    apb_write(REG_IRQ_ENABLE, 32'(1 << IRQ_EPOCH));
    if (!irq) fail("irq low with the epoch source set and enabled");
    fork
      drive_samples(600);
      begin
        for (int t = 0; t < 6; t++) begin
          repeat (700) @(posedge clk);
          pulse_epoch_tick();
        end
      end
      begin
        wait (aw_accepted >= 2);
        repeat (3) @(posedge clk);
        @(negedge clk);
        s_apb_psel = 1'b1;
        s_apb_pwrite = 1'b1;
        s_apb_paddr = REG_FE_IF_FREQ;
        s_apb_pwdata = 32'hDEAD_BEEF;
        s_apb_pstrb = 4'hF;
        @(negedge clk);
        s_apb_penable = 1'b1;
        rst_n <= 1'b0;
        outstanding_at_reset = aw_accepted;
        repeat (3) @(posedge clk);
        pulse_epoch_tick();
        repeat (3) @(posedge clk);
        s_apb_psel = 1'b0;
        s_apb_penable = 1'b0;
        rst_n <= 1'b1;

        // Access in the first cycle after this reset
        apb_read(REG_CTRL, data);
        if (data !== 32'h0) fail($sformatf("CTRL %h after the traffic reset", data));
        $display("[%0t] reset with %0d records addressed and responses stalled", $time, outstanding_at_reset);
      end
    join
    mem.b_stall_pct = 0;
    mem.aw_stall_pct = 0;
    check_reset_values("after the traffic reset");

    // Records after the traffic reset start again at index 0
    mem.clear_region(40'h02_0000, 32 * 8);
    ring_setup(0, 40'h02_0000, 3);
    apb_write(REG_CTRL, 32'h5);
    samples_sent = 0;
    epoch_run(2, 30, 50);
    ring_wait(0, 2, 20_000, index);
    if (index[16:0] != 2) fail($sformatf("measurement ring write index %0d after the traffic reset", index[16:0]));
    check_epoch_records(40'h02_0000, 2, 30, 50, "epoch after the traffic reset");
    apb_check(REG_SAMPLE_LO, 32'(samples_sent), 32'hFFFF_FFFF, "SAMPLE_LO after the traffic reset");
    check_ring_full();
    $display("MEASURE apb_max_wait %0d", apb_waits_max);
    $display("[%0t] regs test done", $time);
  endtask

  // Snapshot, coarse search and coarse-only records against the model
  task automatic test_acq();
    logic [31:0] data;
    logic [31:0] index;
    int candidates;
    longint unsigned go_cycle;
    longint unsigned done_cycle;
    bit timing_run = (test_name == "search_time");
    logic [39:0] base = 40'h10_0000;
    do_reset(10);
    load_expect({vec_dir, "/expect.txt"});
    sample_period = 425.0e6 / real'(expected("rate_sps"));
    candidates = int'(expected("candidates"));

    // The search time does not depend on the strobe cadence, so the timing run strobes every 13 cycles
    if (timing_run && !$test$plusargs("real_rate")) sample_period = 13.0;
    $display("[%0t] %0d samples per second, %0.3f cycles per sample, %0d candidates expected", $time,
             expected("rate_sps"), sample_period, candidates);
    if (!timing_run) begin
      mem.aw_stall_pct = 30;
      mem.w_stall_pct = 30;
      mem.b_stall_pct = 30;
    end
    load_samples({vec_dir, "/samples.hex"});
    apb_script({vec_dir, "/setup.apb"});
    samples_sent = 0;
    fork
      drive_samples(sample_i.size());
      begin
        apb_script({vec_dir, "/capture.apb"});
        do begin
          repeat (1000) @(posedge clk);
          apb_read(REG_SNAP_STATUS, data);
        end while (data[0] || !data[1]);
        $display("[%0t] snapshot captured after %0d samples", $time, samples_sent);
        apb_check(REG_SNAP_TAG_SAMPLE_LO, 32'(expected("tag_sample")), 32'hFFFF_FFFF, "SNAP_TAG_SAMPLE_LO");
        apb_check(REG_SNAP_TAG_SAMPLE_HI, 32'(expected("tag_sample") >> 32), 32'h0000_FFFF, "SNAP_TAG_SAMPLE_HI");
        apb_check(REG_SNAP_TAG_PHASE, 32'(expected("tag_phase")), 32'hFFFF_FFFF, "SNAP_TAG_PHASE");

        apb_script({vec_dir, "/search.apb"});
        go_cycle = cycle;
        do begin
          repeat (2000) @(posedge clk);
          apb_read(REG_SRCH_STATUS, data);
        end while (data[0]);
        done_cycle = cycle;
        $display("[%0t] search done, SRCH_STATUS %h, at most %0d cycles after the go write", $time, data,
                 done_cycle - go_cycle);
        if (!data[1] || data[2] || data[3]) fail($sformatf("SRCH_STATUS %h, expected done only", data));
        if (data[15:8] != 8'(candidates)) fail($sformatf("%0d candidates queued, model %0d", data[15:8], candidates));
        if (data[31:16] != 16'd1) fail($sformatf("search id %0d, expected 1 for the first search", data[31:16]));
        apb_read(REG_SRCH_CYCLES, data);
        $display("MEASURE search_cycles %0d", data);
        if (longint'(data) > longint'(done_cycle - go_cycle + 4)) fail("SRCH_CYCLES exceeds the observed search time");
        if (timing_run && data > 32'd2_000_000) fail($sformatf("search took %0d cycles, target 2,000,000", data));
      end
    join

    ring_wait(2, candidates, 200_000, index);
    if (index[16:0] != 17'(candidates))
      fail($sformatf("acquisition ring write index %0d, expected %0d", index[16:0], candidates));
    check_acq_records(base, candidates);
    apb_read(REG_IRQ_RAW, data);
    $display("[%0t] IRQ_RAW %h", $time, data);
    if (!data[IRQ_SNAP_DONE] || !data[IRQ_SEARCH_DONE] || !data[IRQ_ACQ_RECORD])
      fail($sformatf("IRQ_RAW %h lacks capture done, search done or acquisition record", data));
    if (data[IRQ_OVERRUN] || data[IRQ_FE_ERROR] || data[IRQ_ACQ_HALT])
      fail($sformatf("IRQ_RAW %h reports an error", data));
    mem.aw_stall_pct = 0;
    mem.w_stall_pct = 0;
    mem.b_stall_pct = 0;
  endtask

  // Compare acquisition ring records with the model, and with the record layout of the interface
  task automatic check_acq_records(input logic [39:0] base, input int count);
    int fd;
    int code;
    int index = 0;
    logic [255:0] expected_record;
    logic [255:0] observed;
    fd = $fopen({vec_dir, "/acq_records.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open acq_records.hex");
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%h\n", expected_record);
      if (code != 1) continue;
      observed = ring_record(base, index);
      if (observed !== expected_record)
        fail($sformatf("acq record %0d: model %h observed %h", index, expected_record, observed));
      else $display("[%0t] acq record %0d matches the model: %h", $time, index, observed);
      index++;
    end
    $fclose(fd);
    if (index != count) fail($sformatf("%0d expected records, %0d candidates", index, count));
    if (index == 0) fail("no expected acquisition records");
  endtask

  // Error response in the middle of measurement records, restart, acquisition records going on meanwhile
  task automatic test_dma_err();
    logic [31:0] data;
    logic [31:0] index;
    int candidates;
    bit epochs_on = 1'b0;
    localparam logic [39:0] MeasBase = 40'h02_0000;
    localparam int Ticks = 5;
    localparam int FirstTick = 300;
    localparam int TickInterval = 250;
    do_reset(10);
    load_expect({vec_dir, "/expect.txt"});
    candidates = int'(expected("candidates"));
    sample_period = 13.0;
    load_samples({vec_dir, "/samples.hex"});
    mem.aw_stall_pct = 20;
    mem.w_stall_pct = 20;
    mem.b_stall_pct = 40;
    mem.error_addr.push_back(MeasBase + 40'd32);
    ring_setup(0, MeasBase, 3);
    apb_script({vec_dir, "/setup.apb"});
    samples_sent = 0;
    fork
      drive_samples(longint'(sample_i.size()) + 1000);
      begin
        apb_script({vec_dir, "/capture.apb"});
        apb_write(REG_CTRL, 32'h5);
        epochs_on = 1'b1;
        do begin
          repeat (500) @(posedge clk);
          apb_read(REG_SNAP_STATUS, data);
        end while (data[0] || !data[1]);
        $display("[%0t] snapshot captured after %0d samples", $time, samples_sent);
        apb_script({vec_dir, "/search.apb"});
        do begin
          repeat (500) @(posedge clk);
          apb_read(REG_SRCH_STATUS, data);
        end while (data[0]);
        $display("[%0t] search done, SRCH_STATUS %h", $time, data);
        if (data[15:8] != 8'(candidates)) fail($sformatf("%0d candidates queued, model %0d", data[15:8], candidates));
      end
      begin
        wait (epochs_on);
        for (int t = 0; t < Ticks; t++) begin
          wait (samples_sent == longint'(FirstTick + t * TickInterval));
          repeat (5) @(posedge clk);
          pulse_epoch_tick();
        end
        $display("[%0t] %0d epoch ticks given", $time, Ticks);
      end
    join

    // The acquisition ring goes on while the measurement ring is halted
    ring_wait(2, candidates, 400_000, index);
    if (index[16:0] != 17'(candidates))
      fail($sformatf("acquisition ring write index %0d, expected %0d", index[16:0], candidates));
    check_acq_records(40'h10_0000, candidates);
    ring_read(0, RING_STATUS, data);
    if (!data[0]) fail($sformatf("measurement ring not halted after an error response, RING_STATUS %h", data));
    ring_read(0, RING_WR, index);
    if (index[16:0] != 17'd1) fail($sformatf("measurement ring write index %0d while halted, expected 1", index[16:0]));
    apb_read(REG_IRQ_RAW, data);
    if (!data[IRQ_MEAS_HALT]) fail($sformatf("IRQ_RAW %h lacks the measurement ring halt", data));
    if (data[IRQ_ACQ_HALT]) fail($sformatf("IRQ_RAW %h reports an acquisition ring halt", data));
    $display("[%0t] measurement ring halted at index 1, %0d acquisition records written meanwhile", $time, candidates);

    // Restart writes the failed and later records again at their own indices
    mem.error_addr.delete();
    apb_write(REG_IRQ_RAW, 32'(1 << IRQ_MEAS_HALT));
    apb_write(REG_RING0 + RING_CTRL, 32'h3);
    ring_wait(0, Ticks, 50_000, index);
    if (index[16:0] != 17'(Ticks))
      fail($sformatf("measurement ring write index %0d after restart, expected %0d", index[16:0], Ticks));
    ring_read(0, RING_STATUS, data);
    if (data[0]) fail($sformatf("measurement ring still halted after restart, RING_STATUS %h", data));
    if (data[31:16] != 0) fail($sformatf("measurement ring counts %0d dropped records", data[31:16]));
    check_epoch_records(MeasBase, Ticks, FirstTick, TickInterval, "epoch after restart");
    apb_read(REG_IRQ_RAW, data);
    if (data[IRQ_MEAS_HALT]) fail("measurement ring halted again after restart");
    mem.aw_stall_pct = 0;
    mem.w_stall_pct = 0;
    mem.b_stall_pct = 0;
    $display("[%0t] dma_err test done", $time);
  endtask

  // Channel helpers
  localparam logic [63:0] HoldCodeFreq = 64'h2000_0000_0000_0000;
  localparam int HoldPeriod = 8184;

  function automatic logic [15:0] ch_reg(input int ch, input logic [15:0] offset);
    return REG_CH0 + 16'(64 * ch) + offset;
  endfunction

  // Generate the C/A code of G2 state 0x3F0 into slot 0
  task automatic code_slot0();
    logic [31:0] data;
    apb_write(REG_CODE_SLOT, 32'h0);
    apb_write(REG_CODE_GEN, 32'h8000_0000 | 32'h3F0);
    do apb_read(REG_CODE_STATUS, data); while (data[0]);
  endtask

  // Start a host channel in hold mode on slot 0 with a code period of 8,184 samples
  task automatic hold_start(input int ch, input int periods, input logic [63:0] carr_freq, input int chip,
                            input logic [31:0] carr_phase, input longint start);
    apb_write(ch_reg(ch, 16'h04), 32'(periods) << 8 | 32'h3);
    apb_write(ch_reg(ch, 16'h08), 32'h0000_8040);
    apb_write(ch_reg(ch, 16'h0C), carr_freq[31:0]);
    apb_write(ch_reg(ch, 16'h10), carr_freq[63:32]);
    apb_write(ch_reg(ch, 16'h14), 32'h0);
    apb_write(ch_reg(ch, 16'h18), 32'h0);
    apb_write(ch_reg(ch, 16'h1C), 32'h0);
    apb_write(ch_reg(ch, 16'h20), 32'(chip));
    apb_write(ch_reg(ch, 16'h24), carr_phase);
    apb_write(ch_reg(ch, 16'h28), 32'(start));
    apb_write(ch_reg(ch, 16'h2C), 32'(start >> 32));
    apb_write(ch_reg(ch, 16'h30), HoldCodeFreq[31:0]);
    apb_write(ch_reg(ch, 16'h34), HoldCodeFreq[63:32]);
    apb_write(ch_reg(ch, CH_CTRL), 32'h1);
  endtask

  task automatic wait_samples(input longint count);
    longint target = longint'(samples_sent) + count;
    wait (longint'(samples_sent) >= target);
  endtask

  // Commit refused and cancelled by a release while pending, and a commit that applies
  task automatic test_cancel();
    logic [31:0] data;
    logic err;
    bit done = 1'b0;
    longint start = 1024;
    sample_period = 13.0;
    do_reset(10);
    apb_write(REG_FE_CFG, 32'h0000_0002);
    apb_write(REG_CTRL, 32'h1);
    samples_sent = 0;
    apb_write(REG_OWN_CLAIM_LO, 32'h0000_00E0);
    code_slot0();
    fork
      begin
        while (!done) drive_samples(512);
      end
      begin
        hold_start(5, 20, 64'h0, 100, 32'h0, start);
        hold_start(6, 1, 64'h0, 200, 32'h0, start);
        hold_start(7, 20, 64'h0, 300, 32'h0, start);
        wait (samples_sent >= 3000);
        apb_read(ch_reg(5, CH_STATUS), data);
        if (!data[5] || data[2]) fail($sformatf("channel 5 status %h, expected active without a commit pending", data));

        // Commit pending on a 20 ms integration
        apb_write(ch_reg(5, 16'h0C), 32'h1000);
        apb_write(ch_reg(5, CH_CTRL), 32'h2);
        apb_read(ch_reg(5, CH_STATUS), data);
        if (!data[2]) fail($sformatf("channel 5 status %h, expected a commit pending", data));
        apb_expect_error(1'b1, ch_reg(5, 16'h10), 32'h1, "shadow write with a commit pending");
        apb_expect_error(1'b1, ch_reg(5, CH_CTRL), 32'h3, "stop command with a commit pending");
        apb_check(ch_reg(5, 16'h0C), 32'h1000, 32'hFFFF_FFFF, "shadow after refused writes");
        apb_read(ch_reg(5, CH_STATUS), data);
        if (!data[2]) fail($sformatf("channel 5 status %h, pending commit lost by refused writes", data));

        // Release stops the channel and cancels the commit
        apb_write(REG_IRQ_RAW, 32'hFFFF);
        apb_write(REG_OWN_RELEASE_LO, 32'h0000_0020);
        wait_samples(2048);
        apb_read(ch_reg(5, CH_STATUS), data);
        $display("[%0t] channel 5 status %h after release", $time, data);
        if (data[2] || !data[3] || data[5] || data[1:0] != 2'd0)
          fail($sformatf("channel 5 status %h after release, expected free, stopped and commit cancelled", data));
        apb_read(REG_IRQ_RAW, data);
        if (!data[IRQ_COMMIT]) fail($sformatf("IRQ_RAW %h lacks the commit cancelled event after the release", data));

        // A stop command followed by a commit before the stop takes effect cancels the commit
        apb_write(REG_IRQ_RAW, 32'hFFFF);
        apb_write(ch_reg(7, 16'h0C), 32'h3000);
        apb_write(ch_reg(7, CH_CTRL), 32'h3);
        apb_access(1'b1, ch_reg(7, CH_CTRL), 32'h2, 4'hF, data, err);
        wait_samples(2048);
        if (err) begin
          $display("[%0t] commit refused while the stop command is pending", $time);
          apb_read(ch_reg(7, CH_STATUS), data);
          $display("[%0t] channel 7 status %h after stop and refused commit", $time, data);
          if (data[2] || data[5] || data[1:0] != 2'd2)
            fail($sformatf("channel 7 status %h, expected host owned and stopped with no commit pending", data));
        end else begin
          apb_read(ch_reg(7, CH_STATUS), data);
          $display("[%0t] channel 7 status %h after stop and commit", $time, data);
          if (data[2] || !data[3] || data[5] || data[1:0] != 2'd2)
            fail($sformatf("channel 7 status %h, expected host owned, stopped, commit cancelled", data));
          apb_read(REG_IRQ_RAW, data);
          if (!data[IRQ_COMMIT]) fail($sformatf("IRQ_RAW %h lacks the commit cancelled event after the stop", data));
        end
        apb_write(ch_reg(7, 16'h0C), 32'h0);

        // A commit on a 1 ms integration applies at a dump boundary
        apb_write(REG_IRQ_RAW, 32'hFFFF);
        apb_write(ch_reg(6, 16'h0C), 32'h2000);
        apb_write(ch_reg(6, CH_CTRL), 32'h2);
        wait_samples(3 * HoldPeriod);
        apb_read(ch_reg(6, CH_STATUS), data);
        if (data[2] || data[3] || !data[5]) fail($sformatf("channel 6 status %h, expected commit applied", data));
        apb_read(ch_reg(6, 16'h3C), data);
        $display("[%0t] channel 6 commit took effect at sample %0d", $time, data);
        if ((longint'(data) - start - 8 * (1023 - 200)) % HoldPeriod != 0 || longint'(data) <= start)
          fail($sformatf("commit took effect at sample %0d, not a dump boundary of a channel started at %0d",
                         data, start));
        apb_read(REG_IRQ_RAW, data);
        if (!data[IRQ_COMMIT]) fail($sformatf("IRQ_RAW %h lacks the commit applied event", data));
        if (data[IRQ_OVERRUN]) fail($sformatf("IRQ_RAW %h reports an overrun", data));
        done = 1'b1;
      end
    join
    $display("[%0t] cancel test done", $time);
  endtask

  // Expected measurement record of a hold-mode channel
  function automatic logic [255:0] hold_record(input int ch, input longint start, input int chip,
                                               input logic [31:0] carr_phase, input logic [63:0] carr_freq,
                                               input longint sample, input logic [31:0] epoch);
    logic [255:0] record = '0;
    logic [127:0] code_pos;
    logic [127:0] carr_pos;
    longint elapsed = sample - start;
    code_pos = (128'(chip) << 64) + 128'(HoldCodeFreq) * 128'(elapsed);
    carr_pos = (128'(carr_phase) << 32) + 128'(signed'(carr_freq)) * 128'(elapsed);
    record[7:0] = 8'h02;
    record[13:8] = 6'(ch);
    record[16] = 1'b1;
    record[21:20] = 2'd3;
    record[63:32] = epoch;
    record[95:64] = code_pos[63:32];
    record[107:96] = 12'((code_pos >> 64) % 1023);
    record[159:128] = carr_pos[63:32];
    record[191:160] = carr_pos[95:64];
    record[255:192] = carr_freq;
    return record;
  endfunction

  // Stop channels just after their dump boundaries, restart them, then latch an epoch
  task automatic test_stop_restart();
    logic [31:0] data;
    logic [31:0] index;
    logic [255:0] record;
    bit done = 1'b0;
    longint starts[4];
    int chips[4] = '{11, 222, 433, 644};
    logic [63:0] freqs[4];
    logic [31:0] phases[4] = '{32'h0, 32'h4000_0000, 32'h8000_0000, 32'hC000_0000};
    int offsets[6] = '{20, 60, 100, 140, 200, 300};
    longint epoch_sample;
    localparam logic [39:0] MeasBase = 40'h03_0000;
    sample_period = 13.0;
    do_reset(10);
    apb_write(REG_FE_CFG, 32'h0000_0002);
    ring_setup(0, MeasBase, 4);
    apb_write(REG_CTRL, 32'h5);
    samples_sent = 0;
    apb_write(REG_OWN_CLAIM_LO, 32'h0000_000F);
    code_slot0();
    for (int ch = 0; ch < 4; ch++) freqs[ch] = 64'(longint'((ch - 1.5) * 1500.0 / 8.184e6 * 18446744073709551616.0));
    fork
      begin
        while (!done) drive_samples(512);
      end
      begin
        for (int ch = 0; ch < 4; ch++) begin
          starts[ch] = 1024 + 512 * ch;
          hold_start(ch, 1, freqs[ch], chips[ch], phases[ch], starts[ch]);
        end
        $display("[%0t] four hold channels started", $time);

        // Stop each time a little after the block that holds a dump boundary has ended
        for (int k = 0; k < 6; k++) begin
          int ch = k % 4;
          longint boundary;
          longint block_end;
          boundary = starts[ch] + 8 * (1023 - chips[ch]);
          while (boundary <= longint'(samples_sent)) boundary += HoldPeriod;
          block_end = 512 * ((boundary + 511) / 512);
          wait (longint'(samples_sent) >= block_end + offsets[k]);
          apb_write(ch_reg(ch, CH_CTRL), 32'h3);
          do begin
            repeat (200) @(posedge clk);
            apb_read(ch_reg(ch, CH_STATUS), data);
          end while (data[5]);
          apb_read(REG_SAMPLE_LO, data);
          starts[ch] = longint'(data) + 700;
          apb_write(ch_reg(ch, 16'h28), 32'(starts[ch]));
          apb_write(ch_reg(ch, CH_CTRL), 32'h1);
          $display("[%0t] channel %0d stopped %0d samples after block end %0d, restarted at %0d", $time, ch,
                   offsets[k], block_end, starts[ch]);
        end

        // Run two more dump periods, then latch every channel
        wait_samples(2 * HoldPeriod);
        apb_read(REG_OVERRUN_LO, data);
        if (data != 0) fail($sformatf("overrun on channels %h after restarts", data));
        for (int ch = 0; ch < 4; ch++) begin
          apb_read(ch_reg(ch, CH_STATUS), data);
          if (!data[5] || data[4]) fail($sformatf("channel %0d status %h after restarts", ch, data));
        end
        wait (samples_sent % 512 == 100);
        epoch_sample = longint'(samples_sent);
        repeat (5) @(posedge clk);
        pulse_epoch_tick();
        ring_wait(0, 5, 100_000, index);
        if (index[16:0] != 5) fail($sformatf("measurement ring holds %0d records, expected 5", index[16:0]));
        for (int k = 0; k < 5; k++) begin
          logic [255:0] want;
          record = ring_record(MeasBase, k);
          if (record[7:0] == 8'h01) begin
            if (record[64+:48] != 48'(epoch_sample)) fail($sformatf("epoch S_e %0d, expected %0d", record[64+:48], epoch_sample));
            if (record[128+:48] != 48'hF || record[192+:48] != 48'hF)
              fail($sformatf("epoch record channel sets valid %h active %h, expected f", record[128+:48], record[192+:48]));
          end else if (record[7:0] == 8'h02) begin
            int ch = int'(record[13:8]);
            if (ch > 3) begin
              fail($sformatf("measurement record for channel %0d", ch));
              continue;
            end
            want = hold_record(ch, starts[ch], chips[ch], phases[ch], freqs[ch], epoch_sample, record[63:32]);
            if ((record & ~256'hFF0E_0000) !== want)
              fail($sformatf("channel %0d record %h, expected %h (lock and C/N0 fields ignored)", ch, record, want));
            else $display("[%0t] channel %0d measurement record matches the NCO arithmetic", $time, ch);
          end else fail($sformatf("record %0d of type %h in the measurement ring", k, record[7:0]));
        end
        done = 1'b1;
      end
    join
    $display("[%0t] stop_restart test done", $time);
  endtask

  // More candidates than fine slots: late records, and exactly one record per candidate
  task automatic late_run(input int poll_cycles, input int stall_pct, output logic [255:0] by_candidate[int]);
    logic [31:0] data;
    logic [31:0] index;
    logic [255:0] record;
    logic [255:0] late_expected[$];
    logic [255:0] late_value;
    int candidates;
    int fd;
    int code;
    int seen[int];
    int late_count = 0;
    int fine_count = 0;
    longint fine_start;
    localparam int Slots = 8;
    localparam int CollectPeriods = 21;
    do_reset(10);
    load_expect({vec_dir, "/expect.txt"});
    candidates = int'(expected("candidates"));
    fine_start = longint'(expected("fine_start"));
    sample_period = 13.0;
    mem.aw_stall_pct = stall_pct;
    mem.w_stall_pct = stall_pct;
    mem.b_stall_pct = stall_pct;
    by_candidate.delete();
    mem.clear_region(40'h10_0000, 32 * 64);
    load_samples({vec_dir, "/samples.hex"});
    fd = $fopen({vec_dir, "/late_records.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open late_records.hex");
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%h\n", late_value);
      if (code == 1) late_expected.push_back(late_value);
    end
    $fclose(fd);
    apb_script({vec_dir, "/setup.apb"});
    samples_sent = 0;
    fork
      drive_samples(fine_start + longint'(HoldPeriod * (CollectPeriods + 4)));
      begin
        apb_script({vec_dir, "/capture.apb"});

        // Fine acquisition with T = 20 ms, N_B = 1, 64 rate bins, N_f = 64 and the chi-square thresholds
        apb_script({vec_dir, "/fine.apb"});
        apb_write(REG_CTRL, 32'h3);
        do begin
          repeat (poll_cycles) @(posedge clk);
          apb_read(REG_SNAP_STATUS, data);
        end while (data[0] || !data[1]);
        apb_script({vec_dir, "/search.apb"});
        do begin
          repeat (poll_cycles) @(posedge clk);
          apb_read(REG_SRCH_STATUS, data);
        end while (data[0]);
        $display("[%0t] search done at sample %0d, SRCH_STATUS %h, fine start %0d", $time, samples_sent, data,
                 fine_start);
        if (data[15:8] != 8'(candidates)) fail($sformatf("%0d candidates queued, model %0d", data[15:8], candidates));
        if (longint'(samples_sent) >= fine_start) fail("search ended after the fine start sample, the test is void");

        // Slots are full while the channels collect
        wait (longint'(samples_sent) >= fine_start + 2000);
        apb_read(REG_OWN_FINE_LO, data);
        $display("[%0t] channels owned by fine acquisition %h", $time, data);
        if ($countones(data) != Slots) fail($sformatf("%0d channels owned by fine acquisition, expected %0d", $countones(data), Slots));
        ring_wait(2, candidates - Slots, 50_000, index);
        if (index[16:0] != 17'(candidates - Slots))
          fail($sformatf("%0d records after the fine start, expected %0d late records", index[16:0], candidates - Slots));
        apb_read(REG_IRQ_RAW, data);
        if (!data[IRQ_FINE_ERROR]) fail($sformatf("IRQ_RAW %h lacks the late retirement event", data));

        // Every slot ends after T + 2 N_B - 1 dumps
        wait (longint'(samples_sent) >= fine_start + longint'(HoldPeriod * (CollectPeriods + 2)));
        ring_wait(2, candidates, 400_000, index);
        if (index[16:0] != 17'(candidates))
          fail($sformatf("acquisition ring write index %0d, expected one record for each of %0d candidates", index[16:0], candidates));
      end
    join

    // One record per candidate, late ones as the model has them
    for (int k = 0; k < int'(index[16:0]); k++) begin
      int candidate_index;
      record = ring_record(40'h10_0000, k);
      candidate_index = int'(record[63:56]);
      if (record[7:0] != 8'h05) fail($sformatf("acq record %0d type %h", k, record[7:0]));
      if (seen.exists(candidate_index)) fail($sformatf("second record for candidate %0d", candidate_index));
      seen[candidate_index] = k;
      by_candidate[candidate_index] = record;
      if (candidate_index >= candidates) begin
        fail($sformatf("record %0d names candidate %0d of %0d", k, candidate_index, candidates));
        continue;
      end
      case (record[10:8])
        3'd2: begin
          late_count++;
          if (record !== late_expected[candidate_index])
            fail($sformatf("late record of candidate %0d: model %h observed %h", candidate_index, late_expected[candidate_index], record));
          else $display("[%0t] late record of candidate %0d matches the model", $time, candidate_index);
        end
        3'd0, 3'd1: begin
          fine_count++;
          if (record[63:22] !== late_expected[candidate_index][63:22] || record[21:16] >= 6'd48 ||
              record[64+:48] < 48'(fine_start) || record[64+:48] > 48'(fine_start + 2 * HoldPeriod))
            fail($sformatf("fine record of candidate %0d: %h, identity, channel or reference sample wrong", candidate_index, record));
          else $display("[%0t] candidate %0d ended with status %0d on channel %0d, reference sample %0d", $time,
                        candidate_index, record[10:8], record[21:16], record[64+:48]);
        end
        default: fail($sformatf("record of candidate %0d has status %0d", candidate_index, record[10:8]));
      endcase
    end
    if (seen.num() != candidates) fail($sformatf("records for %0d of %0d candidates", seen.num(), candidates));
    $display("MEASURE late_records %0d", late_count);
    $display("MEASURE fine_records %0d", fine_count);
    if (late_count != candidates - Slots || fine_count != Slots)
      fail($sformatf("%0d late and %0d processed records, expected %0d and %0d", late_count, fine_count,
                     candidates - Slots, Slots));
    mem.aw_stall_pct = 0;
    mem.w_stall_pct = 0;
    mem.b_stall_pct = 0;
  endtask

  task automatic test_late();
    logic [255:0] records[int];
    late_run(500, 0, records);
  endtask

  // The same samples and registers with other host timing give the same records
  task automatic test_repeat();
    localparam logic [31:0] NoiseSeed = 32'h1D2C_3B4A;
    logic [255:0] first[int];
    logic [255:0] second[int];
    logic [31:0] noise = NoiseSeed;
    bit filling = 1'b0;
    int differences = 0;

    // Extend the sample file with one pseudo-random sequence for both runs
    // The driver falls back to $urandom after the file, and that stream differs between the runs,
    // so the queue is kept topped up from a seeded shift register once a run has loaded its file.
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

    late_run(500, 0, first);
    $display("[%0t] first run done, %0d records", $time, first.num());
    filling = 1'b0;
    noise = NoiseSeed;
    late_run(1733, 40, second);
    $display("[%0t] second run done, %0d records", $time, second.num());
    foreach (first[k]) begin
      if (!second.exists(k)) fail($sformatf("candidate %0d has no record in the second run", k));
      else if (first[k] !== second[k]) begin
        differences++;
        $display("[%0t] candidate %0d: first run %h, second run %h", $time, k, first[k], second[k]);
      end else $display("[%0t] candidate %0d record identical in both runs", $time, k);
    end
    if (first.num() != second.num()) fail($sformatf("%0d and %0d records", first.num(), second.num()));
    if (differences > 0)
      fail($sformatf("%0d processed records differ between runs with other APB timing and AXI backpressure",
                     differences));
  endtask

  // All 48 channels with five taps at the highest sample rate
  task automatic test_load();
    logic [31:0] data;
    logic [31:0] busy_start;
    logic [31:0] busy_end;
    longint unsigned cycle_start;
    longint run_samples = 98_208;
    void'($value$plusargs("load_samples=%d", run_samples));
    sample_period = 425.0 / 32.736;
    do_reset(10);
    apb_write(REG_FE_CFG, 32'h0000_0002);
    apb_write(REG_CTRL, 32'h1);

    // Claim every channel for the host
    apb_write(REG_OWN_CLAIM_LO, 32'hFFFF_FFFF);
    apb_write(REG_OWN_CLAIM_HI, 32'h0000_FFFF);

    // Generate a C/A code into slot 0
    apb_write(REG_CODE_SLOT, 32'h0);
    apb_write(REG_CODE_GEN, 32'h8000_0000 | 32'h3F0);
    do apb_read(REG_CODE_STATUS, data); while (data[0]);

    fork
      drive_samples(run_samples);
      begin
        repeat (200) @(posedge clk);
        for (int ch = 0; ch < 48; ch++) begin
          logic [15:0] base = REG_CH0 + 16'(ch * 64);
          apb_write(base + 16'h04, 32'h0000_0103);
          apb_write(base + 16'h08, 32'h0000_8040);
          apb_write(base + 16'h0C, 32'h0);
          apb_write(base + 16'h10, 32'(ch * 1000));
          apb_write(base + 16'h1C, 32'h0);
          apb_write(base + 16'h20, 32'(ch * 17));
          apb_write(base + 16'h28, 32'd4096);
          apb_write(base + 16'h2C, 32'h0);
          apb_write(base + 16'h30, 32'h0);
          apb_write(base + 16'h34, 32'h0800_0000);
          apb_write(base + 16'h00, 32'h1);
        end
        $display("[%0t] 48 channels started", $time);
        repeat (20_000) @(posedge clk);
        apb_read(REG_LANE_BUSY, busy_start);
        cycle_start = cycle;
        repeat (600_000) @(posedge clk);
        apb_read(REG_LANE_BUSY, busy_end);
        $display("MEASURE lane_occupancy %0.1f", 100.0 * real'(busy_end - busy_start) / (8.0 * real'(cycle - cycle_start)));
        apb_read(REG_OVERRUN_LO, data);
        if (data != 0) fail($sformatf("overrun on channels %h (low)", data));
        apb_read(REG_OVERRUN_HI, data);
        if (data[15:0] != 0) fail($sformatf("overrun on channels %h (high)", data));
        apb_read(REG_IRQ_RAW, data);
        if (data[IRQ_OVERRUN] || data[IRQ_FE_ERROR]) fail($sformatf("IRQ_RAW %h reports an overrun or strobe error", data));
        for (int ch = 0; ch < 48; ch++) begin
          apb_read(REG_CH0 + 16'(ch * 64) + CH_STATUS, data);
          if (!data[5] || data[4]) fail($sformatf("channel %0d status %h, expected active without overrun", ch, data));
        end
        $display("[%0t] %0d samples driven, all channels active", $time, samples_sent);
      end
    join_any
    disable fork;
  endtask

  task automatic run_test(input string name);
    case (name)
      "regs": test_regs();
      "acq", "acq_r8", "acq_r32", "search_time": test_acq();
      "load": test_load();
      "dma_err": test_dma_err();
      "cancel": test_cancel();
      "late": test_late();
      "repeat": test_repeat();
      "stop_restart": test_stop_restart();
      default: begin
        bit handled = 1'b0;
        if (!handled) run_track_test(name, handled);
        if (!handled) run_e2e_test(name, handled);
        if (!handled) run_obs_test(name, handled);
        if (!handled) run_boc_test(name, handled);
        if (!handled) run_ring_test(name, handled);
        if (!handled) run_rules_test(name, handled);
        if (!handled) $fatal(1, "unknown test %s", name);
      end
    endcase
  endtask
