// ============================================================================
// gsf_top_cover_chk.sv
// SECDED outcomes per RAM source
// ============================================================================
`include "gsf_defs.vh"

// Each outcome gets its own labelled cover property, because Verilator
// folds the covers of a generate loop into one point.
module gsf_top_cover_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic [`GSF_ECC_COUNT-1:0] ecc_corr,
    input logic [`GSF_ECC_COUNT-1:0] ecc_uncorr,
    input logic [`GSF_ECC_COUNT-1:0] ecc_repair
);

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
