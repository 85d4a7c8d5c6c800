// Code memory testbench

`timescale 1ns / 1ps

module tb_itz_code;

  localparam int NUM_CLIENTS = 10;
  localparam int NUM_SLOTS = 64;
  localparam int MAX_COMMANDS = 1024;
  localparam int LATENCY_BOUND = 56;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int READS_PER_CLIENT = 400;
  localparam int BURST_ROUNDS = 20;

  // Published first ten chips of the generated PRNs
  localparam logic [9:0] PRN1_FIRST = 10'o1440;
  localparam logic [9:0] PRN24_FIRST = 10'o1706;
  localparam logic [9:0] PRN7_FIRST = 10'o1131;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;

  logic                      wr_valid = 1'b0;
  logic [               2:0] wr_kind = '0;
  logic [               5:0] wr_slot = '0;
  logic [               6:0] wr_index = '0;
  logic [              31:0] wr_data = '0;
  wire                       wr_ack;
  wire                       wr_err;
  wire                       gen_busy;
  logic [              63:0] slot_busy_trk = '0;
  logic                      search_busy = 1'b0;
  logic [               5:0] search_slot = '0;
  logic [   NUM_CLIENTS-1:0] rd_req = '0;
  logic [ NUM_CLIENTS*6-1:0] rd_slot = '0;
  logic [NUM_CLIENTS*12-1:0] rd_chip = '0;
  wire  [   NUM_CLIENTS-1:0] rd_ack;
  wire  [             127:0] rd_window;
  wire  [              12:0] rd_len;
  wire                       rd_boc;
  wire  [               6:0] rd_sec_len;
  wire  [              99:0] rd_sec_mask;

  itz_code #(
      .NUM_CLIENTS(NUM_CLIENTS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (wr_valid),
      .wr_kind      (wr_kind),
      .wr_slot      (wr_slot),
      .wr_index     (wr_index),
      .wr_data      (wr_data),
      .wr_ack       (wr_ack),
      .wr_err       (wr_err),
      .gen_busy     (gen_busy),
      .slot_busy_trk(slot_busy_trk),
      .search_busy  (search_busy),
      .search_slot  (search_slot),
      .rd_req       (rd_req),
      .rd_slot      (rd_slot),
      .rd_chip      (rd_chip),
      .rd_ack       (rd_ack),
      .rd_window    (rd_window),
      .rd_len       (rd_len),
      .rd_boc       (rd_boc),
      .rd_sec_len   (rd_sec_len),
      .rd_sec_mask  (rd_sec_mask)
  );

  always #1 clk = ~clk;

  // Vectors from the model
  logic [31:0] cmd_mem[0:MAX_COMMANDS*8-1];
  logic [31:0] info_mem[0:NUM_SLOTS*7-1];
  logic [63:0] words_mem[0:NUM_SLOTS*64-1];
  logic [31:0] meta_mem[0:1];
  string vec_dir;

  int unsigned cycle = 0;
  int max_latency = 0;
  int max_write_latency = 0;
  int reads_checked = 0;
  int clients_done = 0;
  bit reads_enabled = 1'b0;
  bit burst_mode = 1'b0;
  int slot_list[$];

  // Step to just after the next rising edge, so inputs never race the design
  task automatic tick();
    @(posedge clk);
    #0.1;
  endtask

  // Longest generator run
  int gen_cycles = 0;
  int max_gen_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n || !gen_busy) gen_cycles <= 0;
    else gen_cycles <= gen_cycles + 1;
    if (gen_cycles + 1 > max_gen_cycles && gen_busy && rst_n) max_gen_cycles <= gen_cycles + 1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // Expected window from the slot image
  function automatic logic [127:0] expected_window(int slot, int chip);
    logic [127:0] window;
    int length = int'(info_mem[slot*7]);
    int index;
    for (int k = 0; k < 128; k++) begin
      index = (chip + k) % length;
      window[k] = words_mem[slot*64+index/64][index%64];
    end
    return window;
  endfunction

  function automatic logic [99:0] expected_mask(int slot);
    return {info_mem[slot*7+6][3:0], info_mem[slot*7+5], info_mem[slot*7+4], info_mem[slot*7+3]};
  endfunction

  // Every mask bit is defined, pieces never written read as zero
  function automatic bit mask_matches(int slot, logic [99:0] mask);
    return mask === expected_mask(slot);
  endfunction

  // A slot of length zero answers with zero chips and attributes
  task automatic check_empty_slot(int slot, int chip, string when);
    rd_slot[5:0] = slot[5:0];
    rd_chip[11:0] = chip[11:0];
    rd_req[0] = 1'b1;
    do tick(); while (!rd_ack[0]);
    if (rd_window !== '0 || rd_len !== '0 || rd_sec_len !== '0 || rd_sec_mask !== '0)
      $fatal(1, "%s: slot %0d chip %0d of length zero gives window %h mask %h", when, slot, chip, rd_window,
             rd_sec_mask);
    tick();
    rd_req[0] = 1'b0;
    tick();
  endtask

  // Issue one load command and check its answer
  task automatic run_command(int n);
    int kind = int'(cmd_mem[n*8]);
    int slot = int'(cmd_mem[n*8+1]);
    bit expect_err = cmd_mem[n*8+4][0];
    int trk = int'(cmd_mem[n*8+5]);
    int waited = 0;
    bit generator_before = gen_busy;
    slot_busy_trk = (trk < 64) ? (64'd1 << trk) : 64'd0;
    search_busy   = cmd_mem[n*8+6][0];
    search_slot   = cmd_mem[n*8+7][5:0];
    wr_kind       = kind[2:0];
    wr_slot       = slot[5:0];
    wr_index      = cmd_mem[n*8+2][6:0];
    wr_data       = cmd_mem[n*8+3];
    wr_valid      = 1'b1;
    do begin
      tick();
      waited++;
      if (waited > 2000) $fatal(1, "command %0d: no wr_ack", n);
    end while (!wr_ack);
    if (wr_err !== expect_err)
      $fatal(
          1,
          "command %0d kind %0d slot %0d: wr_err %0b, expected %0b",
          n,
          kind,
          slot,
          wr_err,
          expect_err
      );
    if (gen_busy && kind != 2) $fatal(1, "command %0d acknowledged while the generator runs", n);
    if (!generator_before && waited > max_write_latency) max_write_latency = waited;
    tick();
    wr_valid      = 1'b0;
    slot_busy_trk = '0;
    search_busy   = 1'b0;
  endtask

  // Read clients
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client
    initial begin
      int slot;
      int chip;
      int length;
      int start;
      int latency;
      int count = 0;
      wait (reads_enabled);
      while (count < READS_PER_CLIENT + BURST_ROUNDS) begin
        if (count == READS_PER_CLIENT) wait (burst_mode);
        if (!burst_mode) repeat ($urandom_range(0, 30)) tick();
        slot   = slot_list[$urandom_range(0, slot_list.size()-1)];
        length = int'(info_mem[slot*7]);
        case ($urandom_range(
            0, 3
        ))
          0: chip = length - 1 - $urandom_range(0, 130);
          1: chip = $urandom_range(0, 3);
          default: chip = $urandom_range(0, length - 1);
        endcase
        if (chip < 0) chip = 0;
        rd_slot[c*6+:6]   = slot[5:0];
        rd_chip[c*12+:12] = chip[11:0];
        rd_req[c]         = 1'b1;
        start             = int'(cycle);
        do tick(); while (!rd_ack[c]);
        latency = int'(cycle) - start;
        if (latency > max_latency) max_latency = latency;
        if (rd_window !== expected_window(slot, chip))
          $fatal(
              1,
              "client %0d slot %0d chip %0d: window %h, expected %h",
              c,
              slot,
              chip,
              rd_window,
              expected_window(
                  slot, chip
              )
          );
        if (rd_len !== info_mem[slot*7][12:0] || rd_boc !== info_mem[slot*7+1][0] ||
            rd_sec_len !== info_mem[slot*7+2][6:0] || !mask_matches(
                slot, rd_sec_mask
            ))
          $fatal(1, "client %0d slot %0d: attributes differ", c, slot);
        tick();
        rd_req[c] = 1'b0;
        reads_checked++;
        count++;
      end
      clients_done++;
    end
  end

  // Worst-case latency with all clients requesting at once
  task automatic burst_latency();
    int start;
    int latency;
    int acked;
    logic [NUM_CLIENTS-1:0] answered;
    for (int round = 0; round < 5; round++) begin
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        rd_slot[c*6+:6]   = 6'd3;
        rd_chip[c*12+:12] = 12'(c * 50);
      end
      tick();
      repeat (round) tick();
      rd_req = '1;
      start = int'(cycle);
      acked = 0;
      answered = '0;
      while (acked < NUM_CLIENTS) begin
        tick();
        rd_req   = rd_req & ~answered;
        answered = '0;
        for (int c = 0; c < NUM_CLIENTS; c++) begin
          if (rd_ack[c]) begin
            if (rd_window !== expected_window(3, c * 50))
              $fatal(1, "burst client %0d: window differs", c);
            answered[c] = 1'b1;
            acked++;
            latency = int'(cycle) - start;
            if (latency > max_latency) max_latency = latency;
          end
        end
      end
      tick();
      rd_req = rd_req & ~answered;
    end
  endtask

  initial begin
    int num_commands;
    int phase_a;
    if (!$value$plusargs("vec_dir=%s", vec_dir)) vec_dir = ".";
    $readmemh({vec_dir, "/code_cmd.hex"}, cmd_mem);
    $readmemh({vec_dir, "/code_info.hex"}, info_mem);
    $readmemh({vec_dir, "/code_words.hex"}, words_mem);
    $readmemh({vec_dir, "/code_meta.hex"}, meta_mem);
    num_commands = int'(meta_mem[0]);
    phase_a = int'(meta_mem[1]);
    if (num_commands == 0 || num_commands > MAX_COMMANDS)
      $fatal(1, "bad vector files in %s", vec_dir);

    for (int s = 0; s < NUM_SLOTS; s++) if (info_mem[s*7] != 0 && s != 63) slot_list.push_back(s);

    // Reset, with a write in the first cycle after it
    repeat (4) tick();
    rst_n = 1'b1;
    for (int chip = 0; chip < 300; chip += 97) check_empty_slot(62, chip, "before loading");
    $display("[code] slot 62, never loaded, reads as zero chips");
    $display("[code] loading %0d commands", phase_a);
    for (int n = 0; n < phase_a; n++) run_command(n);
    wait (!gen_busy);

    // Published first chips of the generated PRNs
    for (int p = 0; p < 3; p++) begin
      int slot;
      logic [9:0] first;
      slot = (p == 0) ? 0 : (p == 1) ? 1 : 8;
      first = (p == 0) ? PRN1_FIRST : (p == 1) ? PRN24_FIRST : PRN7_FIRST;
      rd_slot[5:0] = slot[5:0];
      rd_chip[11:0] = 12'd0;
      rd_req[0] = 1'b1;
      do tick(); while (!rd_ack[0]);
      tick();
      rd_req[0] = 1'b0;
      for (int k = 0; k < 10; k++) begin
        if (rd_window[k] !== first[9-k])
          $fatal(1, "slot %0d: chip %0d differs from the published code", slot, k);
      end
      $display("[code] slot %0d first chips %o match the published code", slot, first);
    end

    // Random reads by all clients, while slot 63 is loaded and refused writes arrive
    $display("[code] random reads by %0d clients on %0d slots", NUM_CLIENTS, slot_list.size());
    reads_enabled = 1'b1;
    for (int n = phase_a; n < num_commands; n++) begin
      repeat ($urandom_range(0, 20)) tick();
      run_command(n);
    end
    $display("[code] %0d load commands done", num_commands);
    wait (reads_checked >= NUM_CLIENTS * READS_PER_CLIENT);
    $display("[code] %0d random reads checked", reads_checked);

    // Burst of simultaneous requests
    burst_mode = 1'b1;
    wait (clients_done == NUM_CLIENTS);
    burst_mode = 1'b0;
    burst_latency();

    // Slot 63, written during the read traffic
    for (int chip = 0; chip < 300; chip += 37) begin
      rd_slot[5:0] = 6'd63;
      rd_chip[11:0] = chip[11:0];
      rd_req[0] = 1'b1;
      do tick(); while (!rd_ack[0]);
      tick();
      rd_req[0] = 1'b0;
      if (rd_window !== expected_window(
              63, chip
          ) || !mask_matches(
              63, rd_sec_mask
          ) || rd_boc !== 1'b1)
        $fatal(1, "slot 63 chip %0d differs", chip);
    end
    $display("[code] slot 63 loaded under read traffic matches");

    // Reset in mid-traffic, then a write in the first cycle after it
    rd_slot = '0;
    rd_chip = '0;
    rd_req  = '1;
    repeat (13) tick();
    rst_n = 1'b0;
    tick();
    rd_req = '0;
    repeat (3) begin
      tick();
      if (rd_ack != '0 || wr_ack) $fatal(1, "answer during reset");
    end
    rst_n    = 1'b1;
    wr_kind  = 3'd1;
    wr_slot  = 6'd3;
    wr_index = 7'd0;
    wr_data  = info_mem[3*7];
    wr_valid = 1'b1;
    do begin
      tick();
      if (rd_ack != '0) $fatal(1, "answer for a request from before the reset");
    end while (!wr_ack);
    if (wr_err) $fatal(1, "first write after reset refused");
    tick();
    wr_valid = 1'b0;
    for (int chip = 900; chip < 1023; chip += 41) begin
      rd_slot[5:0] = 6'd3;
      rd_chip[11:0] = chip[11:0];
      rd_req[0] = 1'b1;
      do tick(); while (!rd_ack[0]);
      if (rd_window !== expected_window(3, chip))
        $fatal(1, "slot 3 chip %0d after reset differs", chip);
      tick();
      rd_req[0] = 1'b0;
    end
    $display("[code] reset in mid-traffic and first write after it pass");
    check_empty_slot(5, 0, "after the reset");
    check_empty_slot(5, 700, "after the reset");
    $display("[code] slot 5, loaded before the reset, reads as zero chips after it");

    $display("MEASURE code write acknowledge worst %0d cycles outside generation",
             max_write_latency);
    $display("MEASURE code gen_busy longest %0d cycles", max_gen_cycles);
    $display("MEASURE code read latency worst %0d cycles (bound %0d)", max_latency, LATENCY_BOUND);
    if (max_latency > LATENCY_BOUND) $fatal(1, "latency %0d above the bound", max_latency);
    $display("TEST PASSED");
    $finish;
  end

endmodule
