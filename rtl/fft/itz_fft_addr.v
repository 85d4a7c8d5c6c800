// FFT butterfly bank addresses

module itz_fft_addr #(
    parameter integer LOG2N_MAX = 14
) (
    input  wire [  (LOG2N_MAX-2)-1:0] count,
    input  wire [                3:0] span,
    input  wire                       swap,
    output wire [                1:0] rotate,
    output wire [4*(LOG2N_MAX-2)-1:0] bank_addr
);

  localparam integer POS_W = LOG2N_MAX;
  localparam integer ADDR_W = LOG2N_MAX - 2;
  localparam [3:0] ADDR_SPAN = ADDR_W[3:0];

  // Spread a beat count into the base position of its butterfly
  function [POS_W-1:0] spread;
    input [ADDR_W-1:0] beat;
    input [3:0] pass_span;
    integer bit_index;
    integer span_value;
    reg [POS_W-1:0] low;
    reg [POS_W-1:0] high;
    begin
      spread = {POS_W{1'b0}};
      span_value = $signed({28'd0, pass_span});
      low = {2'b00, beat};
      high = {beat, 2'b00};
      for (bit_index = 0; bit_index < POS_W; bit_index = bit_index + 1) begin
        if (bit_index < span_value) begin
          spread[bit_index] = low[bit_index];
        end else if (bit_index >= span_value + 2) begin
          spread[bit_index] = high[bit_index];
        end
      end
    end
  endfunction

  // Sum base-4 digits modulo 4
  function [1:0] digit_sum;
    input [POS_W-1:0] position;
    integer digit;
    begin
      digit_sum = 2'd0;
      for (digit = 0; digit < POS_W / 2; digit = digit + 1) begin
        digit_sum = digit_sum + position[2*digit+:2];
      end
    end
  endfunction

  // Map bank to butterfly lane
  function [1:0] bank_lane;
    input [1:0] bank_index;
    input [1:0] bank_rotate;
    input lane_swap;
    reg [1:0] offset;
    begin
      offset = bank_index - bank_rotate;
      bank_lane = lane_swap ? {offset[0], offset[1]} : offset;
    end
  endfunction

  // Position of one lane as a bank address
  function [ADDR_W-1:0] spread_lane;
    input [ADDR_W-1:0] base_address;
    input [1:0] lane;
    input [3:0] lane_span;
    begin
      spread_lane = base_address | ({lane, {(ADDR_W - 2) {1'b0}}} >> (ADDR_SPAN - lane_span));
    end
  endfunction

  wire [POS_W-1:0] base;

  assign base   = spread(count, span);
  assign rotate = digit_sum(base);

  genvar bank;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
      localparam [1:0] BANK_INDEX = bank;
      assign bank_addr[ADDR_W*bank+:ADDR_W] = spread_lane(
          base[POS_W-1:2], bank_lane(BANK_INDEX, rotate, swap), span
      );
    end
  endgenerate

endmodule
