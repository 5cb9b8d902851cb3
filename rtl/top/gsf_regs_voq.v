// ============================================================================
// gsf_regs_voq.v
// VOQ indirect access and flush commands
// ============================================================================
`include "gsf_defs.vh"

module gsf_regs_voq #(
    parameter NODES   = 16,
    parameter CLASSES = 4,
    parameter VOQ_W   = $clog2(NODES * CLASSES)
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    // APB write
    input wire        wr_access,
    input wire [11:0] addr,
    input wire [15:0] wdata,
    input wire [15:0] wmask,
    input wire        lane0_strobe,

    // VOQ_SEL, VOQ_DATA, VOQ_OCC and the VOQ_CMD busy flag
    input  wire [ 8:0] voq_sel,
    output wire [15:0] voq_data,
    output wire [15:0] voq_occ,
    output wire        voq_busy,

    // VOQ flush and indirect access
    output wire             flush_valid,
    input  wire             flush_ready,
    output wire [VOQ_W-1:0] flush_voq,
    output wire             ind_req_valid,
    input  wire             ind_req_ready,
    output wire             ind_req_write,
    output wire [VOQ_W-1:0] ind_req_voq,
    output wire [     15:0] ind_req_wdata,
    input  wire             ind_rsp_valid,
    input  wire [     15:0] ind_rsp_threshold,
    input  wire [     15:0] ind_rsp_occupancy
);

  // Only the VOQ offsets are decoded here
  /* verilator lint_off UNUSEDPARAM */
  `include "gsf_regs_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam VOQS = NODES * CLASSES;

  // VOQ command bits and states
  localparam CMD_READ = 0;
  localparam CMD_WRITE = 1;
  localparam CMD_FLUSH = 2;
  localparam [1:0] VC_IDLE = 2'd0;
  localparam [1:0] VC_VOID = 2'd1;
  localparam [1:0] VC_REQ = 2'd2;
  localparam [1:0] VC_RSP = 2'd3;

  reg [15:0] voq_data_reg;
  reg [15:0] voq_occ_reg;
  reg [1:0] voq_state_reg;
  reg [2:0] voq_cmd_reg;
  reg [VOQ_W-1:0] voq_index_reg;
  reg [15:0] voq_wdata_reg;

  function [15:0] merge16;
    input [15:0] old;
    input [15:0] data;
    input [15:0] mask;
    begin
      merge16 = (old & ~mask) | (data & mask);
    end
  endfunction

  // ----------------------------------------------------------------------------
  // VOQ indirect access and flush
  // ----------------------------------------------------------------------------
  wire [2:0] cmd_bits = wdata[2:0] & {3{lane0_strobe}};
  wire cmd_one_hot = (cmd_bits == 3'b001) || (cmd_bits == 3'b010) || (cmd_bits == 3'b100);
  wire cmd_start = wr_access && (addr == A_VOQ_CMD) && (voq_state_reg == VC_IDLE) && cmd_one_hot;
  wire cmd_in_range = ({23'd0, voq_sel} < VOQS);
  wire cmd_flush = voq_cmd_reg[CMD_FLUSH];
  wire cmd_req = (voq_state_reg == VC_REQ) && init_done;
  wire cmd_taken = cmd_flush ? (cmd_req && flush_ready) : (cmd_req && ind_req_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      voq_state_reg <= VC_IDLE;
      voq_cmd_reg   <= 3'd0;
    end else begin
      case (voq_state_reg)
        VC_IDLE: begin
          if (cmd_start) begin
            voq_state_reg <= cmd_in_range ? VC_REQ : VC_VOID;
            voq_cmd_reg   <= cmd_bits;
          end
        end
        VC_VOID: voq_state_reg <= VC_IDLE;
        VC_REQ: begin
          if (cmd_taken) begin
            voq_state_reg <= cmd_flush ? VC_IDLE : VC_RSP;
          end
        end
        default: begin
          if (ind_rsp_valid) begin
            voq_state_reg <= VC_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (cmd_start) begin
      voq_index_reg <= voq_sel[VOQ_W-1:0];
      voq_wdata_reg <= voq_data_reg;
    end
  end

  wire voq_rsp_read = (voq_state_reg == VC_RSP) && ind_rsp_valid && voq_cmd_reg[CMD_READ];

  always @(posedge clk) begin
    if (!rst_n) begin
      voq_data_reg <= 16'd0;
      voq_occ_reg  <= 16'd0;
    end else if (voq_rsp_read) begin
      voq_data_reg <= ind_rsp_threshold;
      voq_occ_reg  <= ind_rsp_occupancy;
    end else if (wr_access && (addr == A_VOQ_DATA)) begin
      voq_data_reg <= merge16(voq_data_reg, wdata, wmask);
    end
  end

  assign voq_busy      = (voq_state_reg != VC_IDLE);

  assign voq_data      = voq_data_reg;
  assign voq_occ       = voq_occ_reg;
  assign flush_valid   = cmd_req && cmd_flush;
  assign flush_voq     = voq_index_reg;
  assign ind_req_valid = cmd_req && !cmd_flush;
  assign ind_req_write = voq_cmd_reg[CMD_WRITE];
  assign ind_req_voq   = voq_index_reg;
  assign ind_req_wdata = voq_wdata_reg;

endmodule
