// R(n) buffer

`include "itz_defs.vh"

module itz_facq_buffer (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 open_valid,
    input  wire [           `ITZ_FA_SLOT_W-1:0] open_slot,
    input  wire                                 open_skip,
    input  wire [              `ITZ_SIDX_W-1:0] open_start,
    input  wire [                          9:0] open_dumps,
    input  wire [            `ITZ_FA_SLOTS-1:0] collecting,
    input  wire                                 dump_valid,
    input  wire [           `ITZ_FA_SLOT_W-1:0] dump_slot,
    input  wire [              `ITZ_SIDX_W-1:0] dump_sample,
    input  wire [           3*2*`ITZ_ACC_W-1:0] dump_acc,
    output wire                                 full_valid,
    output wire [           `ITZ_FA_SLOT_W-1:0] full_slot,
    output wire [`ITZ_FA_SLOTS*`ITZ_SIDX_W-1:0] ref_samples,
    input  wire                                 rd_en,
    input  wire [           `ITZ_FA_SLOT_W-1:0] rd_slot,
    input  wire [                          9:0] rd_addr,
    output wire [                         95:0] rd_data
);

  localparam integer SLOTS = `ITZ_FA_SLOTS;
  localparam integer SLOT_W = `ITZ_FA_SLOT_W;
  localparam integer SIDX_W = `ITZ_SIDX_W;
  localparam integer ACC_W = `ITZ_ACC_W;
  localparam integer ENTRY_W = 96;

  // Slot fill state
  reg slot_skip_reg[0:SLOTS-1];
  reg [9:0] slot_count_reg[0:SLOTS-1];
  reg [9:0] slot_dumps_reg[0:SLOTS-1];
  reg [4:0] slot_shift_reg[0:SLOTS-1];
  reg [SIDX_W-1:0] slot_ref_reg[0:SLOTS-1];

  // Write pipeline
  reg wr_valid_reg[0:4];
  reg [SLOT_W-1:0] wr_slot_reg[0:4];
  reg [3*2*ACC_W-1:0] wr_acc_reg;
  reg [3*2*ACC_W-1:0] wr_acc2_reg;
  reg [3*2*ACC_W-1:0] wr_acc3_reg;
  reg [SIDX_W-1:0] wr_sample_reg;
  reg [9:0] wr_addr_reg[1:4];
  reg wr_first_reg;
  reg [ACC_W-1:0] wr_magnitude_reg;
  reg [ACC_W-1:0] wr_magnitude1_reg;
  reg [4:0] wr_shift_reg;
  reg [4:0] wr_shift2_reg;
  reg [6*(ACC_W+1)-1:0] wr_rounded_reg;
  reg [ENTRY_W-1:0] wr_entry_reg;

  // Read port copies
  reg buf_rd_en_reg[0:SLOTS-1];
  reg [9:0] buf_rd_addr_reg[0:SLOTS-1];
  wire [ENTRY_W-1:0] ram_rd_data[0:SLOTS-1];

  wire [ACC_W-1:0] dump_magnitude = magnitude_or(dump_acc);
  wire [4:0] first_shift = shift_for(wr_magnitude1_reg);
  wire [4:0] use_shift = wr_first_reg ? first_shift : slot_shift_reg[wr_slot_reg[1]];
  wire [SLOT_W-1:0] take_slot = wr_slot_reg[0];

  integer i;

  assign rd_data = ram_rd_data[rd_slot];

  // Report the last dump of a slot in the cycle it is taken
  assign full_valid = wr_valid_reg[0] && collecting[take_slot] && !slot_skip_reg[take_slot] &&
      (slot_count_reg[take_slot] + 10'd1 == slot_dumps_reg[take_slot]);
  assign full_slot = take_slot;

  genvar ref_index;
  generate
    for (ref_index = 0; ref_index < SLOTS; ref_index = ref_index + 1) begin : g_ref
      assign ref_samples[SIDX_W*ref_index+:SIDX_W] = slot_ref_reg[ref_index];
    end
  endgenerate

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_buffer
      itz_ram_1r1w #(
          .WIDTH (ENTRY_W),
          .DEPTH (`ITZ_FA_DEPTH),
          .ADDR_W(10)
      ) u_buffer (
          .clk    (clk),
          .wr_en  (wr_valid_reg[4] && (wr_slot_reg[4] == slot)),
          .wr_addr(wr_addr_reg[4]),
          .wr_data(wr_entry_reg),
          .rd_en  (buf_rd_en_reg[slot]),
          .rd_addr(buf_rd_addr_reg[slot]),
          .rd_data(ram_rd_data[slot])
      );
    end
  endgenerate

  // Register the read port once per slot
  // The engine address fans out to 80 RAM macros, so each slot gets its own copy. Read data
  // returns two cycles after the engine issues the address.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        buf_rd_en_reg[i]   <= 1'b0;
        buf_rd_addr_reg[i] <= 10'd0;
      end
    end else begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        buf_rd_en_reg[i]   <= rd_en && (rd_slot == i[SLOT_W-1:0]);
        buf_rd_addr_reg[i] <= rd_addr;
      end
    end
  end

  // Requantize dumps into the slot buffers
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        slot_skip_reg[i]  <= 1'b0;
        slot_count_reg[i] <= 10'd0;
        slot_dumps_reg[i] <= 10'd0;
        slot_shift_reg[i] <= 5'd0;
        slot_ref_reg[i]   <= {SIDX_W{1'b0}};
      end
      for (i = 0; i < 5; i = i + 1) begin
        wr_valid_reg[i] <= 1'b0;
        wr_slot_reg[i]  <= {SLOT_W{1'b0}};
      end
      for (i = 1; i < 5; i = i + 1) begin
        wr_addr_reg[i] <= 10'd0;
      end
      wr_acc_reg <= {(3 * 2 * ACC_W) {1'b0}};
      wr_acc2_reg <= {(3 * 2 * ACC_W) {1'b0}};
      wr_acc3_reg <= {(3 * 2 * ACC_W) {1'b0}};
      wr_sample_reg <= {SIDX_W{1'b0}};
      wr_first_reg <= 1'b0;
      wr_magnitude_reg <= {ACC_W{1'b0}};
      wr_magnitude1_reg <= {ACC_W{1'b0}};
      wr_shift_reg <= 5'd0;
      wr_shift2_reg <= 5'd0;
      wr_rounded_reg <= {(6 * (ACC_W + 1)) {1'b0}};
      wr_entry_reg <= {ENTRY_W{1'b0}};
    end else begin
      // Open a slot when its channel starts
      if (open_valid) begin
        slot_skip_reg[open_slot]  <= open_skip;
        slot_count_reg[open_slot] <= 10'd0;
        slot_dumps_reg[open_slot] <= open_dumps;
        slot_ref_reg[open_slot]   <= open_start;
      end

      // Take a dump, or skip the partial first one
      wr_valid_reg[0] <= dump_valid;
      wr_slot_reg[0] <= dump_slot;
      wr_acc_reg <= dump_acc;
      wr_sample_reg <= dump_sample;
      wr_magnitude_reg <= dump_magnitude;
      wr_valid_reg[1] <= 1'b0;
      if (wr_valid_reg[0] && collecting[take_slot]) begin
        if (slot_skip_reg[take_slot]) begin
          slot_skip_reg[take_slot] <= 1'b0;
          slot_ref_reg[take_slot]  <= wr_sample_reg;
        end else begin
          wr_valid_reg[1] <= 1'b1;
          wr_addr_reg[1] <= slot_count_reg[take_slot];
          slot_count_reg[take_slot] <= slot_count_reg[take_slot] + 10'd1;
        end
      end
      wr_slot_reg[1] <= wr_slot_reg[0];
      wr_first_reg <= (slot_count_reg[take_slot] == 10'd0);
      wr_acc2_reg <= wr_acc_reg;
      wr_magnitude1_reg <= wr_magnitude_reg;

      // Requantize with the shift of the slot
      wr_valid_reg[2] <= wr_valid_reg[1];
      wr_slot_reg[2] <= wr_slot_reg[1];
      wr_addr_reg[2] <= wr_addr_reg[1];
      wr_shift_reg <= use_shift;
      wr_acc3_reg <= wr_acc2_reg;
      if (wr_valid_reg[1] && wr_first_reg) begin
        slot_shift_reg[wr_slot_reg[1]] <= first_shift;
      end
      wr_valid_reg[3] <= wr_valid_reg[2];
      wr_slot_reg[3] <= wr_slot_reg[2];
      wr_addr_reg[3] <= wr_addr_reg[2];
      wr_shift2_reg <= wr_shift_reg;
      wr_rounded_reg <= round_parts(wr_acc3_reg, wr_shift_reg);

      // Shift and clamp in the next stage
      wr_valid_reg[4] <= wr_valid_reg[3];
      wr_slot_reg[4] <= wr_slot_reg[3];
      wr_addr_reg[4] <= wr_addr_reg[3];
      wr_entry_reg <= shift_clamp(wr_rounded_reg, wr_shift2_reg);
    end
  end

  // OR of the tap magnitudes, whose bit length equals that of the largest
  function automatic [ACC_W-1:0] magnitude_or;
    input [3*2*ACC_W-1:0] acc;
    reg [ACC_W-1:0] value;
    reg [ACC_W-1:0] result;
    integer part;
    begin
      result = {ACC_W{1'b0}};
      for (part = 0; part < 6; part = part + 1) begin
        value  = acc[ACC_W*part+:ACC_W];
        result = result | (value[ACC_W-1] ? (~value + 1'b1) : value);
      end
      magnitude_or = result;
    end
  endfunction

  function automatic [4:0] shift_for;
    input [ACC_W-1:0] value;
    integer bit_index;
    reg [4:0] length;
    begin
      length = 5'd0;
      for (bit_index = 0; bit_index < ACC_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          length = bit_index[4:0] + 5'd1;
        end
      end
      shift_for = (length > 5'd11) ? length - 5'd11 : 5'd0;
    end
  endfunction

  // Add the rounding half to six components
  function automatic [6*(ACC_W+1)-1:0] round_parts;
    input [3*2*ACC_W-1:0] acc;
    input [4:0] shift;
    reg signed [ACC_W:0] value;
    integer part;
    begin
      for (part = 0; part < 6; part = part + 1) begin
        value = {acc[ACC_W*part+ACC_W-1], acc[ACC_W*part+:ACC_W]};
        if (shift != 5'd0) begin
          value = value + ({{ACC_W{1'b0}}, 1'b1} <<< (shift - 5'd1));
        end
        round_parts[(ACC_W+1)*part+:(ACC_W+1)] = value;
      end
    end
  endfunction

  // Shift and clamp six rounded components to 16 bits
  function automatic [ENTRY_W-1:0] shift_clamp;
    input [6*(ACC_W+1)-1:0] rounded;
    input [4:0] shift;
    reg signed [ACC_W:0] shifted;
    reg [15:0] part_value[0:5];
    reg [ENTRY_W-1:0] entry;
    integer part;
    integer tap;
    begin
      for (part = 0; part < 6; part = part + 1) begin
        shifted = $signed(rounded[(ACC_W+1)*part+:(ACC_W+1)]) >>> shift;
        if (shifted > 29'sd32767) begin
          part_value[part] = 16'sd32767;
        end else if (shifted < -29'sd32767) begin
          part_value[part] = -16'sd32767;
        end else begin
          part_value[part] = shifted[15:0];
        end
      end
      for (tap = 0; tap < 3; tap = tap + 1) begin
        entry[32*tap+:32] = {part_value[2*tap], part_value[2*tap+1]};
      end
      shift_clamp = entry;
    end
  endfunction

endmodule
