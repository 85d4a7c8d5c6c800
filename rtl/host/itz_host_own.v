// Channel ownership

`include "itz_defs.vh"

module itz_host_own (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [  `ITZ_NUM_CH-1:0] host_claim,
    input  wire [  `ITZ_NUM_CH-1:0] host_release,
    input  wire                     claim_req,
    output wire                     claim_grant,
    output wire [    `ITZ_CH_W-1:0] claim_ch,
    output wire [              7:0] claim_tag,
    input  wire                     return_valid,
    input  wire [    `ITZ_CH_W-1:0] return_ch,
    input  wire [              7:0] return_tag,
    output wire                     return_ok,
    output wire                     revoke_valid,
    output wire [    `ITZ_CH_W-1:0] revoke_ch,
    output wire [  `ITZ_NUM_CH-1:0] released_host,
    output wire [`ITZ_NUM_CH*2-1:0] owner
);

  localparam integer NUM_CH = `ITZ_NUM_CH;
  localparam integer CH_W = `ITZ_CH_W;
  localparam integer TAG_W = 8;
  localparam [CH_W-1:0] CH_NONE = {CH_W{1'b1}};
  localparam [CH_W-1:0] CH_COUNT = NUM_CH[CH_W-1:0];

  integer              i;

  reg     [       1:0] owner_reg        [0:NUM_CH-1];
  reg     [ TAG_W-1:0] tag_reg          [0:NUM_CH-1];
  reg                  claim_pend_reg;
  reg                  grant_reg;
  reg     [  CH_W-1:0] grant_ch_reg;
  reg     [ TAG_W-1:0] grant_tag_reg;
  reg                  return_ok_reg;
  reg     [NUM_CH-1:0] revoke_pend_reg;
  reg                  revoke_valid_reg;
  reg     [  CH_W-1:0] revoke_ch_reg;

  // Decode owner states
  reg     [NUM_CH-1:0] is_free;
  reg     [NUM_CH-1:0] is_fine;
  reg     [NUM_CH-1:0] is_host;
  always @(*) begin
    for (i = 0; i < NUM_CH; i = i + 1) begin
      is_free[i] = (owner_reg[i] == `ITZ_OWN_FREE);
      is_fine[i] = (owner_reg[i] == `ITZ_OWN_FINE);
      is_host[i] = (owner_reg[i] == `ITZ_OWN_HOST);
    end
  end

  // Host writes act first, so a claim never takes a channel the host claims in the same cycle
  wire [NUM_CH-1:0] host_take = host_claim & is_free;
  wire [NUM_CH-1:0] host_drop = host_release & (is_host | is_fine);
  wire [NUM_CH-1:0] claimable = is_free & ~host_claim;

  // Pick the lowest free channel for a claim
  reg  [  CH_W-1:0] claim_pick;
  reg               claim_found;
  always @(*) begin
    claim_pick  = CH_NONE;
    claim_found = 1'b0;
    for (i = NUM_CH - 1; i >= 0; i = i - 1) begin
      if (claimable[i]) begin
        claim_pick  = i[CH_W-1:0];
        claim_found = 1'b1;
      end
    end
  end

  wire claim_take = claim_pend_reg && claim_found;

  // Check a return against the owner tag
  wire return_take = return_valid && (return_ch < CH_COUNT) && is_fine[return_ch] &&
      (tag_reg[return_ch] == return_tag) && !host_release[return_ch];

  // Pick one revoke per cycle
  reg [CH_W-1:0] revoke_pick;
  reg revoke_found;
  always @(*) begin
    revoke_pick  = {CH_W{1'b0}};
    revoke_found = 1'b0;
    for (i = NUM_CH - 1; i >= 0; i = i - 1) begin
      if (revoke_pend_reg[i]) begin
        revoke_pick  = i[CH_W-1:0];
        revoke_found = 1'b1;
      end
    end
  end

  // Update owner states and tags
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_CH; i = i + 1) begin
        owner_reg[i] <= `ITZ_OWN_FREE;
        tag_reg[i]   <= {TAG_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NUM_CH; i = i + 1) begin
        if (host_take[i]) begin
          owner_reg[i] <= `ITZ_OWN_HOST;
          tag_reg[i]   <= tag_reg[i] + 1'b1;
        end else if (host_drop[i]) begin
          owner_reg[i] <= `ITZ_OWN_FREE;
          tag_reg[i]   <= tag_reg[i] + 1'b1;
        end else if (claim_take && (claim_pick == i[CH_W-1:0])) begin
          owner_reg[i] <= `ITZ_OWN_FINE;
          tag_reg[i]   <= tag_reg[i] + 1'b1;
        end else if (return_take && (return_ch == i[CH_W-1:0])) begin
          owner_reg[i] <= `ITZ_OWN_FREE;
          tag_reg[i]   <= tag_reg[i] + 1'b1;
        end
      end
    end
  end

  // Grant two cycles after the request
  always @(posedge clk) begin
    if (!rst_n) begin
      claim_pend_reg <= 1'b0;
      grant_reg <= 1'b0;
      grant_ch_reg <= CH_NONE;
      grant_tag_reg <= {TAG_W{1'b0}};
      return_ok_reg <= 1'b0;
    end else begin
      claim_pend_reg <= claim_req;
      grant_reg <= claim_pend_reg;
      if (claim_pend_reg) begin
        grant_ch_reg  <= claim_pick;
        grant_tag_reg <= claim_found ? tag_reg[claim_pick] + 1'b1 : {TAG_W{1'b0}};
      end
      return_ok_reg <= return_take;
    end
  end

  // Revoke fine channels released by the host
  always @(posedge clk) begin
    if (!rst_n) begin
      revoke_pend_reg <= {NUM_CH{1'b0}};
      revoke_valid_reg <= 1'b0;
      revoke_ch_reg <= {CH_W{1'b0}};
    end else begin
      revoke_valid_reg <= revoke_found;
      if (revoke_found) begin
        revoke_ch_reg <= revoke_pick;
      end
      for (i = 0; i < NUM_CH; i = i + 1) begin
        if (host_release[i] && is_fine[i]) begin
          revoke_pend_reg[i] <= 1'b1;
        end else if (revoke_found && (revoke_pick == i[CH_W-1:0])) begin
          revoke_pend_reg[i] <= 1'b0;
        end
      end
    end
  end

  // Outputs
  genvar g;
  generate
    for (g = 0; g < NUM_CH; g = g + 1) begin : g_owner
      assign owner[g*2+:2] = owner_reg[g];
    end
  endgenerate

  assign claim_grant = grant_reg;
  assign claim_ch = grant_ch_reg;
  assign claim_tag = grant_tag_reg;
  assign return_ok = return_ok_reg;
  assign revoke_valid = revoke_valid_reg;
  assign revoke_ch = revoke_ch_reg;
  assign released_host = host_release & (is_host | is_fine);

endmodule
