// Code memory and read service

`include "itz_defs.vh"
`include "code/itz_code_defs.vh"

module itz_code #(
    parameter integer NUM_CLIENTS = 10
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      wr_valid,
    input  wire [               2:0] wr_kind,
    input  wire [               5:0] wr_slot,
    input  wire [               6:0] wr_index,
    input  wire [              31:0] wr_data,
    output wire                      wr_ack,
    output wire                      wr_err,
    output wire                      gen_busy,
    input  wire [              63:0] slot_busy_trk,
    input  wire                      search_busy,
    input  wire [               5:0] search_slot,
    input  wire [   NUM_CLIENTS-1:0] rd_req,
    input  wire [ NUM_CLIENTS*6-1:0] rd_slot,
    input  wire [NUM_CLIENTS*12-1:0] rd_chip,
    output wire [   NUM_CLIENTS-1:0] rd_ack,
    output wire [             127:0] rd_window,
    output wire [              12:0] rd_len,
    output wire                      rd_boc,
    output wire [               6:0] rd_sec_len,
    output wire [              99:0] rd_sec_mask
);

  localparam integer NUM_SLOTS = `ITZ_NUM_SLOTS;
  localparam integer SLOT_W = `ITZ_SLOT_W;
  localparam integer CHIP_W = `ITZ_CHIP_W;
  localparam integer LEN_W = 13;
  localparam integer SEC_LEN_W = `ITZ_SEC_W;
  localparam integer SEC_W = `ITZ_SEC_MAX;
  localparam integer WINDOW_W = `ITZ_WINDOW_CHIPS;
  localparam integer WORD_W = 64;
  localparam integer WORD_ADDR_W = 6;
  localparam integer RAM_ADDR_W = SLOT_W + WORD_ADDR_W;
  localparam integer CLIENT_W = (NUM_CLIENTS > 1) ? $clog2(NUM_CLIENTS) : 1;
  localparam integer DIST_W = 7;

  localparam [LEN_W-1:0] MIN_LEN = 13'd128;
  localparam [LEN_W-1:0] MAX_LEN = 13'd4092;
  localparam [LEN_W-1:0] CA_LEN = 13'd1023;

  localparam [2:0] PH_READ0 = 3'd0;
  localparam [2:0] PH_READ1 = 3'd1;
  localparam [2:0] PH_READ2 = 3'd2;
  localparam [2:0] PH_READ3 = 3'd3;
  localparam [2:0] PH_SHARED = 3'd4;

  localparam [2:0] WS_IDLE = 3'd0;
  localparam [2:0] WS_ACK = 3'd1;
  localparam [2:0] WS_READ = 3'd2;
  localparam [2:0] WS_MERGE = 3'd3;
  localparam [2:0] WS_WRITE = 3'd4;
  localparam [2:0] WS_MASK_READ = 3'd5;
  localparam [2:0] WS_MASK_WRITE = 3'd6;

  integer i;

  // Run the five-cycle frame of four read slots and one shared slot
  reg [2:0] phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= PH_READ0;
    end else begin
      phase_reg <= (phase_reg == PH_SHARED) ? PH_READ0 : phase_reg + 1'b1;
    end
  end

  // Keep slot attributes in flops
  reg  [      LEN_W-1:0] len_reg      [0:NUM_SLOTS-1];
  reg                    boc_reg      [0:NUM_SLOTS-1];
  reg  [  SEC_LEN_W-1:0] sec_len_reg  [0:NUM_SLOTS-1];

  // Arbitrate in the shared phase among clients not in flight
  reg  [NUM_CLIENTS-1:0] inflight_reg;
  reg  [   CLIENT_W-1:0] last_reg;
  reg  [NUM_CLIENTS-1:0] ack_reg;
  wire                   arb_valid;
  wire [   CLIENT_W-1:0] arb_pick;

  itz_code_arb #(
      .NUM_CLIENTS(NUM_CLIENTS),
      .CLIENT_W   (CLIENT_W)
  ) u_arb (
      .request    (rd_req & ~inflight_reg),
      .last       (last_reg),
      .grant_valid(arb_valid),
      .grant      (arb_pick)
  );

  wire grant = arb_valid && (phase_reg == PH_SHARED);
  wire [NUM_CLIENTS-1:0] grant_onehot = grant ? ({{(NUM_CLIENTS - 1) {1'b0}}, 1'b1} << arb_pick) :
      {NUM_CLIENTS{1'b0}};

  reg g_valid_reg;
  reg [CLIENT_W-1:0] g_client_reg;
  reg [SLOT_W-1:0] g_slot_reg;
  reg [CHIP_W-1:0] g_chip_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg <= {NUM_CLIENTS{1'b0}};
      last_reg     <= NUM_CLIENTS[CLIENT_W-1:0] - 1'b1;
      g_valid_reg  <= 1'b0;
    end else begin
      inflight_reg <= (inflight_reg | grant_onehot) & ~ack_reg;
      if (phase_reg == PH_SHARED) begin
        g_valid_reg <= arb_valid;
      end
      if (grant) begin
        last_reg <= arb_pick;
      end
    end
  end

  reg [SLOT_W-1:0] pick_slot;
  reg [CHIP_W-1:0] pick_chip;

  always @(*) begin
    pick_slot = {SLOT_W{1'b0}};
    pick_chip = {CHIP_W{1'b0}};
    for (i = 0; i < NUM_CLIENTS; i = i + 1) begin
      if (arb_pick == i[CLIENT_W-1:0]) begin
        pick_slot = rd_slot[i*SLOT_W+:SLOT_W];
        pick_chip = rd_chip[i*CHIP_W+:CHIP_W];
      end
    end
  end

  always @(posedge clk) begin
    if (grant) begin
      g_client_reg <= arb_pick;
      g_slot_reg   <= pick_slot;
      g_chip_reg   <= pick_chip;
    end
  end

  // Find the distance from the start chip to the wrap point
  wire [    LEN_W-1:0] look_len = len_reg[g_slot_reg];
  wire [    LEN_W-1:0] look_dist = look_len - {1'b0, g_chip_reg};
  wire                 look_wrap = (look_dist[LEN_W-1:7] == 6'd0);
  wire                 look_short = (look_dist[LEN_W-1:6] == 7'd0);

  reg                  b_valid_reg;
  reg  [ CLIENT_W-1:0] b_client_reg;
  reg  [          5:0] b_offset_reg;
  reg  [   DIST_W-1:0] b_dist_reg;
  reg                  b_wrap_reg;
  reg                  b_short_reg;
  reg  [    LEN_W-1:0] b_len_reg;
  reg                  b_boc_reg;
  reg  [SEC_LEN_W-1:0] b_sec_len_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else if (phase_reg == PH_READ0) begin
      b_valid_reg <= g_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (phase_reg == PH_READ0) begin
      b_client_reg  <= g_client_reg;
      b_offset_reg  <= g_chip_reg[5:0];
      b_dist_reg    <= look_dist[DIST_W-1:0];
      b_wrap_reg    <= look_wrap;
      b_short_reg   <= look_short;
      b_len_reg     <= look_len;
      b_boc_reg     <= boc_reg[g_slot_reg];
      b_sec_len_reg <= sec_len_reg[g_slot_reg];
    end
  end

  // Write engine
  reg  [            2:0] wstate_reg;
  reg                    wack_reg;
  reg                    werr_reg;
  reg  [     SLOT_W-1:0] wslot_reg;
  reg  [WORD_ADDR_W-1:0] wword_reg;
  reg                    whalf_reg;
  reg  [            1:0] wpiece_reg;
  reg  [           31:0] wdata_reg;
  reg  [     WORD_W-1:0] merge_reg;

  // Generator
  wire                   gen_start;
  wire                   gen_run;
  wire                   gen_word_valid;
  wire [            3:0] gen_word_index;
  wire [     WORD_W-1:0] gen_word_data;
  reg                    gen_pending_reg;
  reg  [            3:0] gen_index_reg;
  reg  [     WORD_W-1:0] gen_data_reg;
  reg  [     SLOT_W-1:0] gen_slot_reg;

  itz_code_gen u_gen (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (gen_start),
      .g2_init   (wr_data[9:0]),
      .busy      (gen_run),
      .word_valid(gen_word_valid),
      .word_index(gen_word_index),
      .word_data (gen_word_data)
  );

  // Schedule the code RAM port
  reg                   ram_en;
  reg                   ram_we;
  reg  [RAM_ADDR_W-1:0] ram_addr;
  reg  [    WORD_W-1:0] ram_wdata;
  wire [    WORD_W-1:0] ram_rdata;
  wire                  gen_write = (phase_reg == PH_SHARED) && gen_pending_reg;

  always @(*) begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = {g_slot_reg, g_chip_reg[CHIP_W-1:6]};
    ram_wdata = merge_reg;
    case (phase_reg)
      PH_READ0: begin
        ram_en = g_valid_reg;
      end
      PH_READ1: begin
        ram_en   = g_valid_reg;
        ram_addr = {g_slot_reg, g_chip_reg[CHIP_W-1:6] + 6'd1};
      end
      PH_READ2: begin
        ram_en   = g_valid_reg;
        ram_addr = {g_slot_reg, b_short_reg ? 6'd1 : g_chip_reg[CHIP_W-1:6] + 6'd2};
      end
      PH_READ3: begin
        ram_en   = g_valid_reg;
        ram_addr = {g_slot_reg, 6'd0};
      end
      default: begin
        if (gen_pending_reg) begin
          ram_en    = 1'b1;
          ram_we    = 1'b1;
          ram_addr  = {gen_slot_reg, 2'b00, gen_index_reg};
          ram_wdata = gen_data_reg;
        end else if (wstate_reg == WS_READ) begin
          ram_en   = 1'b1;
          ram_addr = {wslot_reg, wword_reg};
        end else if (wstate_reg == WS_WRITE) begin
          ram_en   = 1'b1;
          ram_we   = 1'b1;
          ram_addr = {wslot_reg, wword_reg};
        end
      end
    endcase
  end

  itz_ram_1rw #(
      .WIDTH (WORD_W),
      .DEPTH (1 << RAM_ADDR_W),
      .ADDR_W(RAM_ADDR_W)
  ) u_code_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Collect the four words of a request
  reg [WORD_W-1:0] word0_reg;
  reg [WORD_W-1:0] word1_reg;
  reg [WORD_W-1:0] word2_reg;
  reg [WORD_W-1:0] word3_reg;

  always @(posedge clk) begin
    case (phase_reg)
      PH_READ1:  word0_reg <= ram_rdata;
      PH_READ2:  word1_reg <= ram_rdata;
      PH_READ3:  word2_reg <= ram_rdata;
      PH_SHARED: word3_reg <= ram_rdata;
      default:   ;
    endcase
  end

  // Read the secondary RAM for requests in phase 0 and for writes in other phases
  wire mask_rd_en = (phase_reg == PH_READ0) ? g_valid_reg : (wstate_reg == WS_MASK_READ);
  wire [SLOT_W-1:0] mask_rd_addr = (phase_reg == PH_READ0) ? g_slot_reg : wslot_reg;
  wire [SEC_W-1:0] mask_rd_data;
  reg [SEC_W-1:0] mask_merge;
  wire mask_write = (wstate_reg == WS_MASK_WRITE);
  reg [SEC_W-1:0] b_mask_reg;

  // Merge into zeros until the row's first write, so unwritten pieces read as zero
  reg [NUM_SLOTS-1:0] mask_written_reg;
  reg mask_rd_valid_reg;

  always @(*) begin
    mask_merge = mask_written_reg[wslot_reg] ? mask_rd_data : {SEC_W{1'b0}};
    case (wpiece_reg)
      2'd0: mask_merge[31:0] = wdata_reg;
      2'd1: mask_merge[63:32] = wdata_reg;
      2'd2: mask_merge[95:64] = wdata_reg;
      default: mask_merge[99:96] = wdata_reg[3:0];
    endcase
  end

  itz_ram_1r1w #(
      .WIDTH (SEC_W),
      .DEPTH (NUM_SLOTS),
      .ADDR_W(SLOT_W)
  ) u_mask_ram (
      .clk    (clk),
      .wr_en  (mask_write),
      .wr_addr(wslot_reg),
      .wr_data(mask_merge),
      .rd_en  (mask_rd_en),
      .rd_addr(mask_rd_addr),
      .rd_data(mask_rd_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_written_reg <= {NUM_SLOTS{1'b0}};
    end else if (mask_write) begin
      mask_written_reg[wslot_reg] <= 1'b1;
    end
  end

  // Take the row's flag in the cycle of its read, so a write in that cycle is not half seen
  always @(posedge clk) begin
    if (phase_reg == PH_READ0) begin
      mask_rd_valid_reg <= mask_written_reg[g_slot_reg];
    end
    if (phase_reg == PH_READ1) begin
      b_mask_reg <= mask_rd_valid_reg ? mask_rd_data : {SEC_W{1'b0}};
    end
  end

  // Assemble the linear part up to the wrap point and chips from zero after it
  wire [3*WORD_W-1:0] linear_words = {word2_reg, word1_reg, word0_reg};
  reg  [WINDOW_W-1:0] linear_part;

  always @(*) begin
    for (i = 0; i < WINDOW_W; i = i + 1) begin
      linear_part[i] = linear_words[i[7:0]+{2'b00, b_offset_reg}];
    end
  end

  wire [  WINDOW_W-1:0] wrap_words = b_short_reg ? {word2_reg, word3_reg} : {{WORD_W{1'b0}}, word3_reg};
  wire [WINDOW_W-1:0] wrap_shifted = wrap_words << b_dist_reg;
  wire [WINDOW_W-1:0] linear_mask = ~({WINDOW_W{1'b1}} << b_dist_reg);
  wire [  WINDOW_W-1:0] window = b_wrap_reg ?
      ((linear_part & linear_mask) | (wrap_shifted & ~linear_mask)) : linear_part;

  reg [WINDOW_W-1:0] out_window_reg;
  reg [LEN_W-1:0] out_len_reg;
  reg out_boc_reg;
  reg [SEC_LEN_W-1:0] out_sec_len_reg;
  reg [SEC_W-1:0] out_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_reg <= {NUM_CLIENTS{1'b0}};
    end else if ((phase_reg == PH_READ0) && b_valid_reg) begin
      ack_reg <= {{(NUM_CLIENTS - 1) {1'b0}}, 1'b1} << b_client_reg;
    end else begin
      ack_reg <= {NUM_CLIENTS{1'b0}};
    end
  end

  // Answer a slot of length zero with zero chips, because its words may never have been written
  wire slot_empty = (b_len_reg == {LEN_W{1'b0}});

  always @(posedge clk) begin
    if ((phase_reg == PH_READ0) && b_valid_reg) begin
      out_window_reg  <= slot_empty ? {WINDOW_W{1'b0}} : window;
      out_len_reg     <= b_len_reg;
      out_boc_reg     <= b_boc_reg;
      out_sec_len_reg <= b_sec_len_reg;
      out_mask_reg    <= b_mask_reg;
    end
  end

  assign rd_ack      = ack_reg;
  assign rd_window   = out_window_reg;
  assign rd_len      = out_len_reg;
  assign rd_boc      = out_boc_reg;
  assign rd_sec_len  = out_sec_len_reg;
  assign rd_sec_mask = out_mask_reg;

  // Check a write on acceptance
  wire slot_in_use = slot_busy_trk[wr_slot] || (search_busy && (search_slot == wr_slot));
  wire len_bad = (wr_data[LEN_W-1:0] < MIN_LEN) || (wr_data[LEN_W-1:0] > MAX_LEN);
  wire kind_bad = (wr_kind > `ITZ_CODE_KIND_SEC_MASK) || ((wr_kind == `ITZ_CODE_KIND_LEN) && len_bad);
  wire gen_busy_all = gen_run || gen_word_valid || gen_pending_reg;
  wire accept = (wstate_reg == WS_IDLE) && wr_valid && !gen_busy_all;
  wire refuse = accept && (slot_in_use || kind_bad);
  wire take = accept && !refuse;

  assign gen_start = take && (wr_kind == `ITZ_CODE_KIND_GEN);

  always @(posedge clk) begin
    if (!rst_n) begin
      wstate_reg <= WS_IDLE;
      wack_reg   <= 1'b0;
      werr_reg   <= 1'b0;
    end else begin
      wack_reg <= 1'b0;
      werr_reg <= 1'b0;
      case (wstate_reg)
        WS_IDLE: begin
          if (refuse) begin
            wack_reg   <= 1'b1;
            werr_reg   <= 1'b1;
            wstate_reg <= WS_ACK;
          end else if (take) begin
            case (wr_kind)
              `ITZ_CODE_KIND_DATA: wstate_reg <= WS_READ;
              `ITZ_CODE_KIND_SEC_MASK: wstate_reg <= WS_MASK_READ;
              default: begin
                wack_reg   <= 1'b1;
                wstate_reg <= WS_ACK;
              end
            endcase
          end
        end
        WS_READ: begin
          if (phase_reg == PH_SHARED) begin
            wstate_reg <= WS_MERGE;
          end
        end
        WS_MERGE: begin
          wstate_reg <= WS_WRITE;
        end
        WS_WRITE: begin
          if (phase_reg == PH_SHARED) begin
            wack_reg   <= 1'b1;
            wstate_reg <= WS_ACK;
          end
        end
        WS_MASK_READ: begin
          if (phase_reg != PH_READ0) begin
            wstate_reg <= WS_MASK_WRITE;
          end
        end
        WS_MASK_WRITE: begin
          wack_reg   <= 1'b1;
          wstate_reg <= WS_ACK;
        end
        default: begin
          wstate_reg <= WS_IDLE;
        end
      endcase
    end
  end

  // Latch the write and merge its half into the RAM word
  always @(posedge clk) begin
    if (take) begin
      wslot_reg  <= wr_slot;
      wword_reg  <= wr_index[6:1];
      whalf_reg  <= wr_index[0];
      wpiece_reg <= wr_index[1:0];
      wdata_reg  <= wr_data;
    end
    if (wstate_reg == WS_MERGE) begin
      merge_reg <= whalf_reg ? {wdata_reg, ram_rdata[31:0]} : {ram_rdata[63:32], wdata_reg};
    end
  end

  assign wr_ack = wack_reg;
  assign wr_err = werr_reg;

  // Update slot attributes
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        len_reg[i]     <= {LEN_W{1'b0}};
        boc_reg[i]     <= 1'b0;
        sec_len_reg[i] <= {SEC_LEN_W{1'b0}};
      end
    end else if (take) begin
      case (wr_kind)
        `ITZ_CODE_KIND_LEN: begin
          len_reg[wr_slot] <= wr_data[LEN_W-1:0];
          boc_reg[wr_slot] <= wr_data[`ITZ_CODE_BOC_BIT];
        end
        `ITZ_CODE_KIND_GEN: begin
          len_reg[wr_slot] <= CA_LEN;
        end
        `ITZ_CODE_KIND_SEC_LEN: begin
          sec_len_reg[wr_slot] <= wr_data[SEC_LEN_W-1:0];
        end
        default: ;
      endcase
    end
  end

  // Hold a generated word until the shared phase
  always @(posedge clk) begin
    if (!rst_n) begin
      gen_pending_reg <= 1'b0;
    end else if (gen_word_valid) begin
      gen_pending_reg <= 1'b1;
    end else if (gen_write) begin
      gen_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (gen_start) begin
      gen_slot_reg <= wr_slot;
    end
    if (gen_word_valid) begin
      gen_index_reg <= gen_word_index;
      gen_data_reg  <= gen_word_data;
    end
  end

  assign gen_busy = gen_busy_all;

endmodule
