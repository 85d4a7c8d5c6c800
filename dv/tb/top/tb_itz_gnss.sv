// Top-level testbench

`timescale 1ns / 1ps

module tb_itz_gnss;

  localparam int AXI_ADDR_W = 40;
`ifdef TERRESTRIAL
  localparam int HIGH_DYNAMIC = 0;
`else
  localparam int HIGH_DYNAMIC = 1;
`endif

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.176 clk = ~clk;

  // Front end
  logic fe_strobe = 1'b0;
  logic [3:0] fe_i = '0;
  logic [3:0] fe_q = '0;

  // Register port
  logic s_apb_psel = 1'b0;
  logic s_apb_penable = 1'b0;
  logic s_apb_pwrite = 1'b0;
  logic [15:0] s_apb_paddr = '0;
  logic [31:0] s_apb_pwdata = '0;
  logic [3:0] s_apb_pstrb = '0;
  logic [2:0] s_apb_pprot = '0;
  logic [31:0] s_apb_prdata;
  logic s_apb_pready;
  logic s_apb_pslverr;

  logic epoch_tick = 1'b0;
  logic time_mark = 1'b0;

  // Record master
  logic m_axi_awvalid, m_axi_awready, m_axi_awlock;
  logic [3:0] m_axi_awid, m_axi_awcache, m_axi_awqos;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize, m_axi_awprot;
  logic [1:0] m_axi_awburst;
  logic m_axi_wvalid, m_axi_wready, m_axi_wlast;
  logic [63:0] m_axi_wdata;
  logic [7:0] m_axi_wstrb;
  logic m_axi_bvalid, m_axi_bready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic irq;
  logic agc_valid;
  logic [63:0] agc_i_hist, agc_q_hist;

  itz_gnss #(
      .HIGH_DYNAMIC(HIGH_DYNAMIC),
      .AXI_ADDR_W  (AXI_ADDR_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .fe_strobe    (fe_strobe),
      .fe_i         (fe_i),
      .fe_q         (fe_q),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .epoch_tick   (epoch_tick),
      .time_mark    (time_mark),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .irq          (irq),
      .agc_valid    (agc_valid),
      .agc_i_hist   (agc_i_hist),
      .agc_q_hist   (agc_q_hist)
  );

  itz_axi_mem #(
      .ADDR_W(AXI_ADDR_W)
  ) mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp)
  );

  // Register offsets
  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_BUILD = 16'h004;
  localparam logic [15:0] REG_CTRL = 16'h008;
  localparam logic [15:0] REG_VERSION = 16'h00C;
  localparam logic [15:0] REG_IRQ_RAW = 16'h010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h014;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h018;
  localparam logic [15:0] REG_FE_CFG = 16'h020;
  localparam logic [15:0] REG_FE_IF_FREQ = 16'h024;
  localparam logic [15:0] REG_SAMPLE_LO = 16'h028;
  localparam logic [15:0] REG_SAMPLE_HI = 16'h02C;
  localparam logic [15:0] REG_SNAP_CTRL = 16'h040;
  localparam logic [15:0] REG_SNAP_STATUS = 16'h044;
  localparam logic [15:0] REG_SNAP_TAG_EPOCH = 16'h048;
  localparam logic [15:0] REG_SNAP_TAG_SAMPLE_LO = 16'h04C;
  localparam logic [15:0] REG_SNAP_TAG_SAMPLE_HI = 16'h050;
  localparam logic [15:0] REG_SNAP_TAG_PHASE = 16'h054;
  localparam logic [15:0] REG_SRCH_CFG = 16'h060;
  localparam logic [15:0] REG_SRCH_CTRL = 16'h094;
  localparam logic [15:0] REG_SRCH_STATUS = 16'h098;
  localparam logic [15:0] REG_SRCH_CYCLES = 16'h09C;
  localparam logic [15:0] REG_FA_CFG = 16'h0B0;
  localparam logic [15:0] REG_MEAS_STATUS = 16'h0D0;
  localparam logic [15:0] REG_EPOCH_COUNT = 16'h0D4;
  localparam logic [15:0] REG_LANE_BUSY = 16'h0E0;
  localparam logic [15:0] REG_OVERRUN_LO = 16'h0E4;
  localparam logic [15:0] REG_OVERRUN_HI = 16'h0E8;
  localparam logic [15:0] REG_RING0 = 16'h180;
  localparam logic [15:0] REG_CODE_SLOT = 16'h200;
  localparam logic [15:0] REG_CODE_LEN = 16'h208;
  localparam logic [15:0] REG_CODE_GEN = 16'h20C;
  localparam logic [15:0] REG_CODE_STATUS = 16'h224;
  localparam logic [15:0] REG_OWN_CLAIM_LO = 16'h0F00;
  localparam logic [15:0] REG_OWN_CLAIM_HI = 16'h0F04;
  localparam logic [15:0] REG_OWN_RELEASE_LO = 16'h0F08;
  localparam logic [15:0] REG_OWN_RELEASE_HI = 16'h0F0C;
  localparam logic [15:0] REG_OWN_FREE_LO = 16'h0F10;
  localparam logic [15:0] REG_OWN_FREE_HI = 16'h0F14;
  localparam logic [15:0] REG_OWN_FINE_LO = 16'h0F18;
  localparam logic [15:0] REG_OWN_HOST_LO = 16'h0F20;
  localparam logic [15:0] REG_OWN_HOST_HI = 16'h0F24;
  localparam logic [15:0] REG_CH0 = 16'h1000;

  // Ring register offsets
  localparam logic [15:0] RING_BASE_LO = 16'h00;
  localparam logic [15:0] RING_BASE_HI = 16'h04;
  localparam logic [15:0] RING_SIZE = 16'h08;
  localparam logic [15:0] RING_WR = 16'h0C;
  localparam logic [15:0] RING_RD = 16'h10;
  localparam logic [15:0] RING_CTRL = 16'h14;
  localparam logic [15:0] RING_STATUS = 16'h18;

  // Channel register offsets
  localparam logic [15:0] CH_CTRL = 16'h00;
  localparam logic [15:0] CH_MODE = 16'h04;
  localparam logic [15:0] CH_STATUS = 16'h38;

  // Interrupt sources
  localparam int IRQ_EPOCH = 0;
  localparam int IRQ_SNAP_DONE = 3;
  localparam int IRQ_SEARCH_DONE = 5;
  localparam int IRQ_ACQ_RECORD = 6;
  localparam int IRQ_OVERRUN = 7;
  localparam int IRQ_COMMIT = 8;
  localparam int IRQ_MEAS_HALT = 9;
  localparam int IRQ_ACQ_HALT = 11;
  localparam int IRQ_FE_ERROR = 14;
  localparam int IRQ_FINE_ERROR = 15;

  string test_name;
  string vec_dir;
  int errors = 0;
  int known_issues = 0;
  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = 64'd50_000_000;
  longint unsigned samples_sent = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Stop a hung test, report progress
  always @(posedge clk) begin
    if (cycle > watchdog_limit) $fatal(1, "watchdog: %0d cycles without finishing", cycle);
    if (cycle % 500_000 == 0 && cycle > 0) begin
      $display("[%0t] cycle %0d, %0d samples driven", $time, cycle, samples_sent);
      $fflush();
    end
  end

  task automatic fail(input string msg);
    errors++;
    $display("[%0t] ERROR %s", $time, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Report a specification mismatch that is listed as a known issue
  task automatic known(input string msg);
    known_issues++;
    $display("KNOWN %s: %s", test_name, msg);
  endtask

  // Longest APB wait, code-loading writes may wait for the generator
  localparam int APB_WAIT_MAX = 16;
  localparam int APB_WAIT_CODE = 1030;
  int apb_waits_max = 0;
  int apb_wait_allow = 0;
  int apb_last_waits = 0;

  // APB access, returns the slave error flag
  // Signals change and are sampled at the falling edge, so the sampled PREADY, PRDATA and PSLVERR are the
  // values that the rising edge in the middle of the next half period completes the transfer with.
  task automatic apb_access(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    int waits = 0;
    int limit = (write && addr >= 16'h0200 && addr <= 16'h0220) ? APB_WAIT_CODE : APB_WAIT_MAX;
    if (apb_wait_allow > limit) limit = apb_wait_allow;
    @(negedge clk);
    s_apb_psel = 1'b1;
    s_apb_pwrite = write;
    s_apb_paddr = addr;
    s_apb_pwdata = wdata;
    s_apb_pstrb = write ? strb : 4'b0000;
    s_apb_penable = 1'b0;
    @(negedge clk);
    s_apb_penable = 1'b1;
    #0.2;
    while (!s_apb_pready) begin
      waits++;
      if (waits > APB_WAIT_CODE + 64) $fatal(1, "apb: no ready after %0d cycles at %h", waits, addr);
      @(negedge clk);
      #0.2;
    end
    rdata = s_apb_prdata;
    err = s_apb_pslverr;
    apb_last_waits = waits;
    if (waits < 1) fail($sformatf("apb access at %h completed without a wait state", addr));
    if (waits > limit) fail($sformatf("apb access at %h took %0d wait cycles, more than %0d", addr, waits, limit));
    if (waits > apb_waits_max && limit == APB_WAIT_MAX) apb_waits_max = waits;
    @(posedge clk);
    #0.1;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic err;
    apb_access(1'b1, addr, data, 4'hF, rdata, err);
    if (err) fail($sformatf("apb write %h <= %h answered with pslverr", addr, data));
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data);
    logic err;
    apb_access(1'b0, addr, 32'h0, 4'h0, data, err);
    if (err) fail($sformatf("apb read %h answered with pslverr", addr));
  endtask

  // Read and compare under a mask
  task automatic apb_check(input logic [15:0] addr, input logic [31:0] want, input logic [31:0] mask,
                           input string what);
    logic [31:0] data;
    apb_read(addr, data);
    if ((data & mask) !== (want & mask))
      fail($sformatf("%s at %h: read %h, expected %h under mask %h", what, addr, data, want, mask));
  endtask

  // Access that must end with pslverr
  task automatic apb_expect_error(input logic write, input logic [15:0] addr, input logic [31:0] data,
                                  input string what);
    logic [31:0] rdata;
    logic err;
    apb_access(write, addr, data, 4'hF, rdata, err);
    if (!err) fail($sformatf("%s %s %h did not answer with pslverr", what, write ? "write" : "read", addr));
  endtask

  // Sample driver from a file of "i q" hex pairs
  logic [3:0] sample_i[$];
  logic [3:0] sample_q[$];
  real sample_period = 13.0;
  int strobe_spacing = 13;

  task automatic load_samples(input string path);
    int fd;
    int code;
    int i_val, q_val;
    sample_i.delete();
    sample_q.delete();
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%h %h\n", i_val, q_val);
      if (code == 2) begin
        sample_i.push_back(i_val[3:0]);
        sample_q.push_back(q_val[3:0]);
      end
    end
    $fclose(fd);
    $display("[%0t] loaded %0d samples from %s", $time, sample_i.size(), path);
  endtask

  // Strobes follow sample_period in core cycles on average, never closer than 12 cycles
  task automatic drive_samples(input longint count);
    longint sent = 0;
    real due = 0.0;
    int gap;
    while (sent < count) begin
      fe_strobe <= 1'b1;
      if (sample_i.size() > 0) begin
        fe_i <= sample_i.pop_front();
        fe_q <= sample_q.pop_front();
      end else begin
        fe_i <= 4'($urandom);
        fe_q <= 4'($urandom);
      end
      @(posedge clk);
      fe_strobe <= 1'b0;
      samples_sent++;
      due += sample_period;
      gap = int'($floor(due));
      if (gap < 12) gap = 12;
      due -= gap;
      repeat (gap - 1) @(posedge clk);
      sent++;
    end
  endtask

  // Replay a file of "addr data" APB writes
  task automatic apb_script(input string path);
    int fd;
    int code;
    int addr, data;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%h %h\n", addr, data);
      if (code == 2) apb_write(addr[15:0], data);
    end
    $fclose(fd);
  endtask

  // Read "key value" lines written by the vector generator
  longint unsigned expect_value[string];

  task automatic load_expect(input string path);
    int fd;
    int code;
    string key;
    longint unsigned value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%s %d\n", key, value);
      if (code == 2) expect_value[key] = value;
    end
    $fclose(fd);
  endtask

  function automatic longint unsigned expected(input string key);
    if (!expect_value.exists(key)) $fatal(1, "expected value %s missing", key);
    return expect_value[key];
  endfunction

  task automatic do_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Pulse the epoch tick for one cycle
  task automatic pulse_epoch_tick();
    epoch_tick <= 1'b1;
    @(posedge clk);
    epoch_tick <= 1'b0;
  endtask

  // Ring helpers
  task automatic ring_setup(input int ring, input logic [39:0] base, input int log2_size);
    logic [15:0] regs = REG_RING0 + 16'(32 * ring);
    apb_write(regs + RING_BASE_LO, base[31:0]);
    apb_write(regs + RING_BASE_HI, 32'(base[39:32]));
    apb_write(regs + RING_SIZE, 32'(log2_size));
    apb_write(regs + RING_RD, 32'h0);
    apb_write(regs + RING_CTRL, 32'h1);
  endtask

  task automatic ring_read(input int ring, input logic [15:0] offset, output logic [31:0] data);
    apb_read(REG_RING0 + 16'(32 * ring) + offset, data);
  endtask

  // Wait until a ring's write index reaches a count
  task automatic ring_wait(input int ring, input int count, input int limit_cycles, output logic [31:0] index);
    int waited = 0;
    ring_read(ring, RING_WR, index);
    while (index[16:0] < 17'(count) && waited < limit_cycles) begin
      repeat (500) @(posedge clk);
      waited += 500;
      ring_read(ring, RING_WR, index);
    end
  endtask

  function automatic logic [255:0] ring_record(input logic [39:0] base, input int index);
    logic [255:0] record;
    for (int w = 0; w < 4; w++) record[64*w+:64] = mem.peek64(base + 40'(32 * index + 8 * w));
    return record;
  endfunction

  `include "tests_track.svh"
  `include "tests_e2e.svh"
  `include "tests_obs.svh"
  `include "tests_boc.svh"
  `include "tests_ring.svh"
  `include "tests_rules.svh"
  `include "tests_sec.svh"
  `include "top_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    if (!$value$plusargs("vec_dir=%s", vec_dir)) vec_dir = ".";
    $display("[%0t] top-level test %s, HIGH_DYNAMIC=%0d", $time, test_name, HIGH_DYNAMIC);
    run_test(test_name);
    if (known_issues > 0) $display("[%0t] %0d known issues reported", $time, known_issues);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
