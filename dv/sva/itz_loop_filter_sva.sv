// Loop filter assertions

`include "loop/itz_loop_defs.vh"

module itz_loop_filter_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 5:0] state,
    input logic [30:0] cn0_power,
    input logic        sqrt_done
);

  // The tap shifts are registered in the cycle before the scaling step, so that step must
  // always follow the classification, after which the operands no longer change.
  assert property (@(posedge clk) disable iff (!rst_n) state == `ITZ_LOOP_S_T_SCALE |->
                   $past(state) == `ITZ_LOOP_S_CLASS);

  // The C/N0 window scale is registered from the prompt power of S_T_SUMS, so S_T_FLL must
  // follow S_T_SUMS directly, and the scaled power must be settled when S_T_COEF adds it.
  assert property (@(posedge clk) disable iff (!rst_n)
                   state == `ITZ_LOOP_S_T_FLL && $past(state) != `ITZ_LOOP_S_T_FLL |->
                   $past(state) == `ITZ_LOOP_S_T_SUMS);
  assert property (@(posedge clk) disable iff (!rst_n) state == `ITZ_LOOP_S_T_COEF |->
                   $stable(cn0_power));

  // The square root is only started for the C/N0 estimate and finishes inside its step
  assert property (@(posedge clk) disable iff (!rst_n) sqrt_done |-> state == `ITZ_LOOP_S_T_CN0S);

endmodule

bind itz_loop_filter itz_loop_filter_sva u_filter_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .state    (state),
    .cn0_power(cn0_power),
    .sqrt_done(sqrt_done)
);
