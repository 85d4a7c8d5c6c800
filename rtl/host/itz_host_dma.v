// Record DMA for three rings

`include "itz_defs.vh"

module itz_host_dma #(
    parameter integer AXI_ADDR_W = 40
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  reg_wr,
    input  wire [           1:0] reg_ring,
    input  wire [           2:0] reg_sel,
    input  wire [          31:0] reg_wdata,
    input  wire [           3:0] reg_strb,
    output wire [          31:0] reg_rdata,
    input  wire                  meas_rec_valid,
    output wire                  meas_rec_ready,
    input  wire [`ITZ_REC_W-1:0] meas_rec_data,
    input  wire                  nav_rec_valid,
    output wire                  nav_rec_ready,
    input  wire [`ITZ_REC_W-1:0] nav_rec_data,
    input  wire                  acq_rec_valid,
    output wire                  acq_rec_ready,
    input  wire [`ITZ_REC_W-1:0] acq_rec_data,
    output wire                  m_axi_awvalid,
    input  wire                  m_axi_awready,
    output wire [           3:0] m_axi_awid,
    output wire [AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [           7:0] m_axi_awlen,
    output wire [           2:0] m_axi_awsize,
    output wire [           1:0] m_axi_awburst,
    output wire                  m_axi_awlock,
    output wire [           3:0] m_axi_awcache,
    output wire [           2:0] m_axi_awprot,
    output wire [           3:0] m_axi_awqos,
    output wire                  m_axi_wvalid,
    input  wire                  m_axi_wready,
    output wire [          63:0] m_axi_wdata,
    output wire [           7:0] m_axi_wstrb,
    output wire                  m_axi_wlast,
    input  wire                  m_axi_bvalid,
    output wire                  m_axi_bready,
    input  wire [           3:0] m_axi_bid,
    input  wire [           1:0] m_axi_bresp,
    output wire [           2:0] halt_events,
    output wire                  meas_drop_event
);

  localparam integer NUM_RINGS = 3;
  localparam integer MAX_OUT = 4;
  localparam integer OUT_W = 3;
  localparam [7:0] BURST_LEN = 8'd3;
  localparam [2:0] BURST_SIZE = 3'd3;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [1:0] RING_MEAS = 2'd0;
  localparam [1:0] RING_NAV = 2'd1;
  localparam [1:0] RING_ACQ = 2'd2;
  localparam [1:0] RING_NONE = 2'd3;

  // Register writes reach the rings one cycle after the APB access, which
  // keeps the address decode off the ring counter paths; the next APB
  // access phase is at least two cycles later, so reads see the write.
  reg [NUM_RINGS-1:0] ring_wr_reg;
  reg [          2:0] ring_sel_reg;
  reg [         31:0] ring_wdata_reg;
  reg [          3:0] ring_strb_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_wr_reg <= {NUM_RINGS{1'b0}};
    end else begin
      ring_wr_reg[0] <= reg_wr && (reg_ring == RING_MEAS);
      ring_wr_reg[1] <= reg_wr && (reg_ring == RING_NAV);
      ring_wr_reg[2] <= reg_wr && (reg_ring == RING_ACQ);
    end
  end

  always @(posedge clk) begin
    if (reg_wr) begin
      ring_sel_reg   <= reg_sel;
      ring_wdata_reg <= reg_wdata;
      ring_strb_reg  <= reg_strb;
    end
  end

  // Ring instances
  wire [          31:0] ring_rdata  [0:NUM_RINGS-1];
  wire [ NUM_RINGS-1:0] can_issue;
  wire [ NUM_RINGS-1:0] issue;
  wire [AXI_ADDR_W-1:0] issue_addr  [0:NUM_RINGS-1];
  wire [           1:0] issue_entry [0:NUM_RINGS-1];
  wire [          63:0] beat_data   [0:NUM_RINGS-1];
  wire [ NUM_RINGS-1:0] resp_valid;
  wire [ NUM_RINGS-1:0] drop_events;
  wire [           1:0] w_entry;
  wire [           1:0] w_beat;
  wire                  resp_err;

  itz_host_ring #(
      .AXI_ADDR_W    (AXI_ADDR_W),
      .DROP_WHEN_FULL(1)
  ) u_ring_meas (
      .clk        (clk),
      .rst_n      (rst_n),
      .reg_wr     (ring_wr_reg[0]),
      .wr_sel     (ring_sel_reg),
      .rd_sel     (reg_sel),
      .reg_wdata  (ring_wdata_reg),
      .reg_strb   (ring_strb_reg),
      .reg_rdata  (ring_rdata[0]),
      .rec_valid  (meas_rec_valid),
      .rec_ready  (meas_rec_ready),
      .rec_data   (meas_rec_data),
      .can_issue  (can_issue[0]),
      .issue      (issue[0]),
      .issue_addr (issue_addr[0]),
      .issue_entry(issue_entry[0]),
      .beat_entry (w_entry),
      .beat_index (w_beat),
      .beat_data  (beat_data[0]),
      .resp_valid (resp_valid[0]),
      .resp_err   (resp_err),
      .halt_event (halt_events[0]),
      .drop_event (drop_events[0])
  );

  itz_host_ring #(
      .AXI_ADDR_W    (AXI_ADDR_W),
      .DROP_WHEN_FULL(0)
  ) u_ring_nav (
      .clk        (clk),
      .rst_n      (rst_n),
      .reg_wr     (ring_wr_reg[1]),
      .wr_sel     (ring_sel_reg),
      .rd_sel     (reg_sel),
      .reg_wdata  (ring_wdata_reg),
      .reg_strb   (ring_strb_reg),
      .reg_rdata  (ring_rdata[1]),
      .rec_valid  (nav_rec_valid),
      .rec_ready  (nav_rec_ready),
      .rec_data   (nav_rec_data),
      .can_issue  (can_issue[1]),
      .issue      (issue[1]),
      .issue_addr (issue_addr[1]),
      .issue_entry(issue_entry[1]),
      .beat_entry (w_entry),
      .beat_index (w_beat),
      .beat_data  (beat_data[1]),
      .resp_valid (resp_valid[1]),
      .resp_err   (resp_err),
      .halt_event (halt_events[1]),
      .drop_event (drop_events[1])
  );

  itz_host_ring #(
      .AXI_ADDR_W    (AXI_ADDR_W),
      .DROP_WHEN_FULL(0)
  ) u_ring_acq (
      .clk        (clk),
      .rst_n      (rst_n),
      .reg_wr     (ring_wr_reg[2]),
      .wr_sel     (ring_sel_reg),
      .rd_sel     (reg_sel),
      .reg_wdata  (ring_wdata_reg),
      .reg_strb   (ring_strb_reg),
      .reg_rdata  (ring_rdata[2]),
      .rec_valid  (acq_rec_valid),
      .rec_ready  (acq_rec_ready),
      .rec_data   (acq_rec_data),
      .can_issue  (can_issue[2]),
      .issue      (issue[2]),
      .issue_addr (issue_addr[2]),
      .issue_entry(issue_entry[2]),
      .beat_entry (w_entry),
      .beat_index (w_beat),
      .beat_data  (beat_data[2]),
      .resp_valid (resp_valid[2]),
      .resp_err   (resp_err),
      .halt_event (halt_events[2]),
      .drop_event (drop_events[2])
  );

  assign reg_rdata = (reg_ring != RING_NONE) ? ring_rdata[reg_ring] : 32'd0;
  assign meas_drop_event = drop_events[0];

  // Round robin over rings with a record to issue
  reg [1:0] rr_last_reg;
  reg [1:0] pick;
  reg pick_found;
  reg [OUT_W-1:0] outstanding_reg;
  reg awvalid_reg;
  reg [AXI_ADDR_W-1:0] awaddr_reg;
  reg [1:0] aw_ring_reg;
  reg [1:0] aw_entry_reg;

  wire aw_fire = awvalid_reg && m_axi_awready;
  wire b_fire = m_axi_bvalid;
  wire                 aw_load = (!awvalid_reg || m_axi_awready) &&
      (outstanding_reg < MAX_OUT[OUT_W-1:0]) && pick_found;

  always @(*) begin
    pick = 2'd0;
    pick_found = 1'b0;
    case (rr_last_reg)
      2'd0: begin
        if (can_issue[1]) begin
          pick = 2'd1;
          pick_found = 1'b1;
        end else if (can_issue[2]) begin
          pick = 2'd2;
          pick_found = 1'b1;
        end else if (can_issue[0]) begin
          pick = 2'd0;
          pick_found = 1'b1;
        end
      end
      2'd1: begin
        if (can_issue[2]) begin
          pick = 2'd2;
          pick_found = 1'b1;
        end else if (can_issue[0]) begin
          pick = 2'd0;
          pick_found = 1'b1;
        end else if (can_issue[1]) begin
          pick = 2'd1;
          pick_found = 1'b1;
        end
      end
      default: begin
        if (can_issue[0]) begin
          pick = 2'd0;
          pick_found = 1'b1;
        end else if (can_issue[1]) begin
          pick = 2'd1;
          pick_found = 1'b1;
        end else if (can_issue[2]) begin
          pick = 2'd2;
          pick_found = 1'b1;
        end
      end
    endcase
  end

  assign issue[0] = aw_load && (pick == 2'd0);
  assign issue[1] = aw_load && (pick == 2'd1);
  assign issue[2] = aw_load && (pick == 2'd2);

  // Address channel, counting records until their response
  always @(posedge clk) begin
    if (!rst_n) begin
      rr_last_reg <= 2'd2;
      outstanding_reg <= {OUT_W{1'b0}};
      awvalid_reg <= 1'b0;
      awaddr_reg <= {AXI_ADDR_W{1'b0}};
      aw_ring_reg <= 2'd0;
      aw_entry_reg <= 2'd0;
    end else begin
      outstanding_reg <= outstanding_reg + {{(OUT_W - 1) {1'b0}}, aw_load} -
          {{(OUT_W - 1) {1'b0}}, b_fire};
      if (aw_load) begin
        awvalid_reg  <= 1'b1;
        awaddr_reg   <= issue_addr[pick];
        aw_ring_reg  <= pick;
        aw_entry_reg <= issue_entry[pick];
        rr_last_reg  <= pick;
      end else if (m_axi_awready) begin
        awvalid_reg <= 1'b0;
      end
    end
  end

  // Queue accepted bursts for the data channel and for the responses
  wire       wq_valid;
  wire       wq_pop;
  wire [3:0] wq_data;
  wire       wq_ready;
  wire       bq_ready;
  wire       bq_valid;
  wire [1:0] bq_ring;
  wire [2:0] wq_level;
  wire [2:0] bq_level;

  itz_fifo #(
      .WIDTH     (4),
      .DEPTH_LOG2(2)
  ) u_w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_fire),
      .in_ready (wq_ready),
      .in_data  ({aw_ring_reg, aw_entry_reg}),
      .out_valid(wq_valid),
      .out_ready(wq_pop),
      .out_data (wq_data),
      .level    (wq_level)
  );

  itz_fifo #(
      .WIDTH     (2),
      .DEPTH_LOG2(2)
  ) u_b_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_fire),
      .in_ready (bq_ready),
      .in_data  (aw_ring_reg),
      .out_valid(bq_valid),
      .out_ready(b_fire),
      .out_data (bq_ring),
      .level    (bq_level)
  );

  // Data channel, four beats per record
  reg         wvalid_reg;
  reg  [63:0] wdata_reg;
  reg         wlast_reg;
  reg  [ 1:0] beat_reg;

  wire        w_load = (!wvalid_reg || m_axi_wready) && wq_valid;
  wire [ 1:0] w_ring = wq_data[3:2];

  assign w_entry = wq_data[1:0];
  assign w_beat  = beat_reg;
  assign wq_pop  = w_load && (beat_reg == 2'd3);

  always @(posedge clk) begin
    if (!rst_n) begin
      wvalid_reg <= 1'b0;
      wlast_reg  <= 1'b0;
      beat_reg   <= 2'd0;
    end else begin
      if (w_load) begin
        wvalid_reg <= 1'b1;
        wlast_reg  <= (beat_reg == 2'd3);
        beat_reg   <= beat_reg + 1'b1;
      end else if (m_axi_wready) begin
        wvalid_reg <= 1'b0;
        wlast_reg  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (w_load) begin
      wdata_reg <= (w_ring != RING_NONE) ? beat_data[w_ring] : 64'd0;
    end
  end

  // Responses come back in issue order because every burst uses one ID
  assign resp_err = m_axi_bresp[1];
  assign resp_valid[0] = b_fire && bq_valid && (bq_ring == RING_MEAS);
  assign resp_valid[1] = b_fire && bq_valid && (bq_ring == RING_NAV);
  assign resp_valid[2] = b_fire && bq_valid && (bq_ring == RING_ACQ);

  // Every burst uses ID 0, and only bresp[1] separates errors from OKAY and EXOKAY
  wire unused_inputs = &{1'b0, m_axi_bid, m_axi_bresp[0], drop_events[2:1], wq_ready, bq_ready,
      wq_level, bq_level};

  // AXI outputs
  assign m_axi_awvalid = awvalid_reg;
  assign m_axi_awid = 4'd0;
  assign m_axi_awaddr = awaddr_reg;
  assign m_axi_awlen = BURST_LEN;
  assign m_axi_awsize = BURST_SIZE;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;
  assign m_axi_awqos = 4'd0;
  assign m_axi_wvalid = wvalid_reg;
  assign m_axi_wdata = wdata_reg;
  assign m_axi_wstrb = 8'hFF;
  assign m_axi_wlast = wlast_reg;
  assign m_axi_bready = 1'b1;

endmodule
