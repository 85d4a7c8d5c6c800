// Gate-level testbench of itz_gnss

`timescale 1ns / 10ps

module tb_itz_gnss_gls;

  parameter integer HIGH_DYNAMIC = 1;
  parameter integer RESET_CYCLES = 10;

  localparam integer AXI_ADDR_W = 40;
  localparam integer PERIOD = 10;
  localparam [39:0] RING_BASE = 40'h00_0001_0000;
  localparam [39:0] ACQ_RING_BASE = 40'h00_0001_0400;
  localparam integer MAX_SAMPLES = 4096;
  localparam integer APB_WAIT_MAX = 16;
  localparam integer APB_WAIT_CODE = 1030;

  // Global registers
  localparam [15:0] REG_ID = 16'h0000;
  localparam [15:0] REG_BUILD = 16'h0004;
  localparam [15:0] REG_CTRL = 16'h0008;
  localparam [15:0] REG_VERSION = 16'h000C;
  localparam [15:0] REG_IRQ_RAW = 16'h0010;
  localparam [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam [15:0] REG_IRQ_STATUS = 16'h0018;
  localparam [15:0] REG_FE_CFG = 16'h0020;
  localparam [15:0] REG_FE_IF_FREQ = 16'h0024;
  localparam [15:0] REG_SAMPLE_LO = 16'h0028;
  localparam [15:0] REG_SAMPLE_HI = 16'h002C;
  localparam [15:0] REG_RS_SB_FREQ = 16'h0034;
  localparam [15:0] REG_RS_RATE = 16'h0038;
  localparam [15:0] REG_SNAP_STATUS = 16'h0044;
  localparam [15:0] REG_SNAP_TAG_SAMPLE_LO = 16'h004C;
  localparam [15:0] REG_SNAP_TAG_SAMPLE_HI = 16'h0050;
  localparam [15:0] REG_SNAP_TAG_PHASE = 16'h0054;
  localparam [15:0] REG_SRCH_DOP_START = 16'h0064;
  localparam [15:0] REG_SRCH_DOP_STEP = 16'h0068;
  localparam [15:0] REG_SRCH_CODE_INC = 16'h0074;
  localparam [15:0] REG_SRCH_STATUS = 16'h0098;
  localparam [15:0] REG_SRCH_CYCLES = 16'h009C;
  localparam [15:0] REG_SRCH_DOP_START_HZ = 16'h00A0;
  localparam [15:0] REG_SRCH_DOP_STEP_HZ = 16'h00A4;
  localparam [15:0] REG_HZ_TO_NCO_LO = 16'h00BC;
  localparam [15:0] REG_HZ_TO_NCO_HI = 16'h00C0;
  localparam [15:0] REG_NOM_CODE_FREQ_LO = 16'h00C4;
  localparam [15:0] REG_NOM_CODE_FREQ_HI = 16'h00C8;
  localparam [15:0] REG_MEAS_STATUS = 16'h00D0;
  localparam [15:0] REG_EPOCH_COUNT = 16'h00D4;
  localparam [15:0] REG_OVERRUN_COUNT = 16'h00D8;
  localparam [15:0] REG_FE_ERROR_COUNT = 16'h00F8;
  localparam [15:0] REG_LOOP_COEF = 16'h0100;
  localparam [15:0] REG_RING0 = 16'h0180;
  localparam [15:0] REG_CODE_SLOT = 16'h0200;
  localparam [15:0] REG_CODE_DATA = 16'h0204;
  localparam [15:0] REG_CODE_LEN = 16'h0208;
  localparam [15:0] REG_CODE_GEN = 16'h020C;
  localparam [15:0] REG_CODE_SEC_LEN = 16'h0210;
  localparam [15:0] REG_CODE_SEC0 = 16'h0214;
  localparam [15:0] REG_CODE_STATUS = 16'h0224;
  localparam [15:0] REG_AGC_CFG = 16'h0240;
  localparam [15:0] REG_AGC_STATUS = 16'h0244;
  localparam [15:0] REG_AGC_I_HIST0 = 16'h0260;
  localparam [15:0] REG_AGC_Q_HIST0 = 16'h0280;
  localparam [15:0] REG_OWN_CLAIM_LO = 16'h0F00;
  localparam [15:0] REG_OWN_CLAIM_HI = 16'h0F04;
  localparam [15:0] REG_OWN_FREE_LO = 16'h0F10;
  localparam [15:0] REG_OWN_FREE_HI = 16'h0F14;
  localparam [15:0] REG_OWN_FINE_LO = 16'h0F18;
  localparam [15:0] REG_OWN_FINE_HI = 16'h0F1C;
  localparam [15:0] REG_OWN_HOST_LO = 16'h0F20;
  localparam [15:0] REG_OWN_HOST_HI = 16'h0F24;
  localparam [15:0] REG_CHANNEL = 16'h1000;

  // Ring and channel register offsets
  localparam [15:0] RING_BASE_LO = 16'h00;
  localparam [15:0] RING_BASE_HI = 16'h04;
  localparam [15:0] RING_SIZE = 16'h08;
  localparam [15:0] RING_WR = 16'h0C;
  localparam [15:0] RING_RD = 16'h10;
  localparam [15:0] RING_CTRL = 16'h14;
  localparam [15:0] RING_STATUS = 16'h18;
  localparam [15:0] CH_MODE = 16'h04;
  localparam [15:0] CH_SPACING = 16'h08;
  localparam [15:0] CH_CARR_FREQ_LO = 16'h0C;
  localparam [15:0] CH_CARR_FREQ_HI = 16'h10;
  localparam [15:0] CH_CARR_RATE = 16'h14;
  localparam [15:0] CH_CARR_JERK = 16'h18;
  localparam [15:0] CH_CODE_FRAC = 16'h1C;
  localparam [15:0] CH_CODE_CHIP = 16'h20;
  localparam [15:0] CH_CARR_PHASE = 16'h24;
  localparam [15:0] CH_START_LO = 16'h28;
  localparam [15:0] CH_START_HI = 16'h2C;
  localparam [15:0] CH_CODE_FREQ_LO = 16'h30;
  localparam [15:0] CH_CODE_FREQ_HI = 16'h34;
  localparam [15:0] CH_STATUS = 16'h38;

  // Interrupt sources
  localparam integer IRQ_MARK = 1;
  localparam integer IRQ_FE_ERROR = 14;
  localparam integer IRQ_SNAP_DONE = 3;
  localparam integer IRQ_SEARCH_DONE = 5;
  localparam integer IRQ_ACQ_RECORD = 6;
  localparam integer IRQ_AGC = 16;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg fe_strobe = 1'b0;
  reg [3:0] fe_i = 4'd0;
  reg [3:0] fe_q = 4'd0;
  reg s_apb_psel = 1'b0;
  reg s_apb_penable = 1'b0;
  reg s_apb_pwrite = 1'b0;
  reg [15:0] s_apb_paddr = 16'd0;
  reg [31:0] s_apb_pwdata = 32'd0;
  reg [3:0] s_apb_pstrb = 4'd0;
  reg [2:0] s_apb_pprot = 3'd0;
  reg epoch_tick = 1'b0;
  reg time_mark = 1'b0;

  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire m_axi_awvalid;
  wire m_axi_awready;
  wire [3:0] m_axi_awid;
  wire [AXI_ADDR_W-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awlock;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire [3:0] m_axi_awqos;
  wire m_axi_wvalid;
  wire m_axi_wready;
  wire [63:0] m_axi_wdata;
  wire [7:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_bvalid;
  wire m_axi_bready;
  wire [3:0] m_axi_bid;
  wire [1:0] m_axi_bresp;
  wire irq;
  wire agc_valid;
  wire [63:0] agc_i_hist;
  wire [63:0] agc_q_hist;

  always #(PERIOD / 2) clk = ~clk;

  // The netlist has its parameters bound by synthesis
`ifdef ITZ_GLS_NETLIST
  itz_gnss u_dut (
`else
  itz_gnss #(
      .HIGH_DYNAMIC(HIGH_DYNAMIC),
      .AXI_ADDR_W  (AXI_ADDR_W)
  ) u_dut (
`endif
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

  itz_gls_axi_sink #(
      .ADDR_W(AXI_ADDR_W),
      .BASE  (RING_BASE),
      .WORDS (256)
  ) u_mem (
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

  integer errors = 0;
  integer cycle = 0;
  integer reset_edges = 0;
  integer known_from = -1;
  integer x_reports = 0;
  integer agc_pulses = 0;
  integer agc_pulse_cycle = -1;
  reg [63:0] agc_i_seen;
  reg [63:0] agc_q_seen;
  reg checking = 1'b0;
  reg apb_now = 1'b0;
  reg axi_quiet = 1'b0;

  // Outputs that must be known in every cycle out of reset
  wire [68:0] control = {
    s_apb_pready,
    s_apb_pslverr,
    irq,
    m_axi_awvalid,
    m_axi_awid,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awqos,
    m_axi_wvalid,
    m_axi_wlast,
    m_axi_bready,
    agc_valid,
    agc_i_hist[15:0],
    agc_q_hist[15:0]
  };

  task fail;
    input [8*120-1:0] message;
    begin
      errors = errors + 1;
      $display("[%0t] ERROR %0s", $time, message);
    end
  endtask

  // Name every unknown output, a few times at most
  task report_unknown;
    input [8*40-1:0] where;
    begin
      if (x_reports < 20) begin
        x_reports = x_reports + 1;
        if (^s_apb_pready === 1'bx) $display("[%0t] X %0s: s_apb_pready %b", $time, where, s_apb_pready);
        if (^s_apb_pslverr === 1'bx) $display("[%0t] X %0s: s_apb_pslverr %b", $time, where, s_apb_pslverr);
        if (^irq === 1'bx) $display("[%0t] X %0s: irq %b", $time, where, irq);
        if (^m_axi_awvalid === 1'bx) $display("[%0t] X %0s: m_axi_awvalid %b", $time, where, m_axi_awvalid);
        if (^{m_axi_awid, m_axi_awlen, m_axi_awsize, m_axi_awburst} === 1'bx)
          $display("[%0t] X %0s: m_axi_awid/len/size/burst %h %h %h %h", $time, where, m_axi_awid, m_axi_awlen,
                   m_axi_awsize, m_axi_awburst);
        if (^{m_axi_awlock, m_axi_awcache, m_axi_awprot, m_axi_awqos} === 1'bx)
          $display("[%0t] X %0s: m_axi_awlock/cache/prot/qos %b %h %h %h", $time, where, m_axi_awlock,
                   m_axi_awcache, m_axi_awprot, m_axi_awqos);
        if (^m_axi_wvalid === 1'bx) $display("[%0t] X %0s: m_axi_wvalid %b", $time, where, m_axi_wvalid);
        if (^m_axi_wlast === 1'bx) $display("[%0t] X %0s: m_axi_wlast %b", $time, where, m_axi_wlast);
        if (^m_axi_bready === 1'bx) $display("[%0t] X %0s: m_axi_bready %b", $time, where, m_axi_bready);
        if (^agc_valid === 1'bx) $display("[%0t] X %0s: agc_valid %b", $time, where, agc_valid);
        if (^agc_i_hist === 1'bx) $display("[%0t] X %0s: agc_i_hist %h", $time, where, agc_i_hist);
        if (^agc_q_hist === 1'bx) $display("[%0t] X %0s: agc_q_hist %h", $time, where, agc_q_hist);
        if (m_axi_awvalid === 1'b1 && ^m_axi_awaddr === 1'bx)
          $display("[%0t] X %0s: m_axi_awaddr %h with awvalid", $time, where, m_axi_awaddr);
        if (m_axi_wvalid === 1'b1 && ^{m_axi_wdata, m_axi_wstrb} === 1'bx)
          $display("[%0t] X %0s: m_axi_wdata %h strobe %h with wvalid", $time, where, m_axi_wdata, m_axi_wstrb);
      end
    end
  endtask

  // Look at the outputs just before each rising edge, where they have settled
  wire outputs_known = ^control !== 1'bx && ^agc_i_hist !== 1'bx && ^agc_q_hist !== 1'bx
                       && !(m_axi_awvalid === 1'b1 && ^m_axi_awaddr === 1'bx)
                       && !(m_axi_wvalid === 1'b1 && ^{m_axi_wdata, m_axi_wstrb} === 1'bx);

  always @(posedge clk) begin
    if (!rst_n && checking) begin
      if (!outputs_known) begin
        if (x_reports == 0) fail("control output unknown at a reset in traffic");
        else errors = errors + 1;
        report_unknown("at a reset in traffic");
      end
    end else if (!rst_n) begin
      if (!outputs_known) known_from = -1;
      else if (known_from < 0) known_from = reset_edges;
      reset_edges = reset_edges + 1;
    end else if (checking && !outputs_known) begin
      if (x_reports == 0) fail("control output unknown out of reset");
      else errors = errors + 1;
      report_unknown("out of reset");
    end
  end

  // Count cycles, watch the AGC pulse
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && agc_valid === 1'b1) begin
      agc_pulses = agc_pulses + 1;
      agc_pulse_cycle = cycle;
      agc_i_seen = agc_i_hist;
      agc_q_seen = agc_q_hist;
    end
  end

  // APB access, driven on the falling edge and sampled after the outputs settle
  task apb_access;
    input write;
    input [15:0] addr;
    input [31:0] wdata;
    input [3:0] strb;
    output [31:0] rdata;
    output err;
    integer waits;
    integer limit;
    begin
      limit = (write && addr >= REG_CODE_SLOT && addr <= REG_CODE_STATUS) ? APB_WAIT_CODE : APB_WAIT_MAX;
      if (apb_now) apb_now = 1'b0;
      else @(negedge clk);
      s_apb_psel = 1'b1;
      s_apb_pwrite = write;
      s_apb_paddr = addr;
      s_apb_pwdata = wdata;
      s_apb_pstrb = write ? strb : 4'h0;
      s_apb_penable = 1'b0;
      @(negedge clk);
      s_apb_penable = 1'b1;
      #1;
      waits = 0;
      while (s_apb_pready !== 1'b1) begin
        if (s_apb_pready !== 1'b0) fail("pready unknown in an access");
        waits = waits + 1;
        if (waits > APB_WAIT_CODE + 64) begin
          $display("[%0t] ERROR apb: no ready after %0d cycles at %h", $time, waits, addr);
          $display("TEST FAILED");
          $finish;
        end
        @(negedge clk);
        #1;
      end
      rdata = s_apb_prdata;
      err = s_apb_pslverr;
      if (^err === 1'bx) fail("pslverr unknown with pready");
      if (!write && ^rdata === 1'bx) begin
        errors = errors + 1;
        $display("[%0t] ERROR apb: read %h returned %h with unknown bits", $time, addr, rdata);
      end
      if (waits < 1 || waits > limit) begin
        errors = errors + 1;
        $display("[%0t] ERROR apb: access at %h took %0d wait cycles, expected 1 to %0d", $time, addr, waits, limit);
      end
      @(posedge clk);
      #1;
      s_apb_psel = 1'b0;
      s_apb_penable = 1'b0;
    end
  endtask

  task apb_write;
    input [15:0] addr;
    input [31:0] data;
    reg [31:0] rdata;
    reg err;
    begin
      apb_access(1'b1, addr, data, 4'hF, rdata, err);
      if (err !== 1'b0) begin
        errors = errors + 1;
        $display("[%0t] ERROR apb: write %h <= %h answered with pslverr", $time, addr, data);
      end
    end
  endtask

  task apb_write_strobe;
    input [15:0] addr;
    input [31:0] data;
    input [3:0] strb;
    reg [31:0] rdata;
    reg err;
    begin
      apb_access(1'b1, addr, data, strb, rdata, err);
      if (err !== 1'b0) begin
        errors = errors + 1;
        $display("[%0t] ERROR apb: write %h <= %h strobe %h answered with pslverr", $time, addr, data, strb);
      end
    end
  endtask

  task apb_read;
    input [15:0] addr;
    output [31:0] data;
    reg err;
    begin
      apb_access(1'b0, addr, 32'h0, 4'h0, data, err);
      if (err !== 1'b0) begin
        errors = errors + 1;
        $display("[%0t] ERROR apb: read %h answered with pslverr", $time, addr);
      end
    end
  endtask

  // Read and compare under a mask
  task apb_check;
    input [15:0] addr;
    input [31:0] want;
    input [31:0] mask;
    reg [31:0] data;
    begin
      apb_read(addr, data);
      if ((data & mask) !== (want & mask)) begin
        errors = errors + 1;
        $display("[%0t] ERROR apb: read %h gave %h, expected %h under mask %h", $time, addr, data, want, mask);
      end
    end
  endtask

  // Access that must end with pslverr
  task apb_refused;
    input write;
    input [15:0] addr;
    input [31:0] data;
    reg [31:0] rdata;
    reg err;
    begin
      apb_access(write, addr, data, 4'hF, rdata, err);
      if (err !== 1'b1) begin
        errors = errors + 1;
        $display("[%0t] ERROR apb: %0s at %h not refused", $time, write ? "write" : "read", addr);
      end
    end
  endtask

  // One sample strobe in the coming cycle
  task strobe;
    input [3:0] sample_i;
    input [3:0] sample_q;
    begin
      @(negedge clk);
      fe_strobe = 1'b1;
      fe_i = sample_i;
      fe_q = sample_q;
      @(negedge clk);
      fe_strobe = 1'b0;
    end
  endtask

  task idle;
    input integer cycles;
    begin
      repeat (cycles) @(negedge clk);
    end
  endtask

  // Poll a status register until bit 0 clears or the limit passes
  task wait_not_busy;
    input [15:0] addr;
    input integer step;
    input integer limit;
    output [31:0] data;
    integer waited;
    begin
      waited = 0;
      apb_read(addr, data);
      while (data[0] === 1'b1 && waited < limit) begin
        idle(step);
        waited = waited + step;
        apb_read(addr, data);
      end
    end
  endtask

  // Reset from the all-X start with every input known
  task check_reset;
    begin
      repeat (RESET_CYCLES) @(posedge clk);
      @(negedge clk);
      if (!outputs_known) begin
        known_from = -1;
        fail("control outputs still unknown at the end of reset");
        report_unknown("in reset");
      end else begin
        if (known_from < 0) known_from = RESET_CYCLES;
        $display("[%0t] control outputs known after %0d of %0d reset cycles", $time, known_from, RESET_CYCLES);
        $display("MEASURE gls_reset_cycles_to_known %0d", known_from);
      end
      if (s_apb_pready !== 1'b0 || m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 || irq !== 1'b0)
        fail("pready, awvalid, wvalid or irq not low in reset");
      if (agc_valid !== 1'b0 || agc_i_hist !== 64'd0 || agc_q_hist !== 64'd0)
        fail("AGC ports not zero in reset");
      rst_n = 1'b1;
      checking = 1'b1;
    end
  endtask

  // First access right after reset, identity and reset values
  task check_reset_values;
    begin
      apb_check(REG_ID, 32'h495A_4731, 32'hFFFF_FFFF);
      apb_check(REG_BUILD, {8'd0, 8'd8, 8'd48, 7'd0, HIGH_DYNAMIC != 0}, 32'h00FF_FF01);
      apb_check(REG_VERSION, 32'h0000_0100, 32'hFFFF_FFFF);
      apb_check(REG_CTRL, 32'h0, 32'h0000_0007);
      apb_check(REG_IRQ_RAW, 32'h0, 32'h0003_FFFF);
      apb_check(REG_IRQ_ENABLE, 32'h0, 32'h0003_FFFF);
      apb_check(REG_IRQ_STATUS, 32'h0, 32'h0003_FFFF);
      apb_check(REG_FE_CFG, 32'h0, 32'h0000_00F3);
      apb_check(REG_FE_IF_FREQ, 32'h0, 32'hFFFF_FFFF);
      apb_check(REG_SAMPLE_LO, 32'h0, 32'hFFFF_FFFF);
      apb_check(REG_SAMPLE_HI, 32'h0, 32'h0000_FFFF);
      apb_check(REG_RS_RATE, 32'h0, 32'hFFFF_FFFF);
      apb_check(REG_SNAP_STATUS, 32'h0, 32'h0000_0003);
      apb_check(REG_SRCH_STATUS, 32'h0, 32'hFFFF_FF0F);
      apb_check(REG_MEAS_STATUS, 32'h0, 32'h0000_0007);
      apb_check(REG_EPOCH_COUNT, 32'h0, 32'hFFFF_FFFF);
      apb_check(REG_OVERRUN_COUNT, 32'h0, 32'h0000_FFFF);
      apb_check(REG_FE_ERROR_COUNT, 32'h0, 32'h0000_FFFF);
      apb_check(REG_LOOP_COEF, 32'h0, 32'hFFFF_FFFF);
      apb_check(REG_LOOP_COEF + 16'h7C, 32'h0, 32'hFFFF_FFFF);
      apb_check(REG_RING0 + RING_WR, 32'h0, 32'h0001_FFFF);
      apb_check(REG_RING0 + RING_STATUS, 32'h0, 32'hFFFF_0003);
      apb_check(REG_RING0 + 16'h40 + RING_CTRL, 32'h0, 32'h0000_0001);
      apb_check(REG_CODE_STATUS, 32'h0, 32'h0000_0001);
      apb_check(REG_AGC_CFG, 32'd16, 32'h0000_001F);
      apb_check(REG_AGC_STATUS, 32'h0, 32'h0000_FFFF);
      apb_check(REG_OWN_FREE_LO, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
      apb_check(REG_OWN_FREE_HI, 32'h0000_FFFF, 32'h0000_FFFF);
      apb_check(REG_OWN_FINE_LO, 32'h0, 32'hFFFF_FFFF);
      apb_check(REG_OWN_FINE_HI, 32'h0, 32'h0000_FFFF);
      apb_check(REG_OWN_HOST_LO, 32'h0, 32'hFFFF_FFFF);
      apb_check(REG_OWN_HOST_HI, 32'h0, 32'h0000_FFFF);
      $display("[%0t] identity and reset values checked", $time);
    end
  endtask

  // Read-write registers, two patterns each, written all before any is read
  // Loop registers 0 to 2 of a set keep bits 29:0 only.
  task check_read_write;
    reg [15:0] addr[0:19];
    reg [31:0] data;
    integer pass;
    integer k;
    begin
      addr[0] = REG_FE_IF_FREQ;
      addr[1] = REG_RS_SB_FREQ;
      addr[2] = REG_RS_RATE;
      addr[3] = REG_SRCH_DOP_START;
      addr[4] = REG_SRCH_DOP_STEP;
      addr[5] = REG_SRCH_CODE_INC;
      addr[6] = REG_SRCH_DOP_START_HZ;
      addr[7] = REG_SRCH_DOP_STEP_HZ;
      addr[8] = REG_HZ_TO_NCO_LO;
      addr[9] = REG_HZ_TO_NCO_HI;
      addr[10] = REG_NOM_CODE_FREQ_LO;
      addr[11] = REG_NOM_CODE_FREQ_HI;
      addr[12] = REG_LOOP_COEF;
      addr[13] = REG_LOOP_COEF + 16'h1C;
      addr[14] = REG_LOOP_COEF + 16'h24;
      addr[15] = REG_LOOP_COEF + 16'h7C;
      addr[16] = REG_RING0 + RING_BASE_LO;
      addr[17] = REG_RING0 + 16'h20 + RING_RD;
      addr[18] = REG_CODE_SEC0;
      addr[19] = REG_CODE_SEC0 + 16'h8;
      for (pass = 0; pass < 2; pass = pass + 1) begin
        for (k = 0; k < 20; k = k + 1) begin
          data = (32'hA5C3_5A3C ^ (k * 32'h0101_0101)) ^ (pass ? 32'hFFFF_FFFF : 32'h0);
          apb_write(addr[k], data);
        end
        for (k = 0; k < 20; k = k + 1) begin
          data = (32'hA5C3_5A3C ^ (k * 32'h0101_0101)) ^ (pass ? 32'hFFFF_FFFF : 32'h0);
          if (k == 16) apb_check(addr[k], data, 32'hFFFF_FFE0);
          else if (k == 17) apb_check(addr[k], data, 32'h0001_FFFF);
          else if (k == 12 || k == 14) apb_check(addr[k], data, 32'h3FFF_FFFF);
          else apb_check(addr[k], data, 32'hFFFF_FFFF);
        end
      end

      // Narrow fields
      apb_write(REG_CTRL, 32'h0000_0006);
      apb_check(REG_CTRL, 32'h0000_0006, 32'h0000_0007);
      apb_write(REG_CTRL, 32'h0);
      apb_write(REG_FE_CFG, 32'h0000_00A2);
      apb_check(REG_FE_CFG, 32'h0000_00A2, 32'h0000_00F3);
      apb_write(REG_IRQ_ENABLE, 32'h0002_AAAA);
      apb_check(REG_IRQ_ENABLE, 32'h0002_AAAA, 32'h0003_FFFF);
      apb_write(REG_IRQ_ENABLE, 32'h0);
      apb_write(REG_RING0 + RING_SIZE, 32'h0000_000B);
      apb_check(REG_RING0 + RING_SIZE, 32'h0000_000B, 32'h0000_001F);

      // Byte strobes
      apb_write(REG_FE_IF_FREQ, 32'h1122_3344);
      apb_write_strobe(REG_FE_IF_FREQ, 32'hAABB_CCDD, 4'b1010);
      apb_check(REG_FE_IF_FREQ, 32'hAA22_CC44, 32'hFFFF_FFFF);

      // Refused accesses change nothing
      apb_refused(1'b0, 16'h001C, 32'h0);
      apb_refused(1'b1, 16'h001C, 32'h0);
      apb_refused(1'b1, REG_VERSION, 32'h0000_0203);
      apb_refused(1'b1, REG_ID, 32'h1234_5678);
      apb_check(REG_ID, 32'h495A_4731, 32'hFFFF_FFFF);
      apb_refused(1'b1, REG_AGC_CFG, 32'd5);
      apb_check(REG_AGC_CFG, 32'd16, 32'h0000_001F);
      $display("[%0t] read-write registers, strobes and refused accesses checked", $time);
    end
  endtask

  // Claim channels and use their shadows
  task check_channels;
    reg [15:0] ch0;
    reg [15:0] ch5;
    reg [15:0] ch6;
    reg [15:0] ch47;
    begin
      ch0  = REG_CHANNEL;
      ch5  = REG_CHANNEL + 16'd5 * 16'h40;
      ch6  = REG_CHANNEL + 16'd6 * 16'h40;
      ch47 = REG_CHANNEL + 16'd47 * 16'h40;
      apb_write(REG_OWN_CLAIM_LO, 32'h0000_0021);
      apb_write(REG_OWN_CLAIM_HI, 32'h0000_8000);
      apb_check(REG_OWN_HOST_LO, 32'h0000_0021, 32'hFFFF_FFFF);
      apb_check(REG_OWN_HOST_HI, 32'h0000_8000, 32'h0000_FFFF);
      apb_check(REG_OWN_FREE_LO, 32'hFFFF_FFDE, 32'hFFFF_FFFF);
      apb_check(REG_OWN_FREE_HI, 32'h0000_7FFF, 32'h0000_FFFF);

      // Shadows of an owned channel read back what was written
      apb_write(ch5 + CH_MODE, 32'h0000_741E);
      apb_write(ch5 + CH_SPACING, 32'h0000_1A0D);
      apb_write(ch5 + CH_CARR_FREQ_LO, 32'h89AB_CDEF);
      apb_write(ch5 + CH_CARR_FREQ_HI, 32'h0123_4567);
      apb_write(ch5 + CH_CARR_RATE, 32'hFEDC_BA98);
      apb_write(ch5 + CH_CARR_JERK, 32'h0F0F_0F0F);
      apb_write(ch5 + CH_CODE_FRAC, 32'hDEAD_BEEF);
      apb_write(ch5 + CH_CODE_CHIP, 32'h0042_03FF);
      apb_write(ch5 + CH_CARR_PHASE, 32'h1357_9BDF);
      apb_write(ch5 + CH_START_LO, 32'h0000_1000);
      apb_write(ch5 + CH_START_HI, 32'h0000_0001);
      apb_write(ch5 + CH_CODE_FREQ_LO, 32'h7654_3210);
      apb_write(ch5 + CH_CODE_FREQ_HI, 32'h0000_0C00);
      apb_write(ch0 + CH_CODE_FRAC, 32'h0BAD_F00D);
      apb_write(ch47 + CH_CODE_FRAC, 32'hC0DE_CAFE);
      apb_check(ch5 + CH_MODE, 32'h0000_741E, 32'h0000_7FFF);
      apb_check(ch5 + CH_SPACING, 32'h0000_1A0D, 32'h0000_FFFF);
      apb_check(ch5 + CH_CARR_FREQ_LO, 32'h89AB_CDEF, 32'hFFFF_FFFF);
      apb_check(ch5 + CH_CARR_FREQ_HI, 32'h0123_4567, 32'hFFFF_FFFF);
      apb_check(ch5 + CH_CARR_RATE, 32'hFEDC_BA98, 32'hFFFF_FFFF);
      apb_check(ch5 + CH_CARR_JERK, HIGH_DYNAMIC ? 32'h0F0F_0F0F : 32'h0, 32'hFFFF_FFFF);
      apb_check(ch5 + CH_CODE_FRAC, 32'hDEAD_BEEF, 32'hFFFF_FFFF);
      apb_check(ch5 + CH_CODE_CHIP, 32'h0042_03FF, 32'h007F_0FFF);
      apb_check(ch5 + CH_CARR_PHASE, 32'h1357_9BDF, 32'hFFFF_FFFF);
      apb_check(ch5 + CH_START_LO, 32'h0000_1000, 32'hFFFF_FFFF);
      apb_check(ch5 + CH_START_HI, 32'h0000_0001, 32'h0000_FFFF);
      apb_check(ch5 + CH_CODE_FREQ_LO, 32'h7654_3210, 32'hFFFF_FFFF);
      apb_check(ch5 + CH_CODE_FREQ_HI, 32'h0000_0C00, 32'hFFFF_FFFF);
      apb_check(ch0 + CH_CODE_FRAC, 32'h0BAD_F00D, 32'hFFFF_FFFF);
      apb_check(ch47 + CH_CODE_FRAC, 32'hC0DE_CAFE, 32'hFFFF_FFFF);

      // No command sent, so the channel is neither pending nor active
      apb_check(ch5 + CH_STATUS, 32'h0, 32'h0000_0024);

      // A channel that is not owned by the host refuses shadow writes
      apb_refused(1'b1, ch6 + CH_CODE_FRAC, 32'h1111_1111);
      $display("[%0t] ownership and channel shadows checked", $time);
    end
  endtask

  // Code loading: registers, data words and the C/A generator
  task check_code;
    reg [31:0] data;
    integer k;
    begin
      apb_write(REG_CODE_SLOT, 32'd3);
      apb_check(REG_CODE_SLOT, 32'd3, 32'h0000_003F);
      apb_write(REG_CODE_LEN, 32'h0001_0200);
      apb_check(REG_CODE_LEN, 32'h0001_0200, 32'h0001_1FFF);
      apb_refused(1'b1, REG_CODE_LEN, 32'h0000_0064);
      apb_check(REG_CODE_LEN, 32'h0001_0200, 32'h0001_1FFF);
      apb_write(REG_CODE_SEC_LEN, 32'd100);
      apb_check(REG_CODE_SEC_LEN, 32'd100, 32'h0000_007F);
      for (k = 0; k < 16; k = k + 1) apb_write(REG_CODE_DATA, 32'h9E37_79B9 * (k + 1));

      // Generate PRN 1 into slot 4 and wait for the generator
      apb_write(REG_CODE_SLOT, 32'd4);
      apb_write(REG_CODE_GEN, 32'h8000_00DF);
      wait_not_busy(REG_CODE_STATUS, 10, 1200, data);
      if (data[0] !== 1'b0) fail("code generator still busy after 1,200 cycles");
      $display("[%0t] code loading and generator checked", $time);
    end
  endtask

  // AGC window of 256 four-bit samples with a time mark among them
  task check_samples;
    reg [31:0] data;
    reg [63:0] want_i;
    reg [63:0] want_q;
    reg [63:0] word;
    integer k;
    integer strobe_cycle;
    integer mark_cycle;
    integer mark_index;
    begin
      apb_write(REG_FE_CFG, 32'h0000_0002);
      apb_write(REG_AGC_CFG, 32'd8);
      apb_write(REG_IRQ_RAW, 32'h0003_FFFF);
      apb_write(REG_IRQ_ENABLE, (32'd1 << IRQ_MARK) | (32'd1 << IRQ_AGC) | (32'd1 << IRQ_FE_ERROR));
      apb_write(REG_RING0 + RING_BASE_LO, RING_BASE[31:0]);
      apb_write(REG_RING0 + RING_BASE_HI, {24'd0, RING_BASE[39:32]});
      apb_write(REG_RING0 + RING_SIZE, 32'd3);
      apb_write(REG_RING0 + RING_RD, 32'd0);
      apb_write(REG_RING0 + RING_CTRL, 32'd1);
      apb_write(REG_CTRL, 32'd1);
      if (irq !== 1'b0) fail("irq high before any enabled event");

      // I walks all sixteen codes, Q stays at 3
      mark_index = 100;
      mark_cycle = -1;
      strobe_cycle = -1;
      for (k = 0; k < 256; k = k + 1) begin
        strobe(k[3:0], 4'd3);
        if (k == mark_index) strobe_cycle = cycle;
        if (k == mark_index) begin
          // Raise the mark for the edge five cycles after the strobe's
          idle(4);
          time_mark  = 1'b1;
          mark_cycle = cycle + 1;
          idle(4);
          time_mark = 1'b0;
          idle(3);
        end else begin
          idle(11);
        end
      end
      idle(8);

      // Every I level holds 32 samples, Q level 3 all 256
      want_i = 64'h2020_2020_2020_2020;
      want_q = 64'h0000_0000_FF00_0000;
      if (agc_pulses != 1) begin
        errors = errors + 1;
        $display("[%0t] ERROR agc_valid pulsed %0d times, expected once", $time, agc_pulses);
      end
      if (agc_i_seen !== want_i || agc_q_seen !== want_q) begin
        errors = errors + 1;
        $display("[%0t] ERROR agc ports %h %h, expected %h %h", $time, agc_i_seen, agc_q_seen, want_i, want_q);
      end
      if (agc_i_hist !== want_i || agc_q_hist !== want_q) fail("agc ports did not hold the window");
      for (k = 0; k < 8; k = k + 1) begin
        apb_check(REG_AGC_I_HIST0 + 4 * k, 32'd32, 32'h001F_FFFF);
        apb_check(REG_AGC_Q_HIST0 + 4 * k, (k == 3) ? 32'd256 : 32'd0, 32'h001F_FFFF);
      end
      apb_check(REG_AGC_STATUS, 32'd1, 32'h0000_FFFF);
      apb_check(REG_SAMPLE_LO, 32'd256, 32'hFFFF_FFFF);
      apb_check(REG_FE_ERROR_COUNT, 32'd0, 32'h0000_FFFF);

      // Time mark record at slot 0 of the measurement ring
      apb_check(REG_RING0 + RING_WR, 32'd1, 32'h0001_FFFF);
      apb_check(REG_IRQ_RAW, (32'd1 << IRQ_MARK) | (32'd1 << IRQ_AGC), 32'h0003_FFFF);
      if (irq !== 1'b1) fail("irq low with enabled events set");
      if (u_mem.bursts != 1 || u_mem.errors != 0) begin
        errors = errors + 1;
        $display("[%0t] ERROR axi: %0d bursts, %0d protocol errors, expected one clean burst", $time, u_mem.bursts,
                 u_mem.errors);
      end
      word = u_mem.mem[0];
      if (word[7:0] !== 8'h03 || word[8] !== 1'b0 || word[63:32] !== 32'd0) begin
        errors = errors + 1;
        $display("[%0t] ERROR time mark record word 0 %h, expected type 3, none lost, mark 0", $time, word);
      end
      word = u_mem.mem[1];
      if (word[47:0] !== mark_index) begin
        errors = errors + 1;
        $display("[%0t] ERROR time mark record word 1 %h, expected sample %0d", $time, word, mark_index);
      end
      word = u_mem.mem[2];
      if (word[15:0] !== mark_cycle - strobe_cycle) begin
        errors = errors + 1;
        $display("[%0t] ERROR time mark record word 2 %h, expected %0d cycles", $time, word, mark_cycle - strobe_cycle);
      end
      $display("[%0t] AGC window, sample count and time mark record checked", $time);

      // Two strobes 5 cycles apart count one front-end error
      apb_write(REG_IRQ_RAW, 32'h0003_FFFF);
      if (irq !== 1'b0) fail("irq high after the events were cleared");
      strobe(4'd1, 4'd1);
      idle(4);
      strobe(4'd1, 4'd1);
      idle(4);
      apb_check(REG_FE_ERROR_COUNT, 32'd1, 32'h0000_FFFF);
      apb_check(REG_IRQ_RAW, 32'd1 << IRQ_FE_ERROR, 32'h0003_FFFF);
      apb_check(REG_IRQ_STATUS, 32'd1 << IRQ_FE_ERROR, 32'h0003_FFFF);
      if (irq !== 1'b1) fail("irq low after a front-end error");
      apb_write(REG_IRQ_STATUS, 32'd1 << IRQ_FE_ERROR);
      apb_check(REG_IRQ_RAW, 32'h0, 32'h0003_FFFF);
      if (irq !== 1'b0) fail("irq high after the front-end error was cleared");
      $display("[%0t] front-end error interrupt checked", $time);
    end
  endtask

  // Vectors of the model search
  reg [8*256-1:0] vectors;
  reg [3:0] sample_i[0:MAX_SAMPLES-1];
  reg [3:0] sample_q[0:MAX_SAMPLES-1];
  integer sample_count;
  reg [63:0] expect_tag_sample;
  reg [63:0] expect_tag_phase;
  integer expect_candidates;

  task open_vector;
    input [8*32-1:0] name;
    output integer fd;
    reg [8*300-1:0] path;
    begin
      $sformat(path, "%0s/%0s", vectors, name);
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $display("[%0t] ERROR cannot open %0s/%0s", $time, vectors, name);
        $display("TEST FAILED");
        $finish;
      end
    end
  endtask

  // Replay a file of "address data" APB writes
  task apb_script;
    input [8*32-1:0] name;
    integer fd;
    integer code;
    reg [31:0] addr;
    reg [31:0] data;
    begin
      open_vector(name, fd);
      code = $fscanf(fd, "%h %h\n", addr, data);
      while (code == 2) begin
        apb_write(addr[15:0], data);
        code = $fscanf(fd, "%h %h\n", addr, data);
      end
      $fclose(fd);
    end
  endtask

  task load_vectors;
    integer fd;
    integer code;
    reg [31:0] value_i;
    reg [31:0] value_q;
    reg [8*32-1:0] key;
    reg [63:0] value;
    begin
      open_vector("samples.hex", fd);
      sample_count = 0;
      code = $fscanf(fd, "%h %h\n", value_i, value_q);
      while (code == 2 && sample_count < MAX_SAMPLES) begin
        sample_i[sample_count] = value_i[3:0];
        sample_q[sample_count] = value_q[3:0];
        sample_count = sample_count + 1;
        code = $fscanf(fd, "%h %h\n", value_i, value_q);
      end
      $fclose(fd);
      expect_candidates = -1;
      expect_tag_sample = {64{1'bx}};
      expect_tag_phase = {64{1'bx}};
      open_vector("expect.txt", fd);
      code = $fscanf(fd, "%s %d\n", key, value);
      while (code == 2) begin
        if (key == "tag_sample") expect_tag_sample = value;
        if (key == "tag_phase") expect_tag_phase = value;
        if (key == "candidates") expect_candidates = value;
        code = $fscanf(fd, "%s %d\n", key, value);
      end
      $fclose(fd);
      if (sample_count == 0 || expect_candidates < 1 || ^expect_tag_sample === 1'bx || ^expect_tag_phase === 1'bx) begin
        $display("[%0t] ERROR vectors in %0s incomplete", $time, vectors);
        $display("TEST FAILED");
        $finish;
      end
      $display("[%0t] %0d samples and %0d candidates from %0s", $time, sample_count, expect_candidates, vectors);
    end
  endtask

  // Snapshot, coarse search and coarse-only records against the model
  task check_search;
    reg [31:0] data;
    reg [255:0] want;
    reg [255:0] seen;
    integer fd;
    integer code;
    integer k;
    integer word;
    integer records;
    integer polls;
    begin
      load_vectors;
      apb_write(REG_CTRL, 32'd0);
      apb_write(REG_IRQ_ENABLE, 32'd0);
      apb_write(REG_IRQ_RAW, 32'h0003_FFFF);
      apb_script("setup.apb");

      // Capture go between the first and the second sample, as the model assumes
      fork
        for (k = 0; k < sample_count; k = k + 1) begin
          strobe(sample_i[k], sample_q[k]);
          idle(11);
        end
        apb_script("capture.apb");
      join
      apb_read(REG_SNAP_STATUS, data);
      if (data[1:0] !== 2'b10) begin
        errors = errors + 1;
        $display("[%0t] ERROR SNAP_STATUS %h after the samples, expected valid and not busy", $time, data);
      end
      apb_check(REG_SNAP_TAG_SAMPLE_LO, expect_tag_sample[31:0], 32'hFFFF_FFFF);
      apb_check(REG_SNAP_TAG_SAMPLE_HI, {16'd0, expect_tag_sample[47:32]}, 32'h0000_FFFF);
      apb_check(REG_SNAP_TAG_PHASE, expect_tag_phase[31:0], 32'hFFFF_FFFF);

      // Search and wait for done
      apb_script("search.apb");
      wait_not_busy(REG_SRCH_STATUS, 100, 40000, data);
      if (data[3:0] !== 4'b0010 || data[15:8] !== expect_candidates || data[31:16] !== 16'd1) begin
        errors = errors + 1;
        $display("[%0t] ERROR SRCH_STATUS %h, expected done, %0d candidates, search id 1", $time, data,
                 expect_candidates);
      end
      apb_read(REG_SRCH_CYCLES, data);
      $display("[%0t] search done, SRCH_CYCLES %0d", $time, data);

      // Coarse-only records in the acquisition ring
      polls = 0;
      apb_read(REG_RING0 + 16'h40 + RING_WR, data);
      while (data[16:0] < expect_candidates && polls < 100) begin
        idle(100);
        polls = polls + 1;
        apb_read(REG_RING0 + 16'h40 + RING_WR, data);
      end
      if (data[16:0] !== expect_candidates) begin
        errors = errors + 1;
        $display("[%0t] ERROR acquisition ring write index %0d, expected %0d", $time, data[16:0], expect_candidates);
      end
      records = 0;
      open_vector("acq_records.hex", fd);
      code = $fscanf(fd, "%h\n", want);
      while (code == 1) begin
        for (word = 0; word < 4; word = word + 1)
          seen[64*word+:64] = u_mem.mem[(ACQ_RING_BASE - RING_BASE) / 8 + 4 * records + word];
        if (seen !== want) begin
          errors = errors + 1;
          $display("[%0t] ERROR acquisition record %0d: %h, model %h", $time, records, seen, want);
        end else begin
          $display("[%0t] acquisition record %0d matches the model", $time, records);
        end
        records = records + 1;
        code = $fscanf(fd, "%h\n", want);
      end
      $fclose(fd);
      if (records != expect_candidates) fail("record count of the model differs from its candidate count");
      apb_read(REG_IRQ_RAW, data);
      if (data[IRQ_SNAP_DONE] !== 1'b1 || data[IRQ_SEARCH_DONE] !== 1'b1 || data[IRQ_ACQ_RECORD] !== 1'b1
          || data[IRQ_FE_ERROR] !== 1'b0) begin
        errors = errors + 1;
        $display("[%0t] ERROR IRQ_RAW %h, expected capture done, search done and record, no error", $time, data);
      end
      if (u_mem.errors != 0) fail("AXI protocol errors in the search phase");
      $display("[%0t] snapshot, search and acquisition records checked", $time);
    end
  endtask

  // Watch for a write request while every ring is disabled
  always @(posedge clk) begin
    if (rst_n && axi_quiet && m_axi_awvalid === 1'b1) fail("awvalid high with every ring disabled by reset");
  end

  // One reset cycle in traffic, then an ID read whose setup phase is the first cycle after reset
  task reset_in_traffic;
    input [8*40-1:0] where;
    begin
      @(negedge clk);
      rst_n = 1'b0;
      @(negedge clk);
      if (!outputs_known) begin
        fail("control outputs unknown in the first cycle after a reset in traffic");
        report_unknown("after a reset in traffic");
      end
      if (s_apb_pready !== 1'b0 || s_apb_pslverr !== 1'b0 || m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0
          || m_axi_bready !== 1'b1 || irq !== 1'b0)
        fail("pready, pslverr, awvalid, wvalid, bready or irq not at its reset value after a reset in traffic");
      if (agc_valid !== 1'b0 || agc_i_hist !== 64'd0 || agc_q_hist !== 64'd0)
        fail("AGC ports not zero after a reset in traffic");
      $display("[%0t] reset of one cycle %0s, control outputs at their reset values", $time, where);
      rst_n = 1'b1;
      apb_now = 1'b1;
      apb_check(REG_ID, 32'h495A_4731, 32'hFFFF_FFFF);

      // Reset values of the state that the traffic had changed
      apb_check(REG_CTRL, 32'h0, 32'h0000_0007);
      apb_check(REG_IRQ_RAW, 32'h0, 32'h0003_FFFF);
      apb_check(REG_IRQ_ENABLE, 32'h0, 32'h0003_FFFF);
      apb_check(REG_SNAP_STATUS, 32'h0, 32'h0000_0003);
      apb_check(REG_SRCH_STATUS, 32'h0, 32'hFFFF_FF0F);
      apb_check(REG_SAMPLE_LO, 32'h0, 32'hFFFF_FFFF);
      apb_check(REG_RING0 + RING_WR, 32'h0, 32'h0001_FFFF);
      apb_check(REG_RING0 + 16'h40 + RING_WR, 32'h0, 32'h0001_FFFF);
      apb_check(REG_RING0 + 16'h40 + RING_CTRL, 32'h0, 32'h0000_0001);
      apb_check(REG_CODE_STATUS, 32'h0, 32'h0000_0001);
      apb_check(REG_OWN_FREE_LO, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
      apb_check(REG_OWN_FREE_HI, 32'h0000_FFFF, 32'h0000_FFFF);
      $display("[%0t] ID in the first access after the reset, reset values checked", $time);
    end
  endtask

  // Resets in the middle of a search and of a record burst, each followed by work
  task check_reset_in_traffic;
    reg [31:0] data;
    integer waited;
    integer bursts;
    begin
      // Reset a search halfway
      apb_script("search.apb");
      idle(600);
      apb_read(REG_SRCH_STATUS, data);
      if (data[0] !== 1'b1) begin
        errors = errors + 1;
        $display("[%0t] ERROR SRCH_STATUS %h before the reset, expected a running search", $time, data);
      end
      reset_in_traffic("in a search");

      // Capture and search again, the record slots forgotten first
      u_mem.forget(0);
      check_search;

      // Reset while a record burst is on the write channel
      apb_script("search.apb");
      waited = 0;
      @(negedge clk);
      while (!(m_axi_wvalid === 1'b1 && m_axi_wready === 1'b1 && m_axi_wlast === 1'b0) && waited < 4000) begin
        @(negedge clk);
        waited = waited + 1;
      end
      if (waited >= 4000) fail("no record burst within 4,000 cycles of the search");
      bursts = u_mem.bursts;
      axi_quiet = 1'b1;
      reset_in_traffic("in a record burst");
      idle(20);
      axi_quiet = 1'b0;
      if (u_mem.bursts != bursts) fail("abandoned burst counted as finished");
      if (u_mem.errors != 0) fail("AXI protocol errors around the resets in traffic");

      // Registers work again
      apb_write(REG_FE_IF_FREQ, 32'h1122_3344);
      apb_check(REG_FE_IF_FREQ, 32'h1122_3344, 32'hFFFF_FFFF);
      apb_write(REG_RING0 + 16'h40 + RING_SIZE, 32'd4);
      apb_check(REG_RING0 + 16'h40 + RING_SIZE, 32'd4, 32'h0000_001F);
      $display("[%0t] resets in traffic checked", $time);
    end
  endtask

  // Report progress on long gate-level runs
  always @(posedge clk) begin
    if (cycle % 1000 == 0 && cycle > 0) begin
      $display("[%0t] cycle %0d", $time, cycle);
      $fflush;
    end
  end

  integer start_time;

  initial begin
    if (!$value$plusargs("vectors=%s", vectors)) begin
      $display("[%0t] ERROR no +vectors=<directory> of the model search", $time);
      $display("TEST FAILED");
      $finish;
    end
    $display("[%0t] gate-level test of itz_gnss, HIGH_DYNAMIC=%0d, reset %0d cycles", $time, HIGH_DYNAMIC,
             RESET_CYCLES);
    check_reset;
    check_reset_values;
    check_read_write;
    check_channels;
    check_code;
    check_samples;
    check_search;
    check_reset_in_traffic;
    idle(4);
    $display("MEASURE gls_cycles %0d", cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
