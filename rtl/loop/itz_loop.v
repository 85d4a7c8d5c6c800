// Loop engine

`include "itz_defs.vh"
`include "loop/itz_loop_defs.vh"

module itz_loop #(
    parameter integer HIGH_DYNAMIC = 1
) (
    input wire clk,
    input wire rst_n,
    input wire [4*8*32-1:0] cfg_loop_coef,
    input wire [63:0] cfg_nom_code_freq,
    input wire commit_valid,
    output wire commit_ready,
    input wire [`ITZ_CH_W-1:0] commit_ch,
    input wire [1:0] commit_kind,
    input wire [`ITZ_FLD_W-1:0] commit_mask,
    input wire [1:0] commit_mode,
    input wire [5:0] commit_slot,
    input wire [4:0] commit_int_len,
    input wire [15:0] commit_spacing,
    input wire [1:0] commit_loop_set,
    input wire [63:0] commit_carr_freq,
    input wire [31:0] commit_carr_rate,
    input wire [31:0] commit_carr_jerk,
    input wire [31:0] commit_carr_phase,
    input wire [11:0] commit_code_chip,
    input wire [31:0] commit_code_frac,
    input wire [63:0] commit_code_freq,
    input wire [6:0] commit_sec_index,
    input wire [`ITZ_SIDX_W-1:0] commit_start,
    output wire commit_done_valid,
    output wire [`ITZ_CH_W-1:0] commit_done_ch,
    output wire commit_done_cancelled,
    output wire [`ITZ_SIDX_W-1:0] commit_done_sample,
    input wire fst_valid,
    output wire fst_ready,
    input wire [`ITZ_CH_W-1:0] fst_ch,
    input wire [5:0] fst_slot,
    input wire [`ITZ_SIDX_W-1:0] fst_start,
    input wire [11:0] fst_code_chip,
    input wire [31:0] fst_code_frac,
    input wire [63:0] fst_carr_freq,
    input wire ho_valid,
    output wire ho_ready,
    input wire [`ITZ_CH_W-1:0] ho_ch,
    input wire ho_pass,
    input wire [`ITZ_SIDX_W-1:0] ho_ref_sample,
    input wire [63:0] ho_carr_freq,
    input wire [31:0] ho_carr_rate,
    input wire [31:0] ho_carr_phase,
    input wire [31:0] ho_code_step,
    input wire [4:0] ho_bit_edge,
    input wire dump_valid,
    output wire dump_ready,
    input wire [`ITZ_CH_W-1:0] dump_ch,
    input wire [`ITZ_GEN_W-1:0] dump_gen,
    input wire [1:0] dump_mode,
    input wire [`ITZ_SIDX_W-1:0] dump_sample,
    input wire [`ITZ_NUM_TAPS*2*`ITZ_ACC_W-1:0] dump_acc,
    input wire [63:0] dump_code_frac,
    input wire dump_boc,
    input wire dump_epoch_next,
    input wire stop_valid,
    input wire [`ITZ_CH_W-1:0] stop_ch,
    output wire cmd_valid,
    input wire cmd_ready,
    output wire [1:0] cmd_kind,
    output wire [`ITZ_CH_W-1:0] cmd_ch,
    output wire [`ITZ_GEN_W-1:0] cmd_gen,
    output wire cmd_null,
    output wire [`ITZ_FLD_W-1:0] cmd_mask,
    output wire [1:0] cmd_mode,
    output wire [5:0] cmd_slot,
    output wire [4:0] cmd_int_len,
    output wire [15:0] cmd_spacing,
    output wire [63:0] cmd_carr_freq,
    output wire [31:0] cmd_carr_rate,
    output wire [31:0] cmd_carr_jerk,
    output wire [31:0] cmd_carr_phase,
    output wire [11:0] cmd_code_chip,
    output wire [31:0] cmd_code_frac,
    output wire [63:0] cmd_code_freq,
    output wire [31:0] cmd_code_rate,
    output wire [31:0] cmd_code_jerk,
    output wire [6:0] cmd_sec_index,
    output wire [`ITZ_SIDX_W-1:0] cmd_start,
    output wire fdump_valid,
    output wire [`ITZ_CH_W-1:0] fdump_ch,
    output wire [`ITZ_SIDX_W-1:0] fdump_sample,
    output wire [3*2*`ITZ_ACC_W-1:0] fdump_acc,
    output wire prompt_valid,
    output wire [`ITZ_CH_W-1:0] prompt_ch,
    output wire [5:0] prompt_slot,
    output wire [`ITZ_SIDX_W-1:0] prompt_sample,
    output wire [`ITZ_ACC_W-1:0] prompt_i,
    output wire [`ITZ_ACC_W-1:0] prompt_q,
    output wire [4:0] prompt_int_len,
    output wire prompt_locked,
    output wire bitsync_valid,
    output wire [`ITZ_CH_W-1:0] bitsync_ch,
    output wire [4:0] bitsync_edge,
    output wire [`ITZ_NUM_CH*16-1:0] chan_status
);


  localparam integer NCH = `ITZ_NUM_CH;
  localparam integer CW = `ITZ_CH_W;
  localparam integer SW = `ITZ_SIDX_W;

  // Per-channel request state
  reg     [           NCH-1:0] active_reg;
  reg     [           NCH-1:0] stopping_reg;
  reg     [           NCH-1:0] stop_req_reg;
  reg     [           NCH-1:0] stop_wait_reg;
  reg     [           NCH-1:0] ho_pend_reg;
  reg     [           NCH-1:0] cancel_flag_reg;
  reg     [           NCH-1:0] stopdone_flag_reg;
  reg     [         2*NCH-1:0] cstate_reg;
  reg     [        16*NCH-1:0] status_reg;
  reg     [           NCH-1:0] held_update_reg;
  reg     [           NCH-1:0] held_stop_reg;

  // Commit done output
  reg                          done_valid_reg;
  reg     [            CW-1:0] done_ch_reg;
  reg                          done_cancelled_reg;
  reg     [            SW-1:0] done_sample_reg;

  // Engine interface
  wire                         engine_idle;
  wire                         engine_busy;
  wire    [            CW-1:0] engine_ch;
  wire                         req_rd_en;
  wire    [            CW-1:0] req_rd_addr;
  wire    [`ITZ_LOOP_CM_W-1:0] cm_rd_data;
  wire    [`ITZ_LOOP_HO_W-1:0] ho_rd_data;
  wire                         ev_valid;
  wire    [               1:0] ev_kind;
  wire    [            CW-1:0] ev_ch;
  wire                         ev_commit_sent;
  wire                         ev_commit_done;
  wire    [            SW-1:0] ev_sample;
  wire                         ev_ho_used;
  wire                         ev_status;
  wire    [               1:0] ev_mode;
  wire                         ev_pll_lock;
  wire                         ev_code_lock;
  wire                         ev_slip;
  wire    [               7:0] ev_cn0;

  reg                          job_valid;
  reg     [               1:0] job_kind;
  reg     [            CW-1:0] job_ch;
  reg                          stop_found;
  reg     [            CW-1:0] stop_ch_pick;
  reg                          flag_found;
  reg     [            CW-1:0] flag_ch_pick;
  integer                      cs;
  integer                      cf;

  // Lowest channel with a stop to send
  always @(*) begin
    stop_found   = 1'b0;
    stop_ch_pick = {CW{1'b0}};
    for (cs = NCH - 1; cs >= 0; cs = cs - 1) begin
      if (stop_req_reg[cs] && !stopping_reg[cs]) begin
        stop_found   = 1'b1;
        stop_ch_pick = cs[CW-1:0];
      end
    end
  end

  // Lowest channel with a cancellation or stop completion to report
  always @(*) begin
    flag_found   = 1'b0;
    flag_ch_pick = {CW{1'b0}};
    for (cf = NCH - 1; cf >= 0; cf = cf - 1) begin
      if (cancel_flag_reg[cf] || stopdone_flag_reg[cf]) begin
        flag_found   = 1'b1;
        flag_ch_pick = cf[CW-1:0];
      end
    end
  end

  // Job selection: stops, then starts, then dumps
  wire commit_is_start = commit_valid && (commit_kind == `ITZ_CMD_START);
  wire take_stop = engine_idle && stop_found;
  wire take_start = engine_idle && !stop_found && commit_is_start;
  wire take_fine = engine_idle && !stop_found && !commit_is_start && fst_valid;
  wire take_dump = engine_idle && !stop_found && !commit_is_start && !fst_valid && dump_valid;

  always @(*) begin
    job_valid = take_stop || take_start || take_fine || take_dump;
    job_kind  = `ITZ_LOOP_JOB_DUMP;
    job_ch    = dump_ch;
    if (take_stop) begin
      job_kind = `ITZ_LOOP_JOB_STOP;
      job_ch   = stop_ch_pick;
    end else if (take_start) begin
      job_kind = `ITZ_LOOP_JOB_START;
      job_ch   = commit_ch;
    end else if (take_fine) begin
      job_kind = `ITZ_LOOP_JOB_FINE;
      job_ch   = fst_ch;
    end
  end

  // Request acceptance
  // An update or stop for the channel of the running job is taken at once and held until the job ends,
  // so the engine never sees the request state of its channel change under it.
  wire commit_ch_busy = engine_busy && (engine_ch == commit_ch);
  wire commit_update_ok = (cstate_reg[2*commit_ch+:2] == `ITZ_LOOP_CS_IDLE) &&
      !held_update_reg[commit_ch] && !(stop_valid && stop_ch == commit_ch);
  wire commit_stop_ok = !stop_wait_reg[commit_ch] && !held_stop_reg[commit_ch] &&
      !(stop_valid && stop_ch == commit_ch);
  assign commit_ready = commit_is_start ? take_start :
      (commit_kind == `ITZ_CMD_STOP) ? commit_stop_ok : commit_update_ok;
  assign fst_ready = take_fine;
  assign dump_ready = take_dump;
  assign ho_ready = !(engine_busy && engine_ch == ho_ch) && !ho_pend_reg[ho_ch] &&
      !(stop_valid && stop_ch == ho_ch);

  wire commit_update_take = commit_valid && commit_ready && (commit_kind == `ITZ_CMD_UPDATE);
  wire commit_stop_take = commit_valid && commit_ready && (commit_kind == `ITZ_CMD_STOP);
  wire commit_bad_take = commit_valid && commit_ready && (commit_kind == 2'd0);
  wire ho_take = ho_valid && ho_ready;

  // Release held requests once the engine has left their channel
  wire [NCH-1:0] engine_onehot = engine_busy ? ({{(NCH - 1) {1'b0}}, 1'b1} << engine_ch) : {NCH{1'b0}};
  wire [NCH-1:0] commit_onehot = {{(NCH - 1) {1'b0}}, 1'b1} << commit_ch;
  wire [NCH-1:0] update_apply = (held_update_reg & ~engine_onehot) |
      ((commit_update_take && !commit_ch_busy) ? commit_onehot : {NCH{1'b0}});
  wire [NCH-1:0] stop_apply = (held_stop_reg & ~engine_onehot) |
      ((commit_stop_take && !commit_ch_busy) ? commit_onehot : {NCH{1'b0}});
  wire [NCH-1:0] held_update_next = (held_update_reg & engine_onehot) |
      ((commit_update_take && commit_ch_busy) ? commit_onehot : {NCH{1'b0}});
  wire [NCH-1:0] held_stop_next = (held_stop_reg & engine_onehot) |
      ((commit_stop_take && commit_ch_busy) ? commit_onehot : {NCH{1'b0}});
  integer ca;

  // Pending commit and handover words
  itz_ram_1r1w #(
      .WIDTH (`ITZ_LOOP_CM_W),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_commit_ram (
      .clk(clk),
      .wr_en(commit_update_take),
      .wr_addr(commit_ch),
      .wr_data({
        commit_sec_index,
        commit_code_freq,
        commit_code_frac,
        commit_code_chip,
        commit_carr_phase,
        commit_carr_jerk,
        commit_carr_rate,
        commit_carr_freq,
        commit_loop_set,
        commit_spacing,
        commit_int_len,
        commit_slot,
        commit_mode,
        commit_mask
      }),
      .rd_en(req_rd_en),
      .rd_addr(req_rd_addr),
      .rd_data(cm_rd_data)
  );

  itz_ram_1r1w #(
      .WIDTH (`ITZ_LOOP_HO_W),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_handover_ram (
      .clk(clk),
      .wr_en(ho_take && ho_pass),
      .wr_addr(ho_ch),
      .wr_data({
        ho_bit_edge, ho_code_step, ho_carr_phase, ho_carr_rate, ho_carr_freq, ho_ref_sample
      }),
      .rd_en(req_rd_en),
      .rd_addr(req_rd_addr),
      .rd_data(ho_rd_data)
  );

  itz_loop_engine #(
      .HIGH_DYNAMIC(HIGH_DYNAMIC)
  ) u_engine (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_loop_coef    (cfg_loop_coef),
      .cfg_nom_code_freq(cfg_nom_code_freq),
      .job_valid        (job_valid),
      .job_kind         (job_kind),
      .job_ch           (job_ch),
      .idle             (engine_idle),
      .busy_valid       (engine_busy),
      .busy_ch          (engine_ch),
      .commit_mode      (commit_mode),
      .commit_slot      (commit_slot),
      .commit_int_len   (commit_int_len),
      .commit_spacing   (commit_spacing),
      .commit_loop_set  (commit_loop_set),
      .commit_carr_freq (commit_carr_freq),
      .commit_carr_rate (commit_carr_rate),
      .commit_carr_jerk (commit_carr_jerk),
      .commit_carr_phase(commit_carr_phase),
      .commit_code_chip (commit_code_chip),
      .commit_code_frac (commit_code_frac),
      .commit_code_freq (commit_code_freq),
      .commit_sec_index (commit_sec_index),
      .commit_start     (commit_start),
      .fst_slot         (fst_slot),
      .fst_start        (fst_start),
      .fst_code_chip    (fst_code_chip),
      .fst_code_frac    (fst_code_frac),
      .fst_carr_freq    (fst_carr_freq),
      .dump_gen         (dump_gen),
      .dump_sample      (dump_sample),
      .dump_acc         (dump_acc),
      .dump_code_frac   (dump_code_frac),
      .dump_boc         (dump_boc),
      .dump_epoch_next  (dump_epoch_next),
      .chan_active      (active_reg[engine_ch]),
      .chan_stopping    (stopping_reg[engine_ch]),
      .chan_commit_state(cstate_reg[2*engine_ch+:2]),
      .chan_ho_pend     (ho_pend_reg[engine_ch]),
      .req_rd_en        (req_rd_en),
      .req_rd_addr      (req_rd_addr),
      .cm_rd_data       (cm_rd_data),
      .ho_rd_data       (ho_rd_data),
      .ev_valid         (ev_valid),
      .ev_kind          (ev_kind),
      .ev_ch            (ev_ch),
      .ev_commit_sent   (ev_commit_sent),
      .ev_commit_done   (ev_commit_done),
      .ev_sample        (ev_sample),
      .ev_ho_used       (ev_ho_used),
      .ev_status        (ev_status),
      .ev_mode          (ev_mode),
      .ev_pll_lock      (ev_pll_lock),
      .ev_code_lock     (ev_code_lock),
      .ev_slip          (ev_slip),
      .ev_cn0           (ev_cn0),
      .cmd_valid        (cmd_valid),
      .cmd_ready        (cmd_ready),
      .cmd_kind         (cmd_kind),
      .cmd_ch           (cmd_ch),
      .cmd_gen          (cmd_gen),
      .cmd_null         (cmd_null),
      .cmd_mask         (cmd_mask),
      .cmd_mode         (cmd_mode),
      .cmd_slot         (cmd_slot),
      .cmd_int_len      (cmd_int_len),
      .cmd_spacing      (cmd_spacing),
      .cmd_carr_freq    (cmd_carr_freq),
      .cmd_carr_rate    (cmd_carr_rate),
      .cmd_carr_jerk    (cmd_carr_jerk),
      .cmd_carr_phase   (cmd_carr_phase),
      .cmd_code_chip    (cmd_code_chip),
      .cmd_code_frac    (cmd_code_frac),
      .cmd_code_freq    (cmd_code_freq),
      .cmd_code_rate    (cmd_code_rate),
      .cmd_code_jerk    (cmd_code_jerk),
      .cmd_sec_index    (cmd_sec_index),
      .cmd_start        (cmd_start),
      .fdump_valid      (fdump_valid),
      .fdump_ch         (fdump_ch),
      .fdump_sample     (fdump_sample),
      .fdump_acc        (fdump_acc),
      .prompt_valid     (prompt_valid),
      .prompt_ch        (prompt_ch),
      .prompt_slot      (prompt_slot),
      .prompt_sample    (prompt_sample),
      .prompt_i         (prompt_i),
      .prompt_q         (prompt_q),
      .prompt_int_len   (prompt_int_len),
      .prompt_locked    (prompt_locked),
      .bitsync_valid    (bitsync_valid),
      .bitsync_ch       (bitsync_ch),
      .bitsync_edge     (bitsync_edge)
  );

  // Commit completions: engine first, then flagged channels
  wire engine_done_now = ev_valid && (ev_kind == `ITZ_LOOP_JOB_DUMP) && ev_commit_done &&
      (cstate_reg[2*ev_ch+:2] == `ITZ_LOOP_CS_SENT);
  wire engine_start_done = ev_valid && (ev_kind == `ITZ_LOOP_JOB_START);

  wire engine_event_done = engine_done_now || engine_start_done;

  // Channel request state, applied in order: requests, engine events, lane stops
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg        <= {NCH{1'b0}};
      stopping_reg      <= {NCH{1'b0}};
      stop_req_reg      <= {NCH{1'b0}};
      stop_wait_reg     <= {NCH{1'b0}};
      ho_pend_reg       <= {NCH{1'b0}};
      cancel_flag_reg   <= {NCH{1'b0}};
      stopdone_flag_reg <= {NCH{1'b0}};
      cstate_reg        <= {2 * NCH{1'b0}};
      status_reg        <= {16 * NCH{1'b0}};
      held_update_reg   <= {NCH{1'b0}};
      held_stop_reg     <= {NCH{1'b0}};
    end else begin : update
      reg [NCH-1:0] active_next;
      reg [NCH-1:0] stopping_next;
      reg [NCH-1:0] stop_req_next;
      reg [NCH-1:0] stop_wait_next;
      reg [NCH-1:0] ho_pend_next;
      reg [NCH-1:0] cancel_next;
      reg [NCH-1:0] stopdone_next;
      reg [2*NCH-1:0] cstate_next;
      reg [16*NCH-1:0] status_next;
      active_next = active_reg;
      stopping_next = stopping_reg;
      stop_req_next = stop_req_reg;
      stop_wait_next = stop_wait_reg;
      ho_pend_next = ho_pend_reg;
      cancel_next = cancel_flag_reg;
      stopdone_next = stopdone_flag_reg;
      cstate_next = cstate_reg;
      status_next = status_reg;

      // Report the flag picked this cycle
      if (!engine_event_done && flag_found) begin
        cancel_next[flag_ch_pick] = 1'b0;
        stopdone_next[flag_ch_pick] = stopdone_flag_reg[flag_ch_pick] && cancel_flag_reg[flag_ch_pick];
      end

      // A stop job takes the request at once
      if (take_stop) begin
        stopping_next[stop_ch_pick] = 1'b1;
        stop_req_next[stop_ch_pick] = 1'b0;
      end

      // Host commits
      if (commit_bad_take) begin
        cancel_next[commit_ch] = 1'b1;
      end
      for (ca = 0; ca < NCH; ca = ca + 1) begin
        if (update_apply[ca]) begin
          if (active_reg[ca] && !stopping_reg[ca]) begin
            cstate_next[2*ca+:2] = `ITZ_LOOP_CS_PEND;
          end else begin
            cancel_next[ca] = 1'b1;
          end
        end
        if (stop_apply[ca]) begin
          if (active_reg[ca]) begin
            stop_wait_next[ca] = 1'b1;
            stop_req_next[ca]  = 1'b1;
          end else begin
            stopdone_next[ca] = 1'b1;
          end
        end
      end

      // Handovers
      if (ho_take) begin
        if (ho_pass) begin
          ho_pend_next[ho_ch] = active_reg[ho_ch] && !stopping_reg[ho_ch];
        end else if (active_reg[ho_ch]) begin
          stop_req_next[ho_ch] = 1'b1;
        end
      end

      // Engine events
      if (ev_valid) begin
        case (ev_kind)
          `ITZ_LOOP_JOB_START, `ITZ_LOOP_JOB_FINE: begin
            active_next[ev_ch]   = 1'b1;
            stopping_next[ev_ch] = 1'b0;
          end
          default: begin
            if (ev_commit_done && cstate_reg[2*ev_ch+:2] == `ITZ_LOOP_CS_SENT) begin
              cstate_next[2*ev_ch+:2] = `ITZ_LOOP_CS_IDLE;
            end
            if (ev_commit_sent && cstate_reg[2*ev_ch+:2] == `ITZ_LOOP_CS_PEND) begin
              cstate_next[2*ev_ch+:2] = `ITZ_LOOP_CS_SENT;
            end
            if (ev_ho_used) begin
              ho_pend_next[ev_ch] = 1'b0;
            end
          end
        endcase
        if (ev_status && active_next[ev_ch]) begin
          status_next[16*ev_ch+:16] = {
            ev_cn0, 2'b00, ev_slip, ev_code_lock, ev_pll_lock, 1'b1, ev_mode
          };
        end
      end

      // Lane stops cancel whatever is still pending
      if (stop_valid) begin
        active_next[stop_ch]   = 1'b0;
        stopping_next[stop_ch] = 1'b0;
        stop_req_next[stop_ch] = 1'b0;
        ho_pend_next[stop_ch]  = 1'b0;
        if (cstate_next[2*stop_ch+:2] != `ITZ_LOOP_CS_IDLE) begin
          cancel_next[stop_ch] = 1'b1;
        end
        if (stop_wait_next[stop_ch]) begin
          stopdone_next[stop_ch] = 1'b1;
        end
        stop_wait_next[stop_ch]     = 1'b0;
        cstate_next[2*stop_ch+:2]   = `ITZ_LOOP_CS_IDLE;
        status_next[16*stop_ch+:16] = {status_reg[16*stop_ch+8+:8], 8'd0};
      end

      active_reg        <= active_next;
      stopping_reg      <= stopping_next;
      stop_req_reg      <= stop_req_next;
      stop_wait_reg     <= stop_wait_next;
      ho_pend_reg       <= ho_pend_next;
      cancel_flag_reg   <= cancel_next;
      stopdone_flag_reg <= stopdone_next;
      cstate_reg        <= cstate_next;
      status_reg        <= status_next;
      held_update_reg   <= held_update_next;
      held_stop_reg     <= held_stop_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg     <= 1'b0;
      done_ch_reg        <= {CW{1'b0}};
      done_cancelled_reg <= 1'b0;
      done_sample_reg    <= {SW{1'b0}};
    end else begin
      done_valid_reg <= engine_event_done || flag_found;
      if (engine_event_done) begin
        done_ch_reg        <= ev_ch;
        done_cancelled_reg <= 1'b0;
        done_sample_reg    <= ev_sample;
      end else if (flag_found) begin
        done_ch_reg        <= flag_ch_pick;
        done_cancelled_reg <= cancel_flag_reg[flag_ch_pick];
        done_sample_reg    <= {SW{1'b0}};
      end
    end
  end

  assign commit_done_valid     = done_valid_reg;
  assign commit_done_ch        = done_ch_reg;
  assign commit_done_cancelled = done_cancelled_reg;
  assign commit_done_sample    = done_sample_reg;
  assign chan_status           = status_reg;

  // The engine keeps its own view of the mode, so the dump mode is not needed
  wire unused_mode = ^dump_mode;

endmodule
