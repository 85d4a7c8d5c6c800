// Fine acquisition result conversion

module itz_facq_convert (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               start,
    input  wire               have_job,
    input  wire        [ 9:0] job_bin,
    input  wire        [ 1:0] job_step,
    input  wire        [ 3:0] nf_log2,
    input  wire signed [26:0] rate,
    input  wire        [ 4:0] edge_b0,
    input  wire        [ 9:0] length,
    input  wire signed [31:0] coarse_doppler,
    input  wire        [63:0] hz_to_nco,
    input  wire        [63:0] nom_code_freq,
    output reg                done,
    output reg signed  [31:0] rate_q8,
    output reg signed  [31:0] doppler,
    output reg         [63:0] carr_freq,
    output wire        [31:0] carr_rate
);

  localparam [21:0] TIME_TO_DOPPLER = 22'd2147484;
  localparam [20:0] RATE_TO_NCO = 21'd1074791;
  localparam [16:0] BIN_TO_DOPPLER = 17'd64000;

  localparam [1:0] CV_IDLE = 2'd0;
  localparam [1:0] CV_SCALE = 2'd1;
  localparam [1:0] CV_MULTIPLY = 2'd2;
  localparam [1:0] CV_START = 2'd3;

  reg [1:0] state_reg;
  reg [2:0] step_reg;
  reg signed [12:0] bin_offset_reg;
  reg signed [29:0] offset_hz_reg;
  reg signed [31:0] offset_doppler_reg;
  reg signed [31:0] centre_doppler_reg;
  reg signed [37:0] time_rate_reg;
  reg signed [31:0] change_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [63:0] rate_nco_reg;
  wire mul_busy;
  wire [129:0] mul_product;
  wire [129:0] change_rounded = mul_product + {90'd0, 1'b1, 39'd0};
  /* verilator lint_on UNUSEDSIGNAL */
  reg mul_start_reg;
  reg [64:0] mul_a_reg;
  reg [64:0] mul_b_reg;
  wire mul_done;

  wire signed [31:0] offset_wide = {{2{offset_hz_reg[29]}}, offset_hz_reg};
  wire [10:0] centre_time = {5'd0, edge_b0, 1'b0} + {1'b0, length};
  wire signed [31:0] doppler_start = centre_doppler_reg - change_reg;

  assign carr_rate = rate_nco_reg[31:0];

  itz_facq_mul u_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul_start_reg),
      .a      (mul_a_reg),
      .b      (mul_b_reg),
      .busy   (mul_busy),
      .done   (mul_done),
      .product(mul_product)
  );

  // Doppler at the window centre, then the chain of wide products on the shared multiplier
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= CV_IDLE;
      step_reg <= 3'd0;
      bin_offset_reg <= 13'sd0;
      offset_hz_reg <= 30'sd0;
      offset_doppler_reg <= 32'sd0;
      centre_doppler_reg <= 32'sd0;
      time_rate_reg <= 38'sd0;
      change_reg <= 32'sd0;
      rate_q8 <= 32'sd0;
      doppler <= 32'sd0;
      carr_freq <= 64'd0;
      rate_nco_reg <= 64'sd0;
      mul_start_reg <= 1'b0;
      mul_a_reg <= 65'd0;
      mul_b_reg <= 65'd0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      mul_start_reg <= 1'b0;

      case (state_reg)
        CV_IDLE: begin
          if (start) begin
            step_reg  <= 3'd0;
            state_reg <= CV_SCALE;
          end
        end

        // Residual bin in 2^-8 Hz and the time of the window centre
        CV_SCALE: begin
          step_reg <= step_reg + 3'd1;
          case (step_reg)
            3'd0: begin
              bin_offset_reg <= have_job ? {job_bin_offset(
                  job_bin, nf_log2
              ), 2'b00} + {{11{job_step[1]}}, job_step} : 13'sd0;
              rate_q8 <= rate_round(rate);
              time_rate_reg <= rate * $signed(centre_time);
            end
            3'd1: offset_hz_reg <= bin_offset_reg * $signed({1'b0, BIN_TO_DOPPLER});
            3'd2: offset_doppler_reg <= offset_wide >>> nf_log2;
            default: begin
              centre_doppler_reg <= coarse_doppler + offset_doppler_reg;
              step_reg <= 3'd0;
              mul_a_reg <= {{27{time_rate_reg[37]}}, time_rate_reg};
              mul_b_reg <= {43'd0, TIME_TO_DOPPLER};
              mul_start_reg <= 1'b1;
              state_reg <= CV_MULTIPLY;
            end
          endcase
        end

        // Doppler at the start of R(0), then its NCO frequency
        CV_START: begin
          doppler <= doppler_start;
          step_reg <= 3'd1;
          mul_a_reg <= {{33{doppler_start[31]}}, doppler_start};
          mul_b_reg <= {1'b0, hz_to_nco};
          mul_start_reg <= 1'b1;
          state_reg <= CV_MULTIPLY;
        end

        CV_MULTIPLY: begin
          if (mul_done) begin
            step_reg <= step_reg + 3'd1;
            mul_start_reg <= (step_reg != 3'd0) && (step_reg != 3'd4);
            case (step_reg)
              3'd0: begin
                change_reg <= change_rounded[71:40];
                state_reg  <= CV_START;
              end
              3'd1: begin
                carr_freq <= mul_product[79:16];
                mul_a_reg <= {{33{rate_q8[31]}}, rate_q8};
                mul_b_reg <= {1'b0, hz_to_nco};
              end
              3'd2: begin
                mul_a_reg <= {mul_product[79], mul_product[79:16]};
                mul_b_reg <= {1'b0, nom_code_freq};
              end
              3'd3: begin
                mul_a_reg <= {mul_product[129], mul_product[127:64]};
                mul_b_reg <= {44'd0, RATE_TO_NCO};
              end
              default: begin
                rate_nco_reg <= mul_product[103:40];
                done <= 1'b1;
                state_reg <= CV_IDLE;
              end
            endcase
          end
        end

        default: state_reg <= CV_IDLE;
      endcase
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic signed [31:0] rate_round;
    input signed [26:0] value;
    reg signed [27:0] rounded;
    begin
      rounded = value + 28'sd128;
      rate_round = {{12{rounded[27]}}, rounded[27:8]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic signed [10:0] job_bin_offset;
    input [9:0] bin;
    input [3:0] log2n;
    reg [10:0] half;
    begin
      half = 11'd1 << (log2n - 4'd1);
      if ({1'b0, bin} < half) begin
        job_bin_offset = {1'b0, bin};
      end else begin
        job_bin_offset = {1'b0, bin} - (11'd1 << log2n);
      end
    end
  endfunction

endmodule
