// ============================================================================
// gsf_tb_tests_ras.svh
// Scrubbing, interrupt and reservation skip tests
// ============================================================================

// Node 0 takes every error, and its RAM models are reached by name
`define GSF_RAS_TOP u_env.g_node[0].u_dut.u_top

  // ----------------------------------------------------------------------------
  // Mirrored pointer RAMs
  // ----------------------------------------------------------------------------
  localparam int RAS_IFREE = 0;
  localparam int RAS_INEXT = 1;
  localparam int RAS_IPACKET = 2;
  localparam int RAS_VOQ = 3;
  localparam int RAS_CURSOR = 4;
  localparam int RAS_EFREE = 5;
  localparam int RAS_ENEXT = 6;
  localparam int RAS_REASM = 7;
  localparam int RAS_RAMS = 8;

  localparam int RAS_SOURCE_VOQ = 0;
  localparam int RAS_SOURCE_CREDIT = 1;
  localparam int RAS_SOURCE_REASM = 6;
  localparam int RAS_SOURCES = 8;

  localparam logic [11:0] RAS_ECC_CORR = 12'h700;
  localparam logic [11:0] RAS_ECC_UNCORR = 12'h720;
  localparam logic [11:0] RAS_ECC_REPAIR = 12'h740;
  localparam logic [31:0] RAS_CTRL_SCRUB = 32'h0000_0003;
  localparam logic [11:0] RAS_REG_RESYNC_TIMER = 12'h0CC;

  function automatic string ras_name(input int ram);
    case (ram)
      RAS_IFREE: return "ingress free FIFO";
      RAS_INEXT: return "ingress link RAM next pointer";
      RAS_IPACKET: return "ingress link RAM next-packet link";
      RAS_VOQ: return "VOQ head, tail and counts";
      RAS_CURSOR: return "credit request cursor";
      RAS_EFREE: return "egress free FIFO";
      RAS_ENEXT: return "egress link RAM next pointer";
      default: return "reassembly head and tail";
    endcase
  endfunction

  function automatic int ras_source(input int ram);
    case (ram)
      RAS_CURSOR: return RAS_SOURCE_CREDIT;
      RAS_EFREE, RAS_ENEXT, RAS_REASM: return RAS_SOURCE_REASM;
      default: return RAS_SOURCE_VOQ;
    endcase
  endfunction

  // Slot-indexed RAMs have one word per buffer slot, the others one per VOQ or flow
  function automatic int ras_depth(input int ram);
    if (ram == RAS_VOQ || ram == RAS_CURSOR || ram == RAS_REASM)
      return u_env.BUILD_NODES * CLASSES;
    return u_env.IBUF_CELLS;
  endfunction

  task automatic ras_flip(input int ram, input int copy, input int address, input int bit_index);
    case (ram)
      RAS_IFREE:
      if (copy == 0)
        `GSF_RAS_TOP.u_voq_mgr.u_free.u_ram.u_core.u_copy0.u_model.flip_bit(address, bit_index);
      else
        `GSF_RAS_TOP.u_voq_mgr.u_free.u_ram.u_core.gen_mirror.u_copy1.u_model.flip_bit(
            address, bit_index);
      RAS_INEXT:
      if (copy == 0)
        `GSF_RAS_TOP.u_voq_mgr.u_link.u_nxt.u_core.u_copy0.u_model.flip_bit(address, bit_index);
      else
        `GSF_RAS_TOP.u_voq_mgr.u_link.u_nxt.u_core.gen_mirror.u_copy1.u_model.flip_bit(
            address, bit_index);
      RAS_IPACKET:
      if (copy == 0)
        `GSF_RAS_TOP.u_voq_mgr.u_link.u_pnx.u_core.u_copy0.u_model.flip_bit(address, bit_index);
      else
        `GSF_RAS_TOP.u_voq_mgr.u_link.u_pnx.u_core.gen_mirror.u_copy1.u_model.flip_bit(
            address, bit_index);
      RAS_VOQ:
      if (copy == 0) `GSF_RAS_TOP.u_voq_mgr.u_hdc.u_core.u_copy0.u_model.flip_bit(address, bit_index);
      else
        `GSF_RAS_TOP.u_voq_mgr.u_hdc.u_core.gen_mirror.u_copy1.u_model.flip_bit(address, bit_index);
      RAS_CURSOR:
      if (copy == 0)
        `GSF_RAS_TOP.u_credit_tbl.u_cur_ram.u_core.u_copy0.u_model.flip_bit(address, bit_index);
      else
        `GSF_RAS_TOP.u_credit_tbl.u_cur_ram.u_core.gen_mirror.u_copy1.u_model.flip_bit(
            address, bit_index);
      RAS_EFREE:
      if (copy == 0)
        `GSF_RAS_TOP.u_reasm.u_free.u_free_ram.u_core.u_copy0.u_model.flip_bit(address, bit_index);
      else
        `GSF_RAS_TOP.u_reasm.u_free.u_free_ram.u_core.gen_mirror.u_copy1.u_model.flip_bit(
            address, bit_index);
      RAS_ENEXT:
      if (copy == 0)
        `GSF_RAS_TOP.u_reasm.u_out.u_link_ram.u_core.u_copy0.u_model.flip_bit(address, bit_index);
      else
        `GSF_RAS_TOP.u_reasm.u_out.u_link_ram.u_core.gen_mirror.u_copy1.u_model.flip_bit(
            address, bit_index);
      default:
      if (copy == 0)
        `GSF_RAS_TOP.u_reasm.u_upd.u_state_ram.u_core.u_copy0.u_model.flip_bit(address, bit_index);
      else
        `GSF_RAS_TOP.u_reasm.u_upd.u_state_ram.u_core.gen_mirror.u_copy1.u_model.flip_bit(
            address, bit_index);
    endcase
  endtask

  // Last word written into each mirrored RAM, so an error lands on a valid codeword
  int ras_last_write[RAS_RAMS];

  initial for (int ram = 0; ram < RAS_RAMS; ram++) ras_last_write[ram] = -1;

  always @(negedge clk) begin : write_monitor
    if (`GSF_RAS_TOP.u_voq_mgr.u_free.u_ram.u_core.u_copy0.u_model.en &&
        `GSF_RAS_TOP.u_voq_mgr.u_free.u_ram.u_core.u_copy0.u_model.we)
      ras_last_write[RAS_IFREE] = int'(`GSF_RAS_TOP.u_voq_mgr.u_free.u_ram.u_core.u_copy0.u_model.addr);
    if (`GSF_RAS_TOP.u_voq_mgr.u_link.u_nxt.u_core.u_copy0.u_model.en &&
        `GSF_RAS_TOP.u_voq_mgr.u_link.u_nxt.u_core.u_copy0.u_model.we)
      ras_last_write[RAS_INEXT] = int'(`GSF_RAS_TOP.u_voq_mgr.u_link.u_nxt.u_core.u_copy0.u_model.addr);
    if (`GSF_RAS_TOP.u_voq_mgr.u_link.u_pnx.u_core.u_copy0.u_model.en &&
        `GSF_RAS_TOP.u_voq_mgr.u_link.u_pnx.u_core.u_copy0.u_model.we)
      ras_last_write[RAS_IPACKET] =
          int'(`GSF_RAS_TOP.u_voq_mgr.u_link.u_pnx.u_core.u_copy0.u_model.addr);
    if (`GSF_RAS_TOP.u_voq_mgr.u_hdc.u_core.u_copy0.u_model.wr_en)
      ras_last_write[RAS_VOQ] = int'(`GSF_RAS_TOP.u_voq_mgr.u_hdc.u_core.u_copy0.u_model.wr_addr);
    if (`GSF_RAS_TOP.u_credit_tbl.u_cur_ram.u_core.u_copy0.u_model.wr_en)
      ras_last_write[RAS_CURSOR] =
          int'(`GSF_RAS_TOP.u_credit_tbl.u_cur_ram.u_core.u_copy0.u_model.wr_addr);
    if (`GSF_RAS_TOP.u_reasm.u_free.u_free_ram.u_core.u_copy0.u_model.en &&
        `GSF_RAS_TOP.u_reasm.u_free.u_free_ram.u_core.u_copy0.u_model.we)
      ras_last_write[RAS_EFREE] =
          int'(`GSF_RAS_TOP.u_reasm.u_free.u_free_ram.u_core.u_copy0.u_model.addr);
    if (`GSF_RAS_TOP.u_reasm.u_out.u_link_ram.u_core.u_copy0.u_model.wr_en)
      ras_last_write[RAS_ENEXT] =
          int'(`GSF_RAS_TOP.u_reasm.u_out.u_link_ram.u_core.u_copy0.u_model.wr_addr);
    if (`GSF_RAS_TOP.u_reasm.u_upd.u_state_ram.u_core.u_copy0.u_model.wr_en)
      ras_last_write[RAS_REASM] =
          int'(`GSF_RAS_TOP.u_reasm.u_upd.u_state_ram.u_core.u_copy0.u_model.wr_addr);
  end

  // ----------------------------------------------------------------------------
  // Register helpers
  // ----------------------------------------------------------------------------
  task automatic ras_ecc_read(input int node, output int counts[3*RAS_SOURCES]);
    int value;
    for (int source = 0; source < RAS_SOURCES; source++) begin
      u_env.read_counter(node, RAS_ECC_CORR + 12'(4 * source), value);
      counts[source] = value;
      u_env.read_counter(node, RAS_ECC_UNCORR + 12'(4 * source), value);
      counts[RAS_SOURCES+source] = value;
      u_env.read_counter(node, RAS_ECC_REPAIR + 12'(4 * source), value);
      counts[2*RAS_SOURCES+source] = value;
    end
  endtask

  function automatic string ras_ecc_name(input int index);
    case (index / RAS_SOURCES)
      0: return $sformatf("ECC_CORR source %0d", index % RAS_SOURCES);
      1: return $sformatf("ECC_UNCORR source %0d", index % RAS_SOURCES);
      default: return $sformatf("ECC_REPAIR source %0d", index % RAS_SOURCES);
    endcase
  endfunction

  task automatic ras_node_counter(input int node, input int event_index, output int value);
    u_env.read_counter(node, u_env.REG_NODE_CNT + 12'(4 * event_index), value);
  endtask

  task automatic ras_expect_node_counter(input int node, input int event_index, input string name,
                                         input int expected);
    int value;
    ras_node_counter(node, event_index, value);
    $display("ras: node %0d %0s %0d", node, name, value);
    if (value != expected)
      u_env.fail($sformatf("node %0d %0s %0d, expected %0d", node, name, value, expected));
  endtask

  // ----------------------------------------------------------------------------
  // Background scrubbing
  // ----------------------------------------------------------------------------

  // The scrub takes one word per idle port slot. On an idle node a pass over a
  // RAM of D words is allowed 2 * D + 64 cycles, because the refresh and aging
  // scans keep some slots of the credit and grant pipelines busy.
  function automatic int ras_scrub_pass(input int depth);
    return 2 * depth + 64;
  endfunction

  // Every node sends to node 0 and node 0 to every node, so every pointer RAM
  // of node 0 holds written words
  task automatic ras_walk_buffers();
    for (int round = 0; round < packet_count(3); round++) begin
      for (int node = 0; node < NODES; node++) begin
        u_env.send(node, 0, random_range(0, CLASSES - 1), random_range(1500, 3000));
        u_env.send(0, node, random_range(0, CLASSES - 1), random_range(1500, 3000));
      end
    end
    u_env.drain(400000);
  endtask

  // One packet of every class from every node, at random destinations
  task automatic ras_traffic();
    for (int node = 0; node < NODES; node++) begin
      for (int class_index = 0; class_index < CLASSES; class_index++)
      u_env.send(node, random_range(0, NODES - 1), class_index, random_range(64, 1518));
    end
    u_env.drain(200000);
  endtask

  task automatic test_ras_scrub();
    int earlier[3*RAS_SOURCES];
    int later  [3*RAS_SOURCES];
    int address;
    int source;
    int waited;
    int found;
    logic [31:0] status;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    ras_walk_buffers();

    // Scrub on, and one settled pass over the largest RAM with no error placed
    u_env.apb_write(0, u_env.REG_CTRL, RAS_CTRL_SCRUB);
    u_env.wait_cycles(ras_scrub_pass(u_env.IBUF_CELLS));
    ras_ecc_read(0, earlier);
    u_env.wait_cycles(ras_scrub_pass(u_env.IBUF_CELLS));
    ras_ecc_read(0, later);
    for (int index = 0; index < 3 * RAS_SOURCES; index++) begin
      if (earlier[index] != 0 || later[index] != 0)
        u_env.fail($sformatf("node 0 %0s reads %0d and then %0d with no error placed",
                             ras_ecc_name(index), earlier[index], later[index]));
    end

    // Uncorrectable counts are left to the settled pass above, and each step
    // checks the corrected and repaired counts of every source
    for (int ram = 0; ram < RAS_RAMS; ram++) begin
      address = ras_last_write[ram];
      source  = ras_source(ram);
      if (address < 0) begin
        u_env.fail($sformatf("no word of the %0s of node 0 was written", ras_name(ram)));
        continue;
      end
      ras_ecc_read(0, earlier);
      @(negedge clk);
      ras_flip(ram, ram % 2, address, 2 + ram);

      // Found by the scrub within one pass
      waited = 0;
      found  = earlier[source];
      while (found == earlier[source] && waited < ras_scrub_pass(ras_depth(ram))) begin
        u_env.wait_cycles(32);
        waited += 32;
        u_env.read_counter(0, RAS_ECC_CORR + 12'(4 * source), found);
        waited += 4;
      end
      $display("ras: %0s word %0d of node 0, copy %0d: ECC_CORR source %0d %0s after %0d cycles (pass bound %0d)",
               ras_name(ram), address, ram % 2, source, found == earlier[source] ? "unchanged" :
               "moved", waited, ras_scrub_pass(ras_depth(ram)));
      if (found == earlier[source])
        u_env.fail($sformatf("%0s: the scrub did not find word %0d within %0d cycles",
                             ras_name(ram), address, ras_scrub_pass(ras_depth(ram))));

      // Written back, so a further pass finds nothing
      u_env.wait_cycles(ras_scrub_pass(ras_depth(ram)));
      ras_ecc_read(0, later);
      for (int index = 0; index < 3 * RAS_SOURCES; index++) begin
        if (index / RAS_SOURCES == 1) continue;
        if (later[index] != earlier[index] + (index == source ? 1 : 0))
          u_env.fail($sformatf("%0s: node 0 %0s went from %0d to %0d, expected %0d",
                               ras_name(ram), ras_ecc_name(index), earlier[index], later[index],
                               earlier[index] + (index == source ? 1 : 0)));
      end
    end

    u_env.apb_read(0, u_env.REG_INT_STATUS, status);
    if (status[10] || status[11])
      u_env.fail($sformatf("node 0 INT_STATUS 0x%08h shows an uncorrectable or repaired word",
                           status));

    // Traffic of every class with the scrub still running
    ras_traffic();
    ded_end_checks(1'b1);
    u_env.check_clean_interrupts(0);
  endtask

  // ----------------------------------------------------------------------------
  // Interrupt causes
  // ----------------------------------------------------------------------------
  localparam logic [31:0] RAS_INT_BEYOND = 32'h0000_0100;
  localparam logic [31:0] RAS_INT_NO_SLOT = 32'h0000_0200;
  localparam logic [31:0] RAS_INT_ECC_UNCORR = 32'h0000_0400;
  localparam logic [31:0] RAS_INT_ECC_REPAIR = 32'h0000_0800;
  localparam logic [31:0] RAS_INT_UNDERRUN = 32'h0000_1000;
  localparam logic [31:0] RAS_INT_WRITE_LATE = 32'h0000_2000;
  localparam logic [31:0] RAS_INT_RESYNC = 32'h0000_4000;
  localparam logic [31:0] RAS_INT_INIT_DONE = 32'h0000_8000;
  localparam logic [31:0] RAS_INT_LOST = 32'h0001_0000;
  localparam logic [31:0] RAS_INT_SATURATED = 32'h0002_0000;
  localparam int RAS_QUIET_CYCLES = 1000;
  localparam logic [31:0] RAS_FAST_TIMER = 32'd256;

  // Cycles in which irq was high while a node's enable was held low
  logic [NODES-1:0] ras_quiet_watch = '0;
  int               ras_irq_seen      [NODES];

  initial for (int node = 0; node < NODES; node++) ras_irq_seen[node] = 0;

  always @(posedge clk) begin : quiet_monitor
    for (int node = 0; node < NODES; node++)
      if (ras_quiet_watch[node] && u_env.irq[node] !== 1'b0) ras_irq_seen[node]++;
  end

  // A copy of a data cell from node 1 to node 0, pushed 512 sequences ahead,
  // is placed on plane 0 toward node 0. Its own cell goes on unchanged.
  logic ras_forge_armed = 1'b0;
  int   ras_forged = 0;

  if (NODES > 1) begin : g_forge
    always @(posedge clk) begin : forge_monitor
      logic [511:0] frame;
      if (ras_forge_armed && u_env.g_plane[0].u_fe.cell_out_valid[1]) begin
        frame = u_env.g_plane[0].u_fe.cell_out[512+:512];
        if (frame[`GSF_HDR_DELIM] == `GSF_K_DATA && frame[`GSF_HDR_DEST] == u_env.id_of(0)) begin
          frame[`GSF_HDR_FSEQ] = frame[`GSF_HDR_FSEQ] + 11'd512;
          u_env.g_plane[0].u_fe.enqueue(frame, 1, 0);
          ras_forge_armed = 1'b0;
          ras_forged++;
        end
      end
    end
  end

  // Waits for every packet that must arrive. The environment's drain waits a
  // further 20,000 cycles while a packet that may be lost is still out, and a
  // discarded packet stays out for good.
  task automatic ras_drain(input int cycles);
    int waited;
    waited = 0;
    while ((u_env.u_sb.outstanding() > 0 || u_env.queued_total() > 0) && waited < cycles) begin
      u_env.wait_cycles(64);
      waited += 64;
    end
    u_env.wait_cycles(1000);
  endtask

  // Clears stale status and sets the enable to the cause or to nothing
  task automatic ras_irq_arm(input int node, input logic [31:0] mask, input logic enabled);
    $display("ras: cycle %0d: node %0d cause 0x%08h with the enable %0s", u_env.cycle, node, mask,
             enabled ? "set" : "low");
    $fflush();
    u_env.apb_write(node, u_env.REG_INT_STATUS, mask);
    u_env.apb_write(node, u_env.REG_INT_ENABLE, enabled ? mask : 32'd0);
    ras_irq_seen[node] = 0;
    ras_quiet_watch[node] = !enabled;
  endtask

  task automatic ras_irq_wait(input int node, input string name, input logic [31:0] mask,
                              input int cycles, output logic seen);
    logic [31:0] status;
    int          waited;
    waited = 0;
    do begin
      u_env.apb_read(node, u_env.REG_INT_STATUS, status);
      if ((status & mask) != mask) begin
        u_env.wait_cycles(16);
        waited += 20;
      end
    end while ((status & mask) != mask && waited < cycles && !u_env.apb_dead);
    seen = (status & mask) == mask;
    if (!seen)
      u_env.fail($sformatf("node %0d %0s: INT_STATUS 0x%08h, cause 0x%08h not set after %0d cycles",
                           node, name, status, mask, waited));
  endtask

  // With the enable set irq must be high, writing 0 must leave the bit and
  // writing 1 must clear it and irq in the next cycle. With the enable low irq
  // must not have risen at all. Either way the bit must stay clear.
  task automatic ras_irq_finish(input int node, input string name, input logic [31:0] mask,
                                input logic enabled);
    logic [31:0] status;
    if (enabled) begin
      if (u_env.irq[node] !== 1'b1)
        u_env.fail($sformatf("node %0d %0s: irq low with the cause set and enabled", node, name));
      u_env.apb_write(node, u_env.REG_INT_STATUS, 32'd0);
      u_env.apb_read(node, u_env.REG_INT_STATUS, status);
      if ((status & mask) != mask)
        u_env.fail($sformatf("node %0d %0s: writing 0 cleared INT_STATUS to 0x%08h", node, name,
                             status));
    end else if (ras_irq_seen[node] != 0) begin
      u_env.fail($sformatf("node %0d %0s: irq high in %0d cycles with the enable low", node, name,
                           ras_irq_seen[node]));
    end
    u_env.apb_write(node, u_env.REG_INT_STATUS, mask);
    @(negedge clk);
    if (u_env.irq[node] !== 1'b0)
      u_env.fail($sformatf("node %0d %0s: irq still high in the cycle after the clearing write",
                           node, name));
    u_env.apb_read(node, u_env.REG_INT_STATUS, status);
    if ((status & mask) != 0)
      u_env.fail($sformatf("node %0d %0s: INT_STATUS 0x%08h after the clearing write", node, name,
                           status));
    u_env.wait_cycles(RAS_QUIET_CYCLES);
    u_env.apb_read(node, u_env.REG_INT_STATUS, status);
    if ((status & mask) != 0 || u_env.irq[node] !== 1'b0)
      u_env.fail($sformatf("node %0d %0s: INT_STATUS 0x%08h and irq %0b %0d cycles after clearing",
                           node, name, status, u_env.irq[node], RAS_QUIET_CYCLES));
    ras_quiet_watch[node] = 1'b0;
    u_env.apb_write(node, u_env.REG_INT_ENABLE, 32'd0);
    $display("ras: node %0d %0s with the enable %0s: done", node, name, enabled ? "set" : "low");
    $fflush();
  endtask

  // Reset and initialization, with node 0 enabled for INIT_DONE and node 1 not
  task automatic ras_case_init_done();
    logic seen;
    for (int node = 0; node < NODES; node++) u_env.reset_assert(node);
    u_env.wait_cycles(8);
    for (int node = 0; node < NODES; node++) u_env.reset_release(node);
    ras_irq_arm(0, RAS_INT_INIT_DONE, 1'b1);
    if (NODES > 1) ras_irq_arm(1, RAS_INT_INIT_DONE, 1'b0);
    ras_irq_wait(0, "INIT_DONE", RAS_INT_INIT_DONE, 2 * u_env.INIT_CYCLES, seen);
    if (seen) ras_irq_finish(0, "INIT_DONE", RAS_INT_INIT_DONE, 1'b1);
    if (NODES > 1) begin
      ras_irq_wait(1, "INIT_DONE", RAS_INT_INIT_DONE, 2 * u_env.INIT_CYCLES, seen);
      if (seen) ras_irq_finish(1, "INIT_DONE", RAS_INT_INIT_DONE, 1'b0);
    end
    for (int node = 0; node < NODES; node++) u_env.node_start(node);
    for (int node = 0; node < NODES; node++) u_env.wait_links_up(node, '1, 20000);
    for (int node = 0; node < NODES; node++) u_env.wait_resync_done(node, 40000);
  endtask

  // Lane loss on one link of node 0
  task automatic ras_case_link_down(input int link, input logic enabled);
    logic [31:0] mask;
    logic        seen;
    mask = 32'(1) << link;
    ras_irq_arm(0, mask, enabled);
    u_env.link_alive[u_env.fabric_port(0, link)] = 1'b0;
    ras_irq_wait(0, $sformatf("LINK_DOWN link %0d", link), mask, 2000, seen);
    u_env.wait_cycles(100);
    u_env.link_alive[u_env.fabric_port(0, link)] = 1'b1;
    u_env.wait_links_up(0, '1, 20000);
    for (int node = 0; node < NODES; node++) u_env.wait_resync_done(node, 60000);
    if (seen) ras_irq_finish(0, $sformatf("LINK_DOWN link %0d", link), mask, enabled);
  endtask

  // Node 1 leaves the present set of node 0 and comes back, which starts a resync
  task automatic ras_case_resync(input logic enabled);
    logic [63:0] mask;
    logic        seen;
    mask = u_env.present_mask();
    ras_irq_arm(0, RAS_INT_RESYNC, enabled);
    mask[u_env.id_of(1)] = 1'b0;
    u_env.apb_write(0, u_env.REG_PEER_PRESENT_LO, mask[31:0]);
    u_env.apb_write(0, u_env.REG_PEER_PRESENT_HI, mask[63:32]);
    u_env.wait_cycles(200);
    mask = u_env.present_mask();
    u_env.apb_write(0, u_env.REG_PEER_PRESENT_LO, mask[31:0]);
    u_env.apb_write(0, u_env.REG_PEER_PRESENT_HI, mask[63:32]);
    ras_irq_wait(0, "RESYNC", RAS_INT_RESYNC, 2000, seen);
    for (int node = 0; node < NODES; node++) u_env.wait_resync_done(node, 60000);
    if (seen) ras_irq_finish(0, "RESYNC", RAS_INT_RESYNC, enabled);
  endtask

  // One copy of a queued ingress free FIFO entry of node 0 is hit, and node 0
  // then takes enough slots to read it
  task automatic ras_case_repair(input logic enabled);
    int   address;
    logic seen;
    ras_irq_arm(0, RAS_INT_ECC_REPAIR, enabled);
    @(negedge clk);
    address = (int'(`GSF_RAS_TOP.u_voq_mgr.u_free.rd_ptr_reg) + 16) % u_env.IBUF_CELLS;
    ras_flip(RAS_IFREE, 0, address, 0);
    ras_flip(RAS_IFREE, 0, address, 3);
    u_env.send(0, 1, 0, 2000);
    u_env.send(0, 1, 1, 2000);
    ras_irq_wait(0, "ECC_REPAIR", RAS_INT_ECC_REPAIR, 20000, seen);
    ras_drain(100000);
    if (seen) ras_irq_finish(0, "ECC_REPAIR", RAS_INT_ECC_REPAIR, enabled);
  endtask

  // A payload half of the fifth cell of a packet from node 0 to node 1 is hit
  // in the ingress buffer, and node 1 discards the packet by its CRC-32
  task automatic ras_case_uncorrectable(input logic enabled);
    int   id;
    int   writes;
    int   address;
    logic seen;
    ras_irq_arm(0, RAS_INT_ECC_UNCORR, enabled);
    id = u_env.u_sb.packets;
    u_env.send(0, 1, 2, 2000);
    writes  = 0;
    address = -1;
    while (address < 0) begin
      @(negedge clk);
      if (`GSF_RAS_TOP.u_ibuf_arb.gen_bank[0].u_ram.u_core.u_copy0.u_model.en &&
          `GSF_RAS_TOP.u_ibuf_arb.gen_bank[0].u_ram.u_core.u_copy0.u_model.we &&
          int'(`GSF_RAS_TOP.u_ibuf_arb.gen_bank[0].u_ram.u_core.u_copy0.u_model.addr) >=
          `GSF_CTRL_SLOTS) begin
        writes++;
        if (writes == 5)
          address = int'(`GSF_RAS_TOP.u_ibuf_arb.gen_bank[0].u_ram.u_core.u_copy0.u_model.addr);
      end
    end
    @(negedge clk);
    `GSF_RAS_TOP.u_ibuf_arb.gen_bank[0].u_ram.u_core.u_copy0.u_model.flip_bit(address, 9);
    `GSF_RAS_TOP.u_ibuf_arb.gen_bank[0].u_ram.u_core.u_copy0.u_model.flip_bit(address, 100);
    ded_expect_discard(id);
    ras_irq_wait(0, "ECC_UNCORR", RAS_INT_ECC_UNCORR, 20000, seen);
    ras_drain(100000);
    ded_check_discarded(id);
    if (seen) ras_irq_finish(0, "ECC_UNCORR", RAS_INT_ECC_UNCORR, enabled);
  endtask

  // The fabric drops the last cell of a packet from node 1 to node 0, and the
  // next packet of the flow makes node 0 declare it lost
  task automatic ras_case_lost(input logic enabled);
    int   id;
    int   hits;
    int   waited;
    logic seen;
    ras_irq_arm(0, RAS_INT_LOST, enabled);
    u_env.permit_loss("last cell dropped in the fabric");
    hits = u_env.hook_data_hits();
    u_env.fe_hook_data = hook_data_build(HOOK_DROP, u_env.id_of(1), u_env.id_of(0), 3'd1, 1'b1, 0);
    id = u_env.u_sb.packets;
    u_env.send(1, 0, 1, 1000);
    waited = 0;
    while (u_env.hook_data_hits() == hits && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    u_env.fe_hook_data = 64'd0;
    if (u_env.hook_data_hits() == hits) u_env.fail("the fabric never dropped the last cell");
    ded_expect_discard(id);
    u_env.send(1, 0, 1, 500);
    ras_irq_wait(0, "LOST", RAS_INT_LOST, 4 * RAS_FAST_TIMER + 4000, seen);
    ras_drain(100000);
    ded_check_discarded(id);
    if (seen) ras_irq_finish(0, "LOST", RAS_INT_LOST, enabled);
  endtask

  // A forged copy of a cell beyond the window reaches node 0
  task automatic ras_case_beyond(input logic enabled);
    int   waited;
    int   forged;
    logic seen;
    ras_irq_arm(0, RAS_INT_BEYOND, enabled);
    forged = ras_forged;
    ras_forge_armed = 1'b1;
    waited = 0;
    while (ras_forged == forged && waited < 20) begin
      u_env.send(1, 0, 2, 1000);
      u_env.wait_cycles(500);
      waited++;
    end
    ras_forge_armed = 1'b0;
    if (ras_forged == forged) u_env.fail("no cell from node 1 to node 0 crossed plane 0");
    ras_irq_wait(0, "BEYOND", RAS_INT_BEYOND, 4000, seen);
    ras_drain(100000);
    if (seen) ras_irq_finish(0, "BEYOND", RAS_INT_BEYOND, enabled);
  endtask

  // Short drains and retries keep the resyncs quick. The fabric of these
  // tests is lightly loaded, so its latency stays well below 256 cycles.
  task automatic ras_fast_timers();
    for (int node = 0; node < NODES; node++) begin
      u_env.apb_write(node, u_env.REG_LOSS_TIMEOUT, RAS_FAST_TIMER);
      u_env.apb_write(node, RAS_REG_RESYNC_TIMER, RAS_FAST_TIMER);
    end
  endtask

  // Causes that correct operation can't provoke must never have been set
  task automatic ras_expect_unprovoked();
    logic [31:0] status;
    logic [31:0] never;
    never = RAS_INT_NO_SLOT | RAS_INT_UNDERRUN | RAS_INT_WRITE_LATE | RAS_INT_SATURATED |
        (32'h0000_003F & ~((32'(1) << LINKS) - 1));
    u_env.apb_read(0, u_env.REG_INT_STATUS, status);
    if ((status & never) != 0)
      u_env.fail($sformatf("node 0 INT_STATUS 0x%08h shows a cause that was not provoked", status));
  endtask

  // Causes of the node and its links
  task automatic test_ras_interrupts_link();
    if (NODES < 2) begin
      u_env.fail("ras_interrupts_link needs two nodes or more");
      return;
    end
    ras_case_init_done();
    if (u_env.errors != 0) return;
    u_env.apb_write(0, u_env.REG_INT_STATUS, 32'hFFFF_FFFF);
    ras_fast_timers();

    for (int link = 0; link < LINKS; link++) ras_case_link_down(link, 1'b1);
    ras_case_link_down(LINKS - 1, 1'b0);
    ras_case_resync(1'b1);
    ras_case_resync(1'b0);
    ras_expect_unprovoked();

    ras_traffic();
    ded_end_checks(1'b0);
    ras_expect_node_counter(0, `GSF_EV_LOST, "LOST", 0);
  endtask

  // Causes of RAM errors and of cells lost or out of the window
  task automatic test_ras_interrupts_cell();
    if (NODES < 2) begin
      u_env.fail("ras_interrupts_cell needs two nodes or more");
      return;
    end
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    u_env.apb_write(0, u_env.REG_INT_STATUS, 32'hFFFF_FFFF);
    ras_fast_timers();

    ras_case_repair(1'b1);
    ras_case_repair(1'b0);
    ras_case_uncorrectable(1'b1);
    ras_case_uncorrectable(1'b0);
    ras_case_lost(1'b1);
    ras_case_lost(1'b0);
    ras_case_beyond(1'b1);
    ras_case_beyond(1'b0);
    ras_expect_unprovoked();

    for (int node = 0; node < NODES; node++) begin
      for (int class_index = 0; class_index < CLASSES; class_index++)
      u_env.send(node, random_range(0, NODES - 1), class_index, random_range(64, 1518));
    end
    ras_drain(200000);
    ded_end_checks(1'b0);
    ras_expect_node_counter(0, `GSF_EV_LOST, "LOST", 2);
    ras_expect_node_counter(0, `GSF_EV_INCOMPLETE, "INCOMPLETE", 2);
    ras_expect_node_counter(0, `GSF_EV_BEYOND, "BEYOND", 2);
    ras_expect_node_counter(1, `GSF_EV_CRC_BAD, "CRC_BAD", 2);
    ded_expect_ecc(0, ded_source(`GSF_ECC_IBUF), ded_source(`GSF_ECC_VOQ));
  endtask

  // ----------------------------------------------------------------------------
  // Double-bit errors in both copies of a mirrored word
  // ----------------------------------------------------------------------------

  // Free counts of node 0 may fall short by at most the slots the hit words
  // held. The slot checker's idle report is not asked for node 0, because it
  // has no place for a slot that the specification lets leak.
  task automatic ras_expect_leak(input int node, input int ingress_leak, input int egress_leak);
    logic [31:0] ingress_free;
    logic [31:0] egress_free;
    logic [31:0] unreserved;
    int          data_slots;
    data_slots = u_env.IBUF_CELLS - `GSF_CTRL_SLOTS;
    u_env.apb_read(node, u_env.REG_IBUF_FREE, ingress_free);
    u_env.apb_read(node, u_env.REG_EBUF_FREE, egress_free);
    u_env.apb_read(node, u_env.REG_EBUF_UNRESERVED, unreserved);
    $display("ras: node %0d at idle IBUF_FREE %0d, EBUF_FREE %0d, EBUF_UNRESERVED %0d", node,
             ingress_free, egress_free, unreserved);
    if (ingress_free > data_slots || ingress_free < data_slots - ingress_leak)
      u_env.fail($sformatf("node %0d IBUF_FREE %0d at idle, expected %0d to %0d", node,
                           ingress_free, data_slots - ingress_leak, data_slots));
    if (egress_free > data_slots || egress_free < data_slots - egress_leak)
      u_env.fail($sformatf("node %0d EBUF_FREE %0d at idle, expected %0d to %0d", node,
                           egress_free, data_slots - egress_leak, data_slots));
    if (unreserved != egress_free)
      u_env.fail($sformatf("node %0d EBUF_UNRESERVED %0d at idle with EBUF_FREE %0d", node,
                           unreserved, egress_free));
  endtask

  // Both copies of a queued free FIFO entry of node 0, ingress or egress, 16
  // entries ahead of the read pointer
  task automatic test_ras_ded_both(input int ram);
    int address;
    int source;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    random_traffic(packet_count(4), 64, 1518, 1'b1);
    u_env.drain(200000);

    @(negedge clk);
    if (ram == RAS_IFREE)
      address = (int'(`GSF_RAS_TOP.u_voq_mgr.u_free.rd_ptr_reg) + 16) % u_env.IBUF_CELLS;
    else address = (int'(`GSF_RAS_TOP.u_reasm.u_free.rd_ptr_reg) + 16) % u_env.IBUF_CELLS;
    source = ras_source(ram);
    ras_flip(ram, 0, address, 0);
    ras_flip(ram, 0, address, 3);
    ras_flip(ram, 1, address, 1);
    ras_flip(ram, 1, address, 5);
    $display("ras: both copies of %0s entry %0d of node 0 hit", ras_name(ram), address);

    random_traffic(packet_count(8), 64, 3000, 1'b1);
    u_env.drain(400000);
    ras_traffic();

    u_env.u_sb.final_check();
    u_env.check_fabric();
    for (int node = 0; node < NODES; node++) begin
      u_env.check_node_counters(node, 1'b1);
      if (node == 0) ras_expect_leak(0, ram == RAS_IFREE ? 1 : 0, ram == RAS_EFREE ? 1 : 0);
      else u_env.check_idle_space(node);
      u_env.check_losses(node);
      if (node != 0) u_env.check_clean_interrupts(node);
    end
    ded_expect_ecc(0, ded_source(source), '0);
    ded_expect_interrupts(0, 32'(1) << DED_INT_ECC_UNCORR);
  endtask

  // ----------------------------------------------------------------------------
  // Reservation order when the window span rule skips the jumbo flow
  // ----------------------------------------------------------------------------

  // The fabric holds every data cell of the jumbo flow (node 3 to node 0,
  // class 0) for 1,500 cycles, so its granted cells stay in flight and its
  // span is full at some of its turns while the other sources are granted.
  // The loss timeout of node 0 is raised to 4,096 cycles to stay above that
  // fabric latency. The output stall and the shaper of node 0 are taken off
  // at the first jumbo grant, after the reservation wait of ORDER_BOUND.
  //
  // The bound adds to ORDER_BOUND the output of other flows while the jumbo
  // flow is skipped. A skip needs cells of the jumbo flow granted and not yet
  // in sequence at the egress. Each of its 21 grants is sent within 256 cycles
  // (64 cells at the 0.25 cells per cycle of one VOQ) and arrives within the
  // loss timeout, which exceeds the largest fabric latency. The output gives
  // at most 0.25 cells per cycle (a 64-byte packet is two cells in eight beats).
  localparam int SKIP_DELAY = 1500;
  localparam int SKIP_LOSS_TIMEOUT = 4096;
  localparam int SKIP_SOURCE = 3;
  localparam int SKIP_GRANTS = (JUMBO_PACKET_CELLS + 7) / 8;
  localparam int SKIP_HOLD = SKIP_LOSS_TIMEOUT + 256;
  localparam int SKIP_BOUND = ORDER_BOUND + SKIP_GRANTS * SKIP_HOLD / 4;

  int   skip_base_seq = -1;
  int   skip_granted = 0;
  int   skip_in_order = 0;
  int   skip_turns = 0;
  int   skip_blocked_grants = 0;
  int   skip_jumbo_grants = 0;
  int   skip_other_grants = 0;
  int   skip_widest = 0;
  logic skip_watch = 1'b0;
  logic [NODES-1:0] skip_served = '0;
  logic   skip_seen [2048];
  longint skip_time [2048];

  initial for (int index = 0; index < 2048; index++) skip_seen[index] = 1'b0;

  // The span estimate counts granted cells against the jumbo cells that have
  // left the fabric's hold in sequence. It runs slightly below the egress's
  // own span, because a cell still needs a few cycles to reach node 0.
  function automatic logic skip_blocked();
    int remaining;
    remaining = JUMBO_PACKET_CELLS - skip_granted;
    if (skip_granted < 8 || remaining <= 0) return 1'b0;
    return skip_granted - skip_in_order + (remaining < 8 ? remaining : 8) > `GSF_WINDOW;
  endfunction

  task automatic skip_observe(input logic [511:0] frame, input int port);
    logic [31:0] entry;
    int          flow_seq;
    int          peer;

    // Jumbo cells in sequence at the fabric
    if (frame[`GSF_HDR_DELIM] == `GSF_K_DATA && port == SKIP_SOURCE &&
        frame[`GSF_HDR_DEST] == u_env.id_of(0) && frame[`GSF_HDR_CLASS] == 3'd0 &&
        skip_base_seq >= 0) begin
      flow_seq = int'(frame[`GSF_HDR_FSEQ]);
      skip_seen[flow_seq] = 1'b1;
      skip_time[flow_seq] = u_env.cycle;
    end
    if (frame[`GSF_HDR_DELIM] != `GSF_K_CTRL) return;

    // Request that opens the jumbo flow, and grants of node 0 in class 0
    for (int index = 1; index <= 13; index++) begin
      entry = frame[64+32*index+:32];
      if (index <= int'(frame[`GSF_HDR_BCNT]) && entry[28:26] == 3'd0) begin
        if (entry[31:29] == ENTRY_REQUEST && port == SKIP_SOURCE &&
            frame[`GSF_HDR_DEST] == u_env.id_of(0) && skip_base_seq < 0 &&
            int'(entry[25:11]) >= JUMBO_PACKET_CELLS)
          skip_base_seq = int'(entry[10:0]);
        if (entry[31:29] == ENTRY_GRANT && port == 0) begin
          peer = u_env.u_sb.dest_index(frame[`GSF_HDR_DEST]);
          if (peer == SKIP_SOURCE) begin
            if (int'(entry[25:11]) > skip_granted) skip_granted = int'(entry[25:11]);
            skip_jumbo_grants++;
            skip_served = '0;
          end else if (peer >= 0) skip_other_grants++;
          if (skip_granted - skip_in_order > skip_widest) skip_widest = skip_granted - skip_in_order;
          if (peer >= 0 && peer != SKIP_SOURCE && skip_blocked()) begin
            skip_blocked_grants++;
            if (skip_served[peer]) begin
              skip_turns++;
              skip_served = '0;
            end
            skip_served[peer] = 1'b1;
          end
        end
      end
    end
  endtask

  always @(posedge clk) begin : skip_release
    int next;
    if (skip_watch && skip_base_seq >= 0) begin
      next = (skip_base_seq + skip_in_order) % 2048;
      while (skip_seen[next] && skip_time[next] + SKIP_DELAY <= u_env.cycle) begin
        skip_seen[next] = 1'b0;
        skip_in_order++;
        next = (skip_base_seq + skip_in_order) % 2048;
      end
    end
  end

  for (genvar link = 0; link < LINKS; link++) begin : g_skip
    always @(posedge clk) begin : skip_monitor
      if (skip_watch) begin
        for (int port = 0; port < NODES; port++)
          if (u_env.g_plane[link].u_fe.cell_out_valid[port])
            skip_observe(u_env.g_plane[link].u_fe.cell_out[512*port+:512], port);
      end
    end
  end

  task automatic test_ras_reserve_skip();
    int          sent          [NODES];
    int          waited;
    int          start_cells;
    int          other_cells;
    logic [31:0] unreserved;
    logic        stop;
    logic        stressed;
    logic        released;
    if (NODES < 4) begin
      u_env.fail("ras_reserve_skip needs four nodes");
      return;
    end
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    for (int node = 0; node < NODES; node++) sent[node] = 0;
    u_env.apb_write(0, u_env.REG_LOSS_TIMEOUT, 32'(SKIP_LOSS_TIMEOUT));
    u_env.fe_hook_data = hook_data_build(HOOK_DELAY, u_env.id_of(SKIP_SOURCE), u_env.id_of(0), 3'd0,
                                         1'b0, SKIP_DELAY);
    u_env.sink_stall[15:0] = 16'd600;
    watch_node = -1;
    awaited_out = 1'b0;
    start_cells = 0;
    stop = 1'b0;
    stressed = 1'b0;
    released = 1'b0;
    skip_watch = 1'b1;

    fork
      begin
        while (!stop) begin
          for (int node = 0; node < OTHER_SOURCES; node++) begin
            if (u_env.src_queued[node] < 4 && sent[node] - egress_packets[node] < 150) begin
              u_env.send(node, 0, 0, random_range(64, 180));
              sent[node]++;
            end
          end
          @(posedge clk);
        end
      end
      begin
        waited = 0;
        do begin
          u_env.wait_cycles(40);
          waited += 40;
          u_env.apb_read(0, u_env.REG_EBUF_UNRESERVED, unreserved);
        end while (unreserved >= JUMBO_PACKET_CELLS && waited < 100000);
        if (unreserved >= JUMBO_PACKET_CELLS) begin
          u_env.fail($sformatf("node 0 unreserved space still %0d after %0d cycles", unreserved,
                               waited));
        end else begin
          stressed = 1'b1;
          $display("reserve_skip: %0d cells unreserved at node 0 when the jumbo packet is sent",
                   unreserved);
          awaited_id = u_env.u_sb.packets;
          u_env.send(SKIP_SOURCE, 0, 0, 9216);
          while (skip_base_seq < 0 && !awaited_out) @(posedge clk);
          start_cells = egress_cells;

          // Full output rate and no shaper once the jumbo flow is granted.
          // Its grants then fill the span well inside the fabric hold, and
          // the other sources find space to reserve and are granted while it
          // is full. With the shaper left at the port rate they got one
          // grant in all while the span was full, and no turn was skipped.
          while (!awaited_out && egress_cells - start_cells <= SKIP_BOUND) begin
            if (skip_jumbo_grants > 0 && !released) begin
              released = 1'b1;
              u_env.sink_stall[15:0] = 16'd0;
              u_env.apb_write(0, u_env.REG_SHAPER_RATE, 32'd0);
            end
            @(posedge clk);
          end
        end
        stop = 1'b1;
      end
    join

    if (stressed) begin
      other_cells = egress_cells - start_cells;
      $display("reserve_skip: %0d cells of other flows out before the jumbo packet (bound %0d, no-skip bound %0d)",
               other_cells, SKIP_BOUND, ORDER_BOUND);
      $display("reserve_skip: jumbo flow from sequence %0d, %0d cells granted in %0d grant entries, %0d in sequence at the fabric, widest span estimate %0d",
               skip_base_seq, skip_granted, skip_jumbo_grants, skip_in_order, skip_widest);
      $display("reserve_skip: %0d grant entries to other sources, %0d of them with the jumbo span full, %0d skipped turns of the jumbo flow",
               skip_other_grants, skip_blocked_grants, skip_turns);
      if (!awaited_out)
        u_env.fail($sformatf("jumbo packet still held after %0d cells of other flows, bound %0d",
                             other_cells, SKIP_BOUND));
      if (skip_turns == 0)
        u_env.fail("the window span rule never skipped the jumbo flow at its turn");
    end
    skip_watch = 1'b0;
    u_env.sink_stall[15:0] = 16'd0;
    u_env.drain(400000);
    u_env.fe_hook_data = 64'd0;
    end_checks(1'b1);
  endtask

`undef GSF_RAS_TOP
