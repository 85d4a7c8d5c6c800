// Snapshot feeder with sub-bin wipe-off

module itz_cacq_snap_feed (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         start,
    input  wire         stop,
    input  wire [  5:0] block,
    input  wire [  3:0] log2n,
    input  wire [ 15:0] sub_bin,
    input  wire         credit,
    output wire         snap_rd_en,
    output wire [ 12:0] snap_rd_addr,
    input  wire [ 63:0] snap_rd_data,
    output wire         beat_valid,
    output wire [143:0] beat_data,
    output wire         busy
);

  localparam integer LANES = 4;
  localparam integer ADDR_W = 13;
  localparam integer GROUP_W = 10;
  localparam integer STAGES = 4;

  reg running_reg;
  reg [ADDR_W-1:0] base_reg;
  reg [ADDR_W-1:0] addr_reg;
  reg [GROUP_W:0] groups_reg;
  reg [GROUP_W:0] read_group_reg;
  reg [GROUP_W:0] serve_group_reg;
  reg [1:0] read_word_reg;
  reg write_sel_reg;
  reg read_sel_reg;
  reg [2:0] serve_beat_reg;
  reg [1:0] full_reg;

  reg capture_reg;
  reg [1:0] capture_word_reg;
  reg capture_sel_reg;
  reg [63:0] buffer_reg[0:7];

  reg [31:0] phase_reg;
  reg [31:0] phase_step_reg;
  reg [31:0] lane_offset_reg[0:LANES-1];

  wire reads_left = (read_group_reg != groups_reg);
  wire issue = running_reg && reads_left && !full_reg[write_sel_reg] && !stop;
  wire serve = running_reg && full_reg[read_sel_reg] && credit && !stop;

  // Address of the first and the next read
  wire [ADDR_W-1:0] block_base = {7'd0, block} << (log2n - 4'd3);
  wire [1:0] word_next = read_word_reg + 2'd1;
  wire [GROUP_W:0] group_next = (read_word_reg == 2'd3) ? read_group_reg + 1'b1 : read_group_reg;
  wire [ADDR_W-1:0] addr_next = base_reg + ({11'd0, word_next} << (log2n - 4'd5)) + {2'd0, group_next};

  // Start a block. The counters and selects are reset although a start loads them, because in
  // a netlist the start clear can be a function of their own old value, which stays X from an
  // unknown state in a gate-level simulation.
  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg     <= 1'b0;
      full_reg        <= 2'b00;
      capture_reg     <= 1'b0;
      base_reg        <= {ADDR_W{1'b0}};
      addr_reg        <= {ADDR_W{1'b0}};
      groups_reg      <= {(GROUP_W + 1) {1'b0}};
      read_group_reg  <= {(GROUP_W + 1) {1'b0}};
      serve_group_reg <= {(GROUP_W + 1) {1'b0}};
      read_word_reg   <= 2'd0;
      write_sel_reg   <= 1'b0;
      read_sel_reg    <= 1'b0;
      serve_beat_reg  <= 3'd0;
    end else begin
      capture_reg <= issue;
      if (stop) begin
        running_reg <= 1'b0;
        full_reg    <= 2'b00;
      end else if (start) begin
        running_reg     <= 1'b1;
        full_reg        <= 2'b00;
        base_reg        <= block_base;
        addr_reg        <= block_base;
        groups_reg      <= {{GROUP_W{1'b0}}, 1'b1} << (log2n - 4'd5);
        read_group_reg  <= {(GROUP_W + 1) {1'b0}};
        serve_group_reg <= {(GROUP_W + 1) {1'b0}};
        read_word_reg   <= 2'd0;
        write_sel_reg   <= 1'b0;
        read_sel_reg    <= 1'b0;
        serve_beat_reg  <= 3'd0;
      end else begin
        if (issue) begin
          addr_reg      <= addr_next;
          read_word_reg <= word_next;
          if (read_word_reg == 2'd3) begin
            write_sel_reg  <= !write_sel_reg;
            read_group_reg <= group_next;
          end
        end
        if (capture_reg && capture_word_reg == 2'd3) begin
          full_reg[capture_sel_reg] <= 1'b1;
        end
        if (serve) begin
          serve_beat_reg <= serve_beat_reg + 3'd1;
          if (serve_beat_reg == 3'd7) begin
            full_reg[read_sel_reg] <= 1'b0;
            read_sel_reg           <= !read_sel_reg;
            serve_group_reg        <= serve_group_reg + 1'b1;
          end
        end
        if (serve && serve_beat_reg == 3'd7 && serve_group_reg + 1'b1 == groups_reg) begin
          running_reg <= 1'b0;
        end
      end
    end
  end

  // Capture snapshot words into the fill buffer
  always @(posedge clk) begin
    capture_word_reg <= read_word_reg;
    capture_sel_reg  <= write_sel_reg;
    if (capture_reg) begin
      buffer_reg[{capture_sel_reg, capture_word_reg}] <= snap_rd_data;
    end
  end

  assign snap_rd_en   = issue;
  // Drive the address from a register, because the snapshot RAM sits in the resampler.
  assign snap_rd_addr = addr_reg;

  // Advance the wipe-off phases
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 32'd0;
    end else if (start) begin
      phase_reg <= 32'd0;
    end else if (serve) begin
      phase_reg <= phase_reg + phase_step_reg;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      phase_step_reg     <= {16'd0, sub_bin} << (5'd16 - {1'b0, log2n});
      lane_offset_reg[0] <= 32'd0;
      lane_offset_reg[1] <= {2'd0, sub_bin, 14'd0};
      lane_offset_reg[2] <= {1'd0, sub_bin, 15'd0};
      lane_offset_reg[3] <= {2'd0, sub_bin, 14'd0} + {1'd0, sub_bin, 15'd0};
    end
  end

  // Wipe off the sub-bin offset
  reg [STAGES-1:0] stage_valid_reg;
  reg [143:0] beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= {STAGES{1'b0}};
    end else begin
      stage_valid_reg <= {stage_valid_reg[STAGES-2:0], serve};
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      reg         [ 7:0] sample_reg;
      reg         [ 5:0] table_index_reg;
      reg         [ 7:0] sample_delay_reg;
      reg signed  [ 5:0] cos_reg;
      reg signed  [ 5:0] sin_reg;
      reg signed  [ 9:0] prod_ic_reg;
      reg signed  [ 9:0] prod_qs_reg;
      reg signed  [ 9:0] prod_qc_reg;
      reg signed  [ 9:0] prod_is_reg;

      // verilator lint_off UNUSEDSIGNAL
      wire        [31:0] lane_phase = phase_reg + lane_offset_reg[lane];
      // verilator lint_on UNUSEDSIGNAL
      wire        [63:0] lane_word = buffer_reg[{read_sel_reg, lane[1:0]}];
      wire signed [ 5:0] table_cos;
      wire signed [ 5:0] table_sin;
      wire signed [ 3:0] sample_i = sample_delay_reg[7:4];
      wire signed [ 3:0] sample_q = sample_delay_reg[3:0];
      wire signed [10:0] sum_i = {prod_ic_reg[9], prod_ic_reg} + {prod_qs_reg[9], prod_qs_reg};
      wire signed [10:0] sum_q = {prod_qc_reg[9], prod_qc_reg} - {prod_is_reg[9], prod_is_reg};

      itz_wipe_table u_table (
          .phase (table_index_reg),
          .cosine(table_cos),
          .sine  (table_sin)
      );

      always @(posedge clk) begin
        // Pick the sample and its phase
        sample_reg               <= lane_word[serve_beat_reg*8+:8];
        table_index_reg          <= lane_phase[31:26];

        // Look up the table
        sample_delay_reg         <= sample_reg;
        cos_reg                  <= table_cos;
        sin_reg                  <= table_sin;

        // Form the products
        prod_ic_reg              <= sample_i * cos_reg;
        prod_qs_reg              <= sample_q * sin_reg;
        prod_qc_reg              <= sample_q * cos_reg;
        prod_is_reg              <= sample_i * sin_reg;

        // Sum into the beat
        beat_reg[lane*36+18+:18] <= {{7{sum_i[10]}}, sum_i};
        beat_reg[lane*36+:18]    <= {{7{sum_q[10]}}, sum_q};
      end
    end
  endgenerate

  assign beat_valid = stage_valid_reg[STAGES-1];
  assign beat_data = beat_reg;
  assign busy = running_reg || (stage_valid_reg != {STAGES{1'b0}});

endmodule
