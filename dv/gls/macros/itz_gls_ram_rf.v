// Two-port register file model

`timescale 1ns / 10ps

module itz_gls_ram_rf #(
    parameter integer WIDTH  = 64,
    parameter integer DEPTH  = 128,
    parameter integer ADDR_W = 7
) (
    input  wire              rclk,
    input  wire              wclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output reg  [ WIDTH-1:0] rdata_out,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in
);

  // Contents start unknown, as the macro does
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer word;

  // Write the masked bits, spoil what an unknown write could reach
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      if (^waddr_in !== 1'bx) begin
        mem[waddr_in] <= {WIDTH{1'bx}};
      end else begin
        for (word = 0; word < DEPTH; word = word + 1) begin
          mem[word] <= {WIDTH{1'bx}};
        end
      end
    end
  end

  // Read the old word on an address collision, keep the read data while idle
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule
