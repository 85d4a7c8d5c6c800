// Candidate capture for the BOC tests

package boc_probe_pkg;
  logic [383:0] candidates[$];
endpackage

module boc_cand_probe (
    input logic         clk,
    input logic         rst_n,
    input logic         cand_valid,
    input logic         cand_ready,
    input logic [383:0] cand_data
);
  always @(posedge clk) if (rst_n && cand_valid && cand_ready) boc_probe_pkg::candidates.push_back(cand_data);
endmodule

bind itz_facq boc_cand_probe u_boc_probe (
    .clk       (clk),
    .rst_n     (rst_n),
    .cand_valid(cand_valid),
    .cand_ready(cand_ready),
    .cand_data (cand_data)
);
