// Fine acquisition unit testbench

`include "itz_defs.vh"

module tb_itz_facq;

  localparam integer CHANNELS = 48;
  localparam integer MAX_CAND = 256;
  localparam longint WATCHDOG_CYCLES = 400_000_000;

  localparam real BOC_4092_TAIL = 0.01;
  localparam longint CYCLES_PER_MS = 425_000;
  localparam integer SEARCH_LOG2N = 14;
  localparam integer SEARCH_BEATS = (1 << SEARCH_LOG2N) / 4;
  localparam longint SWEEP_WATCHDOG_CYCLES = 10_000_000;
  // The cancels of abort_at_grant count from this output beat of the last search job ahead of the fine job
  localparam integer GRANT_REFERENCE_BEAT = SEARCH_BEATS - 8;
  localparam integer GRANT_REFERENCE_LEAD = 8;
  localparam integer GRANT_FIRST_OFFSET = -4;
  localparam integer RELEASE_FIRST_OFFSET = -3;
  localparam integer RELEASE_FILLERS = 8;
  localparam integer RELEASE_HOLD_CYCLES = 20_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Configuration
  logic         cfg_enable;
  logic [  9:0] cfg_t_ms;
  logic [  4:0] cfg_nb;
  logic [  6:0] cfg_nb0;
  logic [  3:0] cfg_nf_log2;
  logic [ 15:0] cfg_rate_thr;
  logic [ 15:0] cfg_res_thr;
  logic [ 63:0] cfg_hz_to_nco;
  logic [ 63:0] cfg_nom_code_freq;
  logic [ 47:0] smp_count;

  // Candidate and ownership ports
  logic         cand_valid;
  logic         cand_ready;
  logic [383:0] cand_data;
  logic         claim_req;
  logic         claim_grant;
  logic [  5:0] claim_ch;
  logic [  7:0] claim_tag;
  logic         return_valid;
  logic [  5:0] return_ch;
  logic [  7:0] return_tag;
  logic         return_ok;
  logic         revoke_valid;
  logic [  5:0] revoke_ch;
  logic         revoke_drv_valid;
  logic [  5:0] revoke_drv_ch;
  logic         grant_revoke_valid;
  logic [  5:0] grant_revoke_ch;
  logic [ 47:0] chan_active;
  logic         fst_valid;
  logic         fst_ready;
  logic [  5:0] fst_ch;
  logic [  5:0] fst_slot;
  logic [ 47:0] fst_start;
  logic [ 11:0] fst_code_chip;
  logic [ 31:0] fst_code_frac;
  logic [ 63:0] fst_carr_freq;
  logic         fdump_valid;
  logic [  5:0] fdump_ch;
  logic [ 47:0] fdump_sample;
  logic [167:0] fdump_acc;
  logic         stop_valid;
  logic [  5:0] stop_ch;
  logic         ho_valid;
  logic         ho_ready;
  logic [  5:0] ho_ch;
  logic         ho_pass;
  logic [ 47:0] ho_ref_sample;
  logic [ 63:0] ho_carr_freq;
  logic [ 31:0] ho_carr_rate;
  logic [ 31:0] ho_carr_phase;
  logic [ 31:0] ho_code_step;
  logic [  4:0] ho_bit_edge;
  logic         rec_valid;
  logic         rec_ready;
  logic [255:0] rec_data;
  logic         fine_error;

  // FFT client f
  logic         fft_job_valid;
  logic         fft_job_ready;
  logic [  3:0] fft_job_log2n;
  logic [  8:0] fft_job_batch;
  logic         fft_job_inverse;
  logic         fft_job_abort;
  logic         fft_in_valid;
  logic         fft_in_ready;
  logic [143:0] fft_in_data;
  logic         fft_out_valid;
  logic         fft_out_ready;
  logic [143:0] fft_out_data;
  logic [ 55:0] fft_out_index;
  logic         fft_out_last;
  logic [  4:0] fft_out_exp;
  logic         fft_done;
  logic         a_job_valid;
  logic         a_job_ready;
  logic         a_in_valid;
  logic [143:0] a_in_data;
  logic         a_in_ready;
  logic         a_out_valid;
  logic [143:0] a_out_data;
  logic [ 55:0] a_out_index;
  logic         a_out_last;
  logic [  4:0] a_out_exp;
  logic         a_done;

  logic         terrestrial = 1'b0;

  tb_facq_pair dut (
      .terrestrial      (terrestrial),
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enable       (cfg_enable),
      .cfg_t_ms         (cfg_t_ms),
      .cfg_nb           (cfg_nb),
      .cfg_nb0          (cfg_nb0),
      .cfg_nf_log2      (cfg_nf_log2),
      .cfg_rate_thr     (cfg_rate_thr),
      .cfg_res_thr      (cfg_res_thr),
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
      .return_valid     (return_valid),
      .return_ch        (return_ch),
      .return_tag       (return_tag),
      .return_ok        (return_ok),
      .revoke_valid     (revoke_valid),
      .revoke_ch        (revoke_ch),
      .fst_valid        (fst_valid),
      .fst_ready        (fst_ready),
      .fst_ch           (fst_ch),
      .fst_slot         (fst_slot),
      .fst_start        (fst_start),
      .fst_code_chip    (fst_code_chip),
      .fst_code_frac    (fst_code_frac),
      .fst_carr_freq    (fst_carr_freq),
      .fdump_valid      (fdump_valid),
      .fdump_ch         (fdump_ch),
      .fdump_sample     (fdump_sample),
      .fdump_acc        (fdump_acc),
      .stop_valid       (stop_valid),
      .stop_ch          (stop_ch),
      .chan_active      (chan_active),
      .ho_valid         (ho_valid),
      .ho_ready         (ho_ready),
      .ho_ch            (ho_ch),
      .ho_pass          (ho_pass),
      .ho_ref_sample    (ho_ref_sample),
      .ho_carr_freq     (ho_carr_freq),
      .ho_carr_rate     (ho_carr_rate),
      .ho_carr_phase    (ho_carr_phase),
      .ho_code_step     (ho_code_step),
      .ho_bit_edge      (ho_bit_edge),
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
      .rec_valid        (rec_valid),
      .rec_ready        (rec_ready),
      .rec_data         (rec_data),
      .fine_error       (fine_error)
  );

  itz_fft u_fft (
      .clk          (clk),
      .rst_n        (rst_n),
      .a_job_valid  (a_job_valid),
      .a_job_ready  (a_job_ready),
      .a_job_log2n  (4'(SEARCH_LOG2N)),
      .a_job_batch  (9'd1),
      .a_job_inverse(1'b0),
      .a_job_abort  (1'b0),
      .a_in_valid   (a_in_valid),
      .a_in_ready   (a_in_ready),
      .a_in_data    (a_in_data),
      .a_out_valid  (a_out_valid),
      .a_out_ready  (1'b1),
      .a_out_data   (a_out_data),
      .a_out_index  (a_out_index),
      .a_out_last   (a_out_last),
      .a_out_exp    (a_out_exp),
      .a_done       (a_done),
      .f_job_valid  (fft_job_valid),
      .f_job_ready  (fft_job_ready),
      .f_job_log2n  (fft_job_log2n),
      .f_job_batch  (fft_job_batch),
      .f_job_inverse(fft_job_inverse),
      .f_job_abort  (fft_job_abort),
      .f_in_valid   (fft_in_valid),
      .f_in_ready   (fft_in_ready),
      .f_in_data    (fft_in_data),
      .f_out_valid  (fft_out_valid),
      .f_out_ready  (fft_out_ready),
      .f_out_data   (fft_out_data),
      .f_out_index  (fft_out_index),
      .f_out_last   (fft_out_last),
      .f_out_exp    (fft_out_exp),
      .f_done       (fft_done)
  );

  // Case data
  string  case_name;
  int     case_count;
  int     cand_count;
  int     action             [MAX_CAND];
  longint code_inc           [MAX_CAND];
  int     code_len           [MAX_CAND];
  int     code_boc           [MAX_CAND];
  int     code_sideband      [MAX_CAND];
  int     code_sb_rot        [MAX_CAND];
  int     record_ch          [MAX_CAND];
  longint record_cycle       [MAX_CAND];
  longint return_cycle       [MAX_CAND];
  int     offset             [MAX_CAND];
  longint coarse_q8          [MAX_CAND];
  longint snap_gap           [MAX_CAND];
  longint snap_sample        [MAX_CAND];
  longint start_sample       [MAX_CAND];
  longint exp_chip           [MAX_CAND];
  longint exp_frac           [MAX_CAND];
  longint exp_carrier        [MAX_CAND];
  int     truth_edge         [MAX_CAND];
  int     truth_tap          [MAX_CAND];
  int     cand_dumps         [MAX_CAND];
  int     cand_periods       [MAX_CAND];
  int     cand_symbol        [MAX_CAND];
  int     cand_r0_chip       [MAX_CAND];
  int     cand_code_error    [MAX_CAND];
  real    truth_rate         [MAX_CAND];
  real    truth_resid        [MAX_CAND];
  int     dump_base          [MAX_CAND];
  bit     model_valid        [MAX_CAND];
  longint model_field        [MAX_CAND] [12];
  int     records            [MAX_CAND];
  int     status_seen        [MAX_CAND];
  longint first_sample       [MAX_CAND];
  int     cand_id_base;
  int     period_samples;
  int     model_matches;
  int     model_mismatches;
  int     dump_words         [       $];
  int     correct;
  int     misses;
  int     late_count;
  int     errors;
  int     trials_limit;
  int     boc_trials_limit;
  int     boc_target_limit;
  bit     selected           [MAX_CAND];
  bit     group_case;
  bit     search_case;
  longint stated_worst;
  longint last_dump_cycle    [MAX_CAND];
  int     cand_tag           [MAX_CAND];
  bit     tag_returned       [MAX_CAND];
  int     release_order      [$];

  // Channel pool and dump streams
  bit     ch_free            [CHANNELS];
  byte    ch_tag             [CHANNELS];
  int     ch_cand            [CHANNELS];
  int     ch_pos             [CHANNELS];
  int     ch_stop_at         [CHANNELS];
  int     ch_release         [CHANNELS];
  int     ch_halt            [CHANNELS];
  int     ch_abort_at        [CHANNELS];
  bit     ch_on              [CHANNELS];
  longint ch_first_dump      [CHANNELS];
  int     ch_next            [CHANNELS];
  int     ch_owner           [CHANNELS];
  int     ch_stop_delay      [CHANNELS];
  bit     ch_grant_revoked   [CHANNELS];
  int     release_stop_delay;
  bit     revoke_next_grant;
  bit     job_seen;
  bit     out_last_seen;
  int     job_aborts;
  bit     search_on;
  int     search_left;
  int     search_jobs;
  int     search_ahead;
  int     search_ahead_max;
  logic   search_active;
  logic   fine_waiting;
  int     rr_next;
  longint cycle_count;
  longint case_start_cycle;
  longint watchdog_limit;
  bit     trace;

  // Fine FFT jobs of the case, cancels and handovers per candidate
  longint job_grant_cycle    [$];
  longint job_done_cycle     [$];
  int     job_abort_count    [$];
  bit     job_open;
  int     stray_aborts;
  longint cancel_cycle       [MAX_CAND];
  bit     cancel_waiting     [MAX_CAND];
  int     cancel_queue_level [MAX_CAND];
  longint ho_rise_cycle      [MAX_CAND];
  bit     ho_pass_seen       [MAX_CAND];
  int     ho_queue_level     [MAX_CAND];
  int     planned_offset     [MAX_CAND];
  bit     ho_valid_last;
  bit     rec_hold;
  longint release_latency;
  int     search_out_beats;
  int     search_done_count;
  int     search_errors;
  bit     grant_reference_seen;

  int     fd;
  int     rc;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    // Count from the case start, so that a slow schedule meets the limit of its own case only
    if (cycle_count - case_start_cycle > watchdog_limit) begin
      $fatal(1, "watchdog: %0d cycles in case %s", cycle_count - case_start_cycle, case_name);
    end
  end

  // Sample count advances one sample every four cycles
  always @(posedge clk) begin
    if (!rst_n) begin
      smp_count <= 48'd1_000_000;
    end else if (cycle_count[1:0] == 2'd0) begin
      smp_count <= smp_count + 48'd1;
    end
  end

  // Ownership model: grant two cycles after a claim
  logic       claim_d1;
  logic       claim_d2;
  logic       return_seen;
  logic [5:0] return_seen_ch;
  logic [7:0] return_seen_tag;

  assign revoke_valid = revoke_drv_valid || grant_revoke_valid;
  assign revoke_ch = grant_revoke_valid ? grant_revoke_ch : revoke_drv_ch;
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      chan_active[c] = ch_on[c];
    end
  end

  always @(posedge clk) begin
    claim_d1 <= rst_n && claim_req;
    claim_d2 <= claim_d1;
    claim_grant <= 1'b0;
    return_ok <= 1'b0;
    grant_revoke_valid <= 1'b0;

    // Release a channel in the cycle after its grant, while the claim is checked
    if (claim_grant && claim_ch != 6'd63 && revoke_next_grant) begin
      $display("[%0d] %s revoke channel %0d right after its grant", cycle_count, case_name,
               claim_ch);
      grant_revoke_valid <= 1'b1;
      grant_revoke_ch <= claim_ch;
      ch_free[claim_ch] = 1'b1;
      ch_tag[claim_ch] = ch_tag[claim_ch] + 1;
      ch_grant_revoked[claim_ch] = 1'b1;
      revoke_next_grant = 1'b0;
    end
    if (claim_d1) begin
      int pick;
      pick = -1;
      for (int c = 0; c < CHANNELS; c++) begin
        if (pick < 0 && ch_free[c]) begin
          pick = c;
        end
      end
      claim_grant <= 1'b1;
      if (pick < 0) begin
        claim_ch  <= 6'd63;
        claim_tag <= 8'd0;
      end else begin
        ch_free[pick] = 1'b0;
        ch_tag[pick]  = ch_tag[pick] + 1;
        claim_ch  <= pick[5:0];
        claim_tag <= ch_tag[pick];
      end
    end
    if (return_valid) begin
      if (ch_owner[return_ch] >= 0 && int'(return_tag) == cand_tag[ch_owner[return_ch]]) begin
        tag_returned[ch_owner[return_ch]] = 1'b1;
      end
      if (return_tag == ch_tag[return_ch] && !ch_free[return_ch]) begin
        ch_free[return_ch] = 1'b1;
        ch_tag[return_ch]  = ch_tag[return_ch] + 1;
        return_ok <= 1'b1;
        if (ch_owner[return_ch] >= 0) begin
          return_cycle[ch_owner[return_ch]] = cycle_count;
        end
      end
    end
  end

  // Fine starts
  always @(posedge clk) begin
    fst_ready <= rst_n && ($urandom_range(0, 3) != 0);
    if (rst_n && fst_valid && fst_ready) begin
      int k;
      k = -1;
      for (int c = 0; c < cand_count; c++) begin
        if (start_sample[c] == fst_start) begin
          k = c;
        end
      end
      if (k < 0) begin
        $fatal(1, "fst for unknown start sample %0d", fst_start);
      end
      if (fst_code_chip != exp_chip[k][11:0] || fst_code_frac != exp_frac[k][31:0] ||
          fst_carr_freq != exp_carrier[k][63:0]) begin
        $display("ERROR %s cand %0d fst chip %0d/%0d frac %h/%h carrier %h/%h", case_name, k,
                 fst_code_chip, exp_chip[k], fst_code_frac, exp_frac[k][31:0], fst_carr_freq,
                 exp_carrier[k][63:0]);
        errors++;
      end
      if (ch_grant_revoked[fst_ch]) begin
        $display("ERROR %s cand %0d fine start on channel %0d, released after its grant",
                 case_name, k, fst_ch);
        errors++;
      end
      if (ch_next[fst_ch] >= 0) begin
        $display("ERROR %s cand %0d fine start on channel %0d with a start pending", case_name, k,
                 fst_ch);
        errors++;
      end
      if (trace) $display("[%0d] fine start cand %0d channel %0d", cycle_count, k, fst_ch);
      ch_next[fst_ch]  = k;
      ch_owner[fst_ch] = k;
      cand_tag[k] = int'($unsigned(ch_tag[fst_ch]));
    end
  end

  // Start a channel once its previous use has stopped
  task automatic start_channel(input int c);
    int k;
    k = ch_next[c];
    if (trace) $display("[%0d] start channel %0d for cand %0d", cycle_count, c, k);
    ch_next[c] = -1;
    ch_on[c] = 1'b1;
    ch_cand[c] = k;
    // The first dump of a channel ends a code period after its start, far beyond this gap
    ch_first_dump[c] = cycle_count + 16;
    // Fine dumps end every 1,023 chips, also for a 4,092-chip code
    ch_pos[c] = (exp_chip[k] % 1023 == 0 && exp_frac[k] == 0) ? 0 : -1;
    ch_stop_at[c] = (action[k] == 1) ? 150 : -1;
    case (action[k])
      6, 13: ch_abort_at[c] = 3000;
      7, 14: ch_abort_at[c] = 200;
      15, 16: ch_abort_at[c] = 100;
      12, 19: ch_abort_at[c] = 1;
      20: ch_abort_at[c] = 1 + k;
      21, 23: ch_abort_at[c] = GRANT_REFERENCE_LEAD + planned_offset[k];
      // The first candidate of release_at_handover measures the latency and is not released early
      22: ch_abort_at[c] = (release_latency > 0) ? int'(release_latency) + planned_offset[k] : 0;
      default: ch_abort_at[c] = 0;
    endcase
    out_last_seen = 1'b0;
    grant_reference_seen = 1'b0;
    ch_halt[c] = 0;
    ch_release[c] = 0;
    first_sample[k] = (ch_pos[c] == 0) ? start_sample[k] : start_sample[k] + 777;
  endtask

  // Dump driver: one dump a cycle, channels in turn
  always @(posedge clk) begin
    fdump_valid <= 1'b0;
    revoke_drv_valid <= 1'b0;
    stop_valid <= 1'b0;
    if (rst_n) begin
      int sent;
      int c;
      sent = 0;

      // Start channels whose previous use stopped in an earlier cycle
      for (c = 0; c < CHANNELS; c++) begin
        if (ch_next[c] >= 0 && !ch_on[c]) begin
          start_channel(c);
        end
      end

      // Release the held last dumps of a group, one a cycle
      if (release_order.size() > 0) begin
        int k;
        c = release_order.pop_front();
        k = ch_cand[c];
        send_dump(c);
        last_dump_cycle[k] = cycle_count + 1;
        if (action[k] == 17) begin
          $display("[%0d] %s revoke channel %0d with its last dump", cycle_count, case_name, c);
          ch_halt[c] = 1;
          release_channel(c, 20);
        end
        sent = 1;
      end

      // Stop a channel whose stop is in flight, or the previous use of a channel to be started
      for (c = 0; c < CHANNELS && sent == 0; c++) begin
        if (ch_stop_delay[c] > 0) begin
          ch_stop_delay[c] = ch_stop_delay[c] - 1;
          if (ch_stop_delay[c] == 0) begin
            send_stop(c);
            sent = 1;
          end
        end else if (ch_next[c] >= 0 && ch_on[c] && ch_release[c] >= 0) begin
          $display("[%0d] %s stop channel %0d ahead of its next start", cycle_count, case_name, c);
          send_stop(c);
          sent = 1;
        end
      end

      c = rr_next;
      for (int step = 0; step < CHANNELS && sent == 0; step++) begin
        c = (c == CHANNELS - 1) ? 0 : c + 1;
        if (ch_cand[c] >= 0 && !ch_halt[c] && ch_pos[c] < cand_dumps[ch_cand[c]] &&
            !(group_case && ch_pos[c] == cand_dumps[ch_cand[c]] - 1) &&
            cycle_count >= ch_first_dump[c] && $urandom_range(
                0, 1
            ) == 0) begin
          int k;
          k = ch_cand[c];
          if (ch_stop_at[c] >= 0 && ch_pos[c] == ch_stop_at[c]) begin
            release_channel(c, 20);
            ch_halt[c] = 1;
          end else begin
            send_dump(c);
          end
          sent = 1;
          rr_next <= c;
        end
      end

      // Revoke or stop a channel while its slot is processed
      for (c = 0; c < CHANNELS && sent == 0; c++) begin
        if (ch_cand[c] >= 0 && !ch_halt[c] && ch_pos[c] == cand_dumps[ch_cand[c]] &&
            ch_abort_at[c] > 0)
        begin
          case (action[ch_cand[c]])
            6, 13: ch_abort_at[c] = ch_abort_at[c] - 1;
            12: ch_abort_at[c] = ch_abort_at[c] - int'(dut.u_high_dynamic.u_engine.u_sign.busy);
            // Action 19 releases the channel in the cycle in which its slot first reads full
            19: ch_abort_at[c] = ch_abort_at[c] - int'(dut.u_high_dynamic.full_valid);
            20: ch_abort_at[c] = ch_abort_at[c] - int'(out_last_seen);
            15, 16: ch_abort_at[c] = ch_abort_at[c] - int'(fine_waiting && search_ahead > 0);
            21, 23: ch_abort_at[c] = ch_abort_at[c] - int'(grant_reference_seen);
            22: ch_abort_at[c] = ch_abort_at[c] - 1;
            default: ch_abort_at[c] = ch_abort_at[c] - int'(job_seen);
          endcase
          if (ch_abort_at[c] == 0) begin
            ch_halt[c] = 1;
            sent = 1;
            if (action[ch_cand[c]] == 6) begin
              $display("[%0d] %s revoke channel %0d during the rate stage", cycle_count, case_name,
                       c);
              release_channel(c, 20);
            end else if (action[ch_cand[c]] == 13) begin
              $display("[%0d] %s stop channel %0d during the rate stage", cycle_count, case_name, c);
              send_stop(c);
            end else if (action[ch_cand[c]] == 14) begin
              $display("[%0d] %s revoke channel %0d during an FFT job", cycle_count, case_name, c);
              release_channel(c, 20);
            end else if (action[ch_cand[c]] == 15) begin
              $display("[%0d] %s revoke channel %0d while its FFT job waits behind %0d search jobs",
                       cycle_count, case_name, c, search_ahead);
              release_channel(c, 20);
            end else if (action[ch_cand[c]] == 16) begin
              $display("[%0d] %s stop channel %0d while its FFT job waits behind %0d search jobs",
                       cycle_count, case_name, c, search_ahead);
              send_stop(c);
            end else if (action[ch_cand[c]] == 21) begin
              $display("[%0d] %s stop channel %0d, planned %0d cycles from its FFT grant", cycle_count,
                       case_name, c, planned_offset[ch_cand[c]]);
              send_stop(c);
            end else if (action[ch_cand[c]] == 23) begin
              $display("[%0d] %s revoke channel %0d, planned %0d cycles from its FFT grant", cycle_count,
                       case_name, c, planned_offset[ch_cand[c]]);
              release_channel(c, 20);
            end else if (action[ch_cand[c]] == 22) begin
              $display("[%0d] %s revoke channel %0d, planned %0d cycles from ho_valid", cycle_count,
                       case_name, c, planned_offset[ch_cand[c]]);
              release_channel(c, 20);
            end else if (action[ch_cand[c]] == 20) begin
              $display("[%0d] %s stop channel %0d, %0d cycles after the last output beat",
                       cycle_count, case_name, c, ch_cand[c] + 1);
              send_stop(c);
            end else if (action[ch_cand[c]] == 19) begin
              $display("[%0d] %s revoke channel %0d as the engine takes its slot", cycle_count,
                       case_name, c);
              release_channel(c, 20);
            end else if (action[ch_cand[c]] == 12) begin
              $display("[%0d] %s stop channel %0d during the dump signs", cycle_count, case_name,
                       c);
              send_stop(c);
            end else begin
              $display("[%0d] %s stop channel %0d during an FFT job", cycle_count, case_name, c);
              send_stop(c);
            end
          end
        end
      end

      // Host releases handed-over channels, the loop engine stops failed ones
      for (c = 0; c < CHANNELS && sent == 0; c++) begin
        if (ch_release[c] > 0) begin
          ch_release[c] = ch_release[c] - 1;
          if (ch_release[c] == 0) begin
            release_channel(c, release_stop_delay);
            sent = 1;
          end
        end else if (ch_release[c] < 0) begin
          ch_release[c] = ch_release[c] + 1;
          if (ch_release[c] == 0) begin
            send_stop(c);
            sent = 1;
          end
        end
      end
    end
  end

  // Next dump of a channel, or the dropped dump before R(0)
  task automatic send_dump(input int c);
    int k;
    k = ch_cand[c];
    fdump_valid <= 1'b1;
    fdump_ch <= c[5:0];
    if (ch_pos[c] < 0) begin
      fdump_sample <= first_sample[k][47:0];
      fdump_acc <= {6{28'h0001234}};
    end else begin
      fdump_sample <= first_sample[k][47:0] + 48'(period_samples * (ch_pos[c] + 1));
      for (int w = 0; w < 6; w++) begin
        fdump_acc[28*w+:28] <= dump_words[dump_base[k]+6*ch_pos[c]+w][27:0];
      end
    end
    ch_pos[c] = ch_pos[c] + 1;
    if (ch_pos[c] == cand_dumps[k]) begin
      last_dump_cycle[k] = cycle_count + 1;
    end
  endtask

  // Host release: revoke now, the channel stops some cycles later
  task automatic release_channel(input int c, input int stop_delay);
    revoke_drv_valid <= 1'b1;
    revoke_drv_ch <= c[5:0];
    ch_free[c] = 1'b1;
    ch_tag[c] = ch_tag[c] + 1;
    ch_cand[c] = -1;
    ch_stop_delay[c] = stop_delay;
  endtask

  // Channel stop from the tracking unit
  task automatic send_stop(input int c);
    if (trace) $display("[%0d] stop channel %0d", cycle_count, c);
    stop_valid <= 1'b1;
    stop_ch <= c[5:0];
    ch_on[c] = 1'b0;
    ch_cand[c] = -1;
    ch_release[c] = 0;
    ch_stop_delay[c] = 0;
  endtask

  // Watch the FFT client for jobs and aborts
  always @(posedge clk) begin
    if (rst_n && fft_job_valid && fft_job_ready) begin
      job_seen <= 1'b1;
      if (trace) $display("[%0d] fine FFT job accepted", cycle_count);
    end
    if (rst_n && fft_out_valid && fft_out_ready && fft_out_last) begin
      out_last_seen <= 1'b1;
      if (case_name == "abort_at_done") begin
        $display("[%0d] %s last output beat", cycle_count, case_name);
      end
    end
    if (rst_n && fft_done && case_name == "abort_at_done") begin
      $display("[%0d] %s fft_done", cycle_count, case_name);
    end
    if (rst_n && fft_job_abort) begin
      job_aborts <= job_aborts + 1;
      $display("[%0d] %s fft_job_abort", cycle_count, case_name);
    end
  end

  // Log every fine FFT job of the case, an abort counting to the job granted last
  always @(posedge clk) begin
    if (rst_n && fft_job_abort) begin
      if (job_grant_cycle.size() > 0) begin
        job_abort_count[job_abort_count.size()-1]++;
      end else begin
        stray_aborts++;
      end
    end
    if (rst_n && fft_done && job_open) begin
      job_done_cycle[job_done_cycle.size()-1] = cycle_count;
      job_open = 1'b0;
    end
    if (rst_n && fft_job_valid && fft_job_ready) begin
      job_grant_cycle.push_back(cycle_count);
      job_done_cycle.push_back(-1);
      job_abort_count.push_back(0);
      job_open = 1'b1;
    end
  end

  // First stop or revoke seen at the unit for a candidate whose cancel is timed
  always @(posedge clk) begin
    int k;
    if (rst_n && stop_valid && ch_owner[stop_ch] >= 0) begin
      k = ch_owner[stop_ch];
      if (action[k] inside {15, 16, 21, 22, 23} && cancel_cycle[k] < 0) begin
        cancel_cycle[k] = cycle_count;
        cancel_waiting[k] = fine_waiting;
        cancel_queue_level[k] = int'(dut.u_high_dynamic.fifo_level);
      end
    end
    if (rst_n && revoke_drv_valid && ch_owner[revoke_drv_ch] >= 0) begin
      k = ch_owner[revoke_drv_ch];
      if (action[k] inside {15, 16, 21, 22, 23} && cancel_cycle[k] < 0) begin
        cancel_cycle[k] = cycle_count;
        cancel_waiting[k] = fine_waiting;
        cancel_queue_level[k] = int'(dut.u_high_dynamic.fifo_level);
      end
    end
  end

  // Stand-in coarse search on client a, 16,384-point jobs back to back
  assign fine_waiting = fft_job_valid && !fft_job_ready;
  always @(posedge clk) begin
    if (!rst_n) begin
      a_job_valid <= 1'b0;
      a_in_valid <= 1'b0;
      a_in_data <= '0;
      search_active <= 1'b0;
      search_left = 0;
    end else begin
      if (a_in_valid && a_in_ready) begin
        search_left--;
      end

      // Every search job must deliver its whole output and then its done
      if (a_out_valid) begin
        if (fine_waiting && search_ahead == 4 && search_out_beats == GRANT_REFERENCE_BEAT) begin
          grant_reference_seen <= 1'b1;
        end
        search_out_beats++;
        if (a_out_last != (search_out_beats == SEARCH_BEATS)) begin
          $display("ERROR %s search output beat %0d with last %0d", case_name, search_out_beats,
                   a_out_last);
          search_errors++;
        end
      end
      if (a_done) begin
        if (search_out_beats != SEARCH_BEATS) begin
          $display("ERROR %s search job done after %0d of %0d output beats", case_name,
                   search_out_beats, SEARCH_BEATS);
          search_errors++;
        end
        search_out_beats = 0;
        search_done_count++;
      end
      if (a_job_valid && a_job_ready) begin
        search_jobs++;
        search_left = SEARCH_BEATS;
        search_active <= 1'b1;
        // Count the search jobs granted while a fine job waits
        if (fine_waiting) begin
          search_ahead++;
          if (search_ahead > search_ahead_max) begin
            search_ahead_max = search_ahead;
          end
        end
      end else if (a_done) begin
        search_active <= 1'b0;
      end
      if (!fft_job_valid || fft_job_ready) begin
        search_ahead = 0;
      end
      a_job_valid <= search_on || (a_job_valid && !a_job_ready);
      a_in_valid <= (search_left > 0);
      if (!a_in_valid || a_in_ready) begin
        for (int lane = 0; lane < 8; lane++) begin
          a_in_data[18*lane+:18] <= 18'($urandom_range(0, 2047)) - 18'd1024;
        end
      end
    end
  end

  // Handovers
  always @(posedge clk) begin
    int k;
    ho_ready <= rst_n && ($urandom_range(0, 2) != 0);
    ho_valid_last <= rst_n && ho_valid;

    // A channel of release_at_handover may be released before its handover is taken
    k = -1;
    if (rst_n && ho_valid) begin
      k = ch_cand[ho_ch];
      if (k < 0 && ch_owner[ho_ch] >= 0 && action[ch_owner[ho_ch]] == 22) begin
        k = ch_owner[ho_ch];
      end
    end
    if (rst_n && ho_valid && !ho_valid_last && k >= 0 && ho_rise_cycle[k] < 0) begin
      ho_rise_cycle[k] = cycle_count;
      ho_pass_seen[k]  = ho_pass;
      ho_queue_level[k] = int'(dut.u_high_dynamic.fifo_level);
    end
    if (rst_n && ho_valid && ho_ready) begin
      check_handover(k);
      // The loop engine of the fail_loop_busy case stops a failed channel only much later
      if (ch_cand[ho_ch] >= 0) begin
        ch_release[ho_ch] = ho_pass ? 40 : (action[ch_cand[ho_ch]] == 8) ? -20000 : -30;
      end
    end
  end

  // Compare the handover with the model of a passed candidate
  task automatic check_handover(input int k);
    logic [63:0] exp_freq;
    if (k < 0 || !model_valid[k] || model_field[k][0] != 0) begin
      return;
    end
    exp_freq = {model_field[k][9][31:0], model_field[k][8][31:0]};
    if (!ho_pass || ho_carr_freq != exp_freq || ho_carr_rate != model_field[k][10][31:0] ||
        ho_code_step != model_field[k][11][31:0] || ho_bit_edge != model_field[k][1][4:0] ||
        ho_ref_sample != first_sample[k][47:0] || ho_carr_phase != 32'd0) begin
      $display("MODEL MISMATCH %s cand %0d handover pass %0d freq %h/%h rate %h/%h step %h/%h",
               case_name, k, ho_pass, ho_carr_freq, exp_freq, ho_carr_rate,
               model_field[k][10][31:0], ho_code_step, model_field[k][11][31:0]);
      model_mismatches++;
    end else begin
      $display("[%0d] %s cand %0d handover matches the model", cycle_count, case_name, k);
      model_matches++;
    end
  endtask

  // Compare a record with the model, field by field
  task automatic check_model(input int k, input logic [255:0] record);
    logic [31:0] observed[8];
    string names[8];
    bit same;
    observed[0] = 32'(record[10:8]);
    observed[1] = 32'(record[15:11]);
    observed[2] = 32'(record[127:112]);
    observed[3] = 32'(record[171:160]);
    observed[4] = record[159:128];
    observed[5] = 32'(record[191:176]);
    observed[6] = record[223:192];
    observed[7] = record[255:224];
    names = '{"status", "edge", "rate_stat", "chip", "frac", "res_stat", "doppler", "rate"};
    same = 1;
    for (int f = 0; f < 8; f++) begin
      if (observed[f] != model_field[k][f][31:0]) begin
        $display("MODEL MISMATCH %s cand %0d %s rtl %0d model %0d", case_name, k, names[f],
                 $signed(observed[f]), $signed(model_field[k][f][31:0]));
        same = 0;
      end
    end
    if (same) begin
      model_matches++;
    end else begin
      model_mismatches++;
    end
  endtask

  // Records
  always @(posedge clk) begin
    rec_ready <= rst_n && !rec_hold && ($urandom_range(0, 3) != 0);
    if (rst_n && rec_valid && rec_ready) begin
      check_record(rec_data);
    end
  end

  task automatic check_record(input logic [255:0] record);
    int     k;
    int     status;
    int     edge_value;
    longint doppler;
    longint rate;
    real    half_rate;
    real    half_res;
    real    centre;
    real    est_centre;
    real    true_centre;
    real    rate_hz;
    real    dump_period;
    int     record_t;
    int     record_nb;
    bit     ok_tap;
    bit     ok_edge;
    bit     ok_rate;
    bit     ok_doppler;
    k = int'(record[47:32]) - cand_id_base;
    status = int'(record[10:8]);
    edge_value = int'(record[15:11]);
    doppler = longint'($signed(record[223:192]));
    rate = longint'($signed(record[255:224]));
    if (record[7:0] != 8'h05 || k < 0 || k >= cand_count || record[63:56] != 8'd0) begin
      $display("ERROR %s record for unknown candidate id %0d", case_name, record[47:32]);
      errors++;
      return;
    end
    records[k]++;
    status_seen[k] = status;
    record_ch[k] = int'(record[21:16]);
    record_cycle[k] = cycle_count;
    // release_at_handover compares the records that keep their result only
    if (model_valid[k] && action[k] != 22) begin
      check_model(k, record);
    end
    if (status == 2) begin
      late_count++;
    end
    case (action[k])
      0, 4, 5, 9: begin
        // Every record holds 1 ms dumps, a symbol of a 4,092-chip code is one code period of 4 dumps
        record_t = cfg_t_ms;
        record_nb = cand_symbol[k];
        dump_period = 1e-3;
        half_rate = 500.0 / real'(cfg_nb0);
        half_res = 500.0 / real'(1 << cfg_nf_log2);
        rate_hz = real'(rate) / 256.0;
        centre = (real'(edge_value) + real'((record_t / record_nb) * record_nb) / 2.0) * dump_period;
        est_centre = real'(doppler) / 256.0 + rate_hz * centre;
        true_centre = real'(coarse_q8[k]) / 256.0 + truth_resid[k] + truth_rate[k] * centre;
        // Constant data hides the bit edge, and a short record cannot resolve the rate bins
        ok_edge = (edge_value == truth_edge[k]) || (action[k] == 4);
        ok_rate = (rate_hz - truth_rate[k] <= half_rate) && (truth_rate[k] - rate_hz <= half_rate);
        if (action[k] == 5) begin
          $display("INFO %s cand %0d rate %.3f Hz/s, truth %.3f Hz/s (not checked)", case_name, k,
                   rate_hz, truth_rate[k]);
          ok_rate = 1'b1;
        end
        ok_doppler = (est_centre - true_centre <= half_res) && (true_centre - est_centre <= half_res);
        ok_tap = (truth_tap[k] < 0) ||
            code_phase_ok(code_len[k], cand_r0_chip[k], cand_code_error[k], record);
        if (status == 0 && ok_edge && ok_rate && ok_doppler && ok_tap) begin
          correct++;
        end else begin
          misses++;
          $display(
              "MISS trial=%0d case=%s status=%0d edge_value=%0d/%0d rate=%.3f/%.3f doppler=%.3f/%.3f tap_ok=%0d",
              k, case_name, status, edge_value, truth_edge[k], rate_hz, truth_rate[k], est_centre,
              true_centre, ok_tap);
        end
        // A 4,092-chip candidate must be processed, whatever its statistics
        if (cand_periods[k] == 4 && status > 1) begin
          $display("ERROR %s cand %0d: 4,092-chip candidate not processed (status %0d)", case_name,
                   k, status);
          errors++;
        end
        if (status <= 1 && record[111:64] != first_sample[k][47:0]) begin
          $display("ERROR %s cand %0d reference sample %0d expected %0d", case_name, k,
                   record[111:64], first_sample[k]);
          errors++;
        end
      end
      18: begin
        // Groups of short records check the model only, because T = 20 ms resolves neither the rate nor,
        // without a data transition, the edge
        $display("INFO %s cand %0d status %0d edge %0d/%0d rate %.3f/%.3f Hz/s (truth not checked)",
                 case_name, k, status, edge_value, truth_edge[k], real'(rate) / 256.0, truth_rate[k]);
        if (status > 1) begin
          $display("ERROR %s cand %0d status %0d, not processed", case_name, k, status);
          errors++;
        end else if (record[111:64] != first_sample[k][47:0]) begin
          $display("ERROR %s cand %0d reference sample %0d expected %0d", case_name, k,
                   record[111:64], first_sample[k]);
          errors++;
        end
      end
      22: begin
        if (planned_offset[k] >= -1) begin
          check_model(k, record);
        end else if (status != 3) begin
          $display("ERROR %s cand %0d status %0d, aborted expected for a release %0d cycles from ho_valid",
                   case_name, k, status, planned_offset[k]);
          errors++;
        end
      end
      1, 6, 7, 11, 12, 13, 14, 15, 16, 17, 19, 20, 21, 23: begin
        if (status != 3) begin
          $display("ERROR %s cand %0d status %0d, aborted expected", case_name, k, status);
          errors++;
        end
      end
      8: begin
        if (status != 1) begin
          $display("ERROR %s cand %0d status %0d, fail expected", case_name, k, status);
          errors++;
        end
      end
      10: begin
        if (status != 5 || record[21:16] != 6'd63 || record[171:160] != exp_chip[k][11:0] ||
            record[159:128] != exp_frac[k][31:0] || record[223:192] != coarse_q8[k][31:0] ||
            record[111:64] != start_sample[k][47:0]) begin
          $display("ERROR %s cand %0d not-handed-over record wrong (status %0d chip %0d/%0d)",
                   case_name, k, status, record[171:160], exp_chip[k]);
          errors++;
        end else begin
          $display("[%0d] %s cand %0d retired with status 5, chip %0d frac %h", cycle_count,
                   case_name, k, record[171:160], record[159:128]);
        end
      end
      2: begin
        if (status != 4 || record[171:160] != exp_chip[k][11:0] ||
            record[159:128] != exp_frac[k][31:0] || record[223:192] != coarse_q8[k][31:0]) begin
          $display("ERROR %s cand %0d coarse-only record wrong (status %0d)", case_name, k, status);
          errors++;
        end
      end
      default: begin
        $display("[%0d] %s cand %0d status %0d channel %0d", cycle_count, case_name, k, status,
                 record[21:16]);
        if (status > 2) begin
          $display("ERROR %s cand %0d status %0d", case_name, k, status);
          errors++;
        end
      end
    endcase
  endtask

  // Fewest successes of a binomial count whose lower tail stays within the given probability
  function automatic int binomial_floor(input int trials, input real p, input real tail);
    real pmf;
    real below;
    int  floor_count;
    if (p >= 1.0) begin
      return trials;
    end
    pmf = 1.0;
    for (int k = 0; k < trials; k++) begin
      pmf = pmf * (1.0 - p);
    end
    below = 0.0;
    floor_count = 0;
    for (int k = 0; k <= trials; k++) begin
      if (below + pmf > tail) begin
        break;
      end
      below += pmf;
      floor_count = k + 1;
      pmf = pmf * real'(trials - k) / real'(k + 1) * p / (1.0 - p);
    end
    return floor_count;
  endfunction

  // Record code phase at R(0) against the signal's, R(0) chip less the code error, within a quarter chip
  function automatic bit code_phase_ok(input int length, input int r0_chip, input int error_q16,
                                       input logic [255:0] record);
    longint period;
    longint truth;
    longint observed;
    longint offset;
    period = longint'(length) <<< 32;
    truth = (longint'(r0_chip) <<< 32) - (longint'(error_q16) <<< 16);
    observed = (longint'(record[171:160]) <<< 32) + longint'(record[159:128]);
    offset = (((observed - truth) % period) + period + period / 2) % period - period / 2;
    return (offset <= (64'sd1 <<< 30)) && (offset >= -(64'sd1 <<< 30));
  endfunction

  task automatic read_case(output bit more);
    string tag;
    int t_ms, nb, nb0, nf_log2, rate_thr, res_thr, enable, count, period, group, search;
    int index, act, off, edge_value, chip, have_model, len_value, boc_value, sb_value, rot_value;
    int tap_value, dumps_value, symbol_value, r0_value, error_value;
    longint inc_value;
    longint coarse, snap, gap, frac, carr_lo, carr_hi, rate_q16, resid_q16, hz, nom_lo, nom_hi, limit;
    longint field[12];
    int w0, w1, w2, w3, w4, w5;
    rc = $fscanf(fd, "%s", tag);
    if (rc != 1 || tag == "END") begin
      more = 0;
      return;
    end
    if (tag != "CASE") begin
      $fatal(1, "vector file: CASE expected, found %s", tag);
    end
    rc = $fscanf(
        fd,
        "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        case_name,
        t_ms,
        nb,
        nb0,
        nf_log2,
        rate_thr,
        res_thr,
        enable,
        count,
        hz,
        nom_lo,
        nom_hi,
        period,
        group,
        search,
        limit
    );
    if (rc != 16) begin
      $fatal(1, "vector file: bad CASE line");
    end
    cfg_t_ms = t_ms[9:0];
    cfg_nb = nb[4:0];
    cfg_nb0 = nb0[6:0];
    cfg_nf_log2 = nf_log2[3:0];
    cfg_rate_thr = rate_thr[15:0];
    cfg_res_thr = res_thr[15:0];
    cfg_enable = enable[0];
    cfg_hz_to_nco = hz;
    cfg_nom_code_freq = {nom_hi[31:0], nom_lo[31:0]};
    period_samples = period;
    group_case = (group != 0);
    search_case = (search != 0);
    stated_worst = limit;
    cand_count = count;
    dump_words.delete();
    for (int c = 0; c < count; c++) begin
      rc = $fscanf(
          fd,
          "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          tag,
          index,
          act,
          off,
          coarse,
          snap,
          gap,
          chip,
          frac,
          carr_lo,
          carr_hi,
          edge_value,
          rate_q16,
          resid_q16,
          inc_value,
          len_value,
          boc_value,
          sb_value,
          rot_value,
          tap_value,
          dumps_value,
          symbol_value,
          r0_value,
          error_value
      );
      if (rc != 24 || tag != "CAND") begin
        $fatal(1, "vector file: bad CAND line in %s", case_name);
      end
      action[c] = act;
      code_inc[c] = inc_value;
      code_len[c] = len_value;
      code_boc[c] = boc_value;
      code_sideband[c] = sb_value;
      code_sb_rot[c] = rot_value;
      record_ch[c] = -1;
      record_cycle[c] = -1;
      last_dump_cycle[c] = -1;
      cand_tag[c] = -1;
      tag_returned[c] = 1'b0;
      return_cycle[c] = -1;
      offset[c] = off;
      coarse_q8[c] = longint'($signed(coarse[31:0]));
      snap_gap[c] = gap;
      exp_chip[c] = chip;
      exp_frac[c] = frac;
      exp_carrier[c] = (carr_hi << 32) | carr_lo;
      truth_edge[c] = edge_value;
      truth_tap[c] = tap_value;
      cand_periods[c] = (len_value == 4092) ? 4 : 1;
      cand_dumps[c] = dumps_value;
      cand_symbol[c] = symbol_value;
      cand_r0_chip[c] = r0_value;
      cand_code_error[c] = error_value;
      truth_rate[c] = real'(rate_q16) / 65536.0;
      truth_resid[c] = real'(resid_q16) / 65536.0;
      rc = $fscanf(fd, "%s %d", tag, have_model);
      if (rc != 2 || tag != "MODEL") begin
        $fatal(1, "vector file: bad MODEL line in %s", case_name);
      end
      model_valid[c] = (have_model != 0);
      if (model_valid[c]) begin
        rc = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d %d",
            field[0],
            field[1],
            field[2],
            field[3],
            field[4],
            field[5],
            field[6],
            field[7],
            field[8],
            field[9],
            field[10],
            field[11]
        );
        if (rc != 12) begin
          $fatal(1, "vector file: short MODEL line in %s", case_name);
        end
        for (int f = 0; f < 12; f++) begin
          model_field[c][f] = field[f];
        end
      end
      records[c] = 0;
      status_seen[c] = -1;
      dump_base[c] = dump_words.size();
      if (act != 2 && act != 10 && act != 11) begin
        for (int n = 0; n < cand_dumps[c]; n++) begin
          rc = $fscanf(fd, "%h %h %h %h %h %h", w0, w1, w2, w3, w4, w5);
          if (rc != 6) begin
            $fatal(1, "vector file: bad dump line in %s", case_name);
          end
          dump_words.push_back(w0);
          dump_words.push_back(w1);
          dump_words.push_back(w2);
          dump_words.push_back(w3);
          dump_words.push_back(w4);
          dump_words.push_back(w5);
        end
      end
    end
    more = 1;
  endtask

  // Present one candidate with its snapshot and start placed around the sample count
  task automatic push_candidate(input int k, input longint lead);
    logic [383:0] data;
    start_sample[k] = longint'(smp_count) + lead + 7 * k;
    snap_sample[k] = start_sample[k] - snap_gap[k];
    data = '0;
    data[15:0] = 16'(cand_id_base + k);
    data[22:16] = 7'(k % 128);
    data[29:24] = 6'(k % 64);
    data[47:32] = 16'(offset[k]);
    data[111:80] = coarse_q8[k][31:0];
    data[231:184] = snap_sample[k][47:0];
    data[239:232] = 8'd11;
    data[287:240] = start_sample[k][47:0];
    data[351:320] = code_inc[k][31:0];
    data[364:352] = 13'(code_len[k]);
    data[365] = code_boc[k][0];
    data[367:366] = 2'(code_sideband[k]);
    data[381:368] = 14'(code_sb_rot[k]);
    // Drive and sample at the falling edge to stay clear of the DUT's own updates
    @(negedge clk);
    cand_data  = data;
    cand_valid = 1'b1;
    while (!cand_ready) begin
      @(negedge clk);
    end
    @(negedge clk);
    cand_valid = 1'b0;
  endtask

  // Set up the directed ownership cases
  task automatic before_push(input int k);
    if (action[k] == 11) begin
      revoke_next_grant = 1'b1;
    end

    // Let the host release the previous channel so that the claim takes it again
    if (case_name == "stale_stop" && k > 0 && record_ch[k-1] >= 0) begin
      while (!ch_free[record_ch[k-1]]) begin
        @(posedge clk);
      end
      $display("[%0d] %s channel %0d released, its stop is %0d cycles away", cycle_count,
               case_name, record_ch[k-1], ch_stop_delay[record_ch[k-1]]);
    end
  endtask

  task automatic after_record(input int k);
    for (int c = 0; c < CHANNELS; c++) begin
      ch_grant_revoked[c] = 1'b0;
    end
    if (case_name == "stale_stop" && k > 0) begin
      if (record_ch[k] != record_ch[k-1]) begin
        $display("ERROR stale_stop: cand %0d on channel %0d, not the released channel %0d", k,
                 record_ch[k], record_ch[k-1]);
        errors++;
      end
    end

    // A failed candidate returns its channel while the loop engine has not stopped it
    if (action[k] == 8) begin
      repeat (5000) begin
        if (return_cycle[k] >= 0) begin
          break;
        end
        @(posedge clk);
      end
      if (return_cycle[k] < 0) begin
        $display("ERROR %s cand %0d: channel %0d not returned within 5000 cycles of its record",
                 case_name, k, record_ch[k]);
        errors++;
      end else begin
        $display("[%0d] %s cand %0d returned channel %0d %0d cycles after its record", cycle_count,
                 case_name, k, record_ch[k], return_cycle[k] - record_cycle[k]);
      end
      if (k > 0 && record_ch[k] != record_ch[k-1]) begin
        $display("ERROR %s cand %0d on channel %0d, not the returned channel %0d", case_name, k,
                 record_ch[k], record_ch[k-1]);
        errors++;
      end
    end
  endtask

  // A stopped channel comes back with the tag of its claim, a revoked one does not
  task automatic check_return(input int k);
    bit stopped;
    case (action[k])
      7, 12, 13, 16, 21: stopped = 1'b1;
      6, 14, 15, 17, 22, 23: stopped = 1'b0;
      default: return;
    endcase
    repeat (5000) begin
      if (tag_returned[k]) begin
        break;
      end
      @(posedge clk);
    end
    if (stopped && !tag_returned[k]) begin
      $display("ERROR %s cand %0d: channel %0d not returned within 5000 cycles after its stop",
               case_name, k, record_ch[k]);
      errors++;
    end else if (!stopped && tag_returned[k]) begin
      $display("ERROR %s cand %0d: channel %0d returned after its revoke", case_name, k,
               record_ch[k]);
      errors++;
    end
  endtask

  // Collect every candidate of the case at once, hold each last dump until all are held, then send them
  // in consecutive cycles, the revoked one last
  task automatic run_group();
    int held;
    longint since;
    longint complete_cycle;
    longint last_record;
    longint latency;
    longint worst;
    longint limit;
    int abort_min;
    int abort_max;
    string kind;
    for (int k = 0; k < cand_count; k++) begin
      push_candidate(k, 1_000_000);
    end
    since = cycle_count;
    do begin
      @(posedge clk);
      held = 0;
      for (int c = 0; c < CHANNELS; c++) begin
        if (ch_cand[c] >= 0 && ch_pos[c] == cand_dumps[ch_cand[c]] - 1) begin
          held++;
        end
      end
      if (cycle_count - since > 5_000_000) begin
        $fatal(1, "%s: %0d of %0d channels hold their last dump after %0d cycles", case_name, held,
               cand_count, cycle_count - since);
      end
    end while (held < cand_count);
    $display("[%0d] %s: every channel holds its last dump", cycle_count, case_name);
    for (int last = 0; last < 2; last++) begin
      for (int k = 0; k < cand_count; k++) begin
        for (int c = 0; c < CHANNELS; c++) begin
          if (ch_cand[c] == k && (action[k] == 17) == (last == 1)) begin
            release_order.push_back(c);
          end
        end
      end
    end
    while (release_order.size() > 0) begin
      @(posedge clk);
    end
    @(posedge clk);
    wait_records(0, cand_count - 1);
    for (int k = 0; k < cand_count; k++) begin
      check_return(k);
    end

    // An abort in the rate stage finds no FFT job, one in a residual pass ends that job, and a job still
    // waiting is ended once granted
    abort_min = 0;
    abort_max = 0;
    for (int k = 0; k < cand_count; k++) begin
      case (action[k])
        7, 14, 15, 16: begin
          abort_min++;
          abort_max++;
        end
        default: ;
      endcase
    end
    for (int k = 0; k < cand_count; k++) begin
      if (action[k] == 15 || action[k] == 16) begin
        check_cancel(k);
      end
    end
    $display("INFO %s: %0d FFT job aborts", case_name, job_aborts);
    if (job_aborts < abort_min || job_aborts > abort_max) begin
      $display("ERROR %s: %0d FFT job aborts, %0d to %0d expected", case_name, job_aborts, abort_min,
               abort_max);
      errors++;
    end

    // Latency from each last dump to its record, against the collection time of the next record
    complete_cycle = -1;
    last_record = 0;
    worst = 0;
    for (int k = 0; k < cand_count; k++) begin
      if (complete_cycle < 0 || last_dump_cycle[k] < complete_cycle) begin
        complete_cycle = last_dump_cycle[k];
      end
      last_record = (record_cycle[k] > last_record) ? record_cycle[k] : last_record;
      latency = record_cycle[k] - last_dump_cycle[k];
      worst = (latency > worst) ? latency : worst;
      limit = longint'(cand_dumps[k]) * CYCLES_PER_MS;
      kind = (cand_periods[k] == 4) ? "4,092-chip" : "C/A";
      $display("[%0d] %s cand %0d (%s) status %0d record %0d cycles after its last dump", cycle_count,
               case_name, k, kind, status_seen[k], latency);
      if (latency > limit) begin
        $display("ERROR %s cand %0d: record %0d cycles after its last dump, the next record is collected in %0d",
                 case_name, k, latency, limit);
        errors++;
      end
      if (stated_worst > 0 && latency > stated_worst) begin
        $display("ERROR %s cand %0d: record %0d cycles after its last dump, the unit document bounds the group at %0d",
                 case_name, k, latency, stated_worst);
        errors++;
      end
    end
    $display("MEASURE facq_cycles_per_candidate_%s %0d", case_name, worst);
    $display("MEASURE facq_cycles_total_%s %0d", case_name, last_record - complete_cycle);
    if (stated_worst > 0) begin
      $display("INFO %s: limit %0d cycles, the group size times the unit document's worst case per candidate",
               case_name, stated_worst);
    end else begin
      $display("INFO %s: the unit document states no worst case, limit %0d cycles (collection of %0d dumps)",
               case_name, longint'(cand_dumps[0]) * CYCLES_PER_MS, cand_dumps[0]);
    end
  endtask

  // The job that a cancel ends: the next one granted when a request waits, else the one granted last
  function automatic int cancelled_job(input int k);
    int job;
    job = -1;
    for (int j = 0; j < job_grant_cycle.size(); j++) begin
      if (cancel_waiting[k] ? (job < 0 && job_grant_cycle[j] > cancel_cycle[k]) :
          (job_grant_cycle[j] <= cancel_cycle[k])) begin
        job = j;
      end
    end
    return job;
  endfunction

  // A cancelled fine job is granted, ended with exactly one abort and its done, before the record, and
  // the FFT then serves the next job
  task automatic check_cancel(input int k);
    int job;
    longint offset;
    job = cancelled_job(k);
    if (cancel_cycle[k] < 0 || job < 0) begin
      $display("ERROR %s cand %0d: no cancel (cycle %0d) or no fine job for it", case_name, k,
               cancel_cycle[k]);
      errors++;
      return;
    end
    offset = cancel_cycle[k] - job_grant_cycle[job];
    $display("INFO %s cand %0d: cancel %0d cycles from the grant of fine job %0d (%s), %0d aborts, done %0d cycles after the grant, record %0d cycles after the grant",
             case_name, k, offset, job, cancel_waiting[k] ? "waiting" : "granted",
             job_abort_count[job], job_done_cycle[job] - job_grant_cycle[job],
             record_cycle[k] - job_grant_cycle[job]);
    if ((action[k] == 15 || action[k] == 16) && !cancel_waiting[k]) begin
      $display("ERROR %s cand %0d: the fine job was not waiting at the cancel", case_name, k);
      errors++;
    end
    if ((action[k] == 21 || action[k] == 23) && offset != planned_offset[k]) begin
      $display("ERROR %s cand %0d: cancel %0d cycles from the grant, %0d planned", case_name, k,
               offset, planned_offset[k]);
      errors++;
    end
    if (job_abort_count[job] != 1) begin
      $display("ERROR %s cand %0d: %0d fft_job_abort for its job, one expected", case_name, k,
               job_abort_count[job]);
      errors++;
    end
    if (job_done_cycle[job] < 0 || record_cycle[k] <= job_done_cycle[job]) begin
      $display("ERROR %s cand %0d: record at %0d, before the done of its job (%0d)", case_name, k,
               record_cycle[k], job_done_cycle[job]);
      errors++;
    end
    if (job + 1 >= job_grant_cycle.size() || job_done_cycle[job+1] < 0) begin
      $display("ERROR %s cand %0d: the FFT served no fine job after the cancelled one", case_name, k);
      errors++;
    end
  endtask

  // Hold the record queue full while a passing candidate meets a host release near its handover
  task automatic run_release_sweep();
    for (int k = 0; k < cand_count; k += RELEASE_FILLERS + 1) begin
      rec_hold = 1'b1;
      push_candidate(k, 1_000_000);
      while (cand_tag[k] < 0) begin
        @(posedge clk);
      end
      for (int filler = 1; filler <= RELEASE_FILLERS; filler++) begin
        push_candidate(k + filler, 1_000_000);
      end
      repeat (2000) begin
        if (dut.u_high_dynamic.fifo_level == 4'd8) begin
          break;
        end
        @(posedge clk);
      end
      $display("[%0d] %s cand %0d: record queue holds %0d", cycle_count, case_name, k,
               dut.u_high_dynamic.fifo_level);

      // Wait for the handover, or well past the release when the candidate ends without one
      while (ho_rise_cycle[k] < 0 && !(cancel_cycle[k] >= 0 && cycle_count > cancel_cycle[k] + 5000)) begin
        @(posedge clk);
      end
      if (release_latency == 0) begin
        release_latency = ho_rise_cycle[k] - last_dump_cycle[k];
        $display("INFO %s: ho_valid rises %0d cycles after the last dump", case_name,
                 release_latency);
      end
      repeat (RELEASE_HOLD_CYCLES) @(posedge clk);
      rec_hold = 1'b0;
      wait_records(k, k + RELEASE_FILLERS);
      check_return(k);
      check_release(k);
    end
  endtask

  task automatic check_release(input int k);
    longint offset;
    bit kept;
    string measured;
    offset = (ho_rise_cycle[k] >= 0 && cancel_cycle[k] >= 0) ? cancel_cycle[k] - ho_rise_cycle[k] : 0;
    kept = (planned_offset[k] >= -1);
    // Without a handover the offset is the planned one, which the measured candidates confirm
    measured = (ho_rise_cycle[k] >= 0) ? $sformatf("%0d cycles from ho_valid", offset) : "without ho_valid";
    $display("INFO %s cand %0d: release %s (planned %0d), handover %0d pass %0d, status %0d, queue %0d at the release and %0d at ho_valid",
             case_name, k, measured, planned_offset[k],
             ho_rise_cycle[k] >= 0, ho_pass_seen[k], status_seen[k], cancel_queue_level[k],
             ho_queue_level[k]);
    if (cancel_cycle[k] < 0 || cancel_queue_level[k] != 8) begin
      $display("ERROR %s cand %0d: record queue not full at the release", case_name, k);
      errors++;
    end
    if (ho_rise_cycle[k] >= 0 && ho_queue_level[k] != 8) begin
      $display("ERROR %s cand %0d: record queue not full at ho_valid", case_name, k);
      errors++;
    end
    if (kept && (ho_rise_cycle[k] < 0 || !ho_pass_seen[k] || status_seen[k] != 0)) begin
      $display("ERROR %s cand %0d: a release %0d cycles from ho_valid changed the candidate", case_name, k,
               planned_offset[k]);
      errors++;
    end
    if (kept && planned_offset[k] < 1000 && offset != planned_offset[k]) begin
      $display("ERROR %s cand %0d: release %0d cycles from ho_valid, %0d planned", case_name, k, offset,
               planned_offset[k]);
      errors++;
    end
    if (!kept && (status_seen[k] != 3 || ho_rise_cycle[k] >= 0)) begin
      $display("ERROR %s cand %0d: a release %0d cycles before ho_valid left status %0d and a handover %0d",
               case_name, k, -planned_offset[k], status_seen[k], ho_rise_cycle[k] >= 0);
      errors++;
    end
  endtask

  task automatic wait_records(input int first, input int last);
    bit all;
    longint since;
    since = cycle_count;
    do begin
      @(posedge clk);
      if (cycle_count - since >= 1_000_000) begin
        since = cycle_count;
        if (trace) begin
          for (int c = 0; c < CHANNELS; c++) begin
            if (ch_cand[c] >= 0 || ch_next[c] >= 0 || ch_on[c]) begin
              $display("  channel %0d cand %0d next %0d on %0d pos %0d halt %0d release %0d", c,
                       ch_cand[c], ch_next[c], ch_on[c], ch_pos[c], ch_halt[c], ch_release[c]);
            end
          end
          for (int sl = 0; sl < 8; sl++) begin
            $display("  slot %0d state %0d ch %0d live %0d idle %0d count %0d", sl,
                     dut.u_high_dynamic.slot_state_reg[sl], dut.u_high_dynamic.slot_ch_reg[sl],
                     dut.u_high_dynamic.slot_live_reg[sl],
                     dut.u_high_dynamic.slot_idle_seen_reg[sl],
                     dut.u_high_dynamic.u_buffer.slot_count_reg[sl]);
          end
          $display("  intake %0d fn %0d", dut.u_high_dynamic.u_dispatch.in_state_reg,
                   dut.u_high_dynamic.fn_state_reg);
        end
        $display("[%0d] %s waiting for records %0d to %0d", cycle_count, case_name, first, last);
        $fflush();
      end
      all = 1;
      for (int c = first; c <= last; c++) begin
        if (records[c] == 0) begin
          all = 0;
        end
      end
    end while (!all);
  endtask

  initial begin
    string vec_dir;
    bit more;
    int run_count;
    int case_errors;
    int boc_floor;
    int boc_model_correct;
    int boc_model_trials;
    int rate_fd;
    if (!$value$plusargs("vec_dir=%s", vec_dir)) begin
      vec_dir = ".";
    end
    trace = $test$plusargs("trace");
    // +trials sets both target cases, by default 6 C/A trials with the model subset and 12 BOC trials
    if ($value$plusargs("trials=%d", trials_limit)) begin
      boc_target_limit = trials_limit;
    end else begin
      trials_limit = 6;
      boc_target_limit = 12;
    end
    if (!$value$plusargs("boc_trials=%d", boc_trials_limit)) begin
      boc_trials_limit = 8;
    end
    fd = $fopen({vec_dir, "/facq_cases.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s/facq_cases.txt", vec_dir);
    end
    for (int c = 0; c < CHANNELS; c++) begin
      ch_free[c] = 1'b1;
      ch_tag[c] = 0;
      ch_cand[c] = -1;
      ch_pos[c] = 0;
      ch_release[c] = 0;
      ch_halt[c] = 0;
      ch_abort_at[c] = 0;
      ch_on[c] = 1'b0;
      ch_first_dump[c] = 0;
      ch_next[c] = -1;
      ch_owner[c] = -1;
      ch_stop_delay[c] = 0;
      ch_grant_revoked[c] = 1'b0;
    end
    release_stop_delay = 20;
    revoke_next_grant = 1'b0;
    watchdog_limit = WATCHDOG_CYCLES;
    job_open = 1'b0;
    rec_hold = 1'b0;
    ho_valid_last = 1'b0;
    search_out_beats = 0;
    grant_reference_seen = 1'b0;
    search_on = 1'b0;
    search_ahead = 0;
    cycle_count = 0;
    case_start_cycle = 0;
    rr_next = 0;
    cand_valid = 1'b0;
    cand_data = '0;
    cfg_enable = 1'b1;
    errors = 0;
    model_matches = 0;
    model_mismatches = 0;
    cand_id_base = 0;
    $display("[0] vectors open");
    $fflush();
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    forever begin
      read_case(more);
      if (!more) begin
        break;
      end
      case_errors = errors;
      case_start_cycle = cycle_count;
      watchdog_limit = (case_name == "abort_at_grant" || case_name == "release_at_handover") ?
          SWEEP_WATCHDOG_CYCLES : WATCHDOG_CYCLES;
      job_grant_cycle.delete();
      job_done_cycle.delete();
      job_abort_count.delete();
      stray_aborts = 0;
      search_done_count = 0;
      search_errors = 0;
      release_latency = 0;
      rec_hold = 1'b0;
      for (int k = 0; k < cand_count; k++) begin
        cancel_cycle[k] = -1;
        cancel_waiting[k] = 1'b0;
        cancel_queue_level[k] = -1;
        ho_rise_cycle[k] = -1;
        ho_pass_seen[k] = 1'b0;
        ho_queue_level[k] = -1;
        planned_offset[k] = (action[k] == 21 || action[k] == 23) ? GRANT_FIRST_OFFSET + k % 8 :
            (action[k] != 22) ? 0 : (k == 0) ? 1000 :
            RELEASE_FIRST_OFFSET + k / (RELEASE_FILLERS + 1) - 1;
      end
      job_seen = 1'b0;
      job_aborts = 0;
      correct = 0;
      misses = 0;
      late_count = 0;
      terrestrial = (case_name == "terrestrial" || case_name == "boc_terrestrial");
      release_stop_delay = (case_name == "stale_stop") ? 3000 : 20;

      // Run the first trials and the trials that carry model values
      run_count = 0;
      for (int k = 0; k < cand_count; k++) begin
        selected[k] = (case_name == "target_200") ? ((k < trials_limit) || model_valid[k]) :
            (case_name == "boc_4092") ? (k < boc_trials_limit) :
            (case_name == "boc_target_200") ? (k < boc_target_limit) : 1'b1;
        run_count += int'(selected[k]);
      end
      $display("[%0d] case %s: %0d candidates, T=%0d NB=%0d NB0=%0d Nf=%0d", cycle_count,
               case_name, run_count, cfg_t_ms, cfg_nb, cfg_nb0, 1 << cfg_nf_log2);
      $fflush();
      search_on = search_case;
      search_jobs = 0;
      search_ahead_max = 0;
      if (case_name == "more_than_slots") begin
        for (int k = 0; k < cand_count; k++) begin
          push_candidate(k, 20000);
        end
        wait_records(0, cand_count - 1);
        repeat (2000) @(posedge clk);
      end else if (group_case) begin
        run_group();
        repeat (200) @(posedge clk);
      end else if (case_name == "release_at_handover") begin
        run_release_sweep();
        repeat (200) @(posedge clk);
      end else begin
        for (int k = 0; k < cand_count; k++) begin
          if (!selected[k]) begin
            continue;
          end
          before_push(k);
          push_candidate(k, 1_000_000);
          wait_records(k, k);
          after_record(k);
          if (action[k] == 21 || action[k] == 23) begin
            check_return(k);
          end
          if (k % 20 == 19) begin
            $display("[%0d] %s: %0d of %0d done, %0d correct", cycle_count, case_name, k + 1,
                     run_count, correct);
            $fflush();
          end
        end
        repeat (200) @(posedge clk);
      end
      for (int k = 0; k < cand_count; k++) begin
        if (selected[k] && records[k] != 1) begin
          $display("ERROR %s cand %0d has %0d records", case_name, k, records[k]);
          errors++;
        end
      end
      if (case_name == "target_200") begin
        $display("MEASURE facq_correct %0d/%0d", correct, run_count);
        if (correct * 100 < 95 * run_count) begin
          $display("ERROR target: %0d of %0d correct, 95%% required", correct, run_count);
          errors++;
        end
      end else if (case_name == "boc_target_200") begin
        $display("MEASURE facq_boc_correct %0d/%0d", correct, run_count);
        if (correct * 100 < 95 * run_count) begin
          $display("ERROR boc_target_200: %0d of %0d correct, 95%% required", correct, run_count);
          errors++;
        end
      end else if (case_name == "boc_4092") begin
        // Compare the count with the model's rate on fresh trials, written by the generator
        rate_fd = $fopen({vec_dir, "/boc_4092_rate.txt"}, "r");
        if (rate_fd == 0) begin
          $fatal(1, "cannot open %s/boc_4092_rate.txt", vec_dir);
        end
        if ($fscanf(
                rate_fd, "%d %d", boc_model_correct, boc_model_trials
            ) != 2 || boc_model_trials <= 0 || boc_model_correct < 0 ||
                boc_model_correct > boc_model_trials) begin
          $fatal(1, "boc_4092_rate.txt: bad model count");
        end
        $fclose(rate_fd);
        boc_floor = binomial_floor(run_count, real'(boc_model_correct) / real'(boc_model_trials),
                                   BOC_4092_TAIL);
        $display("MEASURE facq_boc_4092_correct %0d/%0d", correct, run_count);
        $display(
            "INFO boc_4092: model %0d of %0d fresh trials correct, at least %0d of %0d expected",
            boc_model_correct, boc_model_trials, boc_floor, run_count);
        if (correct < boc_floor) begin
          $display("ERROR boc_4092: %0d of %0d correct, below the model's binomial floor %0d",
                   correct, run_count, boc_floor);
          errors++;
        end
      end else if (case_name == "more_than_slots") begin
        $display("INFO more_than_slots: %0d late of %0d", late_count, run_count);
        if (late_count == 0) begin
          $display("ERROR more_than_slots: no late record");
          errors++;
        end
      end else if (misses != 0) begin
        $display("ERROR %s: %0d misses", case_name, misses);
        errors++;
      end
      // Let the last search job end
      if (search_case) begin
        search_on = 1'b0;
        while (a_job_valid || search_active) begin
          @(posedge clk);
        end
        $display("INFO %s: %0d search jobs, %0d done with %0d output beats each, at most %0d granted while a fine job waited",
                 case_name, search_jobs, search_done_count, SEARCH_BEATS, search_ahead_max);
        errors += search_errors;
        if (search_done_count != search_jobs) begin
          $display("ERROR %s: %0d search jobs granted, %0d done", case_name, search_jobs,
                   search_done_count);
          errors++;
        end
        if (search_ahead_max == 0) begin
          $display("ERROR %s: no fine job waited behind a search job", case_name);
          errors++;
        end
        if (search_ahead_max > 4) begin
          $display("ERROR %s: %0d search jobs granted while a fine job waited, at most 4 allowed",
                   case_name, search_ahead_max);
          errors++;
        end
      end
      if (case_name == "abort_at_grant") begin
        for (int k = 0; k < cand_count; k++) begin
          if (action[k] == 21 || action[k] == 23) begin
            check_cancel(k);
          end
        end
        if (stray_aborts != 0) begin
          $display("ERROR abort_at_grant: %0d fft_job_abort before any fine job", stray_aborts);
          errors++;
        end
      end
      if (case_name == "abort_processing") begin
        $display("INFO abort_processing: %0d FFT job aborts", job_aborts);
        if (job_aborts != 1) begin
          $display("ERROR abort_processing: one fft_job_abort expected");
          errors++;
        end
      end
      $display("[%0d] case %s done: %0d correct, %0d misses, %0d errors", cycle_count, case_name,
               correct, misses, errors - case_errors);
      cand_id_base += cand_count;
    end
    $display("MEASURE facq_model_match %0d/%0d", model_matches, model_matches + model_mismatches);
    if (model_mismatches != 0) begin
      $display("ERROR %0d records or handovers differ from the model", model_mismatches);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
