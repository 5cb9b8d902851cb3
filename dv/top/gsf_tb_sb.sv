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
    end
    for (int pair = 0; pair < NODES * NODES; pair++) pair_bytes[pair] = 0;
    packets = 0;
    errors = 0;
    now = 0;
    loss_allowed = 1'b0;
    refusal_allowed = 1'b0;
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
