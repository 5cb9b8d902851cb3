// ============================================================================
// gsf_regs_config.v
// Configuration registers and their APB writes
// ============================================================================
`include "gsf_defs.vh"

module gsf_regs_config #(
    parameter NODES   = 16,
    parameter CLASSES = 4,
    parameter LINKS   = 4,
    parameter INT_W   = 18
) (
    input wire clk,
    input wire rst_n,

    // APB write
    input wire        wr_access,
    input wire [11:0] addr,
    input wire [31:0] wdata,
    input wire [31:0] lane_mask,
    input wire        enable,

    // Registers
    output wire                   scrub,
    output wire [`GSF_NODE_W-1:0] node_id,
    output wire [      NODES-1:0] peer_present,
    output wire [      LINKS-1:0] link_enable,
    output wire [      INT_W-1:0] int_enable,
    output wire [            3:0] strict_level,
    output wire [           15:0] shaper_rate,
    output wire [           15:0] shaper_burst,
    output wire [           15:0] age_time,
    output wire [           15:0] refresh_time,
    output wire [           15:0] loss_timeout,
    output wire [           15:0] resync_timer,
    output wire [            7:0] ctrl_gap,
    output wire [           15:0] replay_timeout,
    output wire [           15:0] ack_timer,
    output wire [           15:0] rx_timeout,
    output wire [            7:0] replay_limit,
    output wire [           15:0] crc_window,
    output wire [            7:0] crc_threshold,
    output wire [            8:0] voq_sel,

    // Interrupt enable write
    input  wire [INT_W-1:0] int_valid,
    output wire [INT_W-1:0] int_enable_next,

    // Per-node and per-class registers, read views and scheduler values
    output wire [         63:0] present_view,
    output wire [         63:0] quantum_view,
    output wire [         63:0] weight_view,
    output wire [CLASSES*8-1:0] cfg_quantum,
    output wire [CLASSES*8-1:0] cfg_class_weight
);

  // Only the offsets of the registers held here are decoded
  /* verilator lint_off UNUSEDPARAM */
  `include "gsf_regs_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NW = `GSF_NODE_W;

  // Reset values
  localparam integer STRICT_RESET = CLASSES;
  localparam [7:0] QUANTUM_RESET = 8'h08;
  localparam [7:0] WEIGHT_RESET = 8'h01;
  localparam [15:0] SHAPER_RATE_RESET = 16'h2492;
  localparam [15:0] SHAPER_BURST_RESET = 16'h0040;
  localparam [15:0] AGE_TIME_RESET = 16'h1000;
  localparam [15:0] REFRESH_TIME_RESET = 16'h0800;
  localparam [15:0] LOSS_TIMEOUT_RESET = 16'h0400;
  localparam [15:0] RESYNC_TIMER_RESET = 16'h0800;
  localparam [7:0] CTRL_GAP_RESET = 8'h40;
  localparam [15:0] REPLAY_TIMEOUT_RESET = 16'h0100;
  localparam [15:0] ACK_TIMER_RESET = 16'h0020;
  localparam [15:0] RX_TIMEOUT_RESET = 16'h0400;
  localparam [7:0] REPLAY_LIMIT_RESET = 8'h08;
  localparam [15:0] CRC_WINDOW_RESET = 16'h1000;
  localparam [7:0] CRC_THRESHOLD_RESET = 8'h08;

  // ----------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------
  reg scrub_reg;
  reg [NW-1:0] node_id_reg;
  reg [NODES-1:0] peer_present_reg;
  reg [LINKS-1:0] link_enable_reg;
  reg [INT_W-1:0] int_enable_reg;
  reg [3:0] strict_level_reg;
  reg [CLASSES*8-1:0] quantum_reg;
  reg [CLASSES*8-1:0] weight_reg;
  reg [15:0] shaper_rate_reg;
  reg [15:0] shaper_burst_reg;
  reg [15:0] age_time_reg;
  reg [15:0] refresh_time_reg;
  reg [15:0] loss_timeout_reg;
  reg [15:0] resync_timer_reg;
  reg [7:0] ctrl_gap_reg;
  reg [15:0] replay_timeout_reg;
  reg [15:0] ack_timer_reg;
  reg [15:0] rx_timeout_reg;
  reg [7:0] replay_limit_reg;
  reg [15:0] crc_window_reg;
  reg [7:0] crc_threshold_reg;
  reg [8:0] voq_sel_reg;

  function [31:0] merge;
    input [31:0] old;
    input [31:0] data;
    input [31:0] mask;
    begin
      merge = (old & ~mask) | (data & mask);
    end
  endfunction

  // Wide views of the per-node and per-class registers
  assign present_view[NODES-1:0] = peer_present_reg;
  assign quantum_view[CLASSES*8-1:0] = quantum_reg;
  assign weight_view[CLASSES*8-1:0] = weight_reg;

  generate
    if (NODES < 64) begin : gen_node_pad
      assign present_view[63:NODES] = {(64 - NODES) {1'b0}};
    end
    if (CLASSES < 8) begin : gen_class_pad
      assign quantum_view[63:CLASSES*8] = {(64 - CLASSES * 8) {1'b0}};
      assign weight_view[63:CLASSES*8]  = {(64 - CLASSES * 8) {1'b0}};
    end
  endgenerate

  // Bits above the build's nodes and classes are dropped on write
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] present_write_lo = {present_view[63:32], merge(present_view[31:0], wdata, lane_mask)};
  wire [63:0] present_write_hi = {merge(present_view[63:32], wdata, lane_mask), present_view[31:0]};
  wire [63:0] quantum_write_0 = {quantum_view[63:32], merge(quantum_view[31:0], wdata, lane_mask)};
  wire [63:0] quantum_write_1 = {merge(quantum_view[63:32], wdata, lane_mask), quantum_view[31:0]};
  wire [63:0] weight_write_0 = {weight_view[63:32], merge(weight_view[31:0], wdata, lane_mask)};
  wire [63:0] weight_write_1 = {merge(weight_view[63:32], wdata, lane_mask), weight_view[31:0]};
  wire [31:0] voq_sel_write = merge({23'd0, voq_sel_reg}, wdata, lane_mask);
  /* verilator lint_on UNUSEDSIGNAL */

  // Merged write values of the narrow registers
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] ctrl_write = merge({30'd0, scrub_reg, enable}, wdata, lane_mask);
  wire [31:0] node_id_write = merge({{(32 - NW) {1'b0}}, node_id_reg}, wdata, lane_mask);
  wire [31:0] link_enable_write = merge({{(32 - LINKS) {1'b0}}, link_enable_reg}, wdata, lane_mask);
  wire [31:0] int_enable_write = merge({{(32 - INT_W) {1'b0}}, int_enable_reg}, wdata, lane_mask);
  wire [31:0] strict_write = merge({28'd0, strict_level_reg}, wdata, lane_mask);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] data16 = wdata[15:0];
  wire [15:0] mask16 = lane_mask[15:0];
  wire [7:0] data8 = wdata[7:0];
  wire [7:0] mask8 = lane_mask[7:0];

  function [15:0] merge16;
    input [15:0] old;
    input [15:0] data;
    input [15:0] mask;
    begin
      merge16 = (old & ~mask) | (data & mask);
    end
  endfunction

  function [7:0] merge8;
    input [7:0] old;
    input [7:0] data;
    input [7:0] mask;
    begin
      merge8 = (old & ~mask) | (data & mask);
    end
  endfunction


  // ----------------------------------------------------------------------------
  // Configuration writes
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_reg          <= 1'b0;
      node_id_reg        <= {NW{1'b0}};
      peer_present_reg   <= {NODES{1'b0}};
      link_enable_reg    <= {LINKS{1'b0}};
      int_enable_reg     <= {INT_W{1'b0}};
      strict_level_reg   <= STRICT_RESET[3:0];
      quantum_reg        <= {CLASSES{QUANTUM_RESET}};
      weight_reg         <= {CLASSES{WEIGHT_RESET}};
      shaper_rate_reg    <= SHAPER_RATE_RESET;
      shaper_burst_reg   <= SHAPER_BURST_RESET;
      age_time_reg       <= AGE_TIME_RESET;
      refresh_time_reg   <= REFRESH_TIME_RESET;
      loss_timeout_reg   <= LOSS_TIMEOUT_RESET;
      resync_timer_reg   <= RESYNC_TIMER_RESET;
      ctrl_gap_reg       <= CTRL_GAP_RESET;
      replay_timeout_reg <= REPLAY_TIMEOUT_RESET;
      ack_timer_reg      <= ACK_TIMER_RESET;
      rx_timeout_reg     <= RX_TIMEOUT_RESET;
      replay_limit_reg   <= REPLAY_LIMIT_RESET;
      crc_window_reg     <= CRC_WINDOW_RESET;
      crc_threshold_reg  <= CRC_THRESHOLD_RESET;
      voq_sel_reg        <= 9'd0;
    end else if (wr_access) begin
      case (addr)
        A_CTRL: scrub_reg <= ctrl_write[1];
        A_NODE_ID: if (!enable) node_id_reg <= node_id_write[NW-1:0];
        A_PEER_PRESENT_LO: peer_present_reg <= present_write_lo[NODES-1:0];
        A_PEER_PRESENT_HI: peer_present_reg <= present_write_hi[NODES-1:0];
        A_LINK_ENABLE: link_enable_reg <= link_enable_write[LINKS-1:0];
        A_INT_ENABLE: int_enable_reg <= int_enable_write[INT_W-1:0] & int_valid;
        A_STRICT_LEVEL: strict_level_reg <= strict_write[3:0];
        A_QUANTUM0: quantum_reg <= quantum_write_0[CLASSES*8-1:0];
        A_QUANTUM1: quantum_reg <= quantum_write_1[CLASSES*8-1:0];
        A_WEIGHT0: weight_reg <= weight_write_0[CLASSES*8-1:0];
        A_WEIGHT1: weight_reg <= weight_write_1[CLASSES*8-1:0];
        A_SHAPER_RATE: shaper_rate_reg <= merge16(shaper_rate_reg, data16, mask16);
        A_SHAPER_BURST: shaper_burst_reg <= merge16(shaper_burst_reg, data16, mask16);
        A_AGE_TIME: age_time_reg <= merge16(age_time_reg, data16, mask16);
        A_REFRESH_TIME: refresh_time_reg <= merge16(refresh_time_reg, data16, mask16);
        A_LOSS_TIMEOUT: loss_timeout_reg <= merge16(loss_timeout_reg, data16, mask16);
        A_RESYNC_TIMER: resync_timer_reg <= merge16(resync_timer_reg, data16, mask16);
        A_CTRL_GAP: ctrl_gap_reg <= merge8(ctrl_gap_reg, data8, mask8);
        A_REPLAY_TIMEOUT: replay_timeout_reg <= merge16(replay_timeout_reg, data16, mask16);
        A_ACK_TIMER: ack_timer_reg <= merge16(ack_timer_reg, data16, mask16);
        A_RX_TIMEOUT: rx_timeout_reg <= merge16(rx_timeout_reg, data16, mask16);
        A_REPLAY_LIMIT: replay_limit_reg <= merge8(replay_limit_reg, data8, mask8);
        A_CRC_WINDOW: crc_window_reg <= merge16(crc_window_reg, data16, mask16);
        A_CRC_THRESHOLD: crc_threshold_reg <= merge8(crc_threshold_reg, data8, mask8);
        A_VOQ_SEL: voq_sel_reg <= voq_sel_write[8:0];
        default: ;
      endcase
    end
  end


  assign int_enable_next = (wr_access && (addr == A_INT_ENABLE)) ?
      (int_enable_write[INT_W-1:0] & int_valid) : int_enable_reg;

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------
  // Zero quantum and weight fields are taken as one
  genvar c;
  generate
    for (c = 0; c < CLASSES; c = c + 1) begin : gen_class
      wire [7:0] quantum = quantum_reg[c*8+:8];
      wire [7:0] weight = weight_reg[c*8+:8];
      assign cfg_quantum[c*8+:8]      = (quantum == 8'd0) ? 8'd1 : quantum;
      assign cfg_class_weight[c*8+:8] = (weight == 8'd0) ? 8'd1 : weight;
    end
  endgenerate

  assign scrub          = scrub_reg;
  assign node_id        = node_id_reg;
  assign peer_present   = peer_present_reg;
  assign link_enable    = link_enable_reg;
  assign int_enable     = int_enable_reg;
  assign strict_level   = strict_level_reg;
  assign shaper_rate    = shaper_rate_reg;
  assign shaper_burst   = shaper_burst_reg;
  assign age_time       = age_time_reg;
  assign refresh_time   = refresh_time_reg;
  assign loss_timeout   = loss_timeout_reg;
  assign resync_timer   = resync_timer_reg;
  assign ctrl_gap       = ctrl_gap_reg;
  assign replay_timeout = replay_timeout_reg;
  assign ack_timer      = ack_timer_reg;
  assign rx_timeout     = rx_timeout_reg;
  assign replay_limit   = replay_limit_reg;
  assign crc_window     = crc_window_reg;
  assign crc_threshold  = crc_threshold_reg;
  assign voq_sel        = voq_sel_reg;

endmodule
