// ============================================================================
// gsf_top_slots_chk.sv
// Buffer slot places and egress reservation totals
// ============================================================================
`include "gsf_defs.vh"

module gsf_top_slots_chk #(
    parameter LINKS      = 4,
    parameter IBUF_CELLS = 1024,
    parameter EBUF_CELLS = 1024
) (
    input logic clk,
    input logic rst_n,

    // Ingress free FIFO and control pool
    input logic                               ingress_init_done,
    input logic                               ingress_pop,
    input logic [     $clog2(IBUF_CELLS)-1:0] ingress_pop_slot,
    input logic                               ingress_push,
    input logic [        $clog2(LINKS+2)-1:0] ingress_push_source,
    input logic [     $clog2(IBUF_CELLS)-1:0] ingress_push_slot,
    input logic                               ingress_ctrl_take,
    input logic [$clog2(`GSF_CTRL_SLOTS)-1:0] ingress_ctrl_pick,
    input logic [        `GSF_CTRL_SLOTS-1:0] ingress_ctrl_free,
    input logic [                  LINKS-1:0] release_valid,
    input logic [                  LINKS-1:0] release_ctrl,
    input logic [      LINKS*`GSF_SLOT_W-1:0] release_slot,
    input logic [              `GSF_SLOT_W:0] ibuf_free,
    input logic                               ingress_fetch,
    input logic                               ingress_read,
    input logic                               ingress_lost,
    input logic [     $clog2(IBUF_CELLS)-1:0] ingress_read_slot,

    // Scheduler to spray
    input logic                    sched_valid,
    input logic                    sched_ready,
    input logic [`GSF_IDESC_W-1:0] sched_desc,

    // Egress free FIFO and control pool
    input logic                             egress_init_done,
    input logic [                LINKS-1:0] dslot_req,
    input logic [                LINKS-1:0] dslot_valid,
    input logic [    LINKS*`GSF_SLOT_W-1:0] dslot,
    input logic [                LINKS-1:0] cslot_valid,
    input logic [                LINKS-1:0] cslot_pop,
    input logic [    LINKS*`GSF_SLOT_W-1:0] cslot,
    input logic                             egress_push,
    input logic [      $clog2(LINKS+4)-1:0] egress_push_source,
    input logic [          `GSF_SLOT_W-1:0] egress_push_slot,
    input logic [                LINKS+3:0] egress_ctrl_return,
    input logic [(LINKS+4)*`GSF_SLOT_W-1:0] egress_source_slot,
    input logic [      `GSF_CTRL_SLOTS-1:0] egress_ctrl_free,
    input logic [            `GSF_SLOT_W:0] ebuf_free,
    input logic [                      1:0] out_free_queued,
    input logic [                      1:0] disc_free_queued,
    input logic                             egress_fetch,
    input logic                             egress_read,
    input logic                             egress_lost,
    input logic [          `GSF_SLOT_W-1:0] egress_read_slot,

    // Receiver hand-offs and release
    input logic [              LINKS-1:0] rx_data_valid,
    input logic [              LINKS-1:0] rx_data_ready,
    input logic [ LINKS*`GSF_EDESC_W-1:0] rx_data_desc,
    input logic [              LINKS-1:0] rx_ctrl_valid,
    input logic [              LINKS-1:0] rx_ctrl_ready,
    input logic [LINKS*`GSF_ECDESC_W-1:0] rx_ctrl_desc,
    input logic                           rel_valid,
    input logic                           rel_ready,
    input logic [       `GSF_RDESC_W-1:0] rel_desc,

    // Grant RAM update stage
    input logic                    esched_init_done,
    input logic                    grant_update,
    input logic [`GSF_COUNT_W-1:0] grant_held,
    input logic [`GSF_COUNT_W-1:0] grant_reserved_after,
    input logic [`GSF_COUNT_W-1:0] grant_accounted_after,
    input logic                    accounting_event,
    input logic                    accounting_lost,
    input logic                    grant_accounting,
    input logic [`GSF_COUNT_W-1:0] grant_accounting_cells,
    input logic [   `GSF_SLOT_W:0] ebuf_unreserved
);

  localparam int CTRL = `GSF_CTRL_SLOTS;
  localparam int SW = `GSF_SLOT_W;
  localparam int CW = `GSF_COUNT_W;
  localparam int IDATA = IBUF_CELLS - CTRL;
  localparam int EDATA = EBUF_CELLS - CTRL;

  // ----------------------------------------------------------------------------
  // Places
  // ----------------------------------------------------------------------------
  typedef enum logic [2:0] {
    I_FREE,
    I_QUEUED,
    I_LINK,
    I_CTRL_FREE,
    I_CTRL_USED,
    I_LEAKED
  } ingress_place_t;

  typedef enum logic [2:0] {
    E_FREE,
    E_RECEIVER,
    E_WINDOW,
    E_REASSEMBLY,
    E_CTRL_FREE,
    E_CTRL_RECEIVER,
    E_CTRL_PEER,
    E_LEAKED
  } egress_place_t;

  localparam int I_PLACES = 6;
  localparam int E_PLACES = 8;

  ingress_place_t ingress_place     [IBUF_CELLS];
  egress_place_t  egress_place      [EBUF_CELLS];

  // Read by the testbench
  logic           ingress_active;
  logic           egress_active;
  int             ingress_count     [  I_PLACES];
  int             egress_count      [  E_PLACES];
  int             reserved_total;
  int             accounting_queued;
  int             arrivals_unaccounted;
  int             faults;

  // Free FIFO contents in order, so a dropped entry names the slot it held
  int             ingress_order     [         $];
  int             egress_order      [         $];
  int             ingress_fetched;
  int             egress_fetched;

  // Staged egress data slots, oldest first, and the answers due next cycle
  int             egress_staged     [         $];
  logic           answer_due        [    LINKS];
  int             answer_slot       [    LINKS];

  initial begin
    ingress_active    = 1'b0;
    egress_active     = 1'b0;
    reserved_total       = 0;
    accounting_queued    = 0;
    arrivals_unaccounted = 0;
    faults               = 0;
  end

  function automatic string ingress_name(input ingress_place_t place);
    case (place)
      I_FREE:      return "free list";
      I_QUEUED:    return "segmenter or VOQ";
      I_LINK:      return "link";
      I_CTRL_FREE: return "control pool";
      I_LEAKED:    return "leaked";
      default:     return "control cell";
    endcase
  endfunction

  function automatic string egress_name(input egress_place_t place);
    case (place)
      E_FREE:          return "free list";
      E_RECEIVER:      return "receiver";
      E_WINDOW:        return "window";
      E_REASSEMBLY:    return "reassembly or output";
      E_CTRL_FREE:     return "control pool";
      E_CTRL_RECEIVER: return "receiver control";
      E_LEAKED:        return "leaked";
      default:         return "peer controller";
    endcase
  endfunction

  function automatic void fault(input string message);
    faults++;
    $error("gsf_top_slots_chk: %m: %0s", message);
  endfunction

  // ----------------------------------------------------------------------------
  // Moves
  // ----------------------------------------------------------------------------
  function automatic void ingress_move(input int slot, input ingress_place_t from,
                                       input ingress_place_t to, input string step);
    if (slot < 0 || slot >= IBUF_CELLS) begin
      fault($sformatf("ingress %0s of slot %0d outside the buffer", step, slot));
      return;
    end
    if (ingress_place[slot] != from) begin
      fault($sformatf(
            "ingress %0s of slot %0d found it in %0s, expected %0s",
            step,
            slot,
            ingress_name(
                ingress_place[slot]
            ),
            ingress_name(
                from
            )
            ));
      return;
    end
    ingress_place[slot] = to;
    ingress_count[from]--;
    ingress_count[to]++;
  endfunction

  function automatic void egress_move(input int slot, input egress_place_t from,
                                      input egress_place_t to, input string step);
    if (slot < 0 || slot >= EBUF_CELLS) begin
      fault($sformatf("egress %0s of slot %0d outside the buffer", step, slot));
      return;
    end
    if (egress_place[slot] != from) begin
      fault($sformatf(
            "egress %0s of slot %0d found it in %0s, expected %0s",
            step,
            slot,
            egress_name(
                egress_place[slot]
            ),
            egress_name(
                from
            )
            ));
      return;
    end
    egress_place[slot] = to;
    egress_count[from]--;
    egress_count[to]++;
  endfunction

  // A control slot may come back from the peer controller or from its receiver
  function automatic void return_ctrl_slot(input int slot, input int source);
    if (source < LINKS && egress_place[slot] == E_CTRL_RECEIVER)
      egress_move(slot, E_CTRL_RECEIVER, E_CTRL_FREE, "receiver return");
    else if (source == LINKS + 1) egress_move(slot, E_CTRL_PEER, E_CTRL_FREE, "peer return");
    else
      fault($sformatf(
            "egress control slot %0d returned by source %0d from %0s",
            slot,
            source,
            egress_name(
                egress_place[slot]
            )
            ));
  endfunction

  function automatic int held_after(input logic [CW-1:0] reserved, input logic [CW-1:0] accounted);
    logic [CW-1:0] diff;
    diff = reserved - accounted;
    return (diff != '0 && !diff[CW-1]) ? int'(diff) : 0;
  endfunction

  // ----------------------------------------------------------------------------
  // Ingress buffer
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      ingress_active <= 1'b0;
    end else if (!ingress_active) begin
      if (ingress_init_done) begin
        for (int slot = 0; slot < IBUF_CELLS; slot++)
        ingress_place[slot] = (slot < CTRL) ? I_CTRL_FREE : I_FREE;
        for (int place = 0; place < I_PLACES; place++) ingress_count[place] = 0;
        ingress_count[I_FREE] = IDATA;
        ingress_count[I_CTRL_FREE] = CTRL;
        ingress_order.delete();
        for (int slot = CTRL; slot < IBUF_CELLS; slot++) ingress_order.push_back(slot);
        if (ingress_fetch) ingress_fetched = ingress_order.pop_front();
        ingress_active <= 1'b1;
      end
    end else begin

      // Counts before this edge's moves
      if (int'(ibuf_free) != ingress_count[I_FREE])
        fault($sformatf(
              "ingress free count %0d, %0d slots in the free list", ibuf_free, ingress_count[I_FREE]
              ));
      if ($countones(ingress_ctrl_free) != ingress_count[I_CTRL_FREE])
        fault($sformatf(
              "ingress control pool holds %0d, %0d slots counted free",
              $countones(
                  ingress_ctrl_free
              ),
              ingress_count[I_CTRL_FREE]
              ));

      // Free FIFO reads. An entry that the RTL drops as unreadable in both
      // copies leaks the slot it held, which is the only leak allowed here.
      if (ingress_read) begin
        if (ingress_lost) ingress_move(ingress_fetched, I_FREE, I_LEAKED, "unreadable free entry");
        else if (int'(ingress_read_slot) != ingress_fetched)
          fault($sformatf(
                "ingress free FIFO read slot %0d, expected %0d", ingress_read_slot, ingress_fetched
                ));
      end
      if (ingress_fetch) begin
        if (ingress_order.size() == 0) fault("ingress free FIFO read while empty");
        else ingress_fetched = ingress_order.pop_front();
      end

      // Returns to the free list and the control pool
      if (ingress_push) begin
        ingress_order.push_back(int'(ingress_push_slot));
        if (int'(ingress_push_source) < LINKS)
          ingress_move(int'(ingress_push_slot), I_LINK, I_FREE, "link release");
        else ingress_move(int'(ingress_push_slot), I_QUEUED, I_FREE, "chain return");
      end
      for (int link = 0; link < LINKS; link++) begin
        if (release_valid[link] && release_ctrl[link])
          ingress_move(int'(release_slot[link*SW+:SW]), I_CTRL_USED, I_CTRL_FREE,
                       "control release");
      end

      // Takes
      if (ingress_pop) ingress_move(int'(ingress_pop_slot), I_FREE, I_QUEUED, "free pop");
      if (ingress_ctrl_take)
        ingress_move(int'(ingress_ctrl_pick), I_CTRL_FREE, I_CTRL_USED, "control take");

      // Dequeue to the spray unit
      if (sched_valid && sched_ready && !sched_desc[`GSF_ID_CTRL])
        ingress_move(int'(sched_desc[`GSF_ID_SLOT]), I_QUEUED, I_LINK, "dequeue");
    end
  end

  // ----------------------------------------------------------------------------
  // Egress buffer
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    logic [`GSF_EDESC_W-1:0] data_desc;
    logic [`GSF_ECDESC_W-1:0] ctrl_desc;
    int held_step;
    int asked;
    if (!rst_n) begin
      egress_active <= 1'b0;
    end else if (!egress_active) begin
      if (egress_init_done) begin
        for (int slot = 0; slot < EBUF_CELLS; slot++)
        egress_place[slot] = (slot < CTRL) ? E_CTRL_FREE : E_FREE;
        for (int place = 0; place < E_PLACES; place++) egress_count[place] = 0;
        egress_count[E_FREE] = EDATA;
        egress_count[E_CTRL_FREE] = CTRL;
        egress_order.delete();
        egress_staged.delete();
        for (int link = 0; link < LINKS; link++) answer_due[link] = 1'b0;
        for (int slot = CTRL; slot < EBUF_CELLS; slot++) egress_order.push_back(slot);
        if (egress_fetch) egress_fetched = egress_order.pop_front();
        egress_active <= 1'b1;
      end
    end else begin

      // Counts before this edge's moves
      if (int'(ebuf_free) != egress_count[E_FREE])
        fault($sformatf(
              "egress free count %0d, %0d slots in the free list", ebuf_free, egress_count[E_FREE]
              ));
      if ($countones(egress_ctrl_free) + $countones(cslot_valid) != egress_count[E_CTRL_FREE])
        fault($sformatf(
              "egress control pool holds %0d, %0d slots counted free",
              $countones(
                  egress_ctrl_free
              ) + $countones(
                  cslot_valid
              ),
              egress_count[E_CTRL_FREE]
              ));

      // Free FIFO reads, with the same allowance as the ingress side
      if (egress_read) begin
        if (egress_lost) egress_move(egress_fetched, E_FREE, E_LEAKED, "unreadable free entry");
        else if (int'(egress_read_slot) != egress_fetched)
          fault($sformatf(
                "egress free FIFO read slot %0d, expected %0d", egress_read_slot, egress_fetched));
      end
      if (egress_fetch) begin
        if (egress_order.size() == 0) fault("egress free FIFO read while empty");
        else egress_fetched = egress_order.pop_front();
      end

      // Returns
      if (egress_push) begin
        egress_order.push_back(int'(egress_push_slot));
        case (int'(egress_push_source))
          LINKS: egress_move(int'(egress_push_slot), E_WINDOW, E_FREE, "resequencer drop");
          LINKS + 1: egress_move(int'(egress_push_slot), E_CTRL_PEER, E_FREE, "peer return");
          LINKS + 2: egress_move(int'(egress_push_slot), E_REASSEMBLY, E_FREE, "output");
          LINKS + 3: egress_move(int'(egress_push_slot), E_REASSEMBLY, E_FREE, "discard");
          default: egress_move(int'(egress_push_slot), E_RECEIVER, E_FREE, "receiver return");
        endcase
      end
      for (int source = 0; source < LINKS + 4; source++) begin
        if (egress_ctrl_return[source])
          return_ctrl_slot(int'(egress_source_slot[source*SW+:SW]), source);
      end

      // Answers to last cycle's data requests
      for (int link = 0; link < LINKS; link++) begin
        if (dslot_valid[link] != answer_due[link])
          fault($sformatf(
                "link %0d data slot request %0s, expected %0s",
                link,
                dslot_valid[link] ? "answered" : "refused",
                answer_due[link] ? "answered" : "refused"
                ));
        else if (dslot_valid[link] && int'(dslot[link*SW+:SW]) != answer_slot[link])
          fault($sformatf(
                "link %0d given staged slot %0d, expected %0d",
                link,
                dslot[link*SW+:SW],
                answer_slot[link]
                ));
      end

      // Takes by the receivers. Data requests are answered in link order from
      // the oldest staged slots, and a request is refused only when the
      // requests ahead of it in the cycle use up the stage. A slot leaves the
      // stage in the request cycle, and the answer follows a cycle later.
      asked = 0;
      for (int link = 0; link < LINKS; link++) begin
        answer_due[link] = dslot_req[link] && (asked < egress_staged.size());
        if (answer_due[link]) begin
          answer_slot[link] = egress_staged[asked];
          egress_move(answer_slot[link], E_FREE, E_RECEIVER, "data slot take");
        end
        if (dslot_req[link]) asked++;
        if (cslot_pop[link] && cslot_valid[link])
          egress_move(int'(cslot[link*SW+:SW]), E_CTRL_FREE, E_CTRL_RECEIVER, "control slot take");
      end
      for (int link = 0; link < LINKS; link++) begin
        if (answer_due[link]) void'(egress_staged.pop_front());
      end

      // A free FIFO read joins the stage after this cycle's takes
      if (egress_read && !egress_lost) egress_staged.push_back(int'(egress_read_slot));
      if (egress_staged.size() > LINKS)
        fault($sformatf("%0d egress data slots staged, above %0d", egress_staged.size(), LINKS));

      // Hand-offs and release
      for (int link = 0; link < LINKS; link++) begin
        if (rx_data_valid[link] && rx_data_ready[link]) begin
          data_desc = rx_data_desc[link*`GSF_EDESC_W+:`GSF_EDESC_W];
          egress_move(int'(data_desc[`GSF_ED_SLOT]), E_RECEIVER, E_WINDOW, "data hand-off");
        end
        if (rx_ctrl_valid[link] && rx_ctrl_ready[link]) begin
          ctrl_desc = rx_ctrl_desc[link*`GSF_ECDESC_W+:`GSF_ECDESC_W];
          egress_move(int'(ctrl_desc[`GSF_EC_SLOT]), E_CTRL_RECEIVER, E_CTRL_PEER,
                      "control hand-off");
        end
      end
      if (rel_valid && rel_ready && !rel_desc[`GSF_RD_LOST])
        egress_move(int'(rel_desc[`GSF_RD_SLOT]), E_WINDOW, E_REASSEMBLY, "release");
    end

    // Cells reserved and not yet accounted, summed over the grant RAM updates.
    // An accounted cell leaves the total only when its event reaches the
    // update stage, so events still queued are taken off the total first.
    // A slot that a reserved cell already holds, in a receiver or in the
    // resequencer before its accounting event, covers that cell. Slots freed
    // by reassembly are counted as unreserved before they reach the free
    // FIFO. Every other reserved cell needs a free data slot in every cycle.
    if (!rst_n || !esched_init_done) begin
      reserved_total = 0;
      accounting_queued = 0;
      arrivals_unaccounted = 0;
    end else begin
      // A hand-off has already left the receiver count above
      for (int link = 0; link < LINKS; link++)
        if (rx_data_valid[link] && rx_data_ready[link]) arrivals_unaccounted++;
      if (egress_active && reserved_total - accounting_queued > int'(ebuf_free) +
          egress_count[E_RECEIVER] + arrivals_unaccounted + int'(out_free_queued) +
          int'(disc_free_queued))
        fault($sformatf(
              "%0d cells reserved (%0d of them accounted, queued) against %0d free slots, %0d in receivers and %0d handed off unaccounted",
              reserved_total,
              accounting_queued,
              ebuf_free,
              egress_count[E_RECEIVER],
              arrivals_unaccounted
              ));
      if (grant_update) begin
        held_step = held_after(grant_reserved_after, grant_accounted_after) - int'(grant_held);
        reserved_total += held_step;
      end
      if (accounting_event) accounting_queued++;
      if (grant_accounting) accounting_queued -= int'(grant_accounting_cells);
      if (reserved_total < 0) fault($sformatf("reserved total %0d below zero", reserved_total));

      // Accounted arrivals and resequencer drops
      if (accounting_event && !accounting_lost) arrivals_unaccounted--;
      if (egress_push && int'(egress_push_source) == LINKS) arrivals_unaccounted--;
      if (arrivals_unaccounted < 0)
        fault($sformatf("%0d cells handed off unaccounted", arrivals_unaccounted));
    end
  end

  // ----------------------------------------------------------------------------
  // Idle check, called by the testbench
  // ----------------------------------------------------------------------------
  // A window entry lost to a double-bit error strands its slot in the window
  // until reset, so the caller gives the number of such slots. Slots of
  // unreadable free entries were tracked when the RTL dropped them.
  function automatic string idle_report(input int window_leak);
    string report;
    int ingress_data;
    int egress_data;
    report = "";
    ingress_data = IDATA - ingress_count[I_LEAKED];
    egress_data = EDATA - window_leak - egress_count[E_LEAKED];
    if (!ingress_active || !egress_active) return "slot accounting not started";
    for (int place = 0; place < I_PLACES; place++) begin
      if (place != I_FREE && place != I_CTRL_FREE && place != I_LEAKED && ingress_count[place] != 0)
        report = {
          report,
          $sformatf(
              " ingress %0s holds %0d;", ingress_name(ingress_place_t'(place)), ingress_count[place]
          )
        };
    end
    for (int place = 0; place < E_PLACES; place++) begin
      if (place != E_FREE && place != E_CTRL_FREE && place != E_WINDOW && place != E_LEAKED &&
          egress_count[place] != 0)
        report = {
          report,
          $sformatf(
              " egress %0s holds %0d;", egress_name(egress_place_t'(place)), egress_count[place]
          )
        };
    end
    if (egress_count[E_WINDOW] != window_leak)
      report = {
        report,
        $sformatf(" egress window holds %0d, %0d stranded;", egress_count[E_WINDOW], window_leak)
      };
    if (ingress_count[I_FREE] != ingress_data || ingress_count[I_CTRL_FREE] != CTRL)
      report = {
        report,
        $sformatf(
            " ingress free %0d and control %0d of %0d and %0d;",
            ingress_count[I_FREE],
            ingress_count[I_CTRL_FREE],
            ingress_data,
            CTRL
        )
      };
    if (egress_count[E_FREE] != egress_data || egress_count[E_CTRL_FREE] != CTRL)
      report = {
        report,
        $sformatf(
            " egress free %0d and control %0d of %0d and %0d;",
            egress_count[E_FREE],
            egress_count[E_CTRL_FREE],
            egress_data,
            CTRL
        )
      };
    if (reserved_total + int'(ebuf_unreserved) != egress_data)
      report = {
        report,
        $sformatf(
            " %0d reserved and %0d unreserved make %0d of %0d;",
            reserved_total,
            ebuf_unreserved,
            reserved_total + int'(ebuf_unreserved),
            egress_data
        )
      };
    if (report != "") faults++;
    return report;
  endfunction

endmodule
