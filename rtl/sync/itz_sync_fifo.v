// Navigation symbol FIFOs

`include "itz_defs.vh"

module itz_sync_fifo (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [    `ITZ_CH_W-1:0] ch,
    input  wire                     write,
    input  wire                     flush,
    input  wire                     push,
    input  wire                     lost,
    input  wire [             15:0] push_value,
    input  wire [            111:0] part_syms,
    input  wire [             31:0] grp_number,
    input  wire [  `ITZ_SIDX_W-1:0] grp_start,
    input  wire                     grp_fine,
    output wire [              2:0] ch_part,
    output wire                     fifo_full,
    output wire                     rec_valid,
    input  wire                     rec_ready,
    output wire [            255:0] rec_data,
    output wire [`ITZ_NUM_CH*8-1:0] drop_count,
    output wire                     dropped
);

  localparam integer NCH = `ITZ_NUM_CH;
  localparam integer CW = `ITZ_CH_W;
  localparam integer SW = `ITZ_SIDX_W;
  localparam integer HDR_W = 85;

  // Record output states
  localparam [1:0] R_EMPTY = 2'd0;
  localparam [1:0] R_READ = 2'd1;
  localparam [1:0] R_HOLD = 2'd2;

  // Per-channel bookkeeping
  reg [3*NCH-1:0] groups_reg;
  reg [2*NCH-1:0] wr_slot_reg;
  reg [2*NCH-1:0] rd_slot_reg;
  reg [3*NCH-1:0] part_reg;
  reg [8*NCH-1:0] drop_reg;
  reg dropped_reg;

  wire [2:0] ch_groups = groups_reg[3*ch+:3];
  wire [1:0] ch_wr_slot = wr_slot_reg[2*ch+:2];
  wire push_ok = push && !fifo_full;
  wire [3:0] part_count = {1'b0, ch_part} + {3'd0, push_ok};

  assign ch_part   = part_reg[3*ch+:3];
  assign fifo_full = (ch_groups == 3'd4);

  // Group write decode
  // A loss closes the partial group like a stop, because symbols after the new edge do not
  // follow on from the group's start sample.
  wire full_seal = write && push_ok && (ch_part == 3'd7);
  wire loss_seal = write && lost && (part_count != 4'd0);
  wire flush_seal = flush && (ch_part != 3'd0);
  wire seal = full_seal || loss_seal || flush_seal;
  wire [3:0] seal_count = flush ? {1'b0, ch_part} : part_count;
  wire drop = write && push && fifo_full;

  reg [127:0] grp_wr_syms;
  wire [HDR_W-1:0] grp_wr_hdr = {seal_count, grp_fine, grp_start, grp_number};
  wire [7:0] grp_wr_addr = {ch, ch_wr_slot};
  integer cg;

  always @(*) begin
    grp_wr_syms = {push_value, part_syms};
    for (cg = 0; cg < 8; cg = cg + 1) begin
      if (cg >= seal_count) begin
        grp_wr_syms[16*cg+:16] = 16'd0;
      end
    end
  end

  // Group RAMs, one row per channel and group slot
  reg rec_rd_en;
  reg [7:0] rec_rd_addr;
  wire [127:0] rec_rd_syms;
  wire [HDR_W-1:0] rec_rd_hdr;

  itz_ram_1r1w #(
      .WIDTH (128),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_symbol_ram (
      .clk    (clk),
      .wr_en  (seal),
      .wr_addr(grp_wr_addr),
      .wr_data(grp_wr_syms),
      .rd_en  (rec_rd_en),
      .rd_addr(rec_rd_addr),
      .rd_data(rec_rd_syms)
  );

  itz_ram_1r1w #(
      .WIDTH (HDR_W),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_header_ram (
      .clk    (clk),
      .wr_en  (seal),
      .wr_addr(grp_wr_addr),
      .wr_data(grp_wr_hdr),
      .rd_en  (rec_rd_en),
      .rd_addr(rec_rd_addr),
      .rd_data(rec_rd_hdr)
  );

  // Record output
  reg [1:0] rec_state_reg;
  reg [CW-1:0] rec_ch_reg;
  reg [255:0] rec_data_reg;
  reg rec_found;
  reg [CW-1:0] rec_pick;
  reg [CW-1:0] rec_last_reg;
  integer cr;

  // Pick the next channel with a complete group, round robin
  always @(*) begin
    rec_found = 1'b0;
    rec_pick  = {CW{1'b0}};
    for (cr = NCH - 1; cr >= 0; cr = cr - 1) begin
      if (groups_reg[3*cr+:3] != 3'd0 && cr > rec_last_reg) begin
        rec_found = 1'b1;
        rec_pick  = cr[CW-1:0];
      end
    end
    if (!rec_found) begin
      for (cr = NCH - 1; cr >= 0; cr = cr - 1) begin
        if (groups_reg[3*cr+:3] != 3'd0) begin
          rec_found = 1'b1;
          rec_pick  = cr[CW-1:0];
        end
      end
    end
  end

  always @(*) begin
    rec_rd_en   = (rec_state_reg == R_EMPTY) && rec_found;
    rec_rd_addr = {rec_pick, rd_slot_reg[2*rec_pick+:2]};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_state_reg <= R_EMPTY;
      rec_ch_reg    <= {CW{1'b0}};
      rec_last_reg  <= {CW{1'b0}};
    end else begin
      case (rec_state_reg)
        R_EMPTY: begin
          if (rec_found) begin
            rec_ch_reg    <= rec_pick;
            rec_last_reg  <= rec_pick;
            rec_state_reg <= R_READ;
          end
        end
        R_READ: begin
          rec_data_reg <= {
            rec_rd_syms,
            16'd0,
            rec_rd_hdr[32+:SW],
            rec_rd_hdr[0+:32],
            11'd0,
            rec_rd_hdr[80],
            rec_rd_hdr[81+:4],
            2'd0,
            rec_ch_reg,
            `ITZ_REC_NAV
          };
          rec_state_reg <= R_HOLD;
        end
        default: begin
          if (rec_ready) begin
            rec_state_reg <= R_EMPTY;
          end
        end
      endcase
    end
  end

  assign rec_valid = (rec_state_reg == R_HOLD);
  assign rec_data  = rec_data_reg;
  wire rec_take = rec_valid && rec_ready;

  // Count groups, slots, partial symbols and drops
  always @(posedge clk) begin
    if (!rst_n) begin
      groups_reg  <= {3 * NCH{1'b0}};
      wr_slot_reg <= {2 * NCH{1'b0}};
      rd_slot_reg <= {2 * NCH{1'b0}};
      part_reg    <= {3 * NCH{1'b0}};
      drop_reg    <= {8 * NCH{1'b0}};
      dropped_reg <= 1'b0;
    end else begin : book
      reg [3*NCH-1:0] groups_next;
      groups_next = groups_reg;
      dropped_reg <= drop;
      if (seal) begin
        groups_next[3*ch+:3] = groups_next[3*ch+:3] + 3'd1;
        wr_slot_reg[2*ch+:2] <= ch_wr_slot + 2'd1;
        part_reg[3*ch+:3]    <= 3'd0;
      end else if (write && push_ok) begin
        part_reg[3*ch+:3] <= ch_part + 3'd1;
      end
      if (drop && drop_reg[8*ch+:8] != 8'hFF) begin
        drop_reg[8*ch+:8] <= drop_reg[8*ch+:8] + 8'd1;
      end
      if (rec_take) begin
        groups_next[3*rec_ch_reg+:3] = groups_next[3*rec_ch_reg+:3] - 3'd1;
        rd_slot_reg[2*rec_ch_reg+:2] <= rd_slot_reg[2*rec_ch_reg+:2] + 2'd1;
      end
      groups_reg <= groups_next;
    end
  end

  assign drop_count = drop_reg;
  assign dropped    = dropped_reg;

endmodule
