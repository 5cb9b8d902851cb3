// ============================================================================
// gsf_peer_mark.v
// Loss timer marks, set-A and drain checks per flow
// ============================================================================
`include "gsf_defs.vh"

// One job at a time. A request job arms the timer when the flow is idle and
// the request's next sequence is ahead of A. A state job waits for the egress
// scheduler's count of cells granted and not accounted, records the flow's
// mark and arms it (or sets A at a reset owner). A check job compares A with
// the recorded mark and arms the mark again when the flow has gone idle
// short of it.
module gsf_peer_mark #(
    parameter FLOWS  = 64,
    parameter FLOW_W = 6
) (
    input  wire clk,
    input  wire rst_n,
    output wire init_done,

    // Jobs
    input  wire                    job_load,
    input  wire [             1:0] job_kind,
    input  wire [      FLOW_W-1:0] job_flow,
    input  wire [ `GSF_FSEQ_W-1:0] job_seq,
    input  wire [`GSF_EPOCH_W-1:0] job_epoch,
    input  wire                    job_reset,
    input  wire                    job_held,
    input  wire                    job_inside,
    output wire                    idle,

    // Check answer
    output wire                   answer_valid,
    output wire [`GSF_FSEQ_W-1:0] answer_seq,
    output wire                   answer_reached,
    output wire                   answer_discard,

    // Egress scheduler count for a state entry
    input wire                   owed_valid,
    input wire [`GSF_FSEQ_W-1:0] owed_cells,

    // Resequencer
    output wire                   nxt_req_valid,
    input  wire                   nxt_req_ready,
    output wire [     FLOW_W-1:0] nxt_req_flow,
    input  wire                   nxt_rsp_valid,
    input  wire [`GSF_FSEQ_W-1:0] nxt_rsp_seq,
    input  wire                   nxt_rsp_idle,
    input  wire                   nxt_rsp_owed,
    output wire                   arm_valid,
    input  wire                   arm_ready,
    output wire [     FLOW_W-1:0] arm_flow,
    output wire [`GSF_FSEQ_W-1:0] arm_seq,
    output wire                   seta_valid,
    input  wire                   seta_ready,
    output wire [     FLOW_W-1:0] seta_flow,
    output wire [`GSF_FSEQ_W-1:0] seta_seq,

    output wire ecc_corr,
    output wire ecc_uncorr
);

  localparam SEQ_W = `GSF_FSEQ_W;
  localparam EW = `GSF_EPOCH_W;
  localparam MARK_W = EW + 1 + SEQ_W;
  localparam integer LAST_FLOW = FLOWS - 1;

  localparam [1:0] JOB_REQUEST = 2'd0;
  localparam [1:0] JOB_STATE = 2'd1;
  localparam [1:0] JOB_CHECK = 2'd2;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_OWED = 3'd1;
  localparam [2:0] ST_QUERY = 3'd2;
  localparam [2:0] ST_WAIT = 3'd3;
  localparam [2:0] ST_ARM = 3'd4;
  localparam [2:0] ST_SETA = 3'd5;

  // ----------------------------------------------------------------------------
  // Initialization of the mark RAM
  // ----------------------------------------------------------------------------
  reg              init_done_reg;
  reg [FLOW_W-1:0] init_flow_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg <= 1'b0;
      init_flow_reg <= {FLOW_W{1'b0}};
    end else if (!init_done_reg) begin
      init_flow_reg <= init_flow_reg + 1'b1;
      if (init_flow_reg == LAST_FLOW[FLOW_W-1:0]) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;

  // ----------------------------------------------------------------------------
  // Job registers
  // ----------------------------------------------------------------------------
  reg  [       2:0] state_reg;
  reg  [       1:0] kind_reg;
  reg  [FLOW_W-1:0] flow_reg;
  reg  [ SEQ_W-1:0] seq_reg;
  reg  [    EW-1:0] epoch_reg;
  reg               reset_reg;
  reg               held_reg;
  reg               inside_reg;
  reg  [ SEQ_W-1:0] owed_reg;
  reg  [MARK_W-1:0] mark_word_reg;

  wire              load = job_load && idle;

  assign idle = (state_reg == ST_IDLE) && init_done_reg;

  // ----------------------------------------------------------------------------
  // Mark RAM: epoch of the resync, discard-at-done, mark sequence
  // ----------------------------------------------------------------------------
  wire              ram_rvalid;
  wire [MARK_W-1:0] ram_rdata;
  wire              ram_rd_corr;
  wire              ram_rd_uncorr;
  reg               mark_write;
  reg  [ SEQ_W-1:0] mark_seq;
  reg               mark_discard;

  gsf_ram_2p #(
      .DEPTH (FLOWS),
      .DATA_W(MARK_W)
  ) u_mark_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req       (load && (job_kind == JOB_CHECK)),
      .rd_addr      (job_flow),
      .rvalid       (ram_rvalid),
      .rdata        (ram_rdata),
      .rd_err_corr  (ram_rd_corr),
      .rd_err_uncorr(ram_rd_uncorr),
      .wr_req       (!init_done_reg || mark_write),
      .wr_addr      (init_done_reg ? flow_reg : init_flow_reg),
      .wr_data      (init_done_reg ? {epoch_reg, mark_discard, mark_seq} : {MARK_W{1'b0}}),
      .scrub_en     (1'b0),
      .err_corr     (ecc_corr),
      .err_uncorr   (ecc_uncorr)
  );

  // An uncorrectable mark reads as no mark, so the check waits only for
  // the flow to go idle, and the flow is carried as with no epoch
  always @(posedge clk) begin
    if (ram_rvalid) begin
      mark_word_reg <= ram_rd_uncorr ? {MARK_W{1'b0}} : ram_rdata;
    end
  end

  wire [EW-1:0] word_epoch = mark_word_reg[MARK_W-1-:EW];
  wire word_discard = mark_word_reg[SEQ_W];
  wire [SEQ_W-1:0] word_seq = mark_word_reg[SEQ_W-1:0];
  wire word_valid = (word_epoch == epoch_reg);

  // ----------------------------------------------------------------------------
  // Answers of the resequencer
  // ----------------------------------------------------------------------------
  // Ahead in 11-bit modular order
  wire [SEQ_W-1:0] request_ahead = seq_reg - nxt_rsp_seq;
  wire request_beyond = (request_ahead != {SEQ_W{1'b0}}) && !request_ahead[SEQ_W-1];
  wire [SEQ_W-1:0] check_ahead = word_seq - nxt_rsp_seq;
  wire check_short = word_valid && (check_ahead != {SEQ_W{1'b0}}) && !check_ahead[SEQ_W-1];
  wire [SEQ_W-1:0] owed_mark = nxt_rsp_seq + owed_reg;
  wire answer_now = (state_reg == ST_WAIT) && nxt_rsp_valid;

  always @(*) begin
    mark_write   = 1'b0;
    mark_seq     = seq_reg;
    mark_discard = !inside_reg;
    if ((state_reg == ST_OWED) && owed_valid && (reset_reg || held_reg)) begin
      mark_write = 1'b1;
    end
    if (answer_now && (kind_reg == JOB_STATE)) begin
      mark_write   = 1'b1;
      mark_seq     = owed_mark;
      mark_discard = 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Job sequence
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (load) begin
            state_reg <= (job_kind == JOB_STATE) ? ST_OWED : ST_QUERY;
          end
        end
        ST_OWED: begin
          if (owed_valid) begin
            if (reset_reg) begin
              state_reg <= ST_SETA;
            end else if (held_reg) begin
              state_reg <= ST_ARM;
            end else begin
              state_reg <= ST_QUERY;
            end
          end
        end
        ST_QUERY: begin
          if (nxt_req_ready) begin
            state_reg <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (nxt_rsp_valid) begin
            case (kind_reg)
              JOB_REQUEST: state_reg <= (nxt_rsp_idle && request_beyond) ? ST_ARM : ST_IDLE;
              JOB_STATE: state_reg <= (owed_reg != {SEQ_W{1'b0}}) ? ST_ARM : ST_IDLE;
              default: state_reg <= (nxt_rsp_idle && check_short) ? ST_ARM : ST_IDLE;
            endcase
          end
        end
        ST_ARM: begin
          if (arm_ready) begin
            state_reg <= ST_IDLE;
          end
        end
        ST_SETA: begin
          if (seta_ready) begin
            state_reg <= ST_IDLE;
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (load) begin
      kind_reg   <= job_kind;
      flow_reg   <= job_flow;
      seq_reg    <= job_seq;
      epoch_reg  <= job_epoch;
      reset_reg  <= job_reset;
      held_reg   <= job_held;
      inside_reg <= job_inside;
    end else begin
      if ((state_reg == ST_OWED) && owed_valid) begin
        owed_reg <= owed_cells;
      end
      if (answer_now && (kind_reg == JOB_STATE)) begin
        seq_reg <= owed_mark;
      end
      if (answer_now && (kind_reg == JOB_CHECK)) begin
        seq_reg <= word_seq;
      end
    end
  end

  assign answer_valid   = answer_now && (kind_reg == JOB_CHECK);
  assign answer_seq     = nxt_rsp_seq;
  // A flow with a release still owed has not reached its mark, so its
  // discard at the DONE can't overtake its lost markers
  assign answer_reached = nxt_rsp_idle && !nxt_rsp_owed && !check_short;
  assign answer_discard = !word_valid || word_discard;

  assign nxt_req_valid  = (state_reg == ST_QUERY);
  assign nxt_req_flow   = flow_reg;
  assign arm_valid      = (state_reg == ST_ARM);
  assign arm_flow       = flow_reg;
  assign arm_seq        = seq_reg;
  assign seta_valid     = (state_reg == ST_SETA);
  assign seta_flow      = flow_reg;
  assign seta_seq       = seq_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, ram_rd_corr};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
