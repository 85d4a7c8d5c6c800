// AXI write sink for the gate-level testbench

`timescale 1ns / 10ps

module itz_gls_axi_sink #(
    parameter integer ADDR_W = 40,
    parameter [ADDR_W-1:0] BASE = 40'h00_0001_0000,
    parameter integer WORDS = 256
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              awvalid,
    output wire              awready,
    input  wire [       3:0] awid,
    input  wire [ADDR_W-1:0] awaddr,
    input  wire [       7:0] awlen,
    input  wire [       2:0] awsize,
    input  wire [       1:0] awburst,
    input  wire              wvalid,
    output wire              wready,
    input  wire [      63:0] wdata,
    input  wire [       7:0] wstrb,
    input  wire              wlast,
    output wire              bvalid,
    input  wire              bready,
    output wire [       3:0] bid,
    output wire [       1:0] bresp
);

  localparam integer QUEUE = 8;

  // Memory window, unknown until written
  reg [63:0] mem[0:WORDS-1];

  // Addresses waiting for data, responses waiting for bready
  reg [ADDR_W-1:0] aw_queue[0:QUEUE-1];
  reg [3:0] aw_head;
  reg [3:0] aw_tail;
  reg [3:0] beat;
  reg [3:0] b_pending;

  integer errors;
  integer bursts;

  assign awready = rst_n && (aw_tail - aw_head) < QUEUE;
  assign wready  = rst_n && aw_tail != aw_head;
  assign bvalid  = b_pending != 0;
  assign bid     = 4'd0;
  assign bresp   = 2'b00;

  initial begin
    errors = 0;
    bursts = 0;
  end

  // Spoil the window from a word on, so that a record left from an earlier run cannot pass
  task forget;
    input integer first;
    integer k;
    begin
      for (k = first; k < WORDS; k = k + 1) mem[k] = {64{1'bx}};
    end
  endtask

  // Check a burst's address fields and queue it
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_tail <= 4'd0;
    end else if (awvalid && awready) begin
      if (awlen !== 8'd3 || awsize !== 3'd3 || awburst !== 2'b01 || awid !== 4'd0) begin
        $display("[%0t] ERROR axi: burst fields len %h size %h burst %h id %h, expected 3, 3, 1, 0",
                 $time, awlen, awsize, awburst, awid);
        errors = errors + 1;
      end
      if (awaddr[4:0] !== 5'd0 || awaddr < BASE || awaddr >= BASE + 8 * WORDS) begin
        $display("[%0t] ERROR axi: address %h not a record slot of the window at %h", $time,
                 awaddr, BASE);
        errors = errors + 1;
      end
      aw_queue[aw_tail[2:0]] <= awaddr;
      aw_tail <= aw_tail + 4'd1;
    end
  end

  // Store the beats of the oldest queued burst
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_head <= 4'd0;
      beat    <= 4'd0;
    end else if (wvalid && wready) begin
      if (wstrb !== 8'hFF || wlast !== (beat == 4'd3)) begin
        $display("[%0t] ERROR axi: beat %0d with strobe %h and last %b", $time, beat, wstrb, wlast);
        errors = errors + 1;
      end
      mem[(aw_queue[aw_head[2:0]]-BASE)/8+beat] <= wdata;
      if (beat == 4'd3) begin
        beat    <= 4'd0;
        aw_head <= aw_head + 4'd1;
        bursts = bursts + 1;
      end else begin
        beat <= beat + 4'd1;
      end
    end
  end

  // Answer each burst with OKAY
  always @(posedge clk) begin
    if (!rst_n) begin
      b_pending <= 4'd0;
    end else begin
      b_pending <= b_pending + ((wvalid && wready && beat == 4'd3) ? 4'd1 : 4'd0)
                   - ((bvalid && bready) ? 4'd1 : 4'd0);
    end
  end

endmodule
