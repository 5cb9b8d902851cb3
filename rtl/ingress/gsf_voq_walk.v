// ============================================================================
// gsf_voq_walk.v
// Chain walker returning slots to the free FIFO
// ============================================================================

module gsf_voq_walk #(
    parameter SIW        = 10,
    parameter CNT_W      = 11,
    parameter LINK_DEPTH = 1
) (
    input wire clk,
    input wire rst_n,

    // Chain to return: starts a walk, or is appended to the running one
    input  wire             load_valid,
    input  wire [  SIW-1:0] load_head,
    input  wire [  SIW-1:0] load_tail,
    input  wire [CNT_W-1:0] load_cells,
    output wire             busy,

    // Next pointer reads, data in the cycle after the grant
    output wire           rd_req,
    output wire [SIW-1:0] rd_addr,
    input  wire           rd_go,
    input  wire [SIW-1:0] rd_data,

    // Links from the old tails to appended chains, in order. With LINK_DEPTH
    // 0 the caller writes the link in the cycle of the append instead.
    output wire           link_need,
    output wire           link_req,
    output wire           link_full,
    output wire [SIW-1:0] link_addr,
    output wire [SIW-1:0] link_data,
    input  wire           link_go,

    // Slot to the free FIFO
    output wire           push_valid,
    output wire [SIW-1:0] push_slot,
    input  wire           push_ready
);

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_READ = 2'd0;
  localparam [STATE_W-1:0] ST_WAIT = 2'd1;
  localparam [STATE_W-1:0] ST_PUSH = 2'd2;
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};

  reg                active_reg;
  reg  [STATE_W-1:0] state_reg;
  reg  [    SIW-1:0] cur_reg;
  reg  [    SIW-1:0] tail_reg;
  reg  [  CNT_W-1:0] rem_reg;
  reg  [    SIW-1:0] next_reg;
  reg                next_fixed_reg;
  wire               link_empty;

  // ----------------------------------------------------------------------------
  // Step: read the next pointer, then push the slot
  // ----------------------------------------------------------------------------
  // The last cell's pointer is read too and ignored, so an append can never
  // meet a walker that skipped the read.
  wire               push_done = active_reg && (state_reg == ST_PUSH) && push_ready;
  wire               last_done = push_done && (rem_reg == CNT_ONE);
  wire               stays = active_reg && !last_done;
  wire [  CNT_W-1:0] rem_step = rem_reg - {{(CNT_W - 1) {1'b0}}, push_done};
  wire               load_fresh = load_valid && !stays && (load_cells != {CNT_W{1'b0}});
  wire               load_append = load_valid && stays && (load_cells != {CNT_W{1'b0}});

  // A walker standing on the old tail takes the appended head directly
  wire               at_tail = (cur_reg == tail_reg) && !push_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg     <= 1'b0;
      state_reg      <= ST_READ;
      next_fixed_reg <= 1'b0;
    end else begin
      case (state_reg)
        ST_READ: begin
          if (next_fixed_reg) begin
            state_reg <= ST_PUSH;
          end else if (rd_go) begin
            state_reg <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          state_reg <= ST_PUSH;
        end
        default: begin
          if (push_done) begin
            state_reg      <= ST_READ;
            next_fixed_reg <= 1'b0;
          end
        end
      endcase

      if (last_done) begin
        active_reg <= 1'b0;
      end

      if (load_fresh) begin
        active_reg     <= 1'b1;
        state_reg      <= ST_READ;
        next_fixed_reg <= 1'b0;
      end else if (load_append && at_tail) begin
        next_fixed_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if ((state_reg == ST_WAIT) && !next_fixed_reg) begin
      next_reg <= rd_data;
    end
    if (push_done) begin
      cur_reg <= next_reg;
    end
    rem_reg <= rem_step;

    if (load_fresh) begin
      cur_reg  <= load_head;
      tail_reg <= load_tail;
      rem_reg  <= load_cells;
    end else if (load_append) begin
      tail_reg <= load_tail;
      rem_reg  <= rem_step + load_cells;
      if (at_tail) begin
        next_reg <= load_head;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Pending links
  // ----------------------------------------------------------------------------
  // Reads wait until every queued link is written, so the walk never follows
  // a stale pointer out of an old tail.
  generate
    if (LINK_DEPTH > 0) begin : gen_link_fifo
      /* verilator lint_off PINCONNECTEMPTY */
      gsf_fifo #(
          .WIDTH(2 * SIW),
          .DEPTH(LINK_DEPTH)
      ) u_link_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (load_append && !at_tail),
          .push_data({tail_reg, load_head}),
          .full     (link_full),
          .pop      (link_go),
          .pop_data ({link_addr, link_data}),
          .empty    (link_empty),
          .count    ()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end else begin : gen_link_direct
      wire unused_link_go = link_go;

      assign link_full  = 1'b0;
      assign link_empty = 1'b1;
      assign link_addr  = tail_reg;
      assign link_data  = load_head;
    end
  endgenerate

  assign busy       = active_reg;
  assign link_need  = stays && !at_tail;
  assign rd_req     = active_reg && (state_reg == ST_READ) && !next_fixed_reg && link_empty;
  assign rd_addr    = cur_reg;
  assign link_req   = !link_empty;
  assign push_valid = active_reg && (state_reg == ST_PUSH);
  assign push_slot  = cur_reg;

endmodule
