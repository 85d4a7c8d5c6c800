// Loop filter assertions

`include "loop/itz_loop_defs.vh"

module itz_loop_filter_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [5:0] state
);

  // The tap shifts are registered in the cycle before the scaling step, so that step must
  // always follow the classification, after which the operands no longer change.
  assert property (@(posedge clk) disable iff (!rst_n) state == `ITZ_LOOP_S_T_SCALE |->
                   $past(state) == `ITZ_LOOP_S_CLASS);

endmodule

bind itz_loop_filter itz_loop_filter_sva u_filter_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .state(state)
);
