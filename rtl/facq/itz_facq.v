// Fine acquisition and handover

`include "itz_defs.vh"

module itz_facq #(
    parameter integer HIGH_DYNAMIC = 1
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      cfg_enable,
    input  wire [               9:0] cfg_t_ms,
    input  wire [               4:0] cfg_nb,
    input  wire [               6:0] cfg_nb0,
    input  wire [               3:0] cfg_nf_log2,
    input  wire [              15:0] cfg_rate_thr,
    input  wire [              15:0] cfg_res_thr,
    input  wire [              63:0] cfg_hz_to_nco,
    input  wire [              63:0] cfg_nom_code_freq,
    input  wire [   `ITZ_SIDX_W-1:0] smp_count,
    input  wire                      cand_valid,
    output wire                      cand_ready,
    input  wire [   `ITZ_CAND_W-1:0] cand_data,
    output wire                      claim_req,
    input  wire                      claim_grant,
    input  wire [     `ITZ_CH_W-1:0] claim_ch,
    input  wire [               7:0] claim_tag,
    output wire                      return_valid,
    output wire [     `ITZ_CH_W-1:0] return_ch,
    output wire [               7:0] return_tag,
    // A return that is refused needs no action, because the host already freed the channel
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                      return_ok,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      revoke_valid,
    input  wire [     `ITZ_CH_W-1:0] revoke_ch,
    output wire                      fst_valid,
    input  wire                      fst_ready,
    output wire [     `ITZ_CH_W-1:0] fst_ch,
    output wire [               5:0] fst_slot,
    output wire [   `ITZ_SIDX_W-1:0] fst_start,
    output wire [              11:0] fst_code_chip,
    output wire [              31:0] fst_code_frac,
    output wire [              63:0] fst_carr_freq,
    input  wire                      fdump_valid,
    input  wire [     `ITZ_CH_W-1:0] fdump_ch,
    input  wire [   `ITZ_SIDX_W-1:0] fdump_sample,
    input  wire [3*2*`ITZ_ACC_W-1:0] fdump_acc,
    input  wire                      stop_valid,
    input  wire [     `ITZ_CH_W-1:0] stop_ch,
    input  wire [   `ITZ_NUM_CH-1:0] chan_active,
    output wire                      ho_valid,
    input  wire                      ho_ready,
    output wire [     `ITZ_CH_W-1:0] ho_ch,
    output wire                      ho_pass,
    output wire [   `ITZ_SIDX_W-1:0] ho_ref_sample,
    output wire [              63:0] ho_carr_freq,
    output wire [              31:0] ho_carr_rate,
    output wire [              31:0] ho_carr_phase,
    output wire [              31:0] ho_code_step,
    output wire [               4:0] ho_bit_edge,
    output wire                      fft_job_valid,
    input  wire                      fft_job_ready,
    output wire [               3:0] fft_job_log2n,
    output wire [               8:0] fft_job_batch,
    output wire                      fft_job_inverse,
    output wire                      fft_job_abort,
    output wire                      fft_in_valid,
    input  wire                      fft_in_ready,
    output wire [             143:0] fft_in_data,
    input  wire                      fft_out_valid,
    output wire                      fft_out_ready,
    input  wire [             143:0] fft_out_data,
    input  wire [              55:0] fft_out_index,
    input  wire                      fft_out_last,
    input  wire [               4:0] fft_out_exp,
    input  wire                      fft_done,
    output wire                      rec_valid,
    input  wire                      rec_ready,
    output wire [             255:0] rec_data,
    output wire                      fine_error
);

  localparam integer SLOTS = `ITZ_FA_SLOTS;
  localparam integer SLOT_W = `ITZ_FA_SLOT_W;
  localparam integer SIDX_W = `ITZ_SIDX_W;
  localparam integer CH_W = `ITZ_CH_W;
  localparam integer ENTRY_W = 96;
  localparam [CH_W-1:0] NO_CHANNEL = {CH_W{1'b1}};
  localparam [4:0] LONG_NB = 5'd4;

  localparam [2:0] SL_FREE = 3'd0;
  localparam [2:0] SL_COLLECT = 3'd1;
  localparam [2:0] SL_READY = 3'd2;
  localparam [2:0] SL_PROC = 3'd3;
  localparam [2:0] SL_DONE = 3'd4;
  localparam [2:0] SL_FINAL = 3'd5;
  localparam [2:0] SL_RETURN = 3'd6;

  localparam [2:0] FN_IDLE = 3'd0;
  localparam [2:0] FN_HANDOVER = 3'd1;
  localparam [2:0] FN_RECORD = 3'd2;
  localparam [2:0] FN_RETURN = 3'd3;
  localparam [2:0] FN_RETURN_WAIT = 3'd4;

  // Slots
  reg [2:0] slot_state_reg[0:SLOTS-1];
  reg [CH_W-1:0] slot_ch_reg[0:SLOTS-1];
  reg [7:0] slot_tag_reg[0:SLOTS-1];
  reg slot_abort_reg[0:SLOTS-1];
  reg slot_idle_seen_reg[0:SLOTS-1];
  reg slot_live_reg[0:SLOTS-1];
  reg slot_stopped_reg[0:SLOTS-1];
  reg slot_released_reg[0:SLOTS-1];
  reg [SIDX_W-1:0] slot_start_reg[0:SLOTS-1];
  reg [15:0] slot_id_reg[0:SLOTS-1];
  reg [6:0] slot_hyp_reg[0:SLOTS-1];
  reg [5:0] slot_code_reg[0:SLOTS-1];
  reg [7:0] slot_seq_reg[0:SLOTS-1];
  reg [11:0] slot_chip_reg[0:SLOTS-1];
  reg [31:0] slot_frac_reg[0:SLOTS-1];
  reg [31:0] slot_doppler_reg[0:SLOTS-1];
  reg slot_long_reg[0:SLOTS-1];
  reg [1:0] slot_edge_reg[0:SLOTS-1];

  // Engine control
  reg eng_start_reg;
  reg [SLOT_W-1:0] eng_slot_reg;
  reg eng_active_reg;
  reg hold_valid_reg;
  reg hold_pass_reg;
  reg [4:0] hold_edge_reg;
  reg [1:0] hold_tap_reg;
  reg [31:0] hold_rate_reg;
  reg [31:0] hold_doppler_reg;
  reg [15:0] hold_rate_stat_reg;
  reg [15:0] hold_res_stat_reg;
  reg [63:0] hold_carr_freq_reg;
  reg [31:0] hold_carr_rate_reg;

  // Finalizer
  reg [2:0] fn_state_reg;
  reg [SLOT_W-1:0] fn_slot_reg;
  reg fn_intake_reg;
  reg [255:0] fn_record_reg;
  reg fn_error_reg;
  reg fn_late_reg;
  reg fn_need_return_reg;
  reg [SLOT_W-1:0] hold_slot_reg;
  wire [255:0] intake_record;
  reg [CH_W-1:0] fn_return_ch_reg;
  reg [7:0] fn_return_tag_reg;

  // The queue level is read by the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  wire eng_busy;
  wire eng_done;
  wire eng_aborted;
  wire eng_pass;
  wire [4:0] eng_edge;
  wire [1:0] eng_tap;
  wire [31:0] eng_rate;
  wire [31:0] eng_doppler;
  wire [15:0] eng_rate_stat;
  wire [15:0] eng_res_stat;
  wire [63:0] eng_carr_freq;
  wire [31:0] eng_carr_rate;
  wire eng_rd_en;
  wire [9:0] eng_rd_addr;
  wire [ENTRY_W-1:0] buf_rd_data;

  wire fifo_in_ready;
  wire [3:0] fifo_level;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [SLOTS-1:0] free_mask;
  reg [SLOTS-1:0] ready_mask;
  reg [SLOTS-1:0] done_mask;
  reg [SLOTS-1:0] return_mask;
  reg [SLOTS-1:0] dump_hit;
  reg [SLOTS-1:0] revoke_hit;
  reg [SLOTS-1:0] stop_hit;
  reg [SLOT_W-1:0] free_index;
  reg [SLOT_W-1:0] ready_index;
  reg [SLOT_W-1:0] done_index;
  reg [SLOT_W-1:0] return_index;
  reg [SLOT_W-1:0] dump_index;

  wire start_fire = fst_valid && fst_ready;
  wire start_revoked;
  wire [SLOT_W-1:0] start_slot;
  wire [7:0] start_tag;
  wire [15:0] start_id;
  wire [6:0] start_hyp;
  wire [7:0] start_seq;
  wire [31:0] start_doppler;
  wire start_long_code;
  wire intake_req;
  wire intake_late;
  wire intake_return;

  wire full_valid;
  wire [SLOT_W-1:0] full_slot;
  wire [SLOTS*SIDX_W-1:0] ref_samples;
  reg [SLOTS-1:0] collecting;
  // A 4,092-chip code dumps every quarter period and takes its 4 ms symbol as the bit
  wire [4:0] engine_nb = slot_long_reg[eng_slot_reg] ? LONG_NB : cfg_nb;
  wire [4:0] open_nb = start_long_code ? LONG_NB : cfg_nb;
  wire [9:0] open_dumps = cfg_t_ms + {4'd0, open_nb, 1'b0} - 10'd1;

  // Find the quarter of the fine start and whether it lies on a quarter boundary
  wire [1:0] start_quarter = (fst_code_chip >= 12'd3069) ? 2'd3 : (fst_code_chip >= 12'd2046) ?
      2'd2 : (fst_code_chip >= 12'd1023) ? 2'd1 : 2'd0;
  wire start_on_quarter = (fst_code_frac == 32'd0) && (fst_code_chip == quarter_chip(
      start_quarter
  ));
  wire start_skip = start_long_code ? !start_on_quarter :
      ((fst_code_chip != 12'd0) || (fst_code_frac != 32'd0));
  wire [1:0] first_quarter = start_on_quarter ? start_quarter : start_quarter + 2'd1;

  wire                 fn_intake_finish = fn_intake_reg &&
      (((fn_state_reg == FN_RECORD) && fifo_in_ready && !fn_need_return_reg) ||
       (fn_state_reg == FN_RETURN_WAIT));

  integer i;

  assign return_valid = (fn_state_reg == FN_RETURN);
  assign return_ch = fn_return_ch_reg;
  assign return_tag = fn_return_tag_reg;
  assign ho_valid = (fn_state_reg == FN_HANDOVER);
  assign ho_ch = slot_ch_reg[fn_slot_reg];
  assign ho_pass = hold_pass_reg;
  assign ho_ref_sample = hold_pass_reg ? ref_samples[SIDX_W*fn_slot_reg+:SIDX_W] : {SIDX_W{1'b0}};
  assign ho_carr_freq = hold_pass_reg ? hold_carr_freq_reg : 64'd0;
  assign ho_carr_rate = hold_pass_reg ? hold_carr_rate_reg : 32'd0;
  assign ho_carr_phase = 32'd0;
  assign ho_code_step = !hold_pass_reg ? 32'd0 : (hold_tap_reg == 2'd0) ? 32'hff80_0000 :
      (hold_tap_reg == 2'd2) ? 32'h0080_0000 : 32'd0;
  assign ho_bit_edge = hold_pass_reg ? hold_edge_reg : 5'd0;
  assign fine_error = fn_error_reg;

  itz_facq_dispatch u_dispatch (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enable       (cfg_enable),
      .cfg_hz_to_nco    (cfg_hz_to_nco),
      .cfg_nom_code_freq(cfg_nom_code_freq),
      .smp_count        (smp_count),
      .cand_valid       (cand_valid),
      .cand_ready       (cand_ready),
      .cand_data        (cand_data),
      .claim_req        (claim_req),
      .claim_grant      (claim_grant),
      .claim_ch         (claim_ch),
      .claim_tag        (claim_tag),
      .revoke_valid     (revoke_valid),
      .revoke_ch        (revoke_ch),
      .slot_free        (|free_mask),
      .free_index       (free_index),
      .fst_valid        (fst_valid),
      .fst_ready        (fst_ready),
      .fst_ch           (fst_ch),
      .fst_slot         (fst_slot),
      .fst_start        (fst_start),
      .fst_code_chip    (fst_code_chip),
      .fst_code_frac    (fst_code_frac),
      .fst_carr_freq    (fst_carr_freq),
      .start_slot       (start_slot),
      .start_tag        (start_tag),
      .start_revoked    (start_revoked),
      .start_id         (start_id),
      .start_hyp        (start_hyp),
      .start_seq        (start_seq),
      .start_doppler    (start_doppler),
      .start_long_code  (start_long_code),
      .record_req       (intake_req),
      .record_data      (intake_record),
      .record_late      (intake_late),
      .record_return    (intake_return),
      .record_taken     (fn_intake_finish)
  );

  itz_facq_engine #(
      .HIGH_DYNAMIC(HIGH_DYNAMIC)
  ) u_engine (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (eng_start_reg),
      .cancel           (eng_active_reg && slot_abort_reg[eng_slot_reg]),
      .cfg_t_ms         (cfg_t_ms),
      .cfg_nb           (engine_nb),
      .cfg_nb0          (cfg_nb0),
      .cfg_nf_log2      (cfg_nf_log2),
      .long_code        (slot_long_reg[eng_slot_reg]),
      .long_edge        (slot_edge_reg[eng_slot_reg]),
      .cfg_rate_thr     (cfg_rate_thr),
      .cfg_res_thr      (cfg_res_thr),
      .cfg_hz_to_nco    (cfg_hz_to_nco),
      .cfg_nom_code_freq(cfg_nom_code_freq),
      .coarse_doppler   (slot_doppler_reg[eng_slot_reg]),
      .rd_en            (eng_rd_en),
      .rd_addr          (eng_rd_addr),
      .rd_data          (buf_rd_data),
      .fft_job_valid    (fft_job_valid),
      .fft_job_ready    (fft_job_ready),
      .fft_job_log2n    (fft_job_log2n),
      .fft_job_batch    (fft_job_batch),
      .fft_job_inverse  (fft_job_inverse),
      .fft_job_abort    (fft_job_abort),
      .fft_in_valid     (fft_in_valid),
      .fft_in_ready     (fft_in_ready),
      .fft_in_data      (fft_in_data),
      .fft_out_valid    (fft_out_valid),
      .fft_out_ready    (fft_out_ready),
      .fft_out_data     (fft_out_data),
      .fft_out_index    (fft_out_index),
      .fft_out_last     (fft_out_last),
      .fft_out_exp      (fft_out_exp),
      .fft_done         (fft_done),
      .busy             (eng_busy),
      .done             (eng_done),
      .result_aborted   (eng_aborted),
      .result_pass      (eng_pass),
      .result_edge      (eng_edge),
      .result_tap       (eng_tap),
      .result_rate      (eng_rate),
      .result_doppler   (eng_doppler),
      .result_rate_stat (eng_rate_stat),
      .result_res_stat  (eng_res_stat),
      .result_carr_freq (eng_carr_freq),
      .result_carr_rate (eng_carr_rate)
  );

  itz_facq_buffer u_buffer (
      .clk        (clk),
      .rst_n      (rst_n),
      .open_valid (start_fire),
      .open_slot  (start_slot),
      .open_skip  (start_skip),
      .open_start (fst_start),
      .open_dumps (open_dumps),
      .collecting (collecting),
      .dump_valid (|dump_hit),
      .dump_slot  (dump_index),
      .dump_sample(fdump_sample),
      .dump_acc   (fdump_acc),
      .full_valid (full_valid),
      .full_slot  (full_slot),
      .ref_samples(ref_samples),
      .rd_en      (eng_rd_en),
      .rd_slot    (eng_slot_reg),
      .rd_addr    (eng_rd_addr),
      .rd_data    (buf_rd_data)
  );

  itz_fifo #(
      .WIDTH     (`ITZ_REC_W),
      .DEPTH_LOG2(`ITZ_HO_DEPTH_LOG2)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fn_state_reg == FN_RECORD),
      .in_ready (fifo_in_ready),
      .in_data  (fn_record_reg),
      .out_valid(rec_valid),
      .out_ready(rec_ready),
      .out_data (rec_data),
      .level    (fifo_level)
  );

  // Find slots by state
  always @(*) begin
    free_index   = {SLOT_W{1'b0}};
    ready_index  = {SLOT_W{1'b0}};
    done_index   = {SLOT_W{1'b0}};
    return_index = {SLOT_W{1'b0}};
    dump_index   = {SLOT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      free_mask[i] = (slot_state_reg[i] == SL_FREE);
      collecting[i] = (slot_state_reg[i] == SL_COLLECT);
      revoke_hit[i] = revoke_valid && (slot_ch_reg[i] == revoke_ch) &&
          (slot_state_reg[i] != SL_FREE);
      stop_hit[i] = stop_valid && (slot_ch_reg[i] == stop_ch) && (slot_state_reg[i] != SL_FREE) &&
          slot_live_reg[i];
      // A slot released in this cycle ends with its aborted record and is not started
      ready_mask[i] = (slot_state_reg[i] == SL_READY) && !revoke_hit[i] && !stop_hit[i];
      done_mask[i] = (slot_state_reg[i] == SL_DONE);
      return_mask[i] = (slot_state_reg[i] == SL_RETURN);
      dump_hit[i] = fdump_valid && (slot_state_reg[i] == SL_COLLECT) && !slot_abort_reg[i] &&
          slot_live_reg[i] && (slot_ch_reg[i] == fdump_ch);
      if (free_mask[i]) begin
        free_index = i[SLOT_W-1:0];
      end
      if (ready_mask[i]) begin
        ready_index = i[SLOT_W-1:0];
      end
      if (done_mask[i]) begin
        done_index = i[SLOT_W-1:0];
      end
      if (return_mask[i]) begin
        return_index = i[SLOT_W-1:0];
      end
      if (dump_hit[i]) begin
        dump_index = i[SLOT_W-1:0];
      end
    end
  end

  // Slot states, dumps and the engine
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        slot_state_reg[i] <= SL_FREE;
        slot_ch_reg[i] <= NO_CHANNEL;
        slot_tag_reg[i] <= 8'd0;
        slot_abort_reg[i] <= 1'b0;
        slot_idle_seen_reg[i] <= 1'b0;
        slot_live_reg[i] <= 1'b0;
        slot_stopped_reg[i] <= 1'b0;
        slot_released_reg[i] <= 1'b0;
        slot_start_reg[i] <= {SIDX_W{1'b0}};
        slot_id_reg[i] <= 16'd0;
        slot_hyp_reg[i] <= 7'd0;
        slot_code_reg[i] <= 6'd0;
        slot_seq_reg[i] <= 8'd0;
        slot_chip_reg[i] <= 12'd0;
        slot_frac_reg[i] <= 32'd0;
        slot_doppler_reg[i] <= 32'd0;
        slot_long_reg[i] <= 1'b0;
        slot_edge_reg[i] <= 2'd0;
      end
      eng_start_reg <= 1'b0;
      eng_slot_reg <= {SLOT_W{1'b0}};
      eng_active_reg <= 1'b0;
      hold_valid_reg <= 1'b0;
      hold_slot_reg <= {SLOT_W{1'b0}};
      fn_late_reg <= 1'b0;
      fn_need_return_reg <= 1'b0;
      hold_pass_reg <= 1'b0;
      hold_edge_reg <= 5'd0;
      hold_tap_reg <= 2'd0;
      hold_rate_reg <= 32'd0;
      hold_doppler_reg <= 32'd0;
      hold_rate_stat_reg <= 16'd0;
      hold_res_stat_reg <= 16'd0;
      hold_carr_freq_reg <= 64'd0;
      hold_carr_rate_reg <= 32'd0;
      fn_state_reg <= FN_IDLE;
      fn_slot_reg <= {SLOT_W{1'b0}};
      fn_intake_reg <= 1'b0;
      fn_record_reg <= 256'd0;
      fn_error_reg <= 1'b0;
      fn_return_ch_reg <= NO_CHANNEL;
      fn_return_tag_reg <= 8'd0;
    end else begin
      eng_start_reg <= 1'b0;
      fn_error_reg  <= 1'b0;

      // Open a slot when its channel starts
      if (start_fire) begin
        slot_state_reg[start_slot] <= SL_COLLECT;
        slot_ch_reg[start_slot] <= fst_ch;
        slot_tag_reg[start_slot] <= start_tag;
        slot_abort_reg[start_slot] <= start_revoked;
        slot_idle_seen_reg[start_slot] <= !chan_active[fst_ch];
        slot_live_reg[start_slot] <= 1'b0;
        slot_stopped_reg[start_slot] <= 1'b0;
        slot_released_reg[start_slot] <= start_revoked;
        slot_start_reg[start_slot] <= fst_start;
        slot_id_reg[start_slot] <= start_id;
        slot_hyp_reg[start_slot] <= start_hyp;
        slot_code_reg[start_slot] <= fst_slot;
        slot_seq_reg[start_slot] <= start_seq;
        slot_chip_reg[start_slot] <= fst_code_chip;
        slot_frac_reg[start_slot] <= fst_code_frac;
        slot_doppler_reg[start_slot] <= start_doppler;
        slot_long_reg[start_slot] <= start_long_code;
        slot_edge_reg[start_slot] <= 2'd0 - first_quarter;
        if (start_revoked) begin
          slot_state_reg[start_slot] <= SL_DONE;
        end
      end

      // Close a slot on its last dump
      if (full_valid) begin
        slot_state_reg[full_slot] <= SL_READY;
      end

      // Start the engine on the first full slot
      if (!eng_active_reg && !hold_valid_reg && (|ready_mask) && !eng_busy) begin
        eng_active_reg <= 1'b1;
        eng_slot_reg <= ready_index;
        eng_start_reg <= 1'b1;
        slot_state_reg[ready_index] <= SL_PROC;
      end
      if (eng_active_reg && eng_done) begin
        eng_active_reg <= 1'b0;
        slot_state_reg[eng_slot_reg] <= SL_DONE;
        hold_valid_reg <= !eng_aborted;
        hold_slot_reg <= eng_slot_reg;
        hold_pass_reg <= eng_pass;
        hold_edge_reg <= eng_edge;
        hold_tap_reg <= eng_tap;
        hold_rate_reg <= eng_rate;
        hold_doppler_reg <= eng_doppler;
        hold_rate_stat_reg <= eng_rate_stat;
        hold_res_stat_reg <= eng_res_stat;
        hold_carr_freq_reg <= eng_carr_freq;
        hold_carr_rate_reg <= eng_carr_rate;
        if (eng_aborted) begin
          slot_abort_reg[eng_slot_reg] <= 1'b1;
        end
      end

      // Watch the channel go idle and start again
      // A stop or dump that comes before the channel has started after the claim belongs to its
      // previous use, so the slot takes neither until then.
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (slot_state_reg[i] != SL_FREE && !(start_fire && start_slot == i[SLOT_W-1:0])) begin
          if (!chan_active[slot_ch_reg[i]]) begin
            slot_idle_seen_reg[i] <= 1'b1;
          end else if (slot_idle_seen_reg[i]) begin
            slot_live_reg[i] <= 1'b1;
          end
        end
      end

      // Revokes and stops of slot channels
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (revoke_hit[i]) begin
          slot_released_reg[i] <= 1'b1;
        end
        if (stop_hit[i]) begin
          slot_stopped_reg[i] <= 1'b1;
        end
        if (revoke_hit[i] || stop_hit[i]) begin
          case (slot_state_reg[i])
            SL_COLLECT, SL_READY: begin
              slot_abort_reg[i] <= 1'b1;
              slot_state_reg[i] <= SL_DONE;
            end
            SL_PROC, SL_DONE: slot_abort_reg[i] <= 1'b1;
            default: ;
          endcase
        end
      end

      // Hand over, queue the record and return the channel
      case (fn_state_reg)
        FN_IDLE: begin
          if (|done_mask) begin
            fn_slot_reg <= done_index;
            fn_intake_reg <= 1'b0;
            slot_state_reg[done_index] <= SL_FINAL;
            fn_record_reg <= slot_record(done_index);
            fn_state_reg <= slot_abort_reg[done_index] ? FN_RECORD : FN_HANDOVER;
          end else if (|return_mask) begin
            fn_slot_reg <= return_index;
            fn_intake_reg <= 1'b0;
            fn_return_ch_reg <= slot_ch_reg[return_index];
            fn_return_tag_reg <= slot_tag_reg[return_index];
            fn_state_reg <= FN_RETURN;
          end else if (intake_req) begin
            fn_intake_reg <= 1'b1;
            fn_record_reg <= intake_record;
            fn_late_reg <= intake_late;
            fn_need_return_reg <= intake_return;
            fn_return_ch_reg <= fst_ch;
            fn_return_tag_reg <= start_tag;
            fn_state_reg <= FN_RECORD;
          end
        end

        FN_HANDOVER: begin
          if (ho_ready) begin
            fn_state_reg <= FN_RECORD;
          end
        end

        FN_RECORD: begin
          if (fifo_in_ready) begin
            fn_error_reg <= fn_intake_reg && fn_late_reg;
            if (fn_intake_reg) begin
              fn_state_reg <= fn_need_return_reg ? FN_RETURN : FN_IDLE;
            end else begin
              fn_state_reg <= FN_IDLE;
              if (hold_slot_reg == fn_slot_reg) begin
                hold_valid_reg <= 1'b0;
              end
              if (slot_released_reg[fn_slot_reg]) begin
                slot_state_reg[fn_slot_reg] <= SL_FREE;
              end else if (!slot_abort_reg[fn_slot_reg] && hold_pass_reg) begin
                slot_state_reg[fn_slot_reg] <= SL_FREE;
              end else if (slot_stopped_reg[fn_slot_reg] || !slot_abort_reg[fn_slot_reg]) begin
                slot_state_reg[fn_slot_reg] <= SL_RETURN;
              end else begin
                slot_state_reg[fn_slot_reg] <= SL_FREE;
              end
            end
          end
        end

        FN_RETURN: begin
          fn_state_reg <= FN_RETURN_WAIT;
        end

        FN_RETURN_WAIT: begin
          fn_state_reg <= FN_IDLE;
          if (!fn_intake_reg) begin
            slot_state_reg[fn_slot_reg] <= SL_FREE;
          end
        end

        default: fn_state_reg <= FN_IDLE;
      endcase
    end
  end

  // Handover record of a slot
  function automatic [255:0] slot_record;
    input [SLOT_W-1:0] index;
    reg [255:0] record;
    reg         processed;
    reg [ 11:0] first_chip;
    begin
      processed = !slot_abort_reg[index];
      record = 256'd0;
      record[7:0] = `ITZ_REC_HANDOVER;
      record[10:8] = !processed ? `ITZ_HO_ABORTED : hold_pass_reg ? `ITZ_HO_PASS : `ITZ_HO_FAIL;
      record[15:11] = processed ? hold_edge_reg : 5'd0;
      record[21:16] = slot_ch_reg[index];
      record[27:22] = slot_code_reg[index];
      record[47:32] = slot_id_reg[index];
      record[54:48] = slot_hyp_reg[index];
      record[63:56] = slot_seq_reg[index];
      record[111:64] = processed ? ref_samples[SIDX_W*index+:SIDX_W] : slot_start_reg[index];
      record[127:112] = processed ? hold_rate_stat_reg : 16'd0;
      if (!processed) begin
        record[159:128] = slot_frac_reg[index];
        record[171:160] = slot_chip_reg[index];
      end else begin
        // R(0) of a 4,092-chip code starts at the quarter that follows its edge. The signal lies
        // half a chip behind the replica when the early tap wins and half a chip ahead for the late.
        first_chip = slot_long_reg[index] ? quarter_chip(2'd0 - slot_edge_reg[index]) : 12'd0;
        record[171:160] = first_chip;
        if (hold_tap_reg == 2'd0) begin
          record[159:128] = 32'h8000_0000;
          record[171:160] = (first_chip == 12'd0) ? (slot_long_reg[index] ? 12'd4091 : 12'd1022) :
              first_chip - 12'd1;
        end else if (hold_tap_reg == 2'd2) begin
          record[159:128] = 32'h8000_0000;
        end
      end
      record[191:176] = processed ? hold_res_stat_reg : 16'd0;
      record[223:192] = processed ? hold_doppler_reg : slot_doppler_reg[index];
      record[255:224] = processed ? hold_rate_reg : 32'd0;
      slot_record = record;
    end
  endfunction

  function automatic [11:0] quarter_chip;
    input [1:0] quarter;
    begin
      case (quarter)
        2'd1: quarter_chip = 12'd1023;
        2'd2: quarter_chip = 12'd2046;
        2'd3: quarter_chip = 12'd3069;
        default: quarter_chip = 12'd0;
      endcase
    end
  endfunction

endmodule
