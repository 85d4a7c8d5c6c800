// Fine acquisition dump-sign assertions

module itz_facq_sign_sva (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic busy,
    input logic done,
    input logic sign_rd_en,
    input logic resid_rd_en,
    input logic product_issue
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // One reader of the slot buffer at a time
  read_owner :
  assert property ($onehot0({sign_rd_en, resid_rd_en, product_issue}));

  // Reads three cycles apart at least, so each decision lands before the next projection
  read_spacing :
  assert property (sign_rd_en |=> !sign_rd_en [* 3]);

  // Start an idle pass only
  start_idle :
  assert property (start |-> !busy);

  // Done closes the pass
  done_idle :
  assert property (done |-> !busy);

endmodule

bind itz_facq_engine itz_facq_sign_sva u_sign_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (sign_start_reg),
    .busy         (sign_busy),
    .done         (sign_done),
    .sign_rd_en   (sign_rd_en),
    .resid_rd_en  (resid_rd_en),
    .product_issue(product_issue)
);
