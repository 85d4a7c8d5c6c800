// itz_meas epoch and record properties

`include "itz_defs.vh"

module itz_meas_formal (
    input wire         clk,
    input wire         rst_n,
    input wire         cfg_enable,
    input wire         fe_enable,
    input wire         fe_strobe,
    input wire [ 47:0] smp_count,
    input wire         epoch_tick,
    input wire         time_mark,
    input wire         epoch_mask_valid,
    input wire [ 47:0] epoch_mask,
    input wire         latch_valid,
    input wire [  5:0] latch_ch,
    input wire         latch_ok,
    input wire [191:0] latch_rd_data,
    input wire [767:0] chan_status,
    input wire         rec_ready
);

  wire [ 31:0] epoch_count;
  wire         epoch_post_valid;
  wire [ 47:0] epoch_post_sample;
  wire         latch_rd_en;
  wire [  5:0] latch_rd_ch;
  wire         rec_valid;
  wire [255:0] rec_data;
  wire [  7:0] status;
  wire         epoch_done;
  wire         mark_done;
  wire         tick_dropped;

  itz_meas dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enable       (cfg_enable),
      .fe_enable        (fe_enable),
      .fe_strobe        (fe_strobe),
      .smp_count        (smp_count),
      .epoch_tick       (epoch_tick),
      .time_mark        (time_mark),
      .epoch_count      (epoch_count),
      .epoch_post_valid (epoch_post_valid),
      .epoch_post_sample(epoch_post_sample),
      .epoch_mask_valid (epoch_mask_valid),
      .epoch_mask       (epoch_mask),
      .latch_valid      (latch_valid),
      .latch_ch         (latch_ch),
      .latch_ok         (latch_ok),
      .latch_rd_en      (latch_rd_en),
      .latch_rd_ch      (latch_rd_ch),
      .latch_rd_data    (latch_rd_data),
      .chan_status      (chan_status),
      .rec_valid        (rec_valid),
      .rec_ready        (rec_ready),
      .rec_data         (rec_data),
      .status           (status),
      .epoch_done       (epoch_done),
      .mark_done        (mark_done),
      .tick_dropped     (tick_dropped)
  );

  // Start in reset
  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @(*) if (init_reg) assume (!rst_n);

  // Previous-cycle copies
  reg         past_valid_reg = 1'b0;
  reg         past_open_reg;
  reg         past_take_reg;
  reg         past_hold_reg;
  reg [255:0] past_data_reg;
  reg [ 47:0] past_sample_reg;
  reg [ 31:0] past_count_reg;

  always @(posedge clk) begin
    past_valid_reg <= rst_n;
    past_open_reg <= status[0];
    past_take_reg <= epoch_tick && cfg_enable && !status[0];
    past_hold_reg <= rec_valid && !rec_ready;
    past_data_reg <= rec_data;
    past_sample_reg <= epoch_post_sample;
    past_count_reg <= epoch_count;
  end

  always @(posedge clk) begin
    if (rst_n && past_valid_reg) begin
      // A post only follows an accepted tick, never inside an open epoch
      assert (!(epoch_post_valid && !past_take_reg));
      assert (!(epoch_post_valid && past_open_reg));

      // S_e stays fixed while the epoch is open
      assert (!(past_open_reg && status[0] && (epoch_post_sample != past_sample_reg)));

      // Records hold until taken
      assert (!(past_hold_reg && (!rec_valid || (rec_data != past_data_reg))));

      // The epoch count moves only with epoch_done
      assert (epoch_count == past_count_reg + {31'd0, epoch_done});

      // A latch read happens only inside an open epoch
      assert (!(latch_rd_en && !status[0]));
    end
  end

  // Count whole epochs that carried a channel record
  reg       chan_taken_reg;
  reg [1:0] full_epochs_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      chan_taken_reg  <= 1'b0;
      full_epochs_reg <= 2'd0;
    end else begin
      if (epoch_done) begin
        chan_taken_reg <= 1'b0;
        if (chan_taken_reg && full_epochs_reg != 2'd3) begin
          full_epochs_reg <= full_epochs_reg + 2'd1;
        end
      end else if (rec_valid && rec_ready && rec_data[7:0] == `ITZ_REC_CHAN_MEAS) begin
        chan_taken_reg <= 1'b1;
      end
    end
  end

  // Reach two whole epochs, each with a channel record
  always @(posedge clk) begin
    if (rst_n && past_valid_reg) begin
      cover (full_epochs_reg == 2'd1);
      cover (full_epochs_reg == 2'd2);
    end
  end

endmodule
