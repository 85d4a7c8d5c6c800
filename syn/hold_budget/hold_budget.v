// Hold path between two units

module itz_hold_send (
    input  wire clk,
    input  wire post_valid_next,
    output wire epoch_post_valid
);
  DFFHQNx1_ASAP7_75t_R post_valid_reg (
      .CLK(clk),
      .D  (post_valid_next),
      .QN (epoch_post_valid)
  );
endmodule

module itz_hold_receive (
    input  wire clk,
    input  wire epoch_post_valid,
    input  wire post_enable,
    output wire post
);
  wire post_next;

  AND2x2_ASAP7_75t_R post_and (
      .A(epoch_post_valid),
      .B(post_enable),
      .Y(post_next)
  );

  DFFHQNx1_ASAP7_75t_R post_reg (
      .CLK(clk),
      .D  (post_next),
      .QN (post)
  );
endmodule

module itz_hold_top (
    input  wire clk,
    input  wire post_valid_next,
    input  wire post_enable,
    output wire post
);
  wire epoch_post_valid;

  itz_hold_send u_meas (
      .clk             (clk),
      .post_valid_next (post_valid_next),
      .epoch_post_valid(epoch_post_valid)
  );

  itz_hold_receive u_trk_sched (
      .clk             (clk),
      .epoch_post_valid(epoch_post_valid),
      .post_enable     (post_enable),
      .post            (post)
  );
endmodule
