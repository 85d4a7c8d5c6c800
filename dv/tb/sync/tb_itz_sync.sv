// Symbol sync unit testbench

`timescale 1ns / 1ns
`include "itz_defs.vh"

module tb_itz_sync;

  localparam int AW = `ITZ_ACC_W;
  localparam int SW = `ITZ_SIDX_W;
  localparam int PERIOD = 1000;
  localparam int AMP = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [31:0] cfg_sync;
  logic prompt_valid = 0;
  logic [5:0] prompt_ch;
  logic [5:0] prompt_slot = '0;
  logic [SW-1:0] prompt_sample;
  logic [AW-1:0] prompt_i;
  logic [AW-1:0] prompt_q;
  logic [4:0] prompt_int_len;
  logic prompt_locked;
  logic bitsync_valid = 0;
  logic [5:0] bitsync_ch;
  logic [4:0] bitsync_edge;
  logic stop_valid = 0;
  logic [5:0] stop_ch;
  logic code_rd_req;
  logic [5:0] code_rd_slot;
  logic [11:0] code_rd_chip;
  logic code_rd_ack = 0;
  logic [6:0] code_rd_sec_len;
  logic [99:0] code_rd_sec_mask;
  logic [48*16-1:0] chan_status = '0;
  logic rec_valid;
  logic rec_ready = 1;
  logic [255:0] rec_data;
  logic [48*8-1:0] drop_count;
  logic dropped;
  logic [48*3-1:0] sync_status;
  logic sync_lost;

  itz_sync dut (.*);

  longint cycle = 0;
  longint watchdog = 3000000;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) $fatal(1, "watchdog: test did not finish");
  end

  // Expected soft symbols by channel and bit start sample
  int expected[int][longint];
  int records[int];
  int symbols[int];
  int fine_flag[int];
  longint next_start[int];
  int next_number[int];
  int span[int];
  int gaps[int];
  int dropped_pulses = 0;
  int lost_pulses = 0;
  int resync[int];
  bit new_grid[int][longint];
  int new_grid_symbols[int];
  int shift = 2;

  // Records, status and losses expected by the model on the channels of the vector files
  typedef struct {
    int count;
    int fine;
    longint number;
    longint start;
    int symbols[8];
  } model_record_t;

  bit model_checked[int];
  model_record_t model_records[int][$];
  int all_lost_pulses = 0;
  int model_mismatches = 0;
  int model_records_seen = 0;
  int model_symbols_seen = 0;

  function automatic void model_mismatch(input string what);
    model_mismatches++;
    if (model_mismatches <= 400) $display("MISMATCH %s", what);
  endfunction

  function automatic void check_model_record();
    model_record_t want;
    int ch;
    int count;
    ch = rec_data[13:8];
    count = rec_data[19:16];
    model_records_seen++;
    if (model_records[ch].size() == 0) begin
      model_mismatch($sformatf("channel %0d record at sample %0d not expected by the model", ch, rec_data[64+:48]));
      return;
    end
    want = model_records[ch].pop_front();
    if (count != want.count || rec_data[20] != want.fine[0] || rec_data[63:32] != want.number[31:0] ||
        rec_data[64+:48] != want.start[47:0])
      model_mismatch($sformatf("channel %0d record: count %0d fine %0d number %0d start %0d, model %0d %0d %0d %0d", ch,
                               count, rec_data[20], rec_data[63:32], rec_data[64+:48], want.count, want.fine,
                               want.number, want.start));
    for (int k = 0; k < 8; k++) begin
      int value;
      value = $signed(rec_data[128+16*k+:16]);
      if (value != want.symbols[k])
        model_mismatch($sformatf("channel %0d record %0d symbol %0d is %0d, model %0d", ch, want.number, k, value,
                                 want.symbols[k]));
    end
    model_symbols_seen += count;
  endfunction

  function automatic int sat16(input longint v);
    if (v > 32767) return 32767;
    if (v < -32768) return -32768;
    return int'(v);
  endfunction

  // Check every record against the expected symbols
  always @(posedge clk) begin
    if (rst_n && dropped) dropped_pulses++;
    if (rst_n && sync_lost) lost_pulses++;
    if (rst_n && sync_lost) all_lost_pulses++;
    if (rst_n && rec_valid && rec_ready && model_checked.exists(int'(rec_data[13:8]))) check_model_record();
    else if (rst_n && rec_valid && rec_ready) begin
      int ch, n, fine;
      longint start;
      int number;
      ch = rec_data[13:8];
      n = rec_data[19:16];
      fine = rec_data[20];
      number = rec_data[63:32];
      start = rec_data[64+:48];
      if (rec_data[7:0] != `ITZ_REC_NAV) $fatal(1, "record type %h", rec_data[7:0]);
      if (n < 1 || n > 8) $fatal(1, "record symbol count %0d", n);
      if (fine != fine_flag[ch]) $fatal(1, "channel %0d edge flag %0d expected %0d", ch, fine, fine_flag[ch]);
      for (int k = 0; k < n; k++) begin
        longint s;
        int value;
        s = start + longint'(k) * span[ch] * PERIOD;
        value = $signed(rec_data[128+16*k+:16]);
        if (!expected[ch].exists(s)) $fatal(1, "channel %0d symbol at sample %0d not expected", ch, s);
        if (value != expected[ch][s])
          $fatal(1, "channel %0d symbol at %0d is %0d expected %0d", ch, s, value, expected[ch][s]);
      end
      for (int k = 0; k < n; k++) begin
        if (new_grid[ch].exists(start + longint'(k) * span[ch] * PERIOD)) new_grid_symbols[ch]++;
      end
      if (next_start.exists(ch) && resync.exists(ch)) begin
        // Numbering goes on across a resynchronization, whatever the sample gap
        if (start < next_start[ch]) $fatal(1, "channel %0d record out of order", ch);
        if (number != next_number[ch])
          $fatal(1, "channel %0d symbol number %0d after %0d", ch, number, next_number[ch] - 1);
      end else if (next_start.exists(ch)) begin
        if (start < next_start[ch]) $fatal(1, "channel %0d record out of order", ch);
        if (number - next_number[ch] != (start - next_start[ch]) / (span[ch] * PERIOD))
          $fatal(1, "channel %0d symbol number %0d does not follow the sample gap", ch, number);
        gaps[ch] = gaps[ch] + number - next_number[ch];
      end
      next_start[ch] = start + longint'(n) * span[ch] * PERIOD;
      next_number[ch] = number + n;
      records[ch] = records[ch] + 1;
      symbols[ch] = symbols[ch] + n;
    end
  end

  // Secondary codes: 25 chips in slot 12, NH20 in slot 21, five chips in slot 5, two in slot 2, none elsewhere
  logic [99:0] sec_mask_12 = 100'h0_0000_0000_0000_0000_0180_E3A5;
  logic [99:0] sec_mask_21 = 100'h0_0000_0000_0000_0000_0007_2B20;
  logic [99:0] sec_mask_5 = 100'h0_0000_0000_0000_0000_0000_0003;
  logic [99:0] sec_mask_2 = 100'h0_0000_0000_0000_0000_0000_0002;
  int chan_slot[int];
  int fetches[int];

  function automatic int code_len(input int slot);
    if (slot == 12) return 25;
    if (slot == 21) return 20;
    if (slot == 5) return 5;
    if (slot == 2) return 2;
    return 0;
  endfunction

  function automatic int code_chip(input int slot, input int index);
    if (slot == 12) return sec_mask_12[index] ? -1 : 1;
    if (slot == 21) return sec_mask_21[index] ? -1 : 1;
    if (slot == 5) return sec_mask_5[index] ? -1 : 1;
    if (slot == 2) return sec_mask_2[index] ? -1 : 1;
    return 1;
  endfunction

  // Code read service for client 9, acknowledging after a random wait
  always @(posedge clk) begin
    code_rd_ack <= 1'b0;
    if (code_rd_req && !code_rd_ack && ($urandom % 4 == 0)) begin
      if (code_rd_chip != 12'd0) $fatal(1, "mask fetch from chip %0d", code_rd_chip);
      fetches[int'(code_rd_slot)] = fetches[int'(code_rd_slot)] + 1;
      code_rd_ack <= 1'b1;
      code_rd_sec_len <= 7'(code_len(int'(code_rd_slot)));
      case (code_rd_slot)
        6'd12: code_rd_sec_mask <= sec_mask_12;
        6'd21: code_rd_sec_mask <= sec_mask_21;
        6'd5: code_rd_sec_mask <= sec_mask_5;
        6'd2: code_rd_sec_mask <= sec_mask_2;
        default: code_rd_sec_mask <= {4'hF, 96'h0};
      endcase
    end
  end

  task automatic send_prompt(input int ch, input longint sample, input int value, input int int_len,
                             input bit sync, input int edge_count);
    @(negedge clk);
    prompt_ch = ch[5:0];
    prompt_slot = chan_slot.exists(ch) ? 6'(chan_slot[ch]) : 6'd0;
    prompt_sample = sample[SW-1:0];
    prompt_i = value[AW-1:0];
    prompt_q = AW'(value / 3);
    prompt_int_len = int_len[4:0];
    prompt_locked = 1'b1;
    prompt_valid = 1'b1;
    bitsync_valid = sync;
    bitsync_ch = ch[5:0];
    bitsync_edge = edge_count[4:0];
    @(negedge clk);
    prompt_valid = 1'b0;
    bitsync_valid = 1'b0;
    repeat (12) @(negedge clk);
  endtask

  // Channel stimulus: bits of 20 periods with edges at period offset edge_at
  int rng = 7;

  function automatic int noise(input int range_max);
    rng = rng * 1103515245 + 12345;
    return ((rng >>> 8) % (2 * range_max + 1)) - range_max;
  endfunction

  int data_bits[int][int];
  longint bit_sums[int][int];

  task automatic run_channel(input int ch, input int edge_at, input int first, input int last, input int int_len,
                             input int handover_at);
    int b;
    span[ch] = 20;
    for (int p = first + int_len; p <= last; p += int_len) begin
      int value;
      int edge_count;
      b = (p - int_len - edge_at + 2000) / 20 - 100;
      if (!data_bits[ch].exists(b)) data_bits[ch][b] = (noise(1000) >= 0) ? 1 : -1;
      value = data_bits[ch][b] * AMP * int_len + noise(AMP / 3);
      bit_sums[ch][b] += value;
      edge_count = ((edge_at - p) % 20 + 20) % 20;
      if (((p - edge_at) % 20 + 20) % 20 == 0 && p - 20 >= 0) begin
        expected[ch][longint'(p - 20) * PERIOD] = sat16(bit_sums[ch][b] >>> shift);
      end
      send_prompt(ch, longint'(p) * PERIOD, value, int_len, p == handover_at, edge_count);
    end
  endtask

  // Bit edge that moves while tracking: the prompts up to period move_at follow edge first_edge
  // and later ones follow edge second_edge. Symbols of both grids are expected, because the
  // old edge goes on until the loss is found.
  task automatic run_moved_edge(input int ch, input int first_edge, input int second_edge, input int move_at,
                                input int last);
    int value[int];
    span[ch] = 20;
    resync[ch] = 1;
    for (int p = 1; p <= last; p++) begin
      int q;
      int b;
      int edge_at;
      q = p - 1;
      edge_at = (q < move_at) ? first_edge : second_edge;
      b = (q - edge_at + 2000) / 20 - 100 + ((q < move_at) ? 0 : 100000);
      if (!data_bits[ch].exists(b)) data_bits[ch][b] = (noise(1000) >= 0) ? 1 : -1;
      value[p] = data_bits[ch][b] * AMP + noise(AMP / 3);
    end
    for (int s = 0; s + 20 <= last; s++) begin
      longint sum;
      bit old_grid;
      bit moved_grid;
      old_grid = ((s - first_edge) % 20 + 20) % 20 == 0;
      moved_grid = (((s - second_edge) % 20 + 20) % 20 == 0) && s >= move_at;
      if (!old_grid && !moved_grid) continue;
      sum = 0;
      for (int p = s + 1; p <= s + 20; p++) sum += value[p];
      expected[ch][longint'(s) * PERIOD] = sat16(sum >>> shift);
      if (moved_grid) new_grid[ch][longint'(s) * PERIOD] = 1;
    end
    for (int p = 1; p <= last; p++) send_prompt(ch, longint'(p) * PERIOD, value[p], 1, 1'b0, 0);
  endtask

  // Secondary-coded channel: one symbol per secondary period
  longint sec_sum[int];
  int sec_index[int];
  int sec_prompts[int];
  longint sec_start[int];
  int shadow_index[int];
  longint shadow_sum[int];
  longint shadow_start[int];
  longint jump_sample[int];

  task automatic start_secondary(input int ch, input int slot, input int first_index);
    chan_slot[ch] = slot;
    sec_sum[ch] = 0;
    sec_index[ch] = first_index;
    sec_prompts[ch] = 0;
    sec_start[ch] = 0;
    shadow_index[ch] = first_index;
    shadow_sum[ch] = 0;
    shadow_start[ch] = 0;
    span[ch] = code_len(slot);
    fine_flag[ch] = 0;
  endtask

  task automatic step_secondary(input int ch);
    int len;
    int chip;
    int value;
    len = code_len(chan_slot[ch]);
    chip = code_chip(chan_slot[ch], sec_index[ch]);
    value = chip * AMP + noise(AMP / 3);
    if (sec_index[ch] == 0) begin
      sec_sum[ch] = 0;
      sec_start[ch] = longint'(sec_prompts[ch]) * PERIOD;
    end
    // Follow the index held before a jump as well, since the unit keeps it until it finds the loss
    if (shadow_index[ch] == 0) begin
      shadow_sum[ch] = 0;
      shadow_start[ch] = longint'(sec_prompts[ch]) * PERIOD;
    end
    shadow_sum[ch] += code_chip(chan_slot[ch], shadow_index[ch]) * value;
    sec_prompts[ch]++;
    sec_sum[ch] += chip * value;
    if (sec_index[ch] == len - 1 && sec_prompts[ch] >= len && sec_start[ch] >= 0) begin
      expected[ch][sec_start[ch]] = sat16(sec_sum[ch] >>> shift);
      if (jump_sample.exists(ch) && sec_start[ch] >= jump_sample[ch]) new_grid[ch][sec_start[ch]] = 1;
    end
    if (shadow_index[ch] == len - 1 && sec_prompts[ch] >= len)
      expected[ch][shadow_start[ch]] = sat16(shadow_sum[ch] >>> shift);
    send_prompt(ch, longint'(sec_prompts[ch]) * PERIOD, value, 1, 1'b0, 0);
    sec_index[ch] = (sec_index[ch] + 1) % len;
    shadow_index[ch] = (shadow_index[ch] + 1) % len;
  endtask

  // Slip the secondary code of the signal by a number of chips
  task automatic jump_secondary(input int ch, input int chips);
    sec_index[ch] = (sec_index[ch] + chips) % code_len(chan_slot[ch]);
    jump_sample[ch] = longint'(sec_prompts[ch]) * PERIOD;
    sec_start[ch] = -1;
    resync[ch] = 1;
  endtask

  function automatic bit [2:0] status_of(input int ch);
    return sync_status[3*ch+:3];
  endfunction

  task automatic pulse_stop(input int ch);
    @(negedge clk);
    stop_ch = ch[5:0];
    stop_valid = 1'b1;
    @(negedge clk);
    stop_valid = 1'b0;
    repeat (20) @(negedge clk);
  endtask

  task automatic drain();
    repeat (400) @(negedge clk);
  endtask

  // Prompt sequences from gen_vectors.py, every output compared with the model: the low C/N0 channels (files
  // sync_*) and the secondary-code search across data changes (files sec_data_*)
  string vec_dir = ".";

  task automatic run_model_sequences(input string prefix, input string group, input string label);
    int vectors;
    int records;
    int code;
    string kind;
    int prompts = 0;
    int model_losses = 0;
    int rtl_losses = 0;
    int deadline[int];
    int since[int];
    int phase = 0;
    int phase_losses[int];
    logic [31:0] cfg_before;

    cfg_before = cfg_sync;
    model_mismatches = 0;
    model_records_seen = 0;
    model_symbols_seen = 0;

    // Load the expected records
    records = $fopen({vec_dir, "/", prefix, "_records.txt"}, "r");
    vectors = $fopen({vec_dir, "/", prefix, "_vectors.txt"}, "r");
    if (records == 0 || vectors == 0) $fatal(1, "%s vectors not found in %s", label, vec_dir);
    while (!$feof(records)) begin
      model_record_t r;
      int ch;
      code = $fscanf(records, "%d %d %d %d %d %d %d %d %d %d %d %d %d\n", ch, r.count, r.fine, r.number, r.start,
                     r.symbols[0], r.symbols[1], r.symbols[2], r.symbols[3], r.symbols[4], r.symbols[5],
                     r.symbols[6], r.symbols[7]);
      if (code == -1) break;
      if (code != 13) $fatal(1, "unparsed record line in %s/%s_records.txt", vec_dir, prefix);
      model_records[ch].push_back(r);
      model_checked[ch] = 1;
    end
    $fclose(records);

    // Drive the prompts, check status and loss events after each
    forever begin
      code = $fscanf(vectors, "%s", kind);
      if (code != 1) $fatal(1, "%s vectors end without an end line", label);
      if (kind == "e") break;
      if (kind == "c") begin
        logic [31:0] word;
        code = $fscanf(vectors, "%h %d\n", word, phase);
        if (code != 2) $fatal(1, "unparsed configuration line");
        cfg_sync = word;
        $display("[tb] %s: phase %0d, cfg_sync %08h, %0d prompts so far", label, phase, word, prompts);
        repeat (10) @(negedge clk);
      end else if (kind == "w") begin
        int cycles;
        code = $fscanf(vectors, "%d\n", cycles);
        if (code != 1) $fatal(1, "unparsed wait line");
        repeat (cycles) @(negedge clk);
      end else if (kind == "t") begin
        int ch;
        int bound;
        code = $fscanf(vectors, "%d %d\n", ch, bound);
        if (code != 2) $fatal(1, "unparsed true-loss line");
        deadline[ch] = bound;
        since[ch] = 0;
        $display("[tb] %s: true loss starts on channel %0d, bound %0d prompts", label, ch, bound);
      end else if (kind == "s") begin
        int ch;
        code = $fscanf(vectors, "%d\n", ch);
        if (code != 1) $fatal(1, "unparsed stop line");
        pulse_stop(ch);
        if (status_of(ch) != 3'b000) model_mismatch($sformatf("channel %0d status %b after the stop", ch, status_of(ch)));
        if (deadline.exists(ch)) $fatal(1, "channel %0d stopped before its true loss was declared", ch);
      end else if (kind == "p") begin
        int ch, slot, value, int_len, sync, edge_count, status, lost;
        longint sample;
        int lost_before;
        int seen;
        code = $fscanf(vectors, "%d %d %d %d %d %d %d %d %d\n", ch, slot, sample, value, int_len, sync, edge_count,
                       status, lost);
        if (code != 9) $fatal(1, "unparsed prompt line after %0d prompts", prompts);
        chan_slot[ch] = slot;
        lost_before = all_lost_pulses;
        send_prompt(ch, sample, value, int_len, sync[0], edge_count);
        seen = all_lost_pulses - lost_before;
        prompts++;
        watchdog = cycle + 3000000;
        model_losses += lost;
        rtl_losses += seen;
        if (seen != 0) phase_losses[phase] = phase_losses[phase] + seen;
        if (seen != lost)
          model_mismatch($sformatf("channel %0d prompt %0d at sample %0d: %0d loss pulses, model %0d", ch, prompts,
                                   sample, seen, lost));
        if (status_of(ch) != 3'(status))
          model_mismatch($sformatf("channel %0d prompt %0d at sample %0d: status %b, model %b", ch, prompts, sample,
                                   status_of(ch), 3'(status)));
        if (deadline.exists(ch)) begin
          since[ch]++;
          if (seen != 0) begin
            $display("[tb] %s: channel %0d lost sync %0d prompts after the change", label, ch, since[ch]);
            deadline.delete(ch);
          end else if (since[ch] >= deadline[ch]) begin
            $fatal(1, "channel %0d: no loss within %0d prompts of the change", ch, deadline[ch]);
          end
        end
        if (prompts % 50000 == 0) $display("[tb] %s: %0d prompts, %0d losses", label, prompts, rtl_losses);
      end else begin
        $fatal(1, "unknown vector line '%s'", kind);
      end
    end
    $fclose(vectors);
    drain();
    cfg_sync = cfg_before;

    // Every expected record must have come out
    foreach (model_records[ch])
      if (model_records[ch].size() != 0) model_mismatch($sformatf("channel %0d: %0d records missing", ch,
                                                                  model_records[ch].size()));
    foreach (phase_losses[k]) $display("[tb] %s: phase %0d, %0d losses", label, k, phase_losses[k]);
    $display("[tb] %s: %0d prompts, %0d records, %0d symbols, %0d losses (model %0d), %0d mismatches", label, prompts,
             model_records_seen, model_symbols_seen, rtl_losses, model_losses, model_mismatches);
    $display("MEASURE sync_%s_prompts %0d", group, prompts);
    $display("MEASURE sync_%s_losses %0d", group, rtl_losses);
    if (model_mismatches != 0) $fatal(1, "%s: %0d mismatches with the model", label, model_mismatches);
  endtask

  // One group of tests when +test=<group> is given, all of them otherwise
  string only = "";

  function automatic bit selected(input string group);
    return only == "" || only == group || (group == "lowcn0" && only == "lowcn0_long");
  endfunction

  initial begin
    void'($value$plusargs("vec_dir=%s", vec_dir));
    void'($value$plusargs("test=%s", only));
    cfg_sync = (3'd2 << 26) | (7'd3 << 19) | (6'd12 << 12) | (4'(shift) << 8) | 6'd6;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    if (selected("bit_sync")) test_bit_sync();
    if (selected("moved_edge")) test_moved_edge();
    if (selected("ring_full")) test_ring_full();
    if (selected("secondary")) test_secondary();
    if (selected("secondary_data")) run_model_sequences("sec_data", "secondary_data", "secondary data");
    if (selected("lowcn0")) run_model_sequences("sync", "lowcn0", "low C/N0");
    if (selected("reset")) test_reset();

    $display("TEST PASSED");
    $finish;
  end

  task automatic test_bit_sync();
    $display("[tb] bit sync: channel 3 from signs, edge at period 7, 1 ms prompts");
    fine_flag[3] = 0;
    run_channel(3, 7, 0, 1400, 1, -1);
    drain();
    $display("[tb] bit sync: %0d records, %0d symbols on channel 3", records[3], symbols[3]);
    if (symbols[3] < 50) $fatal(1, "bit sync took too long: %0d symbols", symbols[3]);
    if (gaps[3] != 0) $fatal(1, "symbols missing on channel 3");

    $display("[tb] bit sync: channel 8 from signs with 4 ms prompts, edge at period 12");
    fine_flag[8] = 0;
    run_channel(8, 12, 0, 1600, 4, -1);
    drain();
    $display("[tb] bit sync: %0d symbols on channel 8", symbols[8]);
    if (symbols[8] < 40 || gaps[8] != 0) $fatal(1, "channel 8 symbols %0d gaps %0d", symbols[8], gaps[8]);

    $display("[tb] handover edge: channel 4, bitsync at period 33, edge at period 15");
    fine_flag[4] = 1;
    run_channel(4, 15, 0, 400, 1, 33);
    drain();
    $display("[tb] handover edge: %0d symbols on channel 4", symbols[4]);
    if (symbols[4] != 16 || gaps[4] != 0) $fatal(1, "channel 4 symbols %0d expected 16", symbols[4]);
    if (records[4] != 2) $fatal(1, "channel 4 records %0d expected 2", records[4]);

    $display("[tb] flush: stop channel 4 and channel 3");
    pulse_stop(4);
    pulse_stop(3);
    drain();
    if (symbols[4] != 18 || records[4] != 3) $fatal(1, "flush of channel 4: %0d symbols", symbols[4]);
    if (symbols[3] != next_number[3]) $fatal(1, "channel 3 flush incomplete");
    $display("[tb] flush: channel 4 partial record of 2 symbols, channel 3 ends at symbol %0d", symbols[3]);
  endtask

  task automatic test_moved_edge();

    $display("[tb] moved edge: channel 13 locks on edge 7, the edge moves to period 16 at period 416");
    fine_flag[13] = 0;
    lost_pulses = 0;
    run_moved_edge(13, 7, 16, 416, 2000);
    drain();
    $display("[tb] moved edge: %0d loss pulses, status %b, %0d symbols, %0d on the new edge", lost_pulses,
             status_of(13), symbols[13], new_grid_symbols[13]);
    if (new_grid_symbols[13] < 25)
      $fatal(1, "channel 13 delivered %0d symbols on the moved edge, expected at least 25", new_grid_symbols[13]);
    if (lost_pulses != 1) $fatal(1, "%0d sync loss pulses, expected 1", lost_pulses);
    if (status_of(13) != 3'b101) $fatal(1, "channel 13 status %b, expected bit sync held and loss seen", status_of(13));
    pulse_stop(13);
    drain();
    if (status_of(13) != 3'b000) $fatal(1, "channel 13 status %b after the stop", status_of(13));
    if (gaps[13] != 0) $fatal(1, "symbols missing on channel 13");
  endtask

  task automatic test_ring_full();

    $display("[tb] ring full: channel 5 with rec_ready low");
    fine_flag[5] = 1;
    rec_ready = 1'b0;
    run_channel(5, 3, 0, 900, 1, 23);
    if (drop_count[5*8+:8] == 0) $fatal(1, "no drops counted");
    if (drop_count[5*8+:8] != dropped_pulses) $fatal(1, "drop count %0d, pulses %0d", drop_count[5*8+:8],
                                                      dropped_pulses);
    $display("[tb] ring full: %0d symbols dropped with the ring full", drop_count[5*8+:8]);
    rec_ready = 1'b1;
    drain();
    if (symbols[5] != 32) $fatal(1, "FIFO held %0d symbols, expected 32", symbols[5]);
    run_channel(5, 3, 900, 1300, 1, -1);
    pulse_stop(5);
    drain();
    if (gaps[5] != drop_count[5*8+:8]) $fatal(1, "symbol gap %0d, drops %0d", gaps[5], drop_count[5*8+:8]);
    if (symbols[5] + drop_count[5*8+:8] != next_number[5]) $fatal(1, "symbols lost on channel 5");
    $display("[tb] ring full: %0d symbols delivered, gap equals the drop count", symbols[5]);
    rec_ready = 1'b1;
  endtask

  task automatic test_secondary();
    lost_pulses = 0;

    $display("[tb] secondary: 25-chip code from slot 12 on channel 6");
    cfg_sync = cfg_sync | (32'd1 << 18);
    repeat (100) @(negedge clk);
    start_secondary(6, 12, 9);
    repeat (700) step_secondary(6);
    pulse_stop(6);
    drain();
    $display("[tb] secondary: %0d symbols on channel 6", symbols[6]);
    if (symbols[6] < 24 || gaps[6] != 0) $fatal(1, "secondary symbols %0d gaps %0d", symbols[6], gaps[6]);

    $display("[tb] secondary: channel 11 on slot 12 (25 chips) and channel 12 on slot 21 (NH20), interleaved");
    start_secondary(11, 12, 3);
    start_secondary(12, 21, 14);
    repeat (700) begin
      step_secondary(11);
      step_secondary(12);
    end
    pulse_stop(11);
    pulse_stop(12);
    drain();
    $display("[tb] secondary: %0d symbols on channel 11, %0d on channel 12, fetches slot 12: %0d, slot 21: %0d",
             symbols[11], symbols[12], fetches[12], fetches[21]);
    if (symbols[11] < 22 || gaps[11] != 0) $fatal(1, "channel 11 symbols %0d gaps %0d", symbols[11], gaps[11]);
    if (symbols[12] < 30 || gaps[12] != 0) $fatal(1, "channel 12 symbols %0d gaps %0d", symbols[12], gaps[12]);
    if (fetches[21] == 0) $fatal(1, "slot 21 code never read");
    if (lost_pulses != 0) $fatal(1, "%0d sync loss pulses on clean secondary channels", lost_pulses);

    $display("[tb] secondary slip: channel 14 on slot 12 locks, then its code slips by 7 chips");
    start_secondary(14, 12, 20);
    repeat (300) step_secondary(14);
    if (status_of(14) != 3'b010) $fatal(1, "channel 14 status %b before the slip", status_of(14));
    jump_secondary(14, 7);
    repeat (700) step_secondary(14);
    drain();
    $display("[tb] secondary slip: %0d loss pulses, status %b, %0d symbols, %0d after the slip", lost_pulses,
             status_of(14), symbols[14], new_grid_symbols[14]);
    if (new_grid_symbols[14] < 18)
      $fatal(1, "channel 14 delivered %0d symbols after the slip, expected at least 18", new_grid_symbols[14]);
    if (lost_pulses != 1) $fatal(1, "%0d sync loss pulses after the slip, expected 1", lost_pulses);
    if (status_of(14) != 3'b110) $fatal(1, "channel 14 status %b, expected secondary sync held and loss seen",
                                         status_of(14));
    pulse_stop(14);
    drain();
    if (status_of(14) != 3'b000) $fatal(1, "channel 14 status %b after the stop", status_of(14));
  endtask

  task automatic test_reset();
    $display("[tb] reset: in the middle of channel 9 traffic");
    cfg_sync = cfg_sync & ~(32'd1 << 18);
    fine_flag[9] = 0;
    run_channel(9, 11, 0, 300, 1, -1);
    @(negedge clk);
    prompt_ch = 6'd9;
    prompt_sample = 48'd301000;
    prompt_i = AW'(AMP);
    prompt_valid = 1'b1;
    @(negedge clk);
    prompt_valid = 1'b0;
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (rec_valid || dropped || code_rd_req) $fatal(1, "outputs active in reset");
    end
    @(posedge clk);
    #1 rst_n = 1'b1;
    fine_flag[10] = 0;
    run_channel(10, 4, 0, 1000, 1, -1);
    drain();
    $display("[tb] reset: first prompt in the first cycle after reset, %0d symbols on channel 10", symbols[10]);
    if (symbols[10] < 16 || gaps[10] != 0) $fatal(1, "channel 10 symbols %0d gaps %0d", symbols[10], gaps[10]);
  endtask

endmodule
