// Candidate dispatch

`include "itz_defs.vh"

module itz_facq_dispatch (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      cfg_enable,
    input  wire [              63:0] cfg_hz_to_nco,
    input  wire [              63:0] cfg_nom_code_freq,
    input  wire [   `ITZ_SIDX_W-1:0] smp_count,
    input  wire                      cand_valid,
    output wire                      cand_ready,
    // Ranking, snapshot phase, FFT size and sideband offset fields are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `ITZ_CAND_W-1:0] cand_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                      claim_req,
    input  wire                      claim_grant,
    input  wire [     `ITZ_CH_W-1:0] claim_ch,
    input  wire [               7:0] claim_tag,
    input  wire                      revoke_valid,
    input  wire [     `ITZ_CH_W-1:0] revoke_ch,
    input  wire                      slot_free,
    input  wire [`ITZ_FA_SLOT_W-1:0] free_index,
    output wire                      fst_valid,
    input  wire                      fst_ready,
    output wire [     `ITZ_CH_W-1:0] fst_ch,
    output wire [               5:0] fst_slot,
    output wire [   `ITZ_SIDX_W-1:0] fst_start,
    output wire [              11:0] fst_code_chip,
    output wire [              31:0] fst_code_frac,
    output wire [              63:0] fst_carr_freq,
    output wire [`ITZ_FA_SLOT_W-1:0] start_slot,
    output wire [               7:0] start_tag,
    output wire                      start_revoked,
    output wire [              15:0] start_id,
    output wire [               6:0] start_hyp,
    output wire [               7:0] start_seq,
    output wire [              31:0] start_doppler,
    output wire                      start_long_code,
    output wire                      record_req,
    output reg  [    `ITZ_REC_W-1:0] record_data,
    output wire                      record_late,
    output wire                      record_return,
    input  wire                      record_taken
);

  localparam integer SIDX_W = `ITZ_SIDX_W;
  localparam integer CH_W = `ITZ_CH_W;
  localparam [CH_W-1:0] NO_CHANNEL = {CH_W{1'b1}};

  localparam [3:0] IN_IDLE = 4'd0;
  localparam [3:0] IN_CARRIER = 4'd1;
  localparam [3:0] IN_CODE_RATE = 4'd2;
  localparam [3:0] IN_PHASE = 4'd3;
  localparam [3:0] IN_MODULO = 4'd4;
  localparam [3:0] IN_REDUCE = 4'd5;
  localparam [3:0] IN_SLOT = 4'd6;
  localparam [3:0] IN_GRANT = 4'd7;
  localparam [3:0] IN_RETRY = 4'd8;
  localparam [3:0] IN_CHECK = 4'd9;
  localparam [3:0] IN_START = 4'd10;
  localparam [3:0] IN_RECORD = 4'd11;
  localparam [3:0] IN_OFFSET = 4'd12;
  localparam [3:0] IN_CHIP = 4'd13;
  localparam [3:0] IN_CODE_SUM = 4'd14;

  localparam [64:0] CARRIER_TO_CODE = 65'd713968589;
  localparam [12:0] CA_LENGTH = 13'd1023;
  localparam [12:0] MEMORY_LENGTH = 13'd4092;
  localparam [31:0] BOC_INC_LIMIT = 32'h4000_0000;
  localparam [5:0] REDUCE_STEPS = 6'd49;
  localparam [SIDX_W-1:0] START_LEAD = 3;

  // Intake
  reg [3:0] in_state_reg;
  reg [63:0] in_code_freq_reg;
  reg [63:0] in_nom_reg;
  reg in_enable_reg;
  reg [15:0] in_id_reg;
  reg [6:0] in_hyp_reg;
  reg [5:0] in_code_reg;
  reg [15:0] in_offset_reg;
  reg [31:0] in_doppler_reg;
  reg [SIDX_W-1:0] in_snap_reg;
  reg [SIDX_W-1:0] in_start_reg;
  reg [SIDX_W-1:0] in_start_early_reg;
  reg [SIDX_W-1:0] smp_count_reg;
  reg start_passed_reg;
  reg [7:0] in_seq_reg;
  reg [15:0] last_id_reg;
  reg have_id_reg;
  reg [63:0] in_carrier_reg;
  reg [80:0] in_phase_reg;
  reg [49:0] in_unit_reg;
  reg [12:0] in_rem_reg;
  reg [5:0] in_step_reg;
  reg [31:0] in_inc_reg;
  reg [12:0] in_len_reg;
  reg in_boc_reg;
  reg [1:0] in_sideband_reg;
  reg [47:0] in_offset_phase_reg;
  reg [11:0] in_chip_reg;
  reg [`ITZ_FA_SLOT_W-1:0] in_slot_reg;
  reg [5:0] in_retry_reg;
  reg in_have_ch_reg;
  reg [CH_W-1:0] in_ch_reg;
  reg [7:0] in_tag_reg;
  reg in_revoked_reg;
  reg [2:0] in_status_reg;
  reg in_record_req_reg;
  reg in_claim_reg;
  reg mul_start_reg;
  reg [64:0] mul_a_reg;
  reg [64:0] mul_b_reg;


  // The product is sliced per step
  /* verilator lint_off UNUSEDSIGNAL */
  wire mul_busy;
  wire mul_done;
  wire [129:0] mul_product;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [47:0] start_gap = in_start_reg - in_snap_reg;
  wire [13:0] remainder_shifted = {in_rem_reg, in_unit_reg[49]};
  wire [13:0] remainder_reduced = remainder_shifted - {1'b0, in_len_reg};
  wire remainder_fits = !remainder_reduced[13];
  wire in_long_code = (in_len_reg == MEMORY_LENGTH);
  wire in_supported = ((in_len_reg == CA_LENGTH) || in_long_code) &&
      !(in_boc_reg && (in_inc_reg > BOC_INC_LIMIT)) && !((in_sideband_reg != 2'd0) && !in_boc_reg);
  wire start_passed = start_passed_reg;
  wire in_channel_hit = in_have_ch_reg && revoke_valid && (revoke_ch == in_ch_reg);

  assign cand_ready = (in_state_reg == IN_IDLE) && !in_record_req_reg;
  assign claim_req = in_claim_reg;
  assign fst_valid = (in_state_reg == IN_START);
  assign fst_ch = in_ch_reg;
  assign fst_slot = in_code_reg;
  assign fst_start = in_start_reg;
  assign fst_code_chip = in_chip_reg;
  assign fst_code_frac = in_phase_reg[31:0];
  assign fst_carr_freq = in_carrier_reg;
  assign start_slot = in_slot_reg;
  assign start_tag = in_tag_reg;
  assign start_revoked = in_revoked_reg || in_channel_hit;
  assign start_id = in_id_reg;
  assign start_hyp = in_hyp_reg;
  assign start_seq = in_seq_reg;
  assign start_doppler = in_doppler_reg;
  assign start_long_code = in_long_code;
  assign record_req = in_record_req_reg;
  assign record_late = (in_status_reg == `ITZ_HO_LATE);
  assign record_return = in_have_ch_reg && !in_revoked_reg;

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

  // Register the sample count, then compare it with the start three samples early
  // The early start stops at zero, so a start below three is late at once rather than never.
  // The sample count advances at most once a cycle, so a start raised after a passing test is still
  // ahead of the count. The start is loaded at the pop and first tested some 60 cycles later.
  always @(posedge clk) begin
    if (!rst_n) begin
      in_start_early_reg <= {SIDX_W{1'b0}};
      smp_count_reg <= {SIDX_W{1'b0}};
      start_passed_reg <= 1'b0;
    end else begin
      in_start_early_reg <= (in_start_reg < START_LEAD) ? {SIDX_W{1'b0}} : in_start_reg - START_LEAD;
      smp_count_reg <= smp_count;
      start_passed_reg <= (smp_count_reg >= in_start_early_reg);
    end
  end

  // Pop, propagate and dispatch candidates
  always @(posedge clk) begin
    if (!rst_n) begin
      in_state_reg <= IN_IDLE;
      in_enable_reg <= 1'b0;
      in_id_reg <= 16'd0;
      in_hyp_reg <= 7'd0;
      in_code_reg <= 6'd0;
      in_offset_reg <= 16'd0;
      in_doppler_reg <= 32'd0;
      in_snap_reg <= {SIDX_W{1'b0}};
      in_start_reg <= {SIDX_W{1'b0}};
      in_seq_reg <= 8'd0;
      last_id_reg <= 16'd0;
      have_id_reg <= 1'b0;
      in_carrier_reg <= 64'd0;
      in_code_freq_reg <= 64'd0;
      in_nom_reg <= 64'd0;
      in_phase_reg <= 81'd0;
      in_unit_reg <= 50'd0;
      in_rem_reg <= 13'd0;
      in_step_reg <= 6'd0;
      in_inc_reg <= 32'd0;
      in_len_reg <= 13'd0;
      in_boc_reg <= 1'b0;
      in_sideband_reg <= 2'd0;
      in_offset_phase_reg <= 48'd0;
      in_chip_reg <= 12'd0;
      in_slot_reg <= {`ITZ_FA_SLOT_W{1'b0}};
      in_retry_reg <= 6'd0;
      in_have_ch_reg <= 1'b0;
      in_ch_reg <= NO_CHANNEL;
      in_tag_reg <= 8'd0;
      in_revoked_reg <= 1'b0;
      in_status_reg <= 3'd0;
      in_record_req_reg <= 1'b0;
      in_claim_reg <= 1'b0;
      mul_start_reg <= 1'b0;
      mul_a_reg <= 65'd0;
      mul_b_reg <= 65'd0;
    end else begin
      in_claim_reg  <= 1'b0;
      mul_start_reg <= 1'b0;
      if (in_channel_hit) begin
        in_revoked_reg <= 1'b1;
      end

      case (in_state_reg)
        IN_IDLE: begin
          if (cand_valid && cand_ready) begin
            in_enable_reg <= cfg_enable;
            in_id_reg <= cand_data[15:0];
            in_hyp_reg <= cand_data[22:16];
            in_code_reg <= cand_data[29:24];
            in_offset_reg <= cand_data[47:32];
            in_doppler_reg <= cand_data[111:80];
            in_snap_reg <= cand_data[231:184];
            in_start_reg <= cand_data[287:240];
            in_inc_reg <= cand_data[351:320];
            in_len_reg <= cand_data[364:352];
            in_boc_reg <= cand_data[365];
            in_sideband_reg <= cand_data[367:366];
            in_seq_reg <= (have_id_reg && (cand_data[15:0] == last_id_reg)) ? in_seq_reg + 8'd1 :
                8'd0;
            last_id_reg <= cand_data[15:0];
            have_id_reg <= 1'b1;
            in_have_ch_reg <= 1'b0;
            in_ch_reg <= NO_CHANNEL;
            in_revoked_reg <= 1'b0;
            in_nom_reg <= cfg_nom_code_freq;
            mul_a_reg <= {{33{cand_data[111]}}, cand_data[111:80]};
            mul_b_reg <= {1'b0, cfg_hz_to_nco};
            mul_start_reg <= 1'b1;
            in_state_reg <= IN_CARRIER;
          end
        end

        // Coarse Doppler in carrier NCO units
        IN_CARRIER: begin
          if (mul_done) begin
            in_carrier_reg <= mul_product[79:16];
            mul_a_reg <= {mul_product[79], mul_product[79:16]};
            mul_b_reg <= CARRIER_TO_CODE;
            mul_start_reg <= 1'b1;
            in_state_reg <= IN_CODE_RATE;
          end
        end

        // Carrier-aided code rate
        IN_CODE_RATE: begin
          if (mul_done) begin
            in_code_freq_reg <= in_nom_reg + mul_product[103:40];
            mul_a_reg <= {49'd0, in_offset_reg};
            mul_b_reg <= {33'd0, in_inc_reg};
            mul_start_reg <= 1'b1;
            in_state_reg <= IN_OFFSET;
          end
        end

        // Code phase of the snapshot offset
        IN_OFFSET: begin
          if (mul_done) begin
            in_offset_phase_reg <= mul_product[47:0];
            in_state_reg <= IN_CODE_SUM;
          end
        end

        // Code rate times the time to the start sample
        IN_CODE_SUM: begin
          mul_a_reg <= {17'd0, start_gap};
          mul_b_reg <= {1'b0, in_code_freq_reg};
          mul_start_reg <= 1'b1;
          in_state_reg <= IN_PHASE;
        end

        // Subtract the snapshot code offset
        IN_PHASE: begin
          if (mul_done) begin
            in_phase_reg <= {1'b0, mul_product[111:32]} - {33'd0, in_offset_phase_reg};
            in_state_reg <= IN_MODULO;
          end
        end

        // Bias the whole chips by a multiple of the code length
        // The offset term is below 2^16 chips, so the biased count is never negative.
        IN_MODULO: begin
          in_unit_reg  <= {in_phase_reg[80], in_phase_reg[80:32]} + {21'd0, in_len_reg, 16'd0};
          in_rem_reg   <= 13'd0;
          in_step_reg  <= 6'd0;
          in_state_reg <= IN_REDUCE;
        end

        // Reduce modulo the code length, one bit a cycle
        IN_REDUCE: begin
          in_rem_reg  <= remainder_fits ? remainder_reduced[12:0] : remainder_shifted[12:0];
          in_unit_reg <= {in_unit_reg[48:0], 1'b0};
          in_step_reg <= in_step_reg + 6'd1;
          if (in_step_reg == REDUCE_STEPS) begin
            in_state_reg <= IN_CHIP;
          end
        end

        // Retire what cannot be handed over
        IN_CHIP: begin
          in_chip_reg <= in_rem_reg[11:0];
          if (!in_enable_reg) begin
            in_status_reg <= `ITZ_HO_COARSE;
            in_record_req_reg <= 1'b1;
            in_state_reg <= IN_RECORD;
          end else if (!in_supported) begin
            in_status_reg <= `ITZ_HO_UNSUPPORTED;
            in_record_req_reg <= 1'b1;
            in_state_reg <= IN_RECORD;
          end else begin
            in_state_reg <= IN_SLOT;
          end
        end

        // Wait for a slot and claim a channel
        IN_SLOT: begin
          if (start_passed) begin
            in_status_reg <= `ITZ_HO_LATE;
            in_record_req_reg <= 1'b1;
            in_state_reg <= IN_RECORD;
          end else if (slot_free) begin
            in_slot_reg  <= free_index;
            in_claim_reg <= 1'b1;
            in_state_reg <= IN_GRANT;
          end
        end

        IN_GRANT: begin
          if (claim_grant) begin
            if (claim_ch == NO_CHANNEL) begin
              in_retry_reg <= 6'd0;
              in_state_reg <= IN_RETRY;
            end else begin
              in_have_ch_reg <= 1'b1;
              in_ch_reg <= claim_ch;
              in_tag_reg <= claim_tag;
              in_state_reg <= IN_CHECK;
            end
          end
        end

        IN_RETRY: begin
          in_retry_reg <= in_retry_reg + 6'd1;
          if (in_retry_reg == 6'd63) begin
            in_state_reg <= IN_SLOT;
          end
        end

        IN_CHECK: begin
          if (in_revoked_reg || in_channel_hit) begin
            in_status_reg <= `ITZ_HO_ABORTED;
            in_record_req_reg <= 1'b1;
            in_state_reg <= IN_RECORD;
          end else if (start_passed) begin
            in_status_reg <= `ITZ_HO_LATE;
            in_record_req_reg <= 1'b1;
            in_state_reg <= IN_RECORD;
          end else begin
            in_state_reg <= IN_START;
          end
        end

        // Start the channel and hand the candidate to its slot
        IN_START: begin
          if (fst_ready) begin
            in_state_reg <= IN_IDLE;
          end
        end

        IN_RECORD: begin
          if (!in_record_req_reg) begin
            in_state_reg <= IN_IDLE;
          end
        end

        default: in_state_reg <= IN_IDLE;
      endcase

      if (record_taken) begin
        in_record_req_reg <= 1'b0;
      end
    end
  end

  // Handover record of a candidate retired by the intake
  always @(*) begin
    record_data = 256'd0;
    record_data[7:0] = `ITZ_REC_HANDOVER;
    record_data[10:8] = in_status_reg;
    record_data[21:16] = in_have_ch_reg ? in_ch_reg : NO_CHANNEL;
    record_data[27:22] = in_code_reg;
    record_data[47:32] = in_id_reg;
    record_data[54:48] = in_hyp_reg;
    record_data[63:56] = in_seq_reg;
    record_data[111:64] = in_start_reg;
    record_data[159:128] = in_phase_reg[31:0];
    record_data[171:160] = in_chip_reg;
    record_data[223:192] = in_doppler_reg;
  end

endmodule
