// ============================================================================
// gsf_top_cover_chk.sv
// Drop causes and SECDED outcomes seen at the top
// ============================================================================
`include "gsf_defs.vh"

// Each event gets its own labelled cover property, because Verilator folds
// the covers of a generate loop into one point.
module gsf_top_cover_chk #(
    parameter LINKS = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [       `GSF_EV_COUNT-1:0] ev_node,
    input logic [LINKS*`GSF_LEV_COUNT-1:0] ev_link,
    input logic [      `GSF_ECC_COUNT-1:0] ecc_corr,
    input logic [      `GSF_ECC_COUNT-1:0] ecc_uncorr,
    input logic [      `GSF_ECC_COUNT-1:0] ecc_repair
);

  // ----------------------------------------------------------------------------
  // Link events of any link
  // ----------------------------------------------------------------------------
  logic [`GSF_LEV_COUNT-1:0] ev_any_link;

  always_comb begin
    ev_any_link = '0;
    for (int link = 0; link < LINKS; link++) begin
      ev_any_link |= ev_link[link*`GSF_LEV_COUNT+:`GSF_LEV_COUNT];
    end
  end

  // ----------------------------------------------------------------------------
  // Ingress drops
  // ----------------------------------------------------------------------------
  drop_runt :
  cover property (@(posedge clk) disable iff (!rst_n) ev_node[`GSF_EV_DROP_RUNT]);
  drop_giant :
  cover property (@(posedge clk) disable iff (!rst_n) ev_node[`GSF_EV_DROP_GIANT]);
  drop_refused :
  cover property (@(posedge clk) disable iff (!rst_n) ev_node[`GSF_EV_DROP_REFUSED]);
  drop_nobuf :
  cover property (@(posedge clk) disable iff (!rst_n) ev_node[`GSF_EV_DROP_NOBUF]);
  drop_dest :
  cover property (@(posedge clk) disable iff (!rst_n) ev_node[`GSF_EV_DROP_DEST]);

  // ----------------------------------------------------------------------------
  // Link drops
  // ----------------------------------------------------------------------------
  drop_link_crc :
  cover property (@(posedge clk) disable iff (!rst_n) ev_any_link[`GSF_LEV_CRC_ERR]);
  drop_link_seq :
  cover property (@(posedge clk) disable iff (!rst_n) ev_any_link[`GSF_LEV_SEQ_ERR]);
  drop_lcw_crc :
  cover property (@(posedge clk) disable iff (!rst_n) ev_any_link[`GSF_LEV_LCW_ERR]);
  drop_no_slot :
  cover property (@(posedge clk) disable iff (!rst_n) ev_any_link[`GSF_LEV_NO_SLOT]);
  drop_write_late :
  cover property (@(posedge clk) disable iff (!rst_n) ev_node[`GSF_EV_WRITE_LATE]);
  drop_cell_lost :
  cover property (@(posedge clk) disable iff (!rst_n) ev_any_link[`GSF_LEV_CELL_LOST]);

  // ----------------------------------------------------------------------------
  // Egress drops
  // ----------------------------------------------------------------------------
  drop_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n) ev_node[`GSF_EV_DUPLICATE]);
  drop_stale :
  cover property (@(posedge clk) disable iff (!rst_n) ev_node[`GSF_EV_STALE]);
  drop_beyond :
  cover property (@(posedge clk) disable iff (!rst_n) ev_node[`GSF_EV_BEYOND]);
  drop_lost :
  cover property (@(posedge clk) disable iff (!rst_n) ev_node[`GSF_EV_LOST]);
  drop_crc_bad :
  cover property (@(posedge clk) disable iff (!rst_n) ev_node[`GSF_EV_CRC_BAD]);
  drop_incomplete :
  cover property (@(posedge clk) disable iff (!rst_n) ev_node[`GSF_EV_INCOMPLETE]);
  drop_headless :
  cover property (@(posedge clk) disable iff (!rst_n) ev_node[`GSF_EV_HEADLESS]);
  drop_ctrl :
  cover property (@(posedge clk) disable iff (!rst_n) ev_node[`GSF_EV_CTRL_DROP]);
  drop_stale_epoch :
  cover property (@(posedge clk) disable iff (!rst_n) ev_node[`GSF_EV_STALE_EPOCH]);

  // ----------------------------------------------------------------------------
  // Corrected single-bit errors per RAM source
  // ----------------------------------------------------------------------------
  ecc_corr_voq :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_corr[`GSF_ECC_VOQ]);
  ecc_corr_credit :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_corr[`GSF_ECC_CREDIT]);
  ecc_corr_ibuf :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_corr[`GSF_ECC_IBUF]);
  ecc_corr_replay :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_corr[`GSF_ECC_REPLAY]);
  ecc_corr_ebuf :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_corr[`GSF_ECC_EBUF]);
  ecc_corr_reseq :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_corr[`GSF_ECC_RESEQ]);
  ecc_corr_reasm :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_corr[`GSF_ECC_REASM]);
  ecc_corr_grant :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_corr[`GSF_ECC_GRANT]);

  // ----------------------------------------------------------------------------
  // Uncorrectable errors per RAM source
  // ----------------------------------------------------------------------------
  ecc_uncorr_voq :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_uncorr[`GSF_ECC_VOQ]);
  ecc_uncorr_credit :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_uncorr[`GSF_ECC_CREDIT]);
  ecc_uncorr_ibuf :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_uncorr[`GSF_ECC_IBUF]);
  ecc_uncorr_replay :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_uncorr[`GSF_ECC_REPLAY]);
  ecc_uncorr_ebuf :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_uncorr[`GSF_ECC_EBUF]);
  ecc_uncorr_reseq :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_uncorr[`GSF_ECC_RESEQ]);
  ecc_uncorr_reasm :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_uncorr[`GSF_ECC_REASM]);
  ecc_uncorr_grant :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_uncorr[`GSF_ECC_GRANT]);

  // ----------------------------------------------------------------------------
  // Repairs from the other copy, mirrored sources only
  // ----------------------------------------------------------------------------
  ecc_repair_voq :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_repair[`GSF_ECC_VOQ]);
  ecc_repair_credit :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_repair[`GSF_ECC_CREDIT]);
  ecc_repair_reasm :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_repair[`GSF_ECC_REASM]);

endmodule
