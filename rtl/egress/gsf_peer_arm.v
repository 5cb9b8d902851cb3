// ============================================================================
// gsf_peer_arm.v
// Loss timer arming and next-expected queries
// ============================================================================
`include "gsf_defs.vh"

// One job at a time. A request job asks for A and arms the timer only when
// the flow is idle and the request's next sequence is ahead of A. A STATE
// job arms directly. A query job hands the answer to the DONE sequence.
module gsf_peer_arm #(
    parameter FLOW_W = 6
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   job_load,
    input  wire [     FLOW_W-1:0] job_flow,
    input  wire [`GSF_FSEQ_W-1:0] job_seq,
    input  wire                   job_direct,
    input  wire                   query_load,
    input  wire [     FLOW_W-1:0] query_flow,
    output wire                   idle,
    output wire                   query_answer,
    output wire                   nxt_req_valid,
    input  wire                   nxt_req_ready,
    output wire [     FLOW_W-1:0] nxt_req_flow,
    input  wire                   nxt_rsp_valid,
    input  wire [`GSF_FSEQ_W-1:0] nxt_rsp_seq,
    input  wire                   nxt_rsp_idle,
    output wire                   arm_valid,
    input  wire                   arm_ready,
    output wire [     FLOW_W-1:0] arm_flow,
    output wire [`GSF_FSEQ_W-1:0] arm_seq
);

  localparam SEQ_W = `GSF_FSEQ_W;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_QUERY = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;
  localparam [1:0] ST_ARM = 2'd3;

  reg  [       1:0] state_reg;
  reg  [FLOW_W-1:0] flow_reg;
  reg  [ SEQ_W-1:0] seq_reg;
  reg               check_reg;

  // Next sequence ahead of A, in 11-bit modular order
  wire [ SEQ_W-1:0] seq_ahead = seq_reg - nxt_rsp_seq;
  wire              seq_beyond = (seq_ahead != {SEQ_W{1'b0}}) && !seq_ahead[SEQ_W-1];

  assign idle = (state_reg == ST_IDLE);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      check_reg <= 1'b0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (query_load) begin
            state_reg <= ST_QUERY;
            check_reg <= 1'b0;
          end else if (job_load) begin
            state_reg <= job_direct ? ST_ARM : ST_QUERY;
            check_reg <= 1'b1;
          end
        end
        ST_QUERY: begin
          if (nxt_req_ready) begin
            state_reg <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (nxt_rsp_valid) begin
            state_reg <= (check_reg && nxt_rsp_idle && seq_beyond) ? ST_ARM : ST_IDLE;
          end
        end
        ST_ARM: begin
          if (arm_ready) begin
            state_reg <= ST_IDLE;
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (idle && query_load) begin
      flow_reg <= query_flow;
    end else if (idle && job_load) begin
      flow_reg <= job_flow;
      seq_reg  <= job_seq;
    end
  end

  assign query_answer  = (state_reg == ST_WAIT) && nxt_rsp_valid && !check_reg;
  assign nxt_req_valid = (state_reg == ST_QUERY);
  assign nxt_req_flow  = flow_reg;
  assign arm_valid     = (state_reg == ST_ARM);
  assign arm_flow      = flow_reg;
  assign arm_seq       = seq_reg;

endmodule
