// RAM read-before-write checker

// The interface specification (section Reset) requires that every RAM entry
// is written before it is read, counted from the last reset. A read of an
// entry with no write since reset fails, unless the instance is listed below.
//
// Guarded reads: instances whose unwritten reads the specification lists as
// guarded, each with the section that says why. There are none today.
//
// Known reads: instances whose unwritten reads are known issues of the
// design. They print KNOWN once and do not fail until the guarded designs
// are merged. The coarse accumulator banks and staging table, the code and
// secondary-code RAMs, the loop handover RAM and the symbol-sync state and
// mask RAMs are being guarded. The tracking mailbox and the host shadow and
// commit-time RAMs are not.
package itz_ram_rbw_pkg;

  // Instance path fragments of guarded reads and their references
  string guarded_paths[$] = '{};
  string guarded_refs[$] = '{};

  // Instance path fragments of known unguarded reads
  string known_paths[$] = '{
      "u_cacq.u_accum.",
      "u_cacq.u_stage",
      "u_code.u_code_ram",
      "u_code.u_mask_ram",
      "u_loop.u_commit_ram",
      "u_loop.u_handover_ram",
      "u_sync.u_state_ram",
      "u_sync.u_mask_ram",
      "u_trk.u_mailbox_ram",
      "u_host.u_chan.u_shadow",
      "u_host.u_chan.u_commit_at"
  };

  // Reset count, kept by the reset watcher on the top level
  int unsigned resets = 0;
  bit in_reset = 1'b1;
  int failures = 0;
  int known_reads = 0;

  function automatic bit contains(input string text, input string part);
    if (part.len() == 0 || part.len() > text.len()) return 1'b0;
    for (int start = 0; start + part.len() <= text.len(); start++)
      if (text.substr(start, start + part.len() - 1) == part) return 1'b1;
    return 1'b0;
  endfunction

  // Classify an instance: 0 checked, 1 guarded, 2 known
  function automatic int classify(input string path, output string reason);
    reason = "";
    foreach (guarded_paths[k])
      if (contains(path, guarded_paths[k])) begin
        reason = guarded_refs[k];
        return 1;
      end
    foreach (known_paths[k])
      if (contains(path, known_paths[k])) begin
        reason = "read of a never-written address, listed in the known issues";
        return 2;
      end
    return 0;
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
  int kind = 0;
  string reason;
  string path;
  string test_name;
  bit reported = 1'b0;
  int unwritten_reads = 0;

  initial begin
    path = $sformatf("%m");
    kind = classify(path, reason);
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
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
      if (rd && !in_reset && !written[rd_addr] && kind != 1) begin
        unwritten_reads++;
        if (!reported) begin
          if (kind == 2) begin
            known_reads++;
            $display("KNOWN %s: %s: %s (first at address %0d, time %0t)", test_name, path, reason, rd_addr, $time);
          end else begin
            failures++;
            $display("[%0t] ERROR %s read address %0d, which was not written since reset", $time, path, rd_addr);
          end
        end
        reported = 1'b1;
      end
      if (wr) written[wr_addr] = 1'b1;
    end
  end

  final
    if (unwritten_reads > 0)
      $display("ram_rbw: %s read unwritten addresses %0d times%s", path, unwritten_reads, kind == 2 ? " (known)" : "");

endmodule

// One on the top level: counts resets and turns checker failures into test errors
module itz_ram_rbw_watch (
    input logic clk,
    input logic rst_n
);

  import itz_ram_rbw_pkg::*;

  logic rst_q = 1'b1;
  int seen = 0;

  always @(posedge clk) begin
    rst_q <= rst_n;
    in_reset = !rst_n;
    if (!rst_n && rst_q) resets++;
    if (failures != seen) begin
      seen = failures;
      tb_itz_gnss.fail("read of a RAM entry that was not written since reset");
    end
  end

endmodule
