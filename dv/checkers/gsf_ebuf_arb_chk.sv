// ============================================================================
// gsf_ebuf_arb_chk.sv
// Bound checker for gsf_ebuf_arb
// ============================================================================
`include "gsf_defs.vh"

module gsf_ebuf_arb_chk #(
    parameter LINKS   = 4,
    parameter READERS = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [            LINKS-1:0] rx_wr_valid,
    input logic [            LINKS-1:0] rx_wr_ready,
    input logic [LINKS*`GSF_SLOT_W-1:0] rx_wr_slot,
    input logic [            LINKS-1:0] rx_wr_half,
    input logic [          READERS-1:0] rd_valid,
    input logic [          READERS-1:0] rd_ready,
    input logic [          READERS-1:0] rd_half,
    input logic [READERS*`GSF_SLOT_W-1:0] rd_slot,
    input logic [          READERS-1:0] rsp_valid,
    input logic                         ev_write_late
);

  localparam integer WRITE_DEADLINE = `GSF_RX_WRITE_DEADLINE;

  // ----------------------------------------------------------------------------
  // Outputs known
  // ----------------------------------------------------------------------------
  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rx_wr_ready, rd_ready, rsp_valid, ev_write_late}
  ))
  else $error("gsf_ebuf_arb_chk: output is X");

  // ----------------------------------------------------------------------------
  // Requests held by their owners
  // ----------------------------------------------------------------------------
  generate
    for (genvar link = 0; link < LINKS; link++) begin : g_link
      write_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          rx_wr_valid[link] && !rx_wr_ready[link] |=> rx_wr_valid[link] &&
          $stable(
          rx_wr_slot[link*`GSF_SLOT_W+:`GSF_SLOT_W]
      ) && $stable(
          rx_wr_half[link]
      ))
      else $error("gsf_ebuf_arb_chk: write %0d withdrawn or changed", link);

      int waited;
      always @(posedge clk) begin
        if (!rst_n) waited <= 0;
        else waited <= (rx_wr_valid[link] && !rx_wr_ready[link]) ? waited + 1 : 0;
      end

      // Writes are granted from the requests of one cycle and made in the next
      write_granted_ahead :
      assert property (@(posedge clk) disable iff (!rst_n)
          rx_wr_ready[link] |-> $past(rx_wr_valid[link] && !rx_wr_ready[link]))
      else $error("gsf_ebuf_arb_chk: write %0d made without a registered grant", link);

      write_deadline :
      assert property (@(posedge clk) disable iff (!rst_n) waited < WRITE_DEADLINE)
      else $error("gsf_ebuf_arb_chk: write %0d waited %0d cycles", link, waited);
    end

    for (genvar reader = 0; reader < READERS; reader++) begin : g_reader
      read_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_valid[reader] && !rd_ready[reader] |=> rd_valid[reader] && $stable(
          rd_half[reader]
      ) && $stable(
          rd_slot[reader*`GSF_SLOT_W+:`GSF_SLOT_W]
      ))
      else $error("gsf_ebuf_arb_chk: read %0d withdrawn or changed", reader);

      // Responses come back in request order, at least two cycles after the
      // request, and never more than four are outstanding
      int unsigned outstanding;
      int unsigned age[$];
      always @(posedge clk) begin
        if (!rst_n) begin
          outstanding <= 0;
          age = {};
        end else begin
          foreach (age[index]) age[index]++;
          if (rsp_valid[reader]) void'(age.pop_front());
          // Ages count from the request cycle as the property samples them
          if (rd_valid[reader] && rd_ready[reader]) age.push_back(1);
          outstanding <= outstanding + (rd_valid[reader] && rd_ready[reader]) - rsp_valid[reader];
        end
      end

      read_answer :
      assert property (@(posedge clk) disable iff (!rst_n)
          rsp_valid[reader] |-> (outstanding != 0) && (age[0] >= 2))
      else $error("gsf_ebuf_arb_chk: response %0d without a request two cycles old", reader);

      read_outstanding :
      assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 4)
      else $error("gsf_ebuf_arb_chk: reader %0d has %0d reads outstanding", reader, outstanding);
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // One write per bank and cycle
  // ----------------------------------------------------------------------------
  // A bank holds one half of the even or of the odd slots. Reads are granted
  // inside the unit and do not show at these ports.
  logic [LINKS-1:0] wr_odd;

  always_comb begin
    for (int link = 0; link < LINKS; link++) wr_odd[link] = rx_wr_slot[link*`GSF_SLOT_W];
  end

  generate
    for (genvar bank = 0; bank < 4; bank++) begin : g_bank
      localparam logic HALF = bank[0];
      localparam logic ODD = bank[1];

      bank_once :
      assert property (@(posedge clk) disable iff (!rst_n) $countones(
          rx_wr_ready & (HALF ? rx_wr_half : ~rx_wr_half) & (ODD ? wr_odd : ~wr_odd)
      ) <= 1)
      else $error("gsf_ebuf_arb_chk: two writes to bank %0d in one cycle", bank);
    end
  endgenerate

  // Read readies come from the request queues and do not wait for a request
  ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (rx_wr_ready & ~rx_wr_valid) == '0)
  else $error("gsf_ebuf_arb_chk: ready without a request");

  no_late_write :
  assert property (@(posedge clk) disable iff (!rst_n) !ev_write_late)
  else $error("gsf_ebuf_arb_chk: a receiver write missed its deadline");

  // ----------------------------------------------------------------------------
  // Drop causes
  // ----------------------------------------------------------------------------
  drop_write_late :
  cover property (@(posedge clk) disable iff (!rst_n) ev_write_late);

endmodule
