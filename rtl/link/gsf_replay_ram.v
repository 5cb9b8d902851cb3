// ============================================================================
// gsf_replay_ram.v
// Shared replay RAM for the link transmitters
// ============================================================================
`include "gsf_defs.vh"

module gsf_replay_ram #(
    parameter LINKS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire scrub_en,

    input  wire [                 LINKS-1:0] rp_req,
    input  wire [                 LINKS-1:0] rp_we,
    input  wire [               LINKS*5-1:0] rp_addr,
    input  wire [LINKS*(`GSF_IDESC_W+1)-1:0] rp_wdata,
    output wire [                 LINKS-1:0] rp_gnt,
    output wire [                 LINKS-1:0] rp_rvalid,
    output wire [            `GSF_IDESC_W:0] rp_rdata,
    output wire                              rp_runcorr,

    output wire ecc_corr,
    output wire ecc_uncorr
);

  localparam ENTRY_W = `GSF_IDESC_W + 1;
  localparam DEPTH = LINKS * `GSF_REPLAY_DEPTH;
  localparam ADDR_W = $clog2(DEPTH);
  localparam LINK_W = LINKS > 1 ? $clog2(LINKS) : 1;
  localparam integer LAST_INDEX = DEPTH - 1;

  // ----------------------------------------------------------------------------
  // Initialization walk
  // ----------------------------------------------------------------------------
  // Every entry is written once after reset, so the scrub never meets a word
  // with random check bits. Requests wait until the walk ends.
  reg              init_busy_reg;
  reg [ADDR_W-1:0] init_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_busy_reg <= 1'b1;
      init_addr_reg <= {ADDR_W{1'b0}};
    end else if (init_busy_reg) begin
      init_addr_reg <= init_addr_reg + 1'b1;
      if (init_addr_reg == LAST_INDEX[ADDR_W-1:0]) begin
        init_busy_reg <= 1'b0;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Registered round-robin grant
  // ----------------------------------------------------------------------------
  // A requester holds its request, direction and address up to the cycle of
  // its grant, and the write data of that cycle is written. The link granted
  // last is masked out of the next choice, because its request is still
  // raised while it sees the grant.
  wire [ LINKS-1:0] grant;
  wire [LINK_W-1:0] grant_idx;
  reg  [ LINKS-1:0] grant_reg;
  reg  [LINK_W-1:0] grant_idx_reg;
  reg               granted_reg;
  wire [ LINKS-1:0] req_open = rp_req & ~grant_reg & {LINKS{!init_busy_reg}};
  wire              granted = |req_open;

  gsf_rr_arb #(
      .N(LINKS)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (req_open),
      .grant    (grant),
      .grant_idx(grant_idx),
      .accept   (granted)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_reg     <= {LINKS{1'b0}};
      grant_idx_reg <= {LINK_W{1'b0}};
      granted_reg   <= 1'b0;
    end else begin
      grant_reg     <= grant;
      grant_idx_reg <= grant_idx;
      granted_reg   <= granted;
    end
  end

  // ----------------------------------------------------------------------------
  // RAM access
  // ----------------------------------------------------------------------------
  wire [        4:0] link_addr = rp_addr[grant_idx_reg*5+:5];
  wire [ ADDR_W-1:0] port_addr = {grant_idx_reg, link_addr};
  wire               port_we = rp_we[grant_idx_reg];
  wire [ENTRY_W-1:0] port_wdata = rp_wdata[grant_idx_reg*ENTRY_W+:ENTRY_W];

  wire               ram_req = init_busy_reg || granted_reg;
  wire               ram_we = init_busy_reg || port_we;
  wire [ ADDR_W-1:0] ram_addr = init_busy_reg ? init_addr_reg : port_addr;
  wire [ENTRY_W-1:0] ram_wdata = init_busy_reg ? {ENTRY_W{1'b0}} : port_wdata;
  wire               ram_rvalid;
  wire [ENTRY_W-1:0] ram_rdata;
  wire               rd_err_corr;
  wire               rd_err_uncorr;

  gsf_ram_1p #(
      .DEPTH (DEPTH),
      .DATA_W(ENTRY_W)
  ) u_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (ram_req),
      .we           (ram_we),
      .addr         (ram_addr),
      .wdata        (ram_wdata),
      .rvalid       (ram_rvalid),
      .rdata        (ram_rdata),
      .rd_err_corr  (rd_err_corr),
      .rd_err_uncorr(rd_err_uncorr),
      .scrub_en     (scrub_en && !init_busy_reg),
      .err_corr     (ecc_corr),
      .err_uncorr   (ecc_uncorr)
  );

  // ----------------------------------------------------------------------------
  // Registered read return
  // ----------------------------------------------------------------------------
  reg [  LINKS-1:0] read_link_reg;
  reg [  LINKS-1:0] rvalid_reg;
  reg [ENTRY_W-1:0] rdata_reg;
  reg               runcorr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_link_reg <= {LINKS{1'b0}};
      rvalid_reg    <= {LINKS{1'b0}};
      runcorr_reg   <= 1'b0;
    end else begin
      read_link_reg <= (granted_reg && !port_we) ? grant_reg : {LINKS{1'b0}};
      rvalid_reg    <= read_link_reg & {LINKS{ram_rvalid}};
      runcorr_reg   <= rd_err_uncorr;
    end
  end

  always @(posedge clk) begin
    if (ram_rvalid) begin
      rdata_reg <= ram_rdata;
    end
  end

  assign rp_gnt     = grant_reg;
  assign rp_rvalid  = rvalid_reg;
  assign rp_rdata   = rdata_reg;
  assign rp_runcorr = runcorr_reg;

  // Corrected reads are already counted through err_corr, which also
  // covers the scrub
  wire unused_corr = rd_err_corr;

endmodule
