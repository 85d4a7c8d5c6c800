// Loop engine channel context

`include "itz_defs.vh"
`include "loop/itz_loop_defs.vh"

module itz_loop_context (
    input  wire                      clk,
    input  wire [               5:0] state,
    input  wire [               1:0] kind,
    input  wire [     `ITZ_CH_W-1:0] ch,
    input  wire                      job_take,
    input  wire [               1:0] job_kind,
    input  wire [               1:0] commit_loop_set,
    input  wire [               1:0] ho_set,
    input  wire                      ho_boc,
    // captured dump
    input  wire [    `ITZ_GEN_W-1:0] dump_gen,
    input  wire [   `ITZ_SIDX_W-1:0] dump_sample,
    input  wire [              63:0] dump_frac,
    // channel flags and pending request words
    input  wire                      chan_active,
    input  wire                      chan_stopping,
    input  wire [               1:0] chan_commit_state,
    input  wire                      chan_ho_pend,
    input  wire [`ITZ_LOOP_CM_W-1:0] cm_rd_data,
    input  wire [`ITZ_LOOP_HO_W-1:0] ho_rd_data,
    // command and merge views
    input  wire [    `ITZ_FLD_W-1:0] cm_mask,
    input  wire                      cm_apply,
    input  wire [    `ITZ_FLD_W-1:0] cm_fields,
    input  wire [               1:0] cm_mode,
    input  wire [               4:0] edge_ref,
    input  wire [    `ITZ_FLD_W-1:0] cmd_mask,
    input  wire [               1:0] cmd_mode,
    input  wire [               5:0] cmd_slot,
    input  wire [               4:0] cmd_int_len,
    input  wire [              63:0] cmd_carr_freq,
    input  wire [              63:0] cmd_code_freq,
    input  wire [   `ITZ_SIDX_W-1:0] cmd_start,
    // filter state
    input  wire [              63:0] acc2,
    input  wire [              63:0] acc3,
    input  wire [              63:0] acc4,
    input  wire [              31:0] rate,
    input  wire [              31:0] jerk,
    input  wire [    `ITZ_ACC_W-1:0] prev_i,
    input  wire [    `ITZ_ACC_W-1:0] prev_q,
    input  wire [              31:0] prev_phase,
    input  wire [              15:0] lock_filt,
    input  wire [               8:0] cn0_count,
    input  wire [              39:0] cn0_sum2,
    input  wire [              63:0] cn0_sum4,
    input  wire [               5:0] cn0_shift,
    input  wire                      prev_ok,
    input  wire                      pll_lock,
    input  wire                      code_lock,
    input  wire [               7:0] cn0,
    input  wire [               3:0] bump_early,
    input  wire [               3:0] bump_late,
    // state word and working copy
    output wire [`ITZ_LOOP_ST_W-1:0] st_rd_data,
    output wire                      is_current,
    output reg  [`ITZ_LOOP_CM_W-1:0] cm_reg,
    output reg  [`ITZ_LOOP_HO_W-1:0] ho_reg,
    output reg  [               1:0] f_cstate_reg,
    output reg                       f_ho_reg,
    output reg                       have_prev_reg,
    output reg  [               1:0] mode_reg,
    output reg  [               1:0] loop_set_reg,
    output reg  [   `ITZ_SIDX_W-1:0] first_reg,
    output reg  [              63:0] fine_freq_reg,
    output reg  [              63:0] prev_frac_reg,
    output reg  [              63:0] code_freq_reg,
    // per-dump results
    output reg                       current_reg,
    output reg                       forward_reg,
    output reg  [               1:0] dump_mode_reg,
    output reg                       commit_used_reg,
    output reg                       ho_used_reg,
    output reg                       done_due_reg,
    output reg  [   `ITZ_SIDX_W-1:0] span_reg,
    output reg  [               4:0] dump_int_reg,
    output reg  [               5:0] dump_slot_reg,
    output reg                       bitsync_now_reg,
    output reg  [               4:0] bitsync_at_reg
);

  localparam integer SW = `ITZ_SIDX_W;
  localparam integer STW = `ITZ_LOOP_ST_W;

  localparam [5:0] S_READ = `ITZ_LOOP_S_READ;
  localparam [5:0] S_LOAD = `ITZ_LOOP_S_LOAD;
  localparam [5:0] S_CLASS = `ITZ_LOOP_S_CLASS;
  localparam [5:0] S_H_MUL1 = `ITZ_LOOP_S_H_MUL1;
  localparam [5:0] S_H_SET = `ITZ_LOOP_S_H_SET;
  localparam [5:0] S_MERGE = `ITZ_LOOP_S_MERGE;
  localparam [5:0] S_START_SET = `ITZ_LOOP_S_START_SET;
  localparam [5:0] S_WRITE = `ITZ_LOOP_S_WRITE;

  localparam [1:0] MODE_FINE = `ITZ_MODE_FINE;
  localparam [1:0] MODE_TRACK = `ITZ_MODE_TRACK;
  localparam [1:0] MODE_HOLD = `ITZ_MODE_HOLD;

  reg f_active_reg;
  reg [SW-1:0] prev_sample_reg;
  reg [4:0] period_reg;
  reg [4:0] int_cur_reg;
  reg [4:0] int_next_reg;
  reg [`ITZ_GEN_W-1:0] gen_reg;
  reg gen_valid_reg;
  reg [`ITZ_GEN_W-1:0] gen_prev_reg;
  reg trans_reg;
  reg [1:0] mode_prev_reg;
  reg [5:0] slot_reg;
  reg [SW-1:0] start_reg;
  reg bitsync_due_reg;
  reg [4:0] bit_edge_reg;
  reg mode_changed_reg;

  wire [STW-1:0] st_wr_data;

  // Classification of the captured dump
  wire gen_match = gen_valid_reg ? (dump_gen == gen_reg) : (dump_sample > start_reg);
  wire is_trans = f_active_reg && !is_current && trans_reg && gen_valid_reg && (dump_gen == gen_prev_reg);
  wire [5:0] period_sum = {1'b0, period_reg} + {1'b0, int_cur_reg};
  wire [4:0] period_next = (period_sum >= 6'd20) ? period_sum[4:0] - 5'd20 : period_sum[4:0];
  wire signed [5:0] edge_diff = $signed({1'b0, bit_edge_reg}) - $signed({1'b0, period_reg});
  wire [4:0] edge_next = edge_diff[5] ? edge_diff[4:0] + 5'd20 : edge_diff[4:0];

  assign is_current = f_active_reg && gen_match;

  itz_ram_1rw #(
      .WIDTH (STW),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_state_ram (
      .clk  (clk),
      .en   ((state == S_READ) || (state == S_WRITE && kind != `ITZ_LOOP_JOB_STOP)),
      .we   (state == S_WRITE),
      .addr (ch),
      .wdata(st_wr_data),
      .rdata(st_rd_data)
  );

  // State word, the code frequency kept from the last command that carried one
  wire [63:0] code_freq_keep = cmd_mask[`ITZ_FLD_CODE_FREQ] ? cmd_code_freq : code_freq_reg;

  assign st_wr_data = {
    cn0_shift,
    bump_late,
    bump_early,
    acc4,
    code_freq_keep,
    prev_frac_reg,
    slot_reg,
    first_reg,
    jerk,
    rate,
    cn0,
    code_lock,
    pll_lock,
    bit_edge_reg,
    bitsync_due_reg,
    start_reg,
    loop_set_reg,
    mode_prev_reg,
    mode_reg,
    trans_reg,
    gen_prev_reg,
    gen_valid_reg,
    gen_reg,
    prev_ok,
    have_prev_reg,
    int_next_reg,
    int_cur_reg,
    period_reg,
    fine_freq_reg,
    cn0_sum4,
    cn0_sum2,
    cn0_count,
    lock_filt,
    prev_sample_reg,
    prev_phase,
    prev_q,
    prev_i,
    acc3,
    acc2
  };

  always @(posedge clk) begin
    if (job_take) begin
      if (job_kind == `ITZ_LOOP_JOB_START) begin
        loop_set_reg <= commit_loop_set;
      end else if (job_kind == `ITZ_LOOP_JOB_FINE) begin
        loop_set_reg <= 2'd0;
      end
    end else begin
      case (state)
        // Load the channel state and the pending requests
        S_LOAD: begin
          prev_sample_reg <= st_rd_data[`ITZ_LOOP_ST_PREV_SAMPLE+:SW];
          fine_freq_reg <= st_rd_data[`ITZ_LOOP_ST_FINE_FREQ+:64];
          prev_frac_reg <= st_rd_data[`ITZ_LOOP_ST_PREV_FRAC+:64];
          code_freq_reg <= st_rd_data[`ITZ_LOOP_ST_CODE_FREQ+:64];
          period_reg <= st_rd_data[`ITZ_LOOP_ST_PERIOD+:5];
          int_cur_reg <= st_rd_data[`ITZ_LOOP_ST_INT_CUR+:5];
          int_next_reg <= st_rd_data[`ITZ_LOOP_ST_INT_NEXT+:5];
          have_prev_reg <= st_rd_data[`ITZ_LOOP_ST_HAVE_PREV];
          gen_reg <= st_rd_data[`ITZ_LOOP_ST_GEN+:`ITZ_GEN_W];
          gen_valid_reg <= st_rd_data[`ITZ_LOOP_ST_GEN_VALID];
          gen_prev_reg <= st_rd_data[`ITZ_LOOP_ST_GEN_PREV+:`ITZ_GEN_W];
          trans_reg <= st_rd_data[`ITZ_LOOP_ST_TRANS];
          mode_reg <= st_rd_data[`ITZ_LOOP_ST_MODE+:2];
          mode_prev_reg <= st_rd_data[`ITZ_LOOP_ST_MODE_PREV+:2];
          loop_set_reg <= st_rd_data[`ITZ_LOOP_ST_LOOP_SET+:2];
          start_reg <= st_rd_data[`ITZ_LOOP_ST_START+:SW];
          bitsync_due_reg <= st_rd_data[`ITZ_LOOP_ST_BITSYNC_DUE];
          bit_edge_reg <= st_rd_data[`ITZ_LOOP_ST_BIT_EDGE+:5];
          first_reg <= st_rd_data[`ITZ_LOOP_ST_FIRST+:SW];
          slot_reg <= st_rd_data[`ITZ_LOOP_ST_SLOT+:6];
          dump_slot_reg <= st_rd_data[`ITZ_LOOP_ST_SLOT+:6];
          // Take a pending word only when its flag says it was written, the RAM is not reset
          cm_reg <= (chan_commit_state != `ITZ_LOOP_CS_IDLE) ? cm_rd_data : {`ITZ_LOOP_CM_W{1'b0}};
          ho_reg <= chan_ho_pend ? ho_rd_data : {`ITZ_LOOP_HO_W{1'b0}};
          f_active_reg <= chan_active && !chan_stopping;
          f_cstate_reg <= chan_commit_state;
          f_ho_reg <= chan_ho_pend;
          mode_changed_reg <= 1'b0;
          commit_used_reg <= 1'b0;
          ho_used_reg <= 1'b0;
          bitsync_now_reg <= 1'b0;
        end

        // Classify the dump and advance the boundary count
        S_CLASS: begin
          done_due_reg <= (f_cstate_reg == `ITZ_LOOP_CS_SENT);
          // A slot commit takes effect at the boundary that completes it, so this dump still used
          // the old slot
          if ((f_cstate_reg == `ITZ_LOOP_CS_SENT) && cm_mask[`ITZ_FLD_SLOT]) begin
            slot_reg <= cm_reg[`ITZ_LOOP_CM_SLOT+:6];
          end
          current_reg   <= is_current;
          forward_reg   <= is_current || is_trans;
          dump_mode_reg <= is_current ? mode_reg : mode_prev_reg;
          dump_int_reg  <= int_cur_reg;
          span_reg      <= have_prev_reg ? dump_sample - prev_sample_reg : {SW{1'b0}};
          if (is_current || is_trans) begin
            period_reg      <= period_next;
            int_cur_reg     <= int_next_reg;
            prev_sample_reg <= dump_sample;
            prev_frac_reg   <= dump_frac;
            have_prev_reg   <= 1'b1;
            if (!have_prev_reg) begin
              first_reg <= dump_sample;
            end
          end
          if (is_current) begin
            gen_reg       <= dump_gen;
            gen_valid_reg <= 1'b1;
            trans_reg     <= 1'b0;
          end
          if (is_current && (mode_reg == MODE_TRACK || mode_reg == MODE_HOLD)) begin
            ho_used_reg <= f_ho_reg;
          end
        end

        // Change the set once, while the handover products need no coefficient
        S_H_MUL1: begin
          loop_set_reg <= ho_set;
        end

        // Switch to track mode in a new generation
        S_H_SET: begin
          mode_prev_reg    <= MODE_FINE;
          mode_reg         <= MODE_TRACK;
          gen_prev_reg     <= gen_reg;
          gen_reg          <= gen_reg + 1'b1;
          trans_reg        <= 1'b1;
          mode_changed_reg <= 1'b1;
          bitsync_due_reg  <= !ho_boc;
          bit_edge_reg     <= edge_ref;
          ho_used_reg      <= 1'b1;
        end

        // Host commit fields that change the loop state
        S_MERGE: begin
          commit_used_reg <= cm_apply;
          if (current_reg && bitsync_due_reg && mode_reg == MODE_TRACK && dump_mode_reg == MODE_TRACK) begin
            bitsync_now_reg <= 1'b1;
            bitsync_at_reg  <= edge_next;
            bitsync_due_reg <= 1'b0;
          end
          if (cm_fields[`ITZ_FLD_MODE]) begin
            mode_reg <= cm_mode;
            if (cm_mode != mode_reg && !mode_changed_reg) begin
              mode_prev_reg <= mode_reg;
              gen_prev_reg  <= gen_reg;
              gen_reg       <= gen_reg + 1'b1;
              trans_reg     <= 1'b1;
            end
          end
          if (cm_fields[`ITZ_FLD_INT_LEN]) begin
            int_next_reg <= cm_reg[`ITZ_LOOP_CM_INT_LEN+:5];
          end
          if (cm_apply && cm_mask[`ITZ_FLD_LOOP_SET]) begin
            loop_set_reg <= cm_reg[`ITZ_LOOP_CM_LOOP_SET+:2];
          end
        end

        // Initial context of a started channel
        S_START_SET: begin
          prev_sample_reg <= {SW{1'b0}};
          fine_freq_reg   <= cmd_carr_freq;
          prev_frac_reg   <= 64'd0;
          code_freq_reg   <= 64'd0;
          period_reg      <= 5'd0;
          int_cur_reg     <= cmd_int_len;
          int_next_reg    <= cmd_int_len;
          have_prev_reg   <= 1'b0;
          gen_reg         <= {`ITZ_GEN_W{1'b0}};
          gen_valid_reg   <= 1'b0;
          gen_prev_reg    <= {`ITZ_GEN_W{1'b0}};
          trans_reg       <= 1'b0;
          mode_reg        <= cmd_mode;
          mode_prev_reg   <= cmd_mode;
          start_reg       <= cmd_start;
          first_reg       <= {SW{1'b0}};
          slot_reg        <= cmd_slot;
          bitsync_due_reg <= 1'b0;
          bit_edge_reg    <= 5'd0;
        end

        default: begin
        end
      endcase
    end
  end

  // Bits that the context never reads
  wire unused_bits = ^{cm_mask, cm_fields, cmd_mask};

endmodule
