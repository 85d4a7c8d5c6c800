// Tracking unit testbench


module tb_itz_trk;

  localparam int NCH = `ITZ_NUM_CH;
  localparam int CH_W = `ITZ_CH_W;
  localparam int NSMP = 180000;
  localparam int ACC_W = 28;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Front end model
  logic [47:0] smp_count;
  logic [7:0] samples[NSMP];
  logic [63:0] ring[512];
  logic ring_rd_en;
  logic [8:0] ring_rd_addr;
  logic [63:0] ring_rd_data;

  // Code service model
  logic [7:0] code_rd_req;
  logic [47:0] code_rd_slot;
  logic [95:0] code_rd_chip;
  logic [7:0] code_rd_ack;
  logic [127:0] code_rd_window;
  logic [12:0] code_rd_len;
  logic code_rd_boc;
  logic [6:0] code_rd_sec_len;
  logic chips[8*4096];
  int slot_len[8];
  int slot_boc[8];
  int slot_sec_len[8];
  logic [99:0] slot_sec_mask[8];

  // Lane commands
  logic cmd_valid;
  logic cmd_ready;
  logic [1:0] cmd_kind;
  logic [CH_W-1:0] cmd_ch;
  logic [3:0] cmd_gen;
  logic cmd_null;
  logic [11:0] cmd_mask;
  logic [1:0] cmd_mode;
  logic [5:0] cmd_slot;
  logic [4:0] cmd_int_len;
  logic [15:0] cmd_spacing;
  logic [63:0] cmd_carr_freq;
  logic [31:0] cmd_carr_rate;
  logic [31:0] cmd_carr_jerk;
  logic [31:0] cmd_carr_phase;
  logic [11:0] cmd_code_chip;
  logic [31:0] cmd_code_frac;
  logic [63:0] cmd_code_freq;
  logic [31:0] cmd_code_rate;
  logic [31:0] cmd_code_jerk;
  logic [6:0] cmd_sec_index;
  logic [47:0] cmd_start;

  // Dumps, stops, epoch
  logic dump_valid;
  logic dump_ready;
  logic [CH_W-1:0] dump_ch;
  logic [3:0] dump_gen;
  logic [1:0] dump_mode;
  logic [47:0] dump_sample;
  logic [279:0] dump_acc;
  logic [63:0] dump_code_frac;
  logic dump_boc;
  logic dump_epoch_next;
  logic stop_valid;
  logic [CH_W-1:0] stop_ch;
  logic [1:0] stop_reason;
  logic [NCH-1:0] chan_active;
  logic [63:0] slot_busy;
  logic [31:0] lane_busy_count;
  logic epoch_post_valid;
  logic [47:0] epoch_post_sample;
  logic epoch_mask_valid;
  logic [NCH-1:0] epoch_mask;
  logic latch_valid;
  logic [CH_W-1:0] latch_ch;
  logic latch_ok;
  logic latch_rd_en;
  logic [CH_W-1:0] latch_rd_ch;
  logic [191:0] latch_rd_data;

  // Both builds, one clocked at a time
  logic build_hd = 1'b1;
  wire clk_h = clk && build_hd;
  wire clk_t = clk && !build_hd;
  logic ring_rd_en_h;
  logic [8:0] ring_rd_addr_h;
  logic [7:0] code_rd_req_h;
  logic [47:0] code_rd_slot_h;
  logic [95:0] code_rd_chip_h;
  logic [63:0] slot_busy_h;
  logic cmd_ready_h;
  logic dump_valid_h;
  logic [CH_W-1:0] dump_ch_h;
  logic [3:0] dump_gen_h;
  logic [1:0] dump_mode_h;
  logic [47:0] dump_sample_h;
  logic [279:0] dump_acc_h;
  logic [63:0] dump_code_frac_h;
  logic dump_boc_h;
  logic dump_epoch_next_h;
  logic stop_valid_h;
  logic [CH_W-1:0] stop_ch_h;
  logic [1:0] stop_reason_h;
  logic [NCH-1:0] chan_active_h;
  logic [31:0] lane_busy_count_h;
  logic epoch_mask_valid_h;
  logic [NCH-1:0] epoch_mask_h;
  logic latch_valid_h;
  logic [CH_W-1:0] latch_ch_h;
  logic latch_ok_h;
  logic [191:0] latch_rd_data_h;
  logic ring_rd_en_t;
  logic [8:0] ring_rd_addr_t;
  logic [7:0] code_rd_req_t;
  logic [47:0] code_rd_slot_t;
  logic [95:0] code_rd_chip_t;
  logic [63:0] slot_busy_t;
  logic cmd_ready_t;
  logic dump_valid_t;
  logic [CH_W-1:0] dump_ch_t;
  logic [3:0] dump_gen_t;
  logic [1:0] dump_mode_t;
  logic [47:0] dump_sample_t;
  logic [279:0] dump_acc_t;
  logic [63:0] dump_code_frac_t;
  logic dump_boc_t;
  logic dump_epoch_next_t;
  logic stop_valid_t;
  logic [CH_W-1:0] stop_ch_t;
  logic [1:0] stop_reason_t;
  logic [NCH-1:0] chan_active_t;
  logic [31:0] lane_busy_count_t;
  logic epoch_mask_valid_t;
  logic [NCH-1:0] epoch_mask_t;
  logic latch_valid_t;
  logic [CH_W-1:0] latch_ch_t;
  logic latch_ok_t;
  logic [191:0] latch_rd_data_t;

  itz_trk #(
      .HIGH_DYNAMIC(1)
  ) dut_hd (
      .clk              (clk_h),
      .rst_n            (rst_n),
      .smp_count        (smp_count),
      .ring_rd_en       (ring_rd_en_h),
      .ring_rd_addr     (ring_rd_addr_h),
      .ring_rd_data     (ring_rd_data),
      .code_rd_req      (code_rd_req_h),
      .code_rd_slot     (code_rd_slot_h),
      .code_rd_chip     (code_rd_chip_h),
      .code_rd_ack      (code_rd_ack),
      .code_rd_window   (code_rd_window),
      .code_rd_len      (code_rd_len),
      .code_rd_boc      (code_rd_boc),
      .code_rd_sec_len  (code_rd_sec_len),
      .slot_busy        (slot_busy_h),
      .cmd_valid        (cmd_valid),
      .cmd_ready        (cmd_ready_h),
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
      .dump_valid       (dump_valid_h),
      .dump_ready       (dump_ready),
      .dump_ch          (dump_ch_h),
      .dump_gen         (dump_gen_h),
      .dump_mode        (dump_mode_h),
      .dump_sample      (dump_sample_h),
      .dump_acc         (dump_acc_h),
      .dump_code_frac   (dump_code_frac_h),
      .dump_boc         (dump_boc_h),
      .dump_epoch_next  (dump_epoch_next_h),
      .stop_valid       (stop_valid_h),
      .stop_ch          (stop_ch_h),
      .stop_reason      (stop_reason_h),
      .chan_active      (chan_active_h),
      .lane_busy_count  (lane_busy_count_h),
      .epoch_post_valid (epoch_post_valid),
      .epoch_post_sample(epoch_post_sample),
      .epoch_mask_valid (epoch_mask_valid_h),
      .epoch_mask       (epoch_mask_h),
      .latch_valid      (latch_valid_h),
      .latch_ch         (latch_ch_h),
      .latch_ok         (latch_ok_h),
      .latch_rd_en      (latch_rd_en),
      .latch_rd_ch      (latch_rd_ch),
      .latch_rd_data    (latch_rd_data_h)
  );

  itz_trk #(
      .HIGH_DYNAMIC(0)
  ) dut_td (
      .clk              (clk_t),
      .rst_n            (rst_n),
      .smp_count        (smp_count),
      .ring_rd_en       (ring_rd_en_t),
      .ring_rd_addr     (ring_rd_addr_t),
      .ring_rd_data     (ring_rd_data),
      .code_rd_req      (code_rd_req_t),
      .code_rd_slot     (code_rd_slot_t),
      .code_rd_chip     (code_rd_chip_t),
      .code_rd_ack      (code_rd_ack),
      .code_rd_window   (code_rd_window),
      .code_rd_len      (code_rd_len),
      .code_rd_boc      (code_rd_boc),
      .code_rd_sec_len  (code_rd_sec_len),
      .slot_busy        (slot_busy_t),
      .cmd_valid        (cmd_valid),
      .cmd_ready        (cmd_ready_t),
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
      .dump_valid       (dump_valid_t),
      .dump_ready       (dump_ready),
      .dump_ch          (dump_ch_t),
      .dump_gen         (dump_gen_t),
      .dump_mode        (dump_mode_t),
      .dump_sample      (dump_sample_t),
      .dump_acc         (dump_acc_t),
      .dump_code_frac   (dump_code_frac_t),
      .dump_boc         (dump_boc_t),
      .dump_epoch_next  (dump_epoch_next_t),
      .stop_valid       (stop_valid_t),
      .stop_ch          (stop_ch_t),
      .stop_reason      (stop_reason_t),
      .chan_active      (chan_active_t),
      .lane_busy_count  (lane_busy_count_t),
      .epoch_post_valid (epoch_post_valid),
      .epoch_post_sample(epoch_post_sample),
      .epoch_mask_valid (epoch_mask_valid_t),
      .epoch_mask       (epoch_mask_t),
      .latch_valid      (latch_valid_t),
      .latch_ch         (latch_ch_t),
      .latch_ok         (latch_ok_t),
      .latch_rd_en      (latch_rd_en),
      .latch_rd_ch      (latch_rd_ch),
      .latch_rd_data    (latch_rd_data_t)
  );

  assign ring_rd_en = build_hd ? ring_rd_en_h : ring_rd_en_t;
  assign ring_rd_addr = build_hd ? ring_rd_addr_h : ring_rd_addr_t;
  assign code_rd_req = build_hd ? code_rd_req_h : code_rd_req_t;
  assign code_rd_slot = build_hd ? code_rd_slot_h : code_rd_slot_t;
  assign code_rd_chip = build_hd ? code_rd_chip_h : code_rd_chip_t;
  assign slot_busy = build_hd ? slot_busy_h : slot_busy_t;
  assign cmd_ready = build_hd ? cmd_ready_h : cmd_ready_t;
  assign dump_valid = build_hd ? dump_valid_h : dump_valid_t;
  assign dump_ch = build_hd ? dump_ch_h : dump_ch_t;
  assign dump_gen = build_hd ? dump_gen_h : dump_gen_t;
  assign dump_mode = build_hd ? dump_mode_h : dump_mode_t;
  assign dump_sample = build_hd ? dump_sample_h : dump_sample_t;
  assign dump_acc = build_hd ? dump_acc_h : dump_acc_t;
  assign dump_code_frac = build_hd ? dump_code_frac_h : dump_code_frac_t;
  assign dump_boc = build_hd ? dump_boc_h : dump_boc_t;
  assign dump_epoch_next = build_hd ? dump_epoch_next_h : dump_epoch_next_t;
  assign stop_valid = build_hd ? stop_valid_h : stop_valid_t;
  assign stop_ch = build_hd ? stop_ch_h : stop_ch_t;
  assign stop_reason = build_hd ? stop_reason_h : stop_reason_t;
  assign chan_active = build_hd ? chan_active_h : chan_active_t;
  assign lane_busy_count = build_hd ? lane_busy_count_h : lane_busy_count_t;
  assign epoch_mask_valid = build_hd ? epoch_mask_valid_h : epoch_mask_valid_t;
  assign epoch_mask = build_hd ? epoch_mask_h : epoch_mask_t;
  assign latch_valid = build_hd ? latch_valid_h : latch_valid_t;
  assign latch_ch = build_hd ? latch_ch_h : latch_ch_t;
  assign latch_ok = build_hd ? latch_ok_h : latch_ok_t;
  assign latch_rd_data = build_hd ? latch_rd_data_h : latch_rd_data_t;

  // Scenario settings
  string vec_dir;
  string scen;
  int strobe;
  int smp_total;
  int hold_from;
  int hold_to;
  int delay_max;
  bit running;
  longint cycle;
  int strobe_count;
  int errors;

  // Scenario commands
  typedef struct {
    int at;
    int kind;
    int ch;
    int mode;
    int slot;
    int int_len;
    int spacing;
    longint unsigned carr_freq;
    int unsigned carr_rate;
    int unsigned carr_jerk;
    int unsigned carr_phase;
    int code_chip;
    int unsigned code_frac;
    longint unsigned code_freq;
    int unsigned code_rate;
    int unsigned code_jerk;
    int sec;
    longint unsigned start;
  } cmd_t;

  typedef struct {
    int ch;
    int inc;
    int index;
    int after_smp;
    int mask;
    int mode;
    int slot;
    int int_len;
    int spacing;
    longint unsigned carr_freq;
    int unsigned carr_rate;
    int unsigned carr_jerk;
    int unsigned carr_phase;
    int code_chip;
    int unsigned code_frac;
    longint unsigned code_freq;
    int unsigned code_rate;
    int unsigned code_jerk;
    int sec;
  } upd_t;

  typedef struct {
    int ch;
    int inc;
    int index;
    int required;
    longint unsigned sample;
    longint unsigned frac;
    int mode;
    int boc;
    int epoch;
    int acc[10];
  } dump_t;

  typedef struct {
    upd_t u;
    int gen;
    int is_null;
    longint ready_cycle;
    int after_smp;
  } pend_t;

  cmd_t scen_cmds[$];
  upd_t scripted[$];
  dump_t expected[$];
  int exp_q[NCH*4][$];
  pend_t pending[$];
  int exp_stop_reason[NCH];
  int got_stops[NCH];
  int epoch_at;
  int epoch_offset;
  logic [NCH-1:0] exp_mask;
  int exp_latch_ok[NCH];
  int unsigned exp_latch_frac[NCH];
  int exp_latch_chip[NCH];
  int exp_latch_sec[NCH];
  int unsigned exp_latch_phase[NCH];
  int unsigned exp_latch_cycles[NCH];
  longint unsigned exp_latch_freq[NCH];
  int latch_seen[NCH];
  bit epoch_done;
  bit mask_seen;

  // Channel mirror
  int gen_mirror[NCH];
  int inc_count[NCH];
  int inc_of_gen[NCH][16];
  bit active_mirror[NCH];
  int dumps_seen;

  // Load one scenario
  task automatic load_scenario(string name);
    int fd;
    int code;
    string path;
    string kind;
    cmd_t c;
    upd_t u;
    dump_t d;
    int ch;
    int reason;
    path = {vec_dir, "/", name, "/"};
    fd = $fopen({path, "cfg.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %scfg.txt", path);
    code = $fscanf(fd, "%d %d %d %d %d", strobe, smp_total, hold_from, hold_to, delay_max);
    if (code != 5) $fatal(1, "bad cfg.txt");
    $fclose(fd);

    scen_cmds.delete();
    epoch_at = -1;
    fd = $fopen({path, "cmds.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open cmds.txt");
    forever begin
      code = $fscanf(fd, "%d %s", c.at, kind);
      if (code != 2) $fatal(1, "bad cmds.txt line");
      if (c.at < 0) break;
      if (kind == "S") begin
        c.kind = 1;
        code = $fscanf(fd, "%d %d %d %d %d %h %h %h %h %d %h %h %h %h %d %d", c.ch, c.mode, c.slot,
                       c.int_len, c.spacing, c.carr_freq, c.carr_rate, c.carr_jerk, c.carr_phase,
                       c.code_chip, c.code_frac, c.code_freq, c.code_rate, c.code_jerk, c.sec,
                       c.start);
        if (code != 16) $fatal(1, "bad start line");
        scen_cmds.push_back(c);
      end else if (kind == "T") begin
        c.kind = 3;
        code = $fscanf(fd, "%d", c.ch);
        scen_cmds.push_back(c);
      end else if (kind == "E") begin
        code = $fscanf(fd, "%d", epoch_offset);
        epoch_at = c.at;
      end else begin
        $fatal(1, "unknown command %s", kind);
      end
    end
    $fclose(fd);

    scripted.delete();
    fd = $fopen({path, "updates.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open updates.txt");
    forever begin
      code = $fscanf(fd, "%d", u.ch);
      if (code != 1) $fatal(1, "bad updates.txt");
      if (u.ch < 0) break;
      code = $fscanf(fd, "%d %d %d %h %d %d %d %d %h %h %h %h %d %h %h %h %h %d", u.inc, u.index,
                     u.after_smp, u.mask, u.mode, u.slot, u.int_len, u.spacing, u.carr_freq,
                     u.carr_rate, u.carr_jerk, u.carr_phase, u.code_chip, u.code_frac,
                     u.code_freq, u.code_rate, u.code_jerk, u.sec);
      if (code != 18) $fatal(1, "bad update line");
      scripted.push_back(u);
    end
    $fclose(fd);

    expected.delete();
    for (int k = 0; k < NCH * 4; k++) exp_q[k].delete();
    fd = $fopen({path, "exp_dumps.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open exp_dumps.txt");
    forever begin
      code = $fscanf(fd, "%d", d.ch);
      if (code != 1) $fatal(1, "bad exp_dumps.txt");
      if (d.ch < 0) break;
      code = $fscanf(fd, "%d %d %d %d %h %d %d %d", d.inc, d.index, d.required, d.sample, d.frac,
                     d.mode, d.boc, d.epoch);
      if (code != 8) $fatal(1, "bad dump line");
      for (int k = 0; k < 10; k++) begin
        code = $fscanf(fd, "%d", d.acc[k]);
        if (code != 1) $fatal(1, "bad dump accumulator");
      end
      expected.push_back(d);
      exp_q[d.ch*4+d.inc].push_back(expected.size() - 1);
    end
    $fclose(fd);

    for (int k = 0; k < NCH; k++) begin
      exp_stop_reason[k] = -1;
      got_stops[k] = 0;
      exp_latch_ok[k] = -1;
      latch_seen[k] = 0;
    end
    fd = $fopen({path, "exp_stops.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open exp_stops.txt");
    forever begin
      code = $fscanf(fd, "%d %d", ch, reason);
      if (code != 2) $fatal(1, "bad exp_stops.txt");
      if (ch < 0) break;
      exp_stop_reason[ch] = reason;
    end
    $fclose(fd);

    fd = $fopen({path, "exp_latch.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open exp_latch.txt");
    code = $fscanf(fd, "%h", exp_mask);
    forever begin
      code = $fscanf(fd, "%d", ch);
      if (code != 1) $fatal(1, "bad exp_latch.txt");
      if (ch < 0) break;
      code = $fscanf(fd, "%d %d %d %d %d %d %h", exp_latch_ok[ch], exp_latch_frac[ch],
                     exp_latch_chip[ch], exp_latch_sec[ch], exp_latch_phase[ch],
                     exp_latch_cycles[ch], exp_latch_freq[ch]);
      if (code != 7) $fatal(1, "bad latch line");
    end
    $fclose(fd);
    $display("[trk] %s: loaded %0d commands, %0d expected dumps, strobe every %0d cycles, %0d samples",
             name, scen_cmds.size(), expected.size(), strobe, smp_total);
  endtask

  // Front end strobes and ring writes
  always @(posedge clk) begin
    if (!rst_n) begin
      smp_count <= 48'd0;
      strobe_count <= 0;
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (running && smp_count < 48'(smp_total)) begin
        if (strobe_count == strobe - 1) begin
          strobe_count <= 0;
          ring[smp_count[11:3]][8*smp_count[2:0]+:8] <= samples[smp_count];
          smp_count <= smp_count + 48'd1;
        end else begin
          strobe_count <= strobe_count + 1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (ring_rd_en) ring_rd_data <= ring[ring_rd_addr];
  end

  // Code read service with a random response delay
  int code_busy_lane;
  int code_wait;
  int code_next;
  always @(posedge clk) begin
    code_rd_ack <= 8'd0;
    if (!rst_n) begin
      code_busy_lane <= -1;
      code_next <= 0;
    end else if (code_busy_lane < 0) begin
      int pick;
      pick = -1;
      for (int k = 0; k < 8; k++) begin
        if (pick < 0 && code_rd_req[(code_next+k)%8] && code_rd_ack[(code_next+k)%8] == 1'b0)
          pick = (code_next + k) % 8;
      end
      if (pick >= 0) begin
        code_busy_lane <= pick;
        code_wait <= 1 + $urandom_range(0, 5);
        code_next <= (pick + 1) % 8;
      end
    end else if (code_wait > 1) begin
      code_wait <= code_wait - 1;
    end else begin
      int slot;
      int chip;
      slot = code_rd_slot[6*code_busy_lane+:6];
      chip = code_rd_chip[12*code_busy_lane+:12];
      if (!code_rd_req[code_busy_lane]) $fatal(1, "code request dropped before ack");
      for (int k = 0; k < 128; k++) code_rd_window[k] <= chips[slot*4096+(chip+k)%slot_len[slot]];
      code_rd_len <= 13'(slot_len[slot]);
      code_rd_boc <= slot_boc[slot][0];
      code_rd_sec_len <= 7'(slot_sec_len[slot]);
      code_rd_ack[code_busy_lane] <= 1'b1;
      code_busy_lane <= -1;
    end
  end

  // Command driver: scenario commands first, then loop updates
  int cmd_source;
  int cmd_pend_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
      cmd_source <= 0;
    end else if (cmd_valid && cmd_ready) begin
      if (cmd_kind == 2'd1) begin
        gen_mirror[cmd_ch] = (gen_mirror[cmd_ch] + 1) % 16;
        inc_of_gen[cmd_ch][gen_mirror[cmd_ch]] = inc_count[cmd_ch];
        inc_count[cmd_ch]++;
        active_mirror[cmd_ch] = 1'b1;
      end
      cmd_valid <= 1'b0;
    end else if (!cmd_valid && running) begin
      if (scen_cmds.size() > 0 && longint'(smp_count) >= scen_cmds[0].at) begin
        cmd_t c;
        c = scen_cmds.pop_front();
        cmd_valid <= 1'b1;
        cmd_kind <= 2'(c.kind);
        cmd_ch <= CH_W'(c.ch);
        cmd_gen <= 4'd0;
        cmd_null <= 1'b0;
        cmd_mask <= 12'd0;
        cmd_mode <= 2'(c.mode);
        cmd_slot <= 6'(c.slot);
        cmd_int_len <= 5'(c.int_len);
        cmd_spacing <= 16'(c.spacing);
        cmd_carr_freq <= c.carr_freq;
        cmd_carr_rate <= c.carr_rate;
        cmd_carr_jerk <= c.carr_jerk;
        cmd_carr_phase <= c.carr_phase;
        cmd_code_chip <= 12'(c.code_chip);
        cmd_code_frac <= c.code_frac;
        cmd_code_freq <= c.code_freq;
        cmd_code_rate <= c.code_rate;
        cmd_code_jerk <= c.code_jerk;
        cmd_sec_index <= 7'(c.sec);
        cmd_start <= 48'(c.start);
      end else begin
        int pick;
        pick = -1;
        for (int k = 0; k < pending.size(); k++) begin
          if (pick < 0 && cycle >= pending[k].ready_cycle &&
              longint'(smp_count) >= pending[k].after_smp) pick = k;
        end
        if (pick >= 0) begin
          pend_t p;
          p = pending[pick];
          pending.delete(pick);
          cmd_valid <= 1'b1;
          cmd_kind <= 2'd2;
          cmd_ch <= CH_W'(p.u.ch);
          cmd_gen <= 4'(p.gen);
          cmd_null <= 1'(p.is_null);
          cmd_mask <= 12'(p.u.mask);
          cmd_mode <= 2'(p.u.mode);
          cmd_slot <= 6'(p.u.slot);
          cmd_int_len <= 5'(p.u.int_len);
          cmd_spacing <= 16'(p.u.spacing);
          cmd_carr_freq <= p.u.carr_freq;
          cmd_carr_rate <= p.u.carr_rate;
          cmd_carr_jerk <= p.u.carr_jerk;
          cmd_carr_phase <= p.u.carr_phase;
          cmd_code_chip <= 12'(p.u.code_chip);
          cmd_code_frac <= p.u.code_frac;
          cmd_code_freq <= p.u.code_freq;
          cmd_code_rate <= p.u.code_rate;
          cmd_code_jerk <= p.u.code_jerk;
          cmd_sec_index <= 7'(p.u.sec);
          cmd_start <= 48'd0;
        end
      end
    end
  end

  // Dump path: loop-engine stub with scripted updates
  always @(posedge clk) begin
    if (!rst_n) begin
      dump_ready <= 1'b0;
    end else begin
      dump_ready <= running && !(longint'(smp_count) >= hold_from && longint'(smp_count) < hold_to) &&
          ($urandom_range(0, 9) != 0);
    end
  end

  always @(posedge clk) begin
    if (rst_n && dump_valid && dump_ready) begin
      int ch;
      int inc;
      int key;
      int found;
      pend_t p;
      ch = dump_ch;
      // A mode change moves the generation on without a start or stop
      if (inc_of_gen[ch][dump_gen] < 0 && int'(dump_gen) == (gen_mirror[ch] + 1) % 16 &&
          inc_count[ch] > 0) begin
        gen_mirror[ch] = int'(dump_gen);
        inc_of_gen[ch][dump_gen] = inc_count[ch] - 1;
        $display("[trk] %s: ch %0d generation %0d after a mode change", scen, ch, dump_gen);
      end
      inc = inc_of_gen[ch][dump_gen];
      if (inc < 0) inc = 3;
      key = ch * 4 + inc;
      dumps_seen++;
      if (exp_q[key].size() == 0) begin
        $display("MISMATCH %s: unexpected dump ch %0d gen %0d sample %0d", scen, ch, dump_gen,
                 dump_sample);
        errors++;
      end else begin
        dump_t e;
        e = expected[exp_q[key].pop_front()];
        if (dump_sample != 48'(e.sample) || dump_code_frac != e.frac || dump_mode != 2'(e.mode) ||
            dump_boc != 1'(e.boc) || dump_epoch_next != 1'(e.epoch)) begin
          $display("MISMATCH %s: ch %0d dump %0d state: sample %0d/%0d frac %0h/%0h mode %0d/%0d boc %0d/%0d epoch %0d/%0d",
                   scen, ch, e.index, dump_sample, e.sample, dump_code_frac, e.frac, dump_mode,
                   e.mode, dump_boc, e.boc, dump_epoch_next, e.epoch);
          errors++;
        end
        for (int k = 0; k < 10; k++) begin
          if (dump_acc[ACC_W*k+:ACC_W] != 28'(e.acc[k])) begin
            $display("MISMATCH %s: ch %0d dump %0d acc %0d: %0d expected %0d", scen, ch, e.index,
                     k, $signed(dump_acc[ACC_W*k+:ACC_W]), e.acc[k]);
            errors++;
          end
        end
        found = 0;
        p.u.ch = ch;
        p.u.mask = 0;
        p.after_smp = 0;
        p.is_null = 1;
        foreach (scripted[k]) begin
          if (scripted[k].ch == ch && scripted[k].inc == inc && scripted[k].index == e.index) begin
            p.u = scripted[k];
            p.after_smp = scripted[k].after_smp;
            p.is_null = (scripted[k].mask == 0);
            found = 1;
          end
        end
        if (!found) begin
          p.u = '{default: 0};
          p.u.ch = ch;
        end
        p.gen = dump_gen;
        p.ready_cycle = cycle + $urandom_range(0, delay_max);
        pending.push_back(p);
      end
      if (errors > 20) $fatal(1, "too many mismatches");
    end
  end

  // Stops
  always @(posedge clk) begin
    if (rst_n && stop_valid) begin
      $display("[trk] %s: smp %0d stop ch %0d reason %0d", scen, smp_count, stop_ch, stop_reason);
      got_stops[stop_ch]++;
      if (exp_stop_reason[stop_ch] != int'(stop_reason)) begin
        $display("MISMATCH %s: stop ch %0d reason %0d, expected %0d", scen, stop_ch, stop_reason,
                 exp_stop_reason[stop_ch]);
        errors++;
      end
      if (active_mirror[stop_ch]) begin
        gen_mirror[stop_ch] = (gen_mirror[stop_ch] + 1) % 16;
        active_mirror[stop_ch] = 1'b0;
      end
    end
  end

  // Epoch post and latch results
  always @(posedge clk) begin
    epoch_post_valid <= 1'b0;
    if (rst_n && running && epoch_at >= 0 && smp_count == 48'(epoch_at) && !epoch_done &&
        !mask_seen && !epoch_post_valid) begin
      epoch_post_valid <= 1'b1;
      epoch_post_sample <= 48'(epoch_at + epoch_offset);
      epoch_done <= 1'b1;
    end
    if (rst_n && epoch_mask_valid) begin
      mask_seen <= 1'b1;
      $display("[trk] %s: epoch mask %h", scen, epoch_mask);
      if (epoch_mask != exp_mask) begin
        $display("MISMATCH %s: epoch mask %h expected %h", scen, epoch_mask, exp_mask);
        errors++;
      end
    end
    if (rst_n && latch_valid) begin
      latch_seen[latch_ch]++;
      if (exp_latch_ok[latch_ch] != int'(latch_ok)) begin
        $display("MISMATCH %s: latch ch %0d ok %0d expected %0d", scen, latch_ch, latch_ok,
                 exp_latch_ok[latch_ch]);
        errors++;
      end
    end
  end

  task automatic check_latches();
    for (int ch = 0; ch < NCH; ch++) begin
      if (exp_latch_ok[ch] < 0) continue;
      if (latch_seen[ch] != 1) begin
        $display("MISMATCH %s: ch %0d latch reported %0d times", scen, ch, latch_seen[ch]);
        errors++;
      end
      if (exp_latch_ok[ch] == 1) begin
        @(negedge clk);
        latch_rd_en = 1'b1;
        latch_rd_ch = CH_W'(ch);
        @(negedge clk);
        latch_rd_en = 1'b0;
        @(negedge clk);
        if (latch_rd_data[31:0] != exp_latch_frac[ch] || latch_rd_data[43:32] != 12'(exp_latch_chip[ch]) ||
            latch_rd_data[50:44] != 7'(exp_latch_sec[ch]) || latch_rd_data[95:64] != exp_latch_phase[ch] ||
            latch_rd_data[127:96] != exp_latch_cycles[ch] || latch_rd_data[191:128] != exp_latch_freq[ch]) begin
          $display("MISMATCH %s: latch ch %0d data %h", scen, ch, latch_rd_data);
          errors++;
        end else begin
          $display("[trk] %s: latch ch %0d matches the model (chip %0d, cycles %0d)", scen, ch,
                   exp_latch_chip[ch], exp_latch_cycles[ch]);
        end
      end
    end
  endtask

  // Run one scenario
  task automatic run_scenario(string name, int abort_at);
    longint limit;
    longint busy_start;
    longint cycle_start;
    int left;
    int report;
    scen = name;
    load_scenario(name);
    build_hd = (name != "terrestrial");
    rst_n = 1'b0;
    running = 1'b0;
    pending.delete();
    for (int k = 0; k < NCH; k++) begin
      gen_mirror[k] = 0;
      inc_count[k] = 0;
      for (int g = 0; g < 16; g++) inc_of_gen[k][g] = -1;
      active_mirror[k] = 1'b0;
    end
    epoch_done = 1'b0;
    mask_seen = 1'b0;
    dumps_seen = 0;
    latch_rd_en = 1'b0;
    latch_rd_ch = 6'd0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    running = 1'b1;
    limit = longint'(smp_total) * strobe + 200000;
    report = 20000;
    busy_start = -1;
    cycle_start = 0;
    while (smp_count < 48'(smp_total)) begin
      @(posedge clk);
      if (cycle > limit) $fatal(1, "watchdog: %s stuck at sample %0d", name, smp_count);
      if (smp_count == 48'(report)) begin
        $display("[trk] %s: sample %0d, %0d dumps checked, %0d errors", name, smp_count,
                 dumps_seen, errors);
        report += 20000;
      end
      if (abort_at > 0 && smp_count == 48'(abort_at)) begin
        int running_channels;
        running_channels = $countones(chan_active);
        rst_n = 1'b0;
        running = 1'b0;
        repeat (3) @(posedge clk);
        #0;
        if (dump_valid || stop_valid || latch_valid || epoch_mask_valid || chan_active != '0 ||
            code_rd_req != 8'd0 || ring_rd_en || lane_busy_count != 32'd0) begin
          $display("MISMATCH %s: outputs not idle in reset", name);
          errors++;
        end
        $display("[trk] %s: reset at sample %0d with %0d channels running, outputs idle", name,
                 abort_at, running_channels);
        if (errors != 0) $fatal(1, "reset check failed");
        return;
      end
      if (busy_start < 0 && smp_count == 48'd10000) begin
        busy_start = lane_busy_count;
        cycle_start = cycle;
      end
    end
    if (name == "fullload") begin
      real occupancy;
      occupancy = 100.0 * real'(longint'(lane_busy_count) - busy_start) /
          (8.0 * real'(cycle - cycle_start));
      $display("MEASURE lane_occupancy %0.2f", occupancy);
      if (occupancy > 52.0) begin
        $display("MISMATCH fullload: lane occupancy %0.2f %% above the 52 %% budget", occupancy);
        errors++;
      end
    end
    repeat (20000) @(posedge clk);
    running = 1'b0;
    left = 0;
    for (int k = 0; k < NCH * 4; k++) begin
      foreach (exp_q[k][j]) begin
        if (expected[exp_q[k][j]].required != 0) left++;
      end
    end
    if (left != 0) begin
      $display("MISMATCH %s: %0d required dumps never arrived", name, left);
      errors++;
    end
    for (int k = 0; k < NCH; k++) begin
      if (exp_stop_reason[k] >= 0 && got_stops[k] != 1) begin
        $display("MISMATCH %s: ch %0d stopped %0d times, expected once", name, k, got_stops[k]);
        errors++;
      end
      if (exp_stop_reason[k] < 0 && got_stops[k] != 0) begin
        $display("MISMATCH %s: ch %0d stopped unexpectedly", name, k);
        errors++;
      end
    end
    if (epoch_at >= 0) begin
      if (!mask_seen) begin
        $display("MISMATCH %s: no epoch mask", name);
        errors++;
      end
      check_latches();
    end
    $display("[trk] %s: done, %0d dumps checked, %0d errors", name, dumps_seen, errors);
    if (errors != 0) $fatal(1, "scenario %s failed", name);
  endtask

  initial begin
    int fd;
    int code;
    string only;
    errors = 0;
    running = 1'b0;
    epoch_at = -1;
    if (!$value$plusargs("vec_dir=%s", vec_dir)) vec_dir = ".";
    $readmemh({vec_dir, "/samples.txt"}, samples);
    $readmemb({vec_dir, "/chips.txt"}, chips);
    fd = $fopen({vec_dir, "/slots.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open slots.txt");
    for (int k = 0; k < 8; k++) begin
      code = $fscanf(fd, "%d %d %d %h", slot_len[k], slot_boc[k], slot_sec_len[k], slot_sec_mask[k]);
      if (code != 4) $fatal(1, "bad slots.txt");
    end
    $fclose(fd);
    if (!$value$plusargs("test=%s", only)) only = "";
    if (only != "") $display("[trk] running scenario %s only", only);
    if (only == "" || only == "corr") run_scenario("corr", 0);
    if (only == "" || only == "secedge") run_scenario("secedge", 0);
    if (only == "" || only == "quarter") run_scenario("quarter", 0);
    if (only == "" || only == "control") run_scenario("control", 0);
    if (only == "" || only == "overrun") run_scenario("overrun", 0);
    if (only == "" || only == "misc") run_scenario("misc", 0);
    if (only == "" || only == "terrestrial") run_scenario("terrestrial", 0);
    if (only == "" || only == "fullload") begin
      run_scenario("fullload", 20000);
      run_scenario("fullload", 0);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
