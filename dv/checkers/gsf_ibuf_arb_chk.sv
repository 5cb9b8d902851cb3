// ============================================================================
// gsf_ibuf_arb_chk.sv
// Bound checker for the ingress buffer arbiter
// ============================================================================
`include "gsf_defs.vh"

module gsf_ibuf_arb_chk #(
    parameter LINKS = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   seg_wr_valid,
    input logic                   seg_wr_ready,
    input logic [`GSF_SLOT_W-1:0] seg_wr_slot,
    input logic                   seg_wr_half,
    input logic [`GSF_HALF_W-1:0] seg_wr_data,
    input logic                   pc_wr_valid,
    input logic                   pc_wr_ready,
    input logic [`GSF_SLOT_W-1:0] pc_wr_slot,
    input logic                   pc_wr_half,
    input logic [      LINKS-1:0] tx_rd_valid,
    input logic [      LINKS-1:0] tx_rd_half,
    input logic [      LINKS-1:0] tx_rsp_valid,
    input logic                   init_done
);

  localparam DEADLINE = `GSF_TX_READ_DEADLINE;

  // ----------------------------------------------------------------------------
  // Writers held until taken
  // ----------------------------------------------------------------------------
  seg_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_wr_valid && !seg_wr_ready |=> seg_wr_valid &&
      $stable(
      {seg_wr_slot, seg_wr_half, seg_wr_data}
  ))
  else $error("gsf_ibuf_arb_chk: segmenter write changed before ready");

  pc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pc_wr_valid && !pc_wr_ready |=> pc_wr_valid && $stable(
      {pc_wr_slot, pc_wr_half}
  ))
  else $error("gsf_ibuf_arb_chk: control write changed before ready");

  no_write_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !seg_wr_ready && !pc_wr_ready)
  else $error("gsf_ibuf_arb_chk: write taken during initialization");

  ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {seg_wr_ready, pc_wr_ready, tx_rsp_valid}
  ))
  else $error("gsf_ibuf_arb_chk: X on a handshake output");

  // ----------------------------------------------------------------------------
  // Read deadline per link: age of the two outstanding reads
  // ----------------------------------------------------------------------------
  genvar link;
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : gen_link
      logic [1:0] outstanding;
      logic [3:0] age0;
      logic [3:0] age1;
      logic       last_half;

      always_ff @(posedge clk) begin
        if (tx_rd_valid[link]) last_half <= tx_rd_half[link];
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          outstanding <= 2'd0;
          age0 <= 4'd0;
          age1 <= 4'd0;
        end else begin
          case ({
            tx_rd_valid[link], tx_rsp_valid[link]
          })
            2'b10: begin
              if (outstanding == 2'd0) age0 <= 4'd1;
              else begin
                age0 <= age0 + 4'd1;
                age1 <= 4'd1;
              end
              outstanding <= outstanding + 2'd1;
            end
            2'b01: begin
              age0 <= age1 + 4'd1;
              outstanding <= outstanding - 2'd1;
            end
            2'b11: begin
              if (outstanding == 2'd1) age0 <= 4'd1;
              else begin
                age0 <= age1 + 4'd1;
                age1 <= 4'd1;
              end
            end
            default: begin
              age0 <= age0 + 4'd1;
              age1 <= age1 + 4'd1;
            end
          endcase
        end
      end

      read_deadline :
      assert property (@(posedge clk) disable iff (!rst_n)
          (outstanding == 2'd0) || (age0 <= DEADLINE))
      else $error("gsf_ibuf_arb_chk: link %0d read not answered within %0d cycles", link, DEADLINE);

      read_limit :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(tx_rd_valid[link] && !tx_rsp_valid[link] && (outstanding == 2'd2)))
      else $error("gsf_ibuf_arb_chk: link %0d has a third read outstanding", link);

      // The deadline holds when a link's two reads are for different halves,
      // as in a transmitter that reads L then R of each cell
      read_halves :
      assert property (@(posedge clk) disable iff (!rst_n)
          tx_rd_valid[link] && ((outstanding - {1'b0, tx_rsp_valid[link]}) == 2'd1) |->
          tx_rd_half[link] != last_half)
      else $error("gsf_ibuf_arb_chk: link %0d has two reads of one half outstanding", link);

      // Read data is registered after the bank, so a read raised with
      // nothing else outstanding is never answered in the next cycle
      read_registered :
      assert property (@(posedge clk) disable iff (!rst_n)
          tx_rd_valid[link] && ((outstanding - {1'b0, tx_rsp_valid[link]}) == 2'd0) |=>
          !tx_rsp_valid[link])
      else $error("gsf_ibuf_arb_chk: link %0d read answered in the cycle after its request", link);

      answer_expected :
      assert property (@(posedge clk) disable iff (!rst_n)
          tx_rsp_valid[link] |-> (outstanding != 2'd0))
      else $error("gsf_ibuf_arb_chk: link %0d answer without a read", link);
    end
  endgenerate

endmodule
