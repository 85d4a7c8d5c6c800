// Lane carrier and code NCOs

`include "itz_defs.vh"

module itz_trk_nco #(
    parameter integer HIGH_DYNAMIC = 1
) (
    input  wire        clk,
    input  wire        load,
    input  wire [95:0] load_carr_acc,
    input  wire [63:0] load_carr_freq,
    input  wire [63:0] load_carr_rate,
    input  wire [31:0] load_carr_jerk,
    input  wire [63:0] load_code_phase,
    input  wire [63:0] load_code_freq,
    input  wire [63:0] load_code_rate,
    input  wire [31:0] load_code_jerk,
    input  wire [11:0] load_code_chip,
    input  wire [ 6:0] load_sec,
    input  wire [ 4:0] load_period,
    input  wire [ 4:0] load_int_len,
    input  wire        window_load,
    input  wire        advance,
    input  wire [12:0] code_len,
    input  wire [ 6:0] sec_len,
    input  wire        apply_first,
    input  wire        apply_second,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [11:0] upd_mask,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 4:0] upd_int_len,
    input  wire [63:0] upd_carr_freq,
    input  wire [31:0] upd_carr_rate,
    input  wire [31:0] upd_carr_jerk,
    input  wire [31:0] upd_carr_phase,
    input  wire [11:0] upd_code_chip,
    input  wire [31:0] upd_code_frac,
    input  wire [63:0] upd_code_freq,
    input  wire [31:0] upd_code_rate,
    input  wire [31:0] upd_code_jerk,
    input  wire [ 6:0] upd_sec,
    output reg  [95:0] carr_acc_reg,
    output reg  [63:0] carr_freq_reg,
    output reg  [63:0] carr_rate_reg,
    output reg  [31:0] carr_jerk_reg,
    output reg  [63:0] code_phase_reg,
    output reg  [63:0] code_freq_reg,
    output reg  [63:0] code_rate_reg,
    output reg  [31:0] code_jerk_reg,
    output reg  [11:0] code_chip_reg,
    output reg  [ 6:0] sec_reg,
    output reg  [ 4:0] period_reg,
    output reg  [ 4:0] int_len_reg,
    output reg  [ 6:0] window_offset_reg,
    output wire        end_of_integration
);

  localparam [0:0] JERK_ON = (HIGH_DYNAMIC != 0);

  reg  [13:0] chip_step_reg;
  reg         frac_carry_reg;

  // Form the advance terms
  wire [95:0] carr_acc_next = carr_acc_reg + {{32{carr_freq_reg[63]}}, carr_freq_reg};
  wire [63:0] carr_freq_next = carr_freq_reg + {{32{carr_rate_reg[63]}}, carr_rate_reg[63:32]};
  wire [63:0] carr_rate_next = carr_rate_reg + {{32{carr_jerk_reg[31]}}, carr_jerk_reg};
  wire [64:0] code_phase_sum = {1'b0, code_phase_reg} + {1'b0, code_freq_reg};
  wire [63:0] code_freq_next = code_freq_reg + {{32{code_rate_reg[63]}}, code_rate_reg[63:32]};
  wire [63:0] code_rate_next = code_rate_reg + {{32{code_jerk_reg[31]}}, code_jerk_reg};
  wire        chip_carry = code_phase_sum[64];
  wire        last_chip = ({1'b0, code_chip_reg} == code_len - 13'd1);
  wire        period_wrap = chip_carry && last_chip;
  // The count wraps from 31 (-1) to 0, which is never the last period
  wire [ 4:0] period_next = period_reg + 5'd1;
  wire        last_period = (period_next >= int_len_reg);
  wire        last_sec = ({1'b0, sec_reg} + 8'd1 >= {1'b0, sec_len});
  wire        first_sec = (sec_reg == 7'd0);

  assign end_of_integration = advance && period_wrap && last_period;

  // Form the update terms
  wire [32:0] frac_sum = {1'b0, code_phase_reg[63:32]} + {1'b0, upd_code_frac};
  // The chip step is the signed top of a 44-bit two's complement phase step
  wire [13:0] chip_sum = {2'b00, code_chip_reg} + {{2{upd_code_chip[11]}}, upd_code_chip};
  wire [13:0] chip_total = chip_step_reg + {13'd0, frac_carry_reg};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [13:0] chip_below = chip_total + {1'b0, code_len};
  wire [13:0] chip_above = chip_total - {1'b0, code_len};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [63:0] carr_phase_step = {{32{upd_carr_phase[31]}}, upd_carr_phase};

  always @(posedge clk) begin
    if (load) begin
      carr_acc_reg <= load_carr_acc;
      carr_freq_reg <= load_carr_freq;
      carr_rate_reg <= load_carr_rate;
      carr_jerk_reg <= JERK_ON ? load_carr_jerk : 32'd0;
      code_phase_reg <= load_code_phase;
      code_freq_reg <= load_code_freq;
      code_rate_reg <= load_code_rate;
      code_jerk_reg <= JERK_ON ? load_code_jerk : 32'd0;
      code_chip_reg <= load_code_chip;
      sec_reg <= load_sec;
      period_reg <= load_period;
      int_len_reg <= load_int_len;
    end else if (advance) begin
      carr_acc_reg   <= carr_acc_next;
      carr_freq_reg  <= carr_freq_next;
      code_phase_reg <= code_phase_sum[63:0];
      code_freq_reg  <= code_freq_next;
      if (JERK_ON) begin
        carr_rate_reg <= carr_rate_next;
        code_rate_reg <= code_rate_next;
      end
      if (chip_carry) begin
        code_chip_reg <= last_chip ? 12'd0 : code_chip_reg + 12'd1;
      end
      if (period_wrap) begin
        period_reg <= last_period ? 5'd0 : period_next;
        if (sec_len != 7'd0) begin
          sec_reg <= last_sec ? 7'd0 : sec_reg + 7'd1;
        end
      end
    end else if (apply_first) begin
      // Apply update values and phase steps
      if (upd_mask[`ITZ_FLD_CARR_PHASE]) begin
        carr_acc_reg[95:32] <= carr_acc_reg[95:32] + carr_phase_step;
      end
      if (upd_mask[`ITZ_FLD_CARR_FREQ]) begin
        carr_freq_reg <= upd_carr_freq;
      end
      if (upd_mask[`ITZ_FLD_CARR_RATE]) begin
        carr_rate_reg <= {upd_carr_rate, 32'd0};
      end
      if (upd_mask[`ITZ_FLD_CARR_JERK] && JERK_ON) begin
        carr_jerk_reg <= upd_carr_jerk;
      end
      if (upd_mask[`ITZ_FLD_CODE_FREQ]) begin
        code_freq_reg <= upd_code_freq;
        code_rate_reg <= {upd_code_rate, 32'd0};
        code_jerk_reg <= JERK_ON ? upd_code_jerk : 32'd0;
      end
      if (upd_mask[`ITZ_FLD_CODE_PHASE]) begin
        code_phase_reg[63:32] <= frac_sum[31:0];
      end
      if (upd_mask[`ITZ_FLD_SEC_INDEX]) begin
        sec_reg <= upd_sec;
      end
      if (upd_mask[`ITZ_FLD_INT_LEN]) begin
        int_len_reg <= upd_int_len;
      end
      period_reg <= 5'd0;
    end else if (apply_second) begin
      // Wrap the stepped chip index into the code length
      if (chip_total[13]) begin
        code_chip_reg <= chip_below[11:0];
        // A step back across the period end repeats a crossing that was already counted. A period
        // count of 31 (-1) lets it pass without a boundary, and the secondary index steps back with it.
        period_reg <= 5'd31;
        if (!upd_mask[`ITZ_FLD_SEC_INDEX] && sec_len != 7'd0) begin
          sec_reg <= first_sec ? sec_len - 7'd1 : sec_reg - 7'd1;
        end
      end else if (!chip_above[13]) begin
        code_chip_reg <= chip_above[11:0];
        // A step forward past the period end skips a crossing. Count it as one period of the new
        // integration and move the secondary index on with it.
        period_reg <= 5'd1;
        if (!upd_mask[`ITZ_FLD_SEC_INDEX] && sec_len != 7'd0) begin
          sec_reg <= last_sec ? 7'd0 : sec_reg + 7'd1;
        end
      end else begin
        code_chip_reg <= chip_total[11:0];
      end
    end
  end

  // Hold the chip step between the two update cycles
  always @(posedge clk) begin
    if (apply_first) begin
      chip_step_reg  <= upd_mask[`ITZ_FLD_CODE_PHASE] ? chip_sum : {2'b00, code_chip_reg};
      frac_carry_reg <= upd_mask[`ITZ_FLD_CODE_PHASE] && frac_sum[32];
    end
  end

  // Count chips from the start of the code window
  always @(posedge clk) begin
    if (window_load) begin
      window_offset_reg <= 7'd2;
    end else if (advance && chip_carry) begin
      window_offset_reg <= window_offset_reg + 7'd1;
    end
  end

endmodule
