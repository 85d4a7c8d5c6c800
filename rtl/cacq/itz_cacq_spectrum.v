// Spectrum store, four bin banks

`include "itz_defs.vh"
`include "cacq/itz_cacq_defs.vh"

module itz_cacq_spectrum (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire [                    3:0] log2n,
    input  wire                           wr_valid,
    input  wire [                  143:0] wr_data,
    input  wire [  4*`ITZ_CACQ_BIN_W-1:0] wr_bins,
    input  wire                           rd_en,
    input  wire [`ITZ_CACQ_QUARTER_W-1:0] rd_addr,
    output wire [                  143:0] rd_data,
    output wire                           collision
);

  localparam integer LANES = 4;
  localparam integer CPLX_W = 36;
  localparam integer BIN_W = `ITZ_CACQ_BIN_W;
  localparam integer ADDR_W = `ITZ_CACQ_QUARTER_W;
  localparam integer DEPTH = 1 << ADDR_W;

  reg wr_valid_reg;
  reg [LANES*CPLX_W-1:0] wr_data_reg;
  reg [LANES*2-1:0] wr_bank_reg;
  reg [LANES*ADDR_W-1:0] wr_addr_reg;

  wire [ADDR_W-1:0] quarter_mask = ({{(ADDR_W - 1) {1'b0}}, 1'b1} << (log2n - 4'd2)) - 1'b1;
  wire [3:0] bank_shift = log2n - 4'd2;
  reg [BIN_W-1:0] lane_quarter[0:LANES-1];

  integer lane;

  // Split bins into bank and row
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg <= 1'b0;
    end else begin
      wr_valid_reg <= wr_valid;
    end
  end

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_quarter[lane] = wr_bins[lane*BIN_W+:BIN_W] >> bank_shift;
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      wr_bank_reg[lane*2+:2] <= lane_quarter[lane][1:0];
      wr_addr_reg[lane*ADDR_W+:ADDR_W] <= wr_bins[lane*BIN_W+:ADDR_W] & quarter_mask;
    end
    wr_data_reg <= wr_data;
  end

  genvar bank;
  generate
    for (bank = 0; bank < LANES; bank = bank + 1) begin : g_bank
      reg                  bank_we;
      reg     [ADDR_W-1:0] bank_wr_addr;
      reg     [CPLX_W-1:0] bank_wr_data;
      integer              source;

      // Route the lane that owns this bank
      always @(*) begin
        bank_we      = 1'b0;
        bank_wr_addr = {ADDR_W{1'b0}};
        bank_wr_data = {CPLX_W{1'b0}};
        for (source = 0; source < LANES; source = source + 1) begin
          if (wr_valid_reg && wr_bank_reg[source*2+:2] == bank) begin
            bank_we      = 1'b1;
            bank_wr_addr = wr_addr_reg[source*ADDR_W+:ADDR_W];
            bank_wr_data = wr_data_reg[source*CPLX_W+:CPLX_W];
          end
        end
      end

      itz_ram_1rw #(
          .WIDTH (CPLX_W),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk  (clk),
          .en   (bank_we || rd_en),
          .we   (bank_we),
          .addr (bank_we ? bank_wr_addr : rd_addr),
          .wdata(bank_wr_data),
          .rdata(rd_data[bank*CPLX_W+:CPLX_W])
      );
    end
  endgenerate

  // Lanes of one beat must land in four different banks
  wire lanes_distinct = (wr_bank_reg[1:0] != wr_bank_reg[3:2]) && (wr_bank_reg[1:0] != wr_bank_reg[5:4]) &&
      (wr_bank_reg[1:0] != wr_bank_reg[7:6]) && (wr_bank_reg[3:2] != wr_bank_reg[5:4]) &&
      (wr_bank_reg[3:2] != wr_bank_reg[7:6]) && (wr_bank_reg[5:4] != wr_bank_reg[7:6]);

  assign collision = wr_valid_reg && (rd_en || !lanes_distinct);

endmodule
