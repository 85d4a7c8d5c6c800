// RAM read-before-write checker

// A read of an entry that was not written since the last reset fails the
// test, unless a unit document lists the instance in its section "Reads
// before the first write". The list is generated from those tables by
// scripts/gen_ram_rbw_list.py when the testbench is built.
package itz_ram_rbw_pkg;

  `include "itz_ram_rbw_list.svh"

  // Reset count, kept by the reset watcher on the top level
  int unsigned resets = 0;
  bit in_reset = 1'b1;
  int failures = 0;
  int listed_reads_seen = 0;
  int pattern_instances[int];

  // Match a pattern in which '*' stands for any text
  function automatic bit glob(input string pattern, input string text);
    int p = 0;
    int t = 0;
    int star = -1;
    int mark = 0;
    while (t < text.len()) begin
      if (p < pattern.len() && pattern[p] == 8'h2A) begin
        star = p;
        mark = t;
        p++;
      end else if (p < pattern.len() && pattern[p] == text[t]) begin
        p++;
        t++;
      end else if (star >= 0) begin
        p = star + 1;
        mark++;
        t = mark;
      end else begin
        return 1'b0;
      end
    end
    while (p < pattern.len() && pattern[p] == 8'h2A) p++;
    return p == pattern.len();
  endfunction

  // Find the listed pattern of a RAM instance, -1 when it is not listed
  function automatic int classify(input string ram_path);
    foreach (listed_patterns[k])
      if (glob({"*.", listed_patterns[k]}, ram_path)) begin
        if (pattern_instances.exists(k)) pattern_instances[k]++;
        else pattern_instances[k] = 1;
        return k;
      end
    return -1;
  endfunction

endpackage

// One per RAM wrapper instance
module itz_ram_rbw_sva #(
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8
) (
    input logic              clk,
    input logic              wr,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd,
    input logic [ADDR_W-1:0] rd_addr
);

  import itz_ram_rbw_pkg::*;

  bit written[DEPTH];
  int unsigned epoch = 0;
  int entry = -1;
  string ram_path;
  bit reported = 1'b0;
  int unwritten_reads = 0;

  // Name the RAM wrapper and look it up
  // Cut the path at the checker's own name, because a block with local variables adds a scope to %m.
  string self_path;
  int cut;

  initial begin
    self_path = $sformatf("%m");
    cut = self_path.len() - 14;
    while (cut > 0 && self_path.substr(cut, cut + 13) != ".u_ram_rbw_sva") cut--;
    ram_path = self_path.substr(0, cut - 1);
    entry = classify(ram_path);
  end

  // Forget every write of an earlier reset period, lazily on the next access to keep the cost per cycle low
  task automatic catch_up();
    if (epoch != resets) begin
      foreach (written[k]) written[k] = 1'b0;
      epoch = resets;
    end
  endtask

  // Check the read before the write of the same edge is recorded
  always @(posedge clk) begin
    if (rd || wr) begin
      catch_up();
      if (rd && !in_reset && (rd_addr >= DEPTH || !written[rd_addr])) begin
        unwritten_reads++;
        if (entry >= 0) listed_reads_seen++;
        if (!reported && entry >= 0)
          $display("[%0t] ram_rbw: %s read address %0d before its first write, listed in %s (%s)",
                   $time, ram_path, rd_addr, listed_docs[entry], listed_reads[entry]);
        if (!reported && entry < 0) begin
          failures++;
          $display("[%0t] ERROR ram_rbw: %s read address %0d, which was not written since reset, and no unit document lists the instance",
                   $time, ram_path, rd_addr);
        end
        reported = 1'b1;
      end
      if (wr && wr_addr < DEPTH) written[wr_addr] = 1'b1;
    end
  end

  final
    if (unwritten_reads > 0 && entry >= 0)
      $display("ram_rbw: %s read unwritten entries %0d times (listed)", ram_path, unwritten_reads);
    else if (unwritten_reads > 0)
      $display("ram_rbw: %s read unwritten entries %0d times (not listed)", ram_path, unwritten_reads);

endmodule

// One on the top level: counts resets and turns checker failures into test errors
module itz_ram_rbw_watch (
    input logic clk,
    input logic rst_n
);

  import itz_ram_rbw_pkg::*;

  logic rst_q = 1'b1;
  int seen = 0;

  // Fail on a listed pattern that names no RAM wrapper, once every checker has looked itself up
  initial begin
    #1;
    $display("ram_rbw: %0d listed patterns", listed_patterns.size());
    foreach (listed_patterns[k])
      if (!pattern_instances.exists(k))
        tb_itz_gnss.fail($sformatf("ram_rbw: listed pattern %s of %s names no RAM wrapper",
                                   listed_patterns[k], listed_docs[k]));
  end

  always @(posedge clk) begin
    rst_q <= rst_n;
    in_reset = !rst_n;
    if (!rst_n && rst_q) resets++;
    if (failures != seen) begin
      seen = failures;
      tb_itz_gnss.fail("read of a RAM entry that was not written since reset");
    end
  end

  final $display("ram_rbw: %0d reads of unwritten entries in listed instances", listed_reads_seen);

endmodule
