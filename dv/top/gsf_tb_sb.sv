// ============================================================================
// gsf_tb_sb.sv
// Transaction-level reference model and scoreboard
// ============================================================================
`include "gsf_defs.vh"

module gsf_tb_sb #(
    parameter int NODES         = 1,
    parameter int BUILD_NODES   = 16,
    parameter int BUILD_CLASSES = 4,
    parameter int MAX_PACKETS   = 65536,
    parameter int HISTOGRAM     = 16384
) (
    input logic clk
);

  // ----------------------------------------------------------------------------
  // Fates and states
  // ----------------------------------------------------------------------------
  localparam int FATE_DELIVER = 0;
  localparam int FATE_MAY_LOSE = 1;
  localparam int FATE_MAY_REFUSE = 2;
  localparam int FATE_RUNT = 3;
  localparam int FATE_GIANT = 4;
  localparam int FATE_DEST = 5;
  localparam int FATE_NO_PEER = 6;
  localparam int FATE_FLUSHED = 7;

  localparam int STATE_QUEUED = 0;
  localparam int STATE_OFFERED = 1;
  localparam int STATE_DELIVERED = 2;
  localparam int STATE_MISSED = 3;
  localparam int STATE_ABORTED = 4;

  localparam int FLOWS = NODES * NODES * 8;

  // Flush stages of a flow
  localparam int FLUSH_NONE = 0;
  localparam int FLUSH_WRITTEN = 1;
  localparam int FLUSH_HELD = 2;

  // A dequeued cell reaches its fabric element within FLUSH_LATENCY cycles,
  // and an accepted packet is spliced within SPLICE_LATENCY cycles. Both are
  // margins of the testbench, and a packet that falls inside them is
  // reported as undecidable rather than guessed.
  localparam int FLUSH_LATENCY = 200;
  localparam int SPLICE_LATENCY = 16;

  int                 packet_source    [MAX_PACKETS];
  int                 packet_dest      [MAX_PACKETS];
  logic   [      5:0] packet_tdest     [MAX_PACKETS];
  logic   [      2:0] packet_class     [MAX_PACKETS];
  int                 packet_length    [MAX_PACKETS];
  int                 packet_fate      [MAX_PACKETS];
  int                 packet_state     [MAX_PACKETS];
  int                 packet_next      [MAX_PACKETS];
  longint             packet_time      [MAX_PACKETS];
  int                 flow_head        [      FLOWS];
  int                 flow_tail        [      FLOWS];
  logic   [      5:0] node_id          [      NODES];
  logic   [NODES-1:0] node_present;
  int                 packets;
  int                 errors;
  logic   [8*200-1:0] first_message;
  longint             now;

  // Loss and refusal windows set by the tests
  logic               loss_allowed;
  logic               refusal_allowed;
  logic   [NODES-1:0] loss_window;

  // Data cells of each flow seen at the fabric elements, and flush state
  int                 flow_cells_sent  [      FLOWS];
  int                 flush_stage      [      FLOWS];
  int                 flush_cells      [      FLOWS];
  longint             flush_time       [      FLOWS];
  int                 flush_partial    [      FLOWS];
  int                 flush_boundary   [      FLOWS];
  int                 flushed          [      NODES];

  // Expected and seen totals per node
  int                 expect_pkt_in    [      NODES];
  int                 expect_runt      [      NODES];
  int                 expect_giant     [      NODES];
  int                 expect_dest      [      NODES];
  int                 may_lose_in      [      NODES];
  int                 may_refuse_in    [      NODES];
  int                 delivered        [      NODES];
  int                 missed           [      NODES];
  int                 offered          [      NODES];
  longint             offered_bytes    [      NODES];
  int                 flow_delivered   [      FLOWS];
  longint             flow_bytes       [      FLOWS];
  longint             pair_bytes       [NODES*NODES];
  int                 latency_count;
  int                 latency_histogram[  HISTOGRAM];
  logic               latency_enable;

  initial begin
    for (int flow = 0; flow < FLOWS; flow++) begin
      flow_delivered[flow] = 0;
      flow_bytes[flow] = 0;
      flow_cells_sent[flow] = 0;
      flush_stage[flow] = FLUSH_NONE;
      flush_cells[flow] = 0;
      flush_time[flow] = 0;
      flush_partial[flow] = -1;
      flush_boundary[flow] = 0;
    end
    for (int pair = 0; pair < NODES * NODES; pair++) pair_bytes[pair] = 0;
    packets = 0;
    errors = 0;
    now = 0;
    loss_allowed = 1'b0;
    refusal_allowed = 1'b0;
    loss_window = '0;
    latency_enable = 1'b0;
    latency_count = 0;
    node_present = '1;
    for (int flow = 0; flow < FLOWS; flow ++) begin
      flow_head[flow] = -1;
      flow_tail[flow] = -1;
    end
    for (int node = 0; node < NODES; node++) begin
      node_id[node] = 6'((node * 5 + 3) % BUILD_NODES);
      expect_pkt_in[node] = 0;
      expect_runt[node] = 0;
      expect_giant[node] = 0;
      expect_dest[node] = 0;
      may_lose_in[node] = 0;
      may_refuse_in[node] = 0;
      delivered[node] = 0;
      missed[node] = 0;
      offered[node] = 0;
      offered_bytes[node] = 0;
      flushed[node] = 0;
    end
    for (int index = 0; index < HISTOGRAM; index++) latency_histogram[index] = 0;
  end

  always @(posedge clk) now++;

  function automatic int dest_index(input logic [5:0] tdest);
    for (int node = 0; node < NODES; node++) begin
      if (node_id[node] == tdest) return node;
    end
    return -1;
  endfunction

  function automatic int flow_of(input int source, input int dest, input int class_index);
    return (source * NODES + dest) * 8 + class_index;
  endfunction

  task automatic fail(input string message);
    if (errors == 0) $sformat(first_message, "%0s", message);
    errors++;
    if (errors <= 20) $display("sb: %0t %s", $time, message);
  endtask

  // ----------------------------------------------------------------------------
  // Prediction at creation
  // ----------------------------------------------------------------------------
  task automatic create(input int source, input logic [5:0] tdest, input logic [2:0] class_index,
                        input int length, output int id);
    int fate;
    int dest;
    int flow;
    id = packets;
    if (packets == MAX_PACKETS) begin
      fail("packet table full");
      id = MAX_PACKETS - 1;
      return;
    end
    packets++;
    dest = dest_index(tdest);

    if (tdest >= BUILD_NODES || class_index >= BUILD_CLASSES) fate = FATE_DEST;
    else if (length > `GSF_PKT_MAX_BYTES) fate = FATE_GIANT;
    else if (length < `GSF_PKT_MIN_BYTES) fate = FATE_RUNT;
    else if (dest < 0 || !node_present[dest]) fate = FATE_NO_PEER;
    else if (refusal_allowed) fate = FATE_MAY_REFUSE;
    else if (loss_allowed) fate = FATE_MAY_LOSE;
    else fate = FATE_DELIVER;

    packet_source[id] = source;
    packet_dest[id]   = dest;
    packet_tdest[id]  = tdest;
    packet_class[id]  = class_index;
    packet_length[id] = length;
    packet_fate[id]   = fate;
    packet_state[id]  = STATE_QUEUED;
    packet_next[id]   = -1;
    packet_time[id]   = 0;

    if (fate <= FATE_MAY_REFUSE) begin
      flow = flow_of(source, dest, class_index);
      if (flow_tail[flow] < 0) flow_head[flow] = id;
      else packet_next[flow_tail[flow]] = id;
      flow_tail[flow] = id;
    end
  endtask

  // Last beat accepted at the source
  task automatic accepted(input int id);
    int source;
    source = packet_source[id];
    packet_state[id] = STATE_OFFERED;
    packet_time[id] = now;
    if (packet_fate[id] == FATE_DELIVER &&
        (loss_window[source] || (packet_dest[id] >= 0 && loss_window[packet_dest[id]])))
      packet_fate[id] = FATE_MAY_LOSE;
    offered[source]++;
    if (packet_fate[id] <= FATE_MAY_REFUSE) offered_bytes[packet_dest[id]] += packet_length[id];
    case (packet_fate[id])
      FATE_DELIVER: expect_pkt_in[source]++;
      FATE_MAY_LOSE: may_lose_in[source]++;
      FATE_MAY_REFUSE: may_refuse_in[source]++;
      FATE_RUNT: expect_runt[source]++;
      FATE_GIANT: expect_giant[source]++;
      FATE_DEST: expect_dest[source]++;
      default: ;
    endcase
  endtask

  // Cut short by a reset of its source
  task automatic aborted(input int id);
    packet_state[id] = STATE_ABORTED;
  endtask

  // Every packet of a node still inside the fabric may now be lost
  task automatic mark_in_flight_lossy(input int node);
    for (int id = 0; id < packets; id++) begin
      if ((packet_source[id] == node || packet_dest[id] == node) &&
          packet_fate[id] == FATE_DELIVER && packet_state[id] == STATE_OFFERED) begin
        packet_fate[id] = FATE_MAY_LOSE;
        expect_pkt_in[packet_source[id]]--;
        may_lose_in[packet_source[id]]++;
      end
    end
  endtask

  // Every offered packet of one flow may now be lost (flush)
  task automatic mark_flow_lossy(input int source, input int dest, input int class_index);
    for (int id = 0; id < packets; id++) begin
      if (packet_source[id] == source && packet_dest[id] == dest &&
          packet_class[id] == class_index && packet_fate[id] == FATE_DELIVER &&
          packet_state[id] == STATE_OFFERED) begin
        packet_fate[id] = FATE_MAY_LOSE;
        expect_pkt_in[source]--;
        may_lose_in[source]++;
      end
    end
  endtask

  // A packet removed by a flush before any of its cells left must never arrive
  task automatic mark_flushed(input int id);
    if (packet_fate[id] == FATE_DELIVER) packet_fate[id] = FATE_FLUSHED;
    else fail($sformatf("packet %0d marked flushed with fate %0d", id, packet_fate[id]));
  endtask

  task automatic mark_all_lossy();
    for (int node = 0; node < NODES; node++) mark_in_flight_lossy(node);
  endtask

  // Flows to and from a node may lose packets accepted while its window is open
  task automatic open_loss_window(input int node);
    loss_window[node] = 1'b1;
    mark_in_flight_lossy(node);
  endtask

  task automatic close_loss_window(input int node);
    loss_window[node] = 1'b0;
  endtask

  // ----------------------------------------------------------------------------
  // Flush prediction
  // ----------------------------------------------------------------------------
  function automatic int packet_cells(input int length);
    return (length + 4 + 55) / 56;
  endfunction

  // Packets of a flow that are queued or sent, in order, give the cell ranges.
  // Finds the packet that holds cell number cells of the flow.
  task automatic flow_locate(input int flow, input int cells, output int id, output int first,
                             output int last);
    int start;
    start = 0;
    id    = -1;
    first = 0;
    last  = 0;
    for (int index = 0; index < packets; index++) begin
      if (flow_of(packet_source[index], packet_dest[index], packet_class[index]) == flow &&
          packet_fate[index] <= FATE_MAY_LOSE && packet_state[index] != STATE_QUEUED &&
          packet_state[index] != STATE_ABORTED) begin
        if (cells < start + packet_cells(packet_length[index])) begin
          id    = index;
          first = start;
          last  = start + packet_cells(packet_length[index]);
          return;
        end
        start += packet_cells(packet_length[index]);
      end
    end
    first = start;
    last  = start;
  endtask

  // A data cell of the flow was accepted by a fabric element
  task automatic cell_sent(input int source, input int dest, input int class_index);
    int flow;
    if (source < 0 || dest < 0) return;
    flow = flow_of(source, dest, class_index);
    flow_cells_sent[flow]++;
    if (flush_stage[flow] == FLUSH_HELD && flow_cells_sent[flow] >= flush_boundary[flow]) begin
      flush_packets_after(flow, flush_partial[flow], now - FLUSH_LATENCY - SPLICE_LATENCY, now);
      flush_stage[flow] = FLUSH_NONE;
    end
  endtask

  // Every packet of the flow behind the given one that was spliced before the
  // flush took effect is removed. Packets accepted after latest stay.
  task automatic flush_packets_after(input int flow, input int after, input longint earliest,
                                     input longint latest);
    for (int index = after + 1; index < packets; index++) begin
      if (flow_of(packet_source[index], packet_dest[index], packet_class[index]) == flow &&
          packet_fate[index] == FATE_DELIVER && packet_state[index] == STATE_OFFERED) begin
        if (packet_time[index] < earliest) begin
          packet_fate[index] = FATE_FLUSHED;
          flushed[packet_source[index]]++;
        end else if (packet_time[index] <= latest) begin
          fail($sformatf(
               "packet %0d accepted at cycle %0d, too close to the flush of its flow to predict",
               index,
               packet_time[index]
               ));
        end
      end
    end
  endtask

  // The test writes VOQ_CMD.FLUSH for the flow
  task automatic flush_written(input int source, input int dest, input int class_index);
    int flow;
    flow = flow_of(source, dest, class_index);
    flush_stage[flow] = FLUSH_WRITTEN;
    flush_cells[flow] = flow_cells_sent[flow];
    flush_time[flow]  = now;
  endtask

  // Called FLUSH_LATENCY cycles after BUSY was seen clear at cycle observed.
  // The flush takes effect at the first packet boundary after its acceptance,
  // so the packet in progress then is sent whole and the rest go.
  task automatic flush_accepted(input int source, input int dest, input int class_index,
                                input longint observed);
    int flow;
    int id;
    int first;
    int last;
    flow = flow_of(source, dest, class_index);
    flow_locate(flow, flush_cells[flow], id, first, last);
    if (id >= 0 && flush_cells[flow] > first && flow_cells_sent[flow] < last) begin
      flush_stage[flow]    = FLUSH_HELD;
      flush_partial[flow]  = id;
      flush_boundary[flow] = last;
      $display("sb: cycle %0d: flush of flow %0d held behind packet %0d", now, flow, id);
    end else if (flush_cells[flow] == first && flow_cells_sent[flow] == first) begin
      flush_packets_after(flow, id < 0 ? packets : id - 1,
                          flush_time[flow] - SPLICE_LATENCY, observed);
      flush_stage[flow] = FLUSH_NONE;
      $display("sb: cycle %0d: flush of flow %0d took effect at once", now, flow);
    end else begin
      fail($sformatf(
           "flush of flow %0d crossed a packet boundary (cells %0d to %0d), the outcome can't be told from the ports",
           flow,
           flush_cells[flow],
           flow_cells_sent[flow]
           ));
      flush_stage[flow] = FLUSH_NONE;
    end
  endtask

  // ----------------------------------------------------------------------------
  // Check of every output packet
  // ----------------------------------------------------------------------------
  task automatic received(input int node, input int id, input int length, input logic [5:0] tid,
                          input logic [2:0] tuser, input logic ok);
    int flow;
    int head;
    if (!ok) begin
      fail($sformatf(
           "node %0d output packet %0d (%0d bytes) has bad contents or framing", node, id, length));
      return;
    end
    if (id < 0 || id >= packets) begin
      fail($sformatf("node %0d output unknown packet %0d", node, id));
      return;
    end
    if (packet_dest[id] != node || node_id[packet_source[id]] != tid ||
        packet_class[id] != tuser || packet_length[id] != length) begin
      fail($sformatf(
           "node %0d packet %0d: tid %0d tuser %0d length %0d, expected node %0d tid %0d tuser %0d length %0d",
           node,
           id,
           tid,
           tuser,
           length,
           packet_dest[id],
           node_id[packet_source[id]],
           packet_class[id],
           packet_length[id]
           ));
      return;
    end
    if (packet_state[id] == STATE_DELIVERED) begin
      fail($sformatf("node %0d packet %0d delivered twice", node, id));
      return;
    end
    if (packet_fate[id] == FATE_FLUSHED) begin
      fail($sformatf("node %0d packet %0d delivered although flushed", node, id));
      return;
    end
    if (packet_state[id] != STATE_OFFERED || packet_fate[id] > FATE_MAY_REFUSE) begin
      fail($sformatf(
           "node %0d packet %0d delivered in state %0d fate %0d",
           node,
           id,
           packet_state[id],
           packet_fate[id]
           ));
      return;
    end

    flow = flow_of(packet_source[id], packet_dest[id], packet_class[id]);
    head = flow_head[flow];
    while (head >= 0 && head != id) begin
      if (packet_fate[head] == FATE_DELIVER && packet_state[head] != STATE_ABORTED)
        fail($sformatf(
             "cycle %0d: node %0d flow from node %0d class %0d: packet %0d overtook packet %0d",
             now,
             node,
             packet_source[id],
             packet_class[id],
             id,
             head
             ));
      packet_state[head] = (packet_state[head] == STATE_ABORTED) ? STATE_ABORTED : STATE_MISSED;
      missed[node]++;
      head = packet_next[head];
    end
    if (head != id) begin
      fail($sformatf("node %0d packet %0d not found in its flow", node, id));
      return;
    end
    flow_head[flow] = packet_next[id];
    if (flow_head[flow] < 0) flow_tail[flow] = -1;
    packet_state[id] = STATE_DELIVERED;
    delivered[node]++;
    flow_delivered[flow]++;
    flow_bytes[flow] += length;
    pair_bytes[node*NODES+packet_source[id]] += length;

    if (latency_enable) begin
      latency_count++;
      latency_histogram[(now-packet_time[id])<HISTOGRAM?int'(now-packet_time[id]) : HISTOGRAM-1]++;
    end
  endtask

  // ----------------------------------------------------------------------------
  // End of test
  // ----------------------------------------------------------------------------
  function automatic int outstanding();
    int count;
    count = 0;
    for (int id = 0; id < packets; id++) begin
      if (packet_fate[id] == FATE_DELIVER && packet_state[id] != STATE_DELIVERED &&
          packet_state[id] != STATE_ABORTED && packet_state[id] != STATE_MISSED)
        count++;
    end
    return count;
  endfunction

  // Offered packets that may still come out, lossy ones included
  function automatic int pending();
    int count;
    count = 0;
    for (int id = 0; id < packets; id++) begin
      if (packet_fate[id] <= FATE_MAY_REFUSE && packet_state[id] == STATE_OFFERED) count++;
    end
    return count;
  endfunction

  task automatic final_check();
    int shown;
    shown = 0;
    for (int id = 0; id < packets; id++) begin
      if (packet_fate[id] == FATE_DELIVER && packet_state[id] == STATE_OFFERED) begin
        if (shown < 5)
          fail($sformatf(
               "packet %0d (node %0d to %0d, class %0d, %0d bytes) never delivered",
               id,
               packet_source[id],
               packet_dest[id],
               packet_class[id],
               packet_length[id]
               ));
        else errors++;
        shown++;
      end else if (packet_fate[id] == FATE_DELIVER && packet_state[id] == STATE_QUEUED) begin
        fail($sformatf("packet %0d was never accepted by node %0d", id, packet_source[id]));
      end
    end
    if (shown > 0) $display("sb: %0d packets missing", shown);
    check_flows();
  endtask

  // Delivered count and bytes of every flow against the packets the model let through
  task automatic check_flows();
    int     least   [FLOWS];
    int     most    [FLOWS];
    longint expected[FLOWS];
    int     flow;
    for (flow = 0; flow < FLOWS; flow++) begin
      least[flow] = 0;
      most[flow] = 0;
      expected[flow] = 0;
    end
    for (int id = 0; id < packets; id++) begin
      if (packet_fate[id] <= FATE_MAY_REFUSE && packet_state[id] != STATE_QUEUED &&
          packet_state[id] != STATE_ABORTED) begin
        flow = flow_of(packet_source[id], packet_dest[id], packet_class[id]);
        // An overtaken packet has been reported already
        if (packet_fate[id] == FATE_DELIVER && packet_state[id] != STATE_MISSED) least[flow]++;
        most[flow]++;
        if (packet_state[id] == STATE_DELIVERED) expected[flow] += packet_length[id];
      end
    end
    for (flow = 0; flow < FLOWS; flow++) begin
      if (flow_delivered[flow] < least[flow] || flow_delivered[flow] > most[flow] ||
          flow_bytes[flow] != expected[flow])
        fail($sformatf(
             "flow from node %0d to node %0d class %0d: %0d packets and %0d bytes out, expected %0d to %0d packets and %0d bytes",
             flow / (NODES * 8),
             (flow / 8) % NODES,
             flow % 8,
             flow_delivered[flow],
             flow_bytes[flow],
             least[flow],
             most[flow],
             expected[flow]
             ));
    end
  endtask

  function automatic int latency_percentile(input int per_mille_tenths);
    int target;
    int seen;
    target = (latency_count * per_mille_tenths + 9999) / 10000;
    seen   = 0;
    for (int index = 0; index < HISTOGRAM; index++) begin
      seen += latency_histogram[index];
      if (seen >= target && seen > 0) return index;
    end
    return HISTOGRAM - 1;
  endfunction

  task automatic latency_reset();
    latency_count = 0;
    for (int index = 0; index < HISTOGRAM; index++) latency_histogram[index] = 0;
  endtask

endmodule
