// Sequential signed multiplier

module itz_facq_mul (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         start,
    input  wire [ 64:0] a,
    input  wire [ 64:0] b,
    output wire         busy,
    output reg          done,
    output reg  [129:0] product
);

  localparam integer WIDTH = 64;
  localparam integer HALF = 32;
  localparam integer MIDDLE = 33;
  localparam integer TOP = 2 * WIDTH + 2 - WIDTH - MIDDLE;
  localparam integer COUNT_W = 7;
  localparam [COUNT_W-1:0] LAST_STEP = 7'd63;
  localparam [1:0] FIN_IDLE = 2'd0;
  localparam [1:0] FIN_LOW = 2'd1;
  localparam [1:0] FIN_HIGH = 2'd2;
  localparam [1:0] PREP_IDLE = 2'd0;
  localparam [1:0] PREP_LOW = 2'd1;
  localparam [1:0] PREP_HIGH = 2'd2;

  reg busy_reg;
  reg upper_reg;
  reg negate_reg;
  reg [1:0] finish_reg;
  reg [1:0] prepare_reg;
  reg [64:0] a_reg;
  reg [64:0] b_reg;
  reg carry_a_reg;
  reg carry_b_reg;
  reg [WIDTH-1:0] multiplicand_reg;
  reg [WIDTH:0] high_reg;
  reg [WIDTH-1:0] low_reg;
  reg [HALF-1:0] sum_low_reg;
  reg carry_reg;
  reg sticky_reg;
  reg [COUNT_W-1:0] count_reg;

  wire [HALF:0] a_low = a_reg[64] ? ({1'b0, ~a_reg[HALF-1:0]} + 1'b1) : {1'b0, a_reg[HALF-1:0]};
  wire [HALF:0] b_low = b_reg[64] ? ({1'b0, ~b_reg[HALF-1:0]} + 1'b1) : {1'b0, b_reg[HALF-1:0]};
  wire [HALF-1:0] a_high = a_reg[64] ? (~a_reg[WIDTH-1:HALF] + {{(HALF - 1) {1'b0}}, carry_a_reg}) :
      a_reg[WIDTH-1:HALF];
  wire [HALF-1:0] b_high = b_reg[64] ? (~b_reg[WIDTH-1:HALF] + {{(HALF - 1) {1'b0}}, carry_b_reg}) :
      b_reg[WIDTH-1:HALF];
  wire [WIDTH-1:0] addend = low_reg[0] ? multiplicand_reg : {WIDTH{1'b0}};
  wire [HALF:0] low_sum = {1'b0, high_reg[HALF-1:0]} + {1'b0, addend[HALF-1:0]};
  wire [WIDTH-HALF:0] high_part = high_reg[WIDTH:HALF] + {1'b0, addend[WIDTH-1:HALF]} +
      {{(WIDTH - HALF) {1'b0}}, carry_reg};
  wire [WIDTH:0] high_sum = {high_part, sum_low_reg};
  wire low_entry = high_sum[0] ^ (negate_reg && sticky_reg);
  wire [MIDDLE:0] negated_middle = {1'b0, ~high_reg[MIDDLE-1:0]} + {{MIDDLE{1'b0}}, !sticky_reg};
  wire [TOP-1:0] negated_top = ~{2'b00, high_reg[WIDTH-1:MIDDLE]} + {{(TOP - 1) {1'b0}}, carry_reg};

  assign busy = busy_reg || (finish_reg != FIN_IDLE) || (prepare_reg != PREP_IDLE);

  // Take the operand magnitudes in two halves, then shift and add one multiplier bit every two cycles
  // The accumulator add is split in two 32-bit halves. A negative product gets its low word negated
  // bit by bit as it shifts in, each bit flipped when a lower bit was set, so the finish only
  // negates the high word, 33 bits a cycle. No cycle holds a carry chain longer than 34 bits.
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      upper_reg <= 1'b0;
      finish_reg <= FIN_IDLE;
      prepare_reg <= PREP_IDLE;
      a_reg <= 65'd0;
      b_reg <= 65'd0;
      carry_a_reg <= 1'b0;
      carry_b_reg <= 1'b0;
      done <= 1'b0;
      negate_reg <= 1'b0;
      multiplicand_reg <= {WIDTH{1'b0}};
      high_reg <= {(WIDTH + 1) {1'b0}};
      low_reg <= {WIDTH{1'b0}};
      sum_low_reg <= {HALF{1'b0}};
      carry_reg <= 1'b0;
      sticky_reg <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
      product <= {130{1'b0}};
    end else begin
      done <= 1'b0;
      if (start && !busy) begin
        a_reg <= a;
        b_reg <= b;
        negate_reg <= a[64] ^ b[64];
        prepare_reg <= PREP_LOW;
      end else if (prepare_reg == PREP_LOW) begin
        multiplicand_reg[HALF-1:0] <= a_low[HALF-1:0];
        low_reg[HALF-1:0] <= b_low[HALF-1:0];
        carry_a_reg <= a_low[HALF];
        carry_b_reg <= b_low[HALF];
        prepare_reg <= PREP_HIGH;
      end else if (prepare_reg == PREP_HIGH) begin
        multiplicand_reg[WIDTH-1:HALF] <= a_high;
        low_reg[WIDTH-1:HALF] <= b_high;
        prepare_reg <= PREP_IDLE;
        busy_reg <= 1'b1;
        upper_reg <= 1'b0;
        high_reg <= {(WIDTH + 1) {1'b0}};
        sticky_reg <= 1'b0;
        count_reg <= {COUNT_W{1'b0}};
      end else if (busy_reg && !upper_reg) begin
        sum_low_reg <= low_sum[HALF-1:0];
        carry_reg   <= low_sum[HALF];
        upper_reg   <= 1'b1;
      end else if (busy_reg) begin
        high_reg   <= {1'b0, high_sum[WIDTH:1]};
        low_reg    <= {low_entry, low_reg[WIDTH-1:1]};
        sticky_reg <= sticky_reg || high_sum[0];
        count_reg  <= count_reg + 1'b1;
        upper_reg  <= 1'b0;
        if (count_reg == LAST_STEP) begin
          busy_reg   <= 1'b0;
          finish_reg <= FIN_LOW;
        end
      end else if (finish_reg == FIN_LOW) begin
        product[WIDTH-1:0] <= low_reg;
        product[WIDTH+MIDDLE-1:WIDTH] <= negate_reg ? negated_middle[MIDDLE-1:0] :
            high_reg[MIDDLE-1:0];
        carry_reg <= negated_middle[MIDDLE];
        finish_reg <= FIN_HIGH;
      end else if (finish_reg == FIN_HIGH) begin
        product[129:WIDTH+MIDDLE] <= negate_reg ? negated_top : {2'b00, high_reg[WIDTH-1:MIDDLE]};
        finish_reg <= FIN_IDLE;
        done <= 1'b1;
      end
    end
  end

endmodule
