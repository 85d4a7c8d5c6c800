// Record ring with replay buffer

`include "itz_defs.vh"

module itz_host_ring #(
    parameter integer AXI_ADDR_W = 40,
    parameter integer DROP_WHEN_FULL = 0
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  reg_wr,
    input  wire [           2:0] wr_sel,
    input  wire [           2:0] rd_sel,
    input  wire [          31:0] reg_wdata,
    input  wire [           3:0] reg_strb,
    output reg  [          31:0] reg_rdata,
    input  wire                  rec_valid,
    output wire                  rec_ready,
    input  wire [`ITZ_REC_W-1:0] rec_data,
    output wire                  can_issue,
    input  wire                  issue,
    output wire [AXI_ADDR_W-1:0] issue_addr,
    output wire [           1:0] issue_entry,
    input  wire [           1:0] beat_entry,
    input  wire [           1:0] beat_index,
    output wire [          63:0] beat_data,
    input  wire                  resp_valid,
    input  wire                  resp_err,
    output wire                  halt_event,
    output wire                  drop_event
);

  localparam integer REC_W = `ITZ_REC_W;
  localparam integer IDX_W = 17;
  localparam integer BASE_W = AXI_ADDR_W - 5;
  localparam integer HI_W = AXI_ADDR_W - 32;
  localparam integer DEPTH = 4;
  localparam integer PTR_W = 2;
  localparam integer CNT_W = 3;
  localparam integer DROP_W = 16;
  localparam [4:0] SIZE_LOG2_MAX = 5'd16;

  localparam [2:0] REG_BASE_LO = 3'd0;
  localparam [2:0] REG_BASE_HI = 3'd1;
  localparam [2:0] REG_SIZE = 3'd2;
  localparam [2:0] REG_WR = 3'd3;
  localparam [2:0] REG_RD = 3'd4;
  localparam [2:0] REG_CTRL = 3'd5;
  localparam [2:0] REG_STATUS = 3'd6;

  // Descriptor registers
  reg [BASE_W-1:0] base_reg;
  reg [4:0] size_log2_reg;
  reg [IDX_W-1:0] rd_reg;
  reg enable_reg;
  reg restart_pend_reg;
  reg halted_reg;
  reg [DROP_W-1:0] dropped_reg;

  // Replay buffer state
  reg [IDX_W-1:0] wr_reg;
  reg [IDX_W-1:0] tail_idx_reg;
  reg [BASE_W-1:0] tail_addr_reg;
  reg took_reg;
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] tail_reg;
  reg [PTR_W-1:0] issue_reg;
  reg [CNT_W-1:0] count_reg;
  reg [CNT_W-1:0] unissued_reg;
  reg [CNT_W-1:0] inflight_reg;
  reg [CNT_W-1:0] stale_reg;
  reg [REC_W-1:0] data_reg[0:DEPTH-1];
  reg [BASE_W-1:0] addr_reg[0:DEPTH-1];

  // Ring geometry
  wire [4:0] size_log2 = (size_log2_reg > SIZE_LOG2_MAX) ? SIZE_LOG2_MAX : size_log2_reg;
  wire [IDX_W-1:0] size = {{(IDX_W - 1) {1'b0}}, 1'b1} << size_log2;
  wire [IDX_W-1:0] index_mask = (size << 1) - 1'b1;
  wire [IDX_W-1:0] fill = (tail_idx_reg - rd_reg) & index_mask;
  wire mem_full = (fill >= size);

  // Control writes
  wire [1:0] ctrl_bits = reg_wdata[1:0];
  wire ctrl_wr = reg_wr && (wr_sel == REG_CTRL) && reg_strb[0];
  wire disable_now = ctrl_wr && enable_reg && !ctrl_bits[0];
  wire enable_now = ctrl_wr && !enable_reg && ctrl_bits[0];
  wire restart_now = ctrl_wr && ctrl_bits[1] && halted_reg;

  // Accept or drop a record
  // Store nothing in the cycle of a disable, which empties the buffer and counts only the records
  // held before that cycle.
  wire buffer_full = (count_reg == DEPTH[CNT_W-1:0]);
  wire               can_store = enable_reg && !disable_now && !mem_full && !buffer_full &&
      (stale_reg == {CNT_W{1'b0}}) && !took_reg;
  wire               must_drop = (DROP_WHEN_FULL != 0) &&
      (!enable_reg || mem_full || (halted_reg && buffer_full));
  wire store = rec_valid && can_store;
  wire drop = rec_valid && !can_store && must_drop;

  assign rec_ready = can_store || must_drop;

  // Responses split into live and stale ones
  wire             resp_stale = resp_valid && (stale_reg != {CNT_W{1'b0}});
  wire             resp_live = resp_valid && !resp_stale;
  wire             resp_fail = resp_live && resp_err;
  wire             resp_pass = resp_live && !resp_err;

  // Counter next states
  reg  [CNT_W-1:0] count_next;
  reg  [CNT_W-1:0] unissued_next;
  reg  [CNT_W-1:0] inflight_next;
  reg  [CNT_W-1:0] stale_next;
  reg  [PTR_W-1:0] head_next;
  reg  [PTR_W-1:0] tail_next;
  reg  [PTR_W-1:0] issue_next;

  always @(*) begin
    count_next = count_reg;
    unissued_next = unissued_reg;
    inflight_next = inflight_reg;
    stale_next = stale_reg;
    head_next = head_reg;
    tail_next = tail_reg;
    issue_next = issue_reg;

    // Store a record
    if (store) begin
      count_next = count_next + 1'b1;
      unissued_next = unissued_next + 1'b1;
      tail_next = tail_reg + 1'b1;
    end

    // Issue the next held record
    if (issue) begin
      unissued_next = unissued_next - 1'b1;
      inflight_next = inflight_next + 1'b1;
      issue_next = issue_reg + 1'b1;
    end

    // Retire on a response
    if (resp_stale) begin
      stale_next = stale_next - 1'b1;
    end
    if (resp_pass) begin
      inflight_next = inflight_next - 1'b1;
      count_next = count_next - 1'b1;
      head_next = head_reg + 1'b1;
    end

    // Halt with every held record waiting for the restart
    if (resp_fail) begin
      stale_next = inflight_next - 1'b1;
      inflight_next = {CNT_W{1'b0}};
      unissued_next = count_next;
      issue_next = head_reg;
    end

    // Disabling drops the held records and leaves issued ones stale
    if (disable_now) begin
      stale_next = stale_next + inflight_next;
      inflight_next = {CNT_W{1'b0}};
      count_next = {CNT_W{1'b0}};
      unissued_next = {CNT_W{1'b0}};
      head_next = {PTR_W{1'b0}};
      tail_next = {PTR_W{1'b0}};
      issue_next = {PTR_W{1'b0}};
    end
  end

  wire [DROP_W-1:0] dropped_inc = (dropped_reg == {DROP_W{1'b1}}) ? dropped_reg :
      dropped_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      base_reg <= {BASE_W{1'b0}};
      size_log2_reg <= 5'd0;
      rd_reg <= {IDX_W{1'b0}};
      enable_reg <= 1'b0;
      restart_pend_reg <= 1'b0;
      halted_reg <= 1'b0;
      dropped_reg <= {DROP_W{1'b0}};
      wr_reg <= {IDX_W{1'b0}};
      tail_idx_reg <= {IDX_W{1'b0}};
      tail_addr_reg <= {BASE_W{1'b0}};
      took_reg <= 1'b0;
      head_reg <= {PTR_W{1'b0}};
      tail_reg <= {PTR_W{1'b0}};
      issue_reg <= {PTR_W{1'b0}};
      count_reg <= {CNT_W{1'b0}};
      unissued_reg <= {CNT_W{1'b0}};
      inflight_reg <= {CNT_W{1'b0}};
      stale_reg <= {CNT_W{1'b0}};
    end else begin
      count_reg <= count_next;
      unissued_reg <= unissued_next;
      inflight_reg <= inflight_next;
      stale_reg <= stale_next;
      head_reg <= head_next;
      tail_reg <= tail_next;
      issue_reg <= issue_next;
      took_reg <= store;

      // Address of the next stored record, one cycle behind its index
      tail_addr_reg <= base_reg + {{(BASE_W - IDX_W) {1'b0}}, tail_idx_reg & (size - 1'b1)};

      // Descriptor writes
      if (reg_wr && (wr_sel == REG_BASE_LO)) begin
        if (reg_strb[0]) base_reg[2:0] <= reg_wdata[7:5];
        if (reg_strb[1]) base_reg[10:3] <= reg_wdata[15:8];
        if (reg_strb[2]) base_reg[18:11] <= reg_wdata[23:16];
        if (reg_strb[3]) base_reg[26:19] <= reg_wdata[31:24];
      end
      if (reg_wr && (wr_sel == REG_BASE_HI)) begin
        if (reg_strb[0]) base_reg[BASE_W-1:27] <= reg_wdata[HI_W-1:0];
      end
      if (reg_wr && (wr_sel == REG_SIZE) && reg_strb[0]) begin
        size_log2_reg <= reg_wdata[4:0];
      end
      if (reg_wr && (wr_sel == REG_RD)) begin
        if (reg_strb[0]) rd_reg[7:0] <= reg_wdata[7:0];
        if (reg_strb[1]) rd_reg[15:8] <= reg_wdata[15:8];
        if (reg_strb[2]) rd_reg[16] <= reg_wdata[16];
      end

      // Enable, disable and restart
      if (ctrl_wr) begin
        enable_reg <= ctrl_bits[0];
      end
      if (enable_now) begin
        wr_reg <= {IDX_W{1'b0}};
        tail_idx_reg <= {IDX_W{1'b0}};
        halted_reg <= 1'b0;
        restart_pend_reg <= 1'b0;
      end else if (disable_now) begin
        halted_reg <= 1'b0;
        restart_pend_reg <= 1'b0;
      end else begin
        if (resp_fail) begin
          halted_reg <= 1'b1;
        end else if (restart_pend_reg && (stale_reg == {CNT_W{1'b0}})) begin
          halted_reg <= 1'b0;
          restart_pend_reg <= 1'b0;
        end else if (restart_now) begin
          restart_pend_reg <= 1'b1;
        end
        if (store) begin
          tail_idx_reg <= tail_idx_reg + 1'b1;
        end
        if (resp_pass) begin
          wr_reg <= (wr_reg + 1'b1) & index_mask;
        end
      end
      if (disable_now) begin
        tail_idx_reg <= wr_reg;
      end

      // Dropped records, saturating, restarted when the ring is disabled with a drop of that cycle
      if (disable_now) begin
        dropped_reg <= {{(DROP_W - CNT_W) {1'b0}}, count_reg} + {{(DROP_W - 1) {1'b0}}, drop};
      end else if (drop) begin
        dropped_reg <= dropped_inc;
      end
    end
  end

  // Record storage
  always @(posedge clk) begin
    if (store) begin
      data_reg[tail_reg] <= rec_data;
      addr_reg[tail_reg] <= tail_addr_reg;
    end
  end

  // Readback
  always @(*) begin
    case (rd_sel)
      REG_BASE_LO: reg_rdata = {base_reg[26:0], 5'd0};
      REG_BASE_HI: reg_rdata = {{(64 - AXI_ADDR_W) {1'b0}}, base_reg[BASE_W-1:27]};
      REG_SIZE: reg_rdata = {27'd0, size_log2_reg};
      REG_WR: reg_rdata = {{(32 - IDX_W) {1'b0}}, wr_reg};
      REG_RD: reg_rdata = {{(32 - IDX_W) {1'b0}}, rd_reg};
      REG_CTRL: reg_rdata = {31'd0, enable_reg};
      REG_STATUS: reg_rdata = {dropped_reg, 14'd0, mem_full, halted_reg};
      default: reg_rdata = 32'd0;
    endcase
  end

  // Issue and beat ports
  assign can_issue   = enable_reg && !halted_reg && !disable_now && (unissued_reg != {CNT_W{1'b0}});
  assign issue_addr  = {addr_reg[issue_reg], 5'd0};
  assign issue_entry = issue_reg;
  assign beat_data   = data_reg[beat_entry][beat_index*64+:64];
  assign halt_event  = resp_fail && !disable_now;
  assign drop_event  = drop;

endmodule
