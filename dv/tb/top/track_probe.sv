// Dump and update log of the tracking tests

`timescale 1ns / 1ps

package track_probe_pkg;
  longint unsigned dump_pushes = 0;
  longint unsigned dump_pops = 0;
  longint unsigned updates = 0;
  longint unsigned last_pop_cycle = 0;
  longint unsigned last_dispatch_cycle = 0;
  longint unsigned probe_cycle = 0;
  int dispatch_ch = -1;
  int update_ch[$];
  int taken_ch[$];
  longint taken_sample[$];
endpackage

module track_probe (
    input logic       clk,
    input logic       rst_n,
    input logic       dump_push,
    input logic       dump_valid,
    input logic       dump_ready,
    input logic [5:0] dump_ch,
    input logic [47:0] dump_sample,
    input logic       cmd_valid,
    input logic       cmd_ready,
    input logic [1:0] cmd_kind,
    input logic [5:0] cmd_ch,
    input logic       disp_valid,
    input logic [5:0] disp_ch
);
  import track_probe_pkg::*;

  always @(posedge clk) begin
    probe_cycle++;
    if (rst_n) begin
      if (dump_push) dump_pushes++;
      if (dump_valid && dump_ready) begin
        dump_pops++;
        last_pop_cycle = probe_cycle;
        taken_ch.push_back(int'(dump_ch));
        taken_sample.push_back(longint'(dump_sample));
      end
      if (cmd_valid && cmd_ready && cmd_kind == 2'd2) begin
        updates++;
        update_ch.push_back(int'(cmd_ch));
      end
      if (disp_valid) begin
        dispatch_ch = int'(disp_ch);
        last_dispatch_cycle = probe_cycle;
      end
    end
  end
endmodule

bind itz_trk track_probe u_track_probe (.*);
