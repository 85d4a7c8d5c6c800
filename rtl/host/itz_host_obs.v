// AGC and error count registers

`include "itz_defs.vh"

module itz_host_obs (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [              11:0] offset,
    input  wire [              31:0] wdata,
    input  wire [               3:0] strb,
    input  wire                      obs_write,
    output reg  [              31:0] obs_rdata,
    output reg                       obs_hit,
    output reg                       obs_ro,
    output wire                      obs_refuse,
    input  wire                      agc_window_event,
    input  wire                      overrun_event,
    input  wire                      fe_error_event,
    input  wire [`ITZ_AGC_BUS_W-1:0] agc_i_count,
    input  wire [`ITZ_AGC_BUS_W-1:0] agc_q_count,
    output wire [               4:0] cfg_agc_window,
    output wire                      cfg_agc_restart
);

  localparam integer COUNT_W = `ITZ_AGC_COUNT_W;
  localparam integer ERROR_COUNT_W = 16;
  localparam [4:0] WINDOW_MIN = `ITZ_AGC_WINDOW_MIN;
  localparam [4:0] WINDOW_MAX = `ITZ_AGC_WINDOW_MAX;
  localparam [4:0] WINDOW_RESET = `ITZ_AGC_WINDOW_RST;

  // Register offsets
  localparam [11:0] A_OVERRUN_COUNT = 12'h0D8;
  localparam [11:0] A_FE_ERROR_COUNT = 12'h0F8;
  localparam [11:0] A_AGC_CFG = 12'h240;
  localparam [11:0] A_AGC_STATUS = 12'h244;
  localparam [11:0] A_AGC_I_HIST0 = 12'h260;
  localparam [11:0] A_AGC_Q_HIST7 = 12'h29C;

  // Refuse a window length outside the specification's range
  wire window_written = obs_write && (offset == A_AGC_CFG);
  wire window_legal = (wdata[4:0] >= WINDOW_MIN) && (wdata[4:0] <= WINDOW_MAX);

  assign obs_refuse = (offset == A_AGC_CFG) && strb[0] && !window_legal;

  // Hold the window length, restart the count on every accepted write
  reg [4:0] window_reg;
  reg       restart_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      window_reg  <= WINDOW_RESET;
      restart_reg <= 1'b0;
    end else begin
      restart_reg <= window_written;
      if (window_written && strb[0]) begin
        window_reg <= wdata[4:0];
      end
    end
  end

  // Count windows and errors
  reg [             15:0] windows_reg;
  reg [ERROR_COUNT_W-1:0] overruns_reg;
  reg [ERROR_COUNT_W-1:0] fe_errors_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      windows_reg   <= 16'd0;
      overruns_reg  <= {ERROR_COUNT_W{1'b0}};
      fe_errors_reg <= {ERROR_COUNT_W{1'b0}};
    end else begin
      if (agc_window_event) begin
        windows_reg <= windows_reg + 16'd1;
      end
      if (overrun_event && !(&overruns_reg)) begin
        overruns_reg <= overruns_reg + 1'b1;
      end
      if (fe_error_event && !(&fe_errors_reg)) begin
        fe_errors_reg <= fe_errors_reg + 1'b1;
      end
    end
  end

  // Select one level count
  wire [2:0] hist_level = offset[4:2];
  wire [`ITZ_AGC_BUS_W-1:0] hist_bus = offset[7] ? agc_q_count : agc_i_count;
  wire [COUNT_W-1:0] hist_count = hist_bus[hist_level*COUNT_W+:COUNT_W];

  // Read and decode
  always @(*) begin
    obs_rdata = 32'd0;
    obs_hit   = 1'b1;
    obs_ro    = 1'b1;
    case (offset)
      A_AGC_CFG: begin
        obs_rdata = {27'd0, window_reg};
        obs_ro    = 1'b0;
      end
      A_AGC_STATUS: obs_rdata = {16'd0, windows_reg};
      A_OVERRUN_COUNT: obs_rdata = {{(32 - ERROR_COUNT_W) {1'b0}}, overruns_reg};
      A_FE_ERROR_COUNT: obs_rdata = {{(32 - ERROR_COUNT_W) {1'b0}}, fe_errors_reg};
      default: begin
        if (offset >= A_AGC_I_HIST0 && offset <= A_AGC_Q_HIST7) begin
          obs_rdata = {{(32 - COUNT_W) {1'b0}}, hist_count};
        end else begin
          obs_hit = 1'b0;
          obs_ro  = 1'b0;
        end
      end
    endcase
  end

  // Only byte 0 holds a field
  wire unused_bytes = &{1'b0, wdata[31:5], strb[3:1]};

  assign cfg_agc_window  = window_reg;
  assign cfg_agc_restart = restart_reg;

endmodule
