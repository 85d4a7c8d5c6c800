// Restoring square root

module itz_loop_sqrt (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [63:0] in_value,
    output wire        done,
    output wire [31:0] root
);

  reg         busy_reg;
  reg         done_reg;
  reg  [ 5:0] count_reg;
  reg  [63:0] value_reg;
  reg  [33:0] rem_reg;
  reg  [31:0] root_reg;
  wire [35:0] trial;
  wire [35:0] diff;

  // Bring down two bits per step and try the next root bit
  assign trial = {rem_reg, value_reg[63:62]};
  assign diff  = trial - {2'b00, root_reg, 2'b01};

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      done_reg  <= 1'b0;
      count_reg <= 6'd0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        busy_reg  <= 1'b1;
        count_reg <= 6'd32;
      end else if (busy_reg) begin
        if (count_reg == 6'd1) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end
        count_reg <= count_reg - 6'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      value_reg <= in_value;
      rem_reg   <= 34'd0;
      root_reg  <= 32'd0;
    end else if (busy_reg) begin
      value_reg <= {value_reg[61:0], 2'b00};
      if (!diff[35]) begin
        rem_reg  <= diff[33:0];
        root_reg <= {root_reg[30:0], 1'b1};
      end else begin
        rem_reg  <= trial[33:0];
        root_reg <= {root_reg[30:0], 1'b0};
      end
    end
  end

  // The remainder stays below 2^34 and a trial that fails is below the subtrahend
  wire unused_bits = ^{diff[34], trial[35:34]};

  assign done = done_reg;
  assign root = root_reg;

endmodule
