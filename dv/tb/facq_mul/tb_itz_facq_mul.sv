// itz_facq_mul unit testbench

`timescale 1ns / 1ps

module tb_itz_facq_mul;

  localparam int NUM_RANDOM = 20000;
  localparam int MAX_LATENCY = 200;
  localparam longint WATCHDOG = 10000000;

  // Clock, reset, watchdog
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cyc = 0;
  always #1 clk = ~clk;
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) $fatal(1, "FAIL watchdog: %0d cycles", cyc);
  end

  logic start = 1'b0;
  logic [64:0] a = '0;
  logic [64:0] b = '0;
  logic busy;
  logic done;
  logic [129:0] product;

  itz_facq_mul dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (start),
      .a      (a),
      .b      (b),
      .busy   (busy),
      .done   (done),
      .product(product)
  );

  // Draw operands from a fixed xorshift sequence
  logic [63:0] seed = 64'h9E37_79B9_7F4A_7C15;
  function automatic logic [63:0] next_random();
    seed = seed ^ (seed << 13);
    seed = seed ^ (seed >> 7);
    seed = seed ^ (seed << 17);
    return seed;
  endfunction

  // Sign-extend a random value of a chosen width; -2^64 has no 64-bit magnitude and is never drawn
  function automatic logic [64:0] random_operand();
    logic [63:0] raw = next_random();
    logic [63:0] shape = next_random();
    logic [64:0] value;
    int width;
    case (shape[2:0])
      3'd0: width = 16;
      3'd1: width = 32;
      3'd2: width = 48;
      3'd3: width = 64;
      3'd4: width = 1 + int'(shape[8:3] % 64);
      default: width = 65;
    endcase
    value = {raw[63], raw};
    if (width < 65) value = 65'($signed(value << (65 - width)) >>> (65 - width));
    if (shape[9] && width == 65) value = {1'b0, raw};
    if (value == {1'b1, 64'd0}) value = 65'd1;
    return value;
  endfunction

  int products = 0;
  int latency = -1;

  // Multiply once and compare with the signed product of the simulator
  // Call at a falling edge; a start without a gap comes in the cycle of the last done.
  task automatic multiply(input logic [64:0] left, input logic [64:0] right, input bit gap);
    logic signed [129:0] expected;
    int waited = 0;
    expected = $signed(left) * $signed(right);
    if (gap) @(negedge clk);
    if (busy) $fatal(1, "FAIL busy before a start (cycle %0d)", cyc);
    a = left;
    b = right;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    a = next_random();
    b = next_random();
    while (!done) begin
      if (!busy) $fatal(1, "FAIL busy dropped before done (cycle %0d)", cyc);
      waited++;
      if (waited > MAX_LATENCY) $fatal(1, "FAIL no done after %0d cycles", waited);
      @(negedge clk);
    end
    if (latency < 0) latency = waited;
    if (waited != latency) $fatal(1, "FAIL latency %0d, first product took %0d", waited, latency);
    if (product !== expected)
      $fatal(1, "FAIL %h * %h gave %h, expected %h", left, right, product, expected);
    products++;
  endtask

  // Corner operands: zero, ones, extremes and powers of two of both signs
  logic [64:0] corners[$];
  initial begin
    corners.push_back(65'd0);
    corners.push_back(65'd1);
    corners.push_back({65{1'b1}});
    corners.push_back({1'b0, {64{1'b1}}});
    corners.push_back({1'b1, 63'd0, 1'b1});
    for (int shift = 0; shift < 64; shift += 7) begin
      corners.push_back(65'd1 << shift);
      corners.push_back(-(65'd1 << shift));
      corners.push_back((65'd1 << shift) - 65'd1);
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Run every pair of corners
    $display("== corner pairs: %0d operands", corners.size());
    foreach (corners[i]) begin
      foreach (corners[j]) multiply(corners[i], corners[j], 1'b1);
    end

    // Run random operands of mixed widths
    $display("== random products: %0d", NUM_RANDOM);
    for (int n = 0; n < NUM_RANDOM; n++) begin
      multiply(random_operand(), random_operand(), 1'b1);
      if (n % 5000 == 4999) $display("   %0d products checked", n + 1);
    end

    // Start again at once after a done
    $display("== back-to-back starts");
    for (int n = 0; n < 100; n++) multiply(random_operand(), random_operand(), 1'b0);

    $display("MEASURE facq_mul_products %0d", products);
    $display("MEASURE facq_mul_latency_cycles %0d", latency);
    $display("TEST PASSED");
    $finish;
  end

endmodule
