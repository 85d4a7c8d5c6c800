// Single-port macro model

`timescale 1ns / 10ps

module itz_gls_ram_sp #(
    parameter integer WIDTH  = 64,
    parameter integer DEPTH  = 128,
    parameter integer ADDR_W = 7
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output reg  [ WIDTH-1:0] rd_out
);

  // Contents start unknown, as the macro does
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer word;

  // Read data changes on a read only, a write or an idle cycle keeps it
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
      rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      // Unknown enable, write enable or address: spoil the read data and every word a write could reach
      rd_out <= {WIDTH{1'bx}};
      if (we_in !== 1'b0) begin
        if (^addr_in !== 1'bx) begin
          mem[addr_in] <= {WIDTH{1'bx}};
        end else begin
          for (word = 0; word < DEPTH; word = word + 1) begin
            mem[word] <= {WIDTH{1'bx}};
          end
        end
      end
    end
  end

endmodule
