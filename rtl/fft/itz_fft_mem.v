// FFT ping-pong bank memory

module itz_fft_mem #(
    parameter integer LOG2N_MAX = 14
) (
    input  wire                       clk,
    input  wire [                7:0] bank_en,
    input  wire [                7:0] bank_we,
    input  wire [8*(LOG2N_MAX-2)-1:0] bank_addr,
    input  wire [              143:0] wr_lanes,
    input  wire [                1:0] wr_rotate,
    input  wire                       wr_swap,
    input  wire [                1:0] rd_rotate,
    input  wire                       rd_set,
    output wire [              143:0] rd_lanes
);

  localparam integer CPLX_W = 36;
  localparam integer ADDR_W = LOG2N_MAX - 2;
  localparam integer DEPTH = 1 << ADDR_W;

  wire [CPLX_W-1:0] bank_rdata[0:7];
  wire [CPLX_W-1:0] bank_wdata[0:3];
  wire [CPLX_W-1:0] lane_data [0:3];

  genvar bank;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_lane
      assign lane_data[bank] = wr_lanes[CPLX_W*bank+:CPLX_W];
    end

    for (bank = 0; bank < 4; bank = bank + 1) begin : g_write
      localparam [1:0] BANK_INDEX = bank;
      wire [1:0] offset = BANK_INDEX - wr_rotate;
      wire [1:0] lane = wr_swap ? {offset[0], offset[1]} : offset;

      // Route one lane to the bank
      assign bank_wdata[bank] = lane_data[lane];
    end

    for (bank = 0; bank < 8; bank = bank + 1) begin : g_bank
      itz_ram_1rw #(
          .WIDTH (CPLX_W),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk  (clk),
          .en   (bank_en[bank]),
          .we   (bank_we[bank]),
          .addr (bank_addr[ADDR_W*bank+:ADDR_W]),
          .wdata(bank_wdata[(bank>=4)?bank-4:bank]),
          .rdata(bank_rdata[bank])
      );
    end

    for (bank = 0; bank < 4; bank = bank + 1) begin : g_read
      localparam [1:0] LANE_INDEX = bank;
      wire [1:0] source = rd_rotate + LANE_INDEX;
      wire [2:0] physical = {rd_set, source};

      // Gather one lane from the read set
      assign rd_lanes[CPLX_W*bank+:CPLX_W] = bank_rdata[physical];
    end
  endgenerate

endmodule
