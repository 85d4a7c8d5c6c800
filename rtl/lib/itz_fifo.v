// Synchronous FIFO with registered flags

module itz_fifo #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH_LOG2 = 2
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                in_valid,
    output wire                in_ready,
    input  wire [   WIDTH-1:0] in_data,
    output wire                out_valid,
    input  wire                out_ready,
    output wire [   WIDTH-1:0] out_data,
    output wire [DEPTH_LOG2:0] level
);

  localparam integer DEPTH = 1 << DEPTH_LOG2;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [DEPTH_LOG2:0] wr_ptr_reg;
  reg [DEPTH_LOG2:0] rd_ptr_reg;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  assign level = wr_ptr_reg - rd_ptr_reg;
  assign in_ready = (level != DEPTH[DEPTH_LOG2:0]);
  assign out_valid = (level != {(DEPTH_LOG2 + 1) {1'b0}});
  assign out_data = mem[rd_ptr_reg[DEPTH_LOG2-1:0]];

  // Advance pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {(DEPTH_LOG2 + 1) {1'b0}};
      rd_ptr_reg <= {(DEPTH_LOG2 + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
    end
  end

  // Store data
  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr_reg[DEPTH_LOG2-1:0]] <= in_data;
    end
  end

endmodule
