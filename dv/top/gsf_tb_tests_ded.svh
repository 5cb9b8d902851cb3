// ============================================================================
// gsf_tb_tests_ded.svh
// System tests with double-bit RAM errors
// ============================================================================

// Errors go into node 0, whose RAM models are reached by name
`define GSF_DED_TOP u_env.g_node[0].u_dut.u_top

  localparam logic [1:0] DED_POS_MIDDLE = 2'b00;
  localparam int DED_STATE_QUEUED = 0;
  localparam int DED_STATE_DELIVERED = 2;
  localparam int DED_FATE_DELIVER = 0;
  localparam int DED_FATE_MAY_LOSE = 1;
  localparam int DED_INT_ECC_UNCORR = 10;
  localparam int DED_INT_ECC_REPAIR = 11;
  localparam logic [11:0] DED_ECC_UNCORR_CNT = 12'h720;
  localparam logic [11:0] DED_ECC_REPAIR_CNT = 12'h740;

  // ----------------------------------------------------------------------------
  // Reference model outcomes
  // ----------------------------------------------------------------------------
  // The packet is expected to be discarded at its egress, so the model stops
  // waiting for it and it must not come out.
  task automatic ded_expect_discard(input int id);
    while (u_env.u_sb.packet_state[id] == DED_STATE_QUEUED) @(posedge clk);
    if (u_env.u_sb.packet_fate[id] == DED_FATE_DELIVER) begin
      u_env.u_sb.packet_fate[id] = DED_FATE_MAY_LOSE;
      u_env.u_sb.expect_pkt_in[u_env.u_sb.packet_source[id]]--;
      u_env.u_sb.may_lose_in[u_env.u_sb.packet_source[id]]++;
    end
  endtask

  task automatic ded_check_discarded(input int id);
    if (u_env.u_sb.packet_state[id] == DED_STATE_DELIVERED)
      u_env.fail($sformatf("packet %0d with an uncorrectable cell was delivered", id));
  endtask

  // ----------------------------------------------------------------------------
  // Counter and interrupt checks
  // ----------------------------------------------------------------------------
  task automatic ded_expect_counter(input int node, input logic [11:0] address, input string name,
                                    input int low, input int high);
    int value;
    u_env.read_counter(node, address, value);
    $display("ded: node %0d %0s %0d", node, name, value);
    if (value < low || value > high)
      u_env.fail($sformatf("node %0d %0s %0d, expected %0d to %0d", node, name, value, low, high));
  endtask

  // Sources given by bit must count at least once, the others never
  task automatic ded_expect_ecc(input int node, input logic [`GSF_ECC_COUNT-1:0] uncorr,
                                input logic [`GSF_ECC_COUNT-1:0] repair);
    for (int index = 0; index < `GSF_ECC_COUNT; index++) begin
      ded_expect_counter(node, DED_ECC_UNCORR_CNT + 12'(4 * index), $sformatf(
                         "ECC_UNCORR source %0d", index), uncorr[index] ? 1 : 0,
                         uncorr[index] ? 1000 : 0);
      ded_expect_counter(node, DED_ECC_REPAIR_CNT + 12'(4 * index), $sformatf(
                         "ECC_REPAIR source %0d", index), repair[index] ? 1 : 0,
                         repair[index] ? 1000 : 0);
    end
  endtask

  function automatic logic [`GSF_ECC_COUNT-1:0] ded_source(input int source);
    return {{(`GSF_ECC_COUNT - 1) {1'b0}}, 1'b1} << source;
  endfunction

  task automatic ded_expect_interrupts(input int node, input logic [31:0] expected);
    u_env.apb_expect(node, u_env.REG_INT_STATUS, expected, 32'h0003_3F3F);
  endtask

  task automatic ded_expect_discards(input int node, input int crc_bad, input int incomplete);
    ded_expect_counter(node, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_CRC_BAD), "CRC_BAD", crc_bad,
                       crc_bad);
    ded_expect_counter(node, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_INCOMPLETE), "INCOMPLETE",
                       incomplete, incomplete);
    ded_expect_counter(node, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_HEADLESS), "HEADLESS", 0, 0);
    ded_expect_counter(node, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_LOST), "LOST", 0, 0);
  endtask

  // Traffic of every class between every pair once the error is dealt with
  task automatic ded_traffic_again();
    for (int index = 0; index < packet_count(6); index++) begin
      for (int node = 0; node < NODES; node++) begin
        for (int class_index = 0; class_index < CLASSES; class_index++)
        u_env.send(node, random_range(0, NODES - 1), class_index, random_range(64, 3000));
      end
    end
    u_env.drain(600000);
  endtask

  // Model, fabric, counters and idle slots. The interrupt and ECC counters of
  // node 0 are checked by the caller.
  task automatic ded_end_checks(input logic lossless);
    u_env.u_sb.final_check();
    u_env.check_fabric();
    for (int node = 0; node < NODES; node++) begin
      u_env.check_node_counters(node, lossless);
      u_env.check_idle_space(node);
      u_env.check_losses(node);
      if (node != 0) u_env.check_clean_interrupts(node);
    end
  endtask

  // ----------------------------------------------------------------------------
  // Free-list pointers
  // ----------------------------------------------------------------------------
  // One copy of a queued entry in each free FIFO, ingress and egress, gets two
  // flipped bits some way ahead of the read pointer. Each is repaired from the
  // other copy when read, and no slot or packet is lost.
  task automatic test_ded_free_pointer();
    int ingress_address;
    int egress_address;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    random_traffic(packet_count(10), 64, 1518, 1'b1);
    u_env.drain(200000);

    // Both buffers have the same number of cells in either build
    @(negedge clk);
    ingress_address = (int'(`GSF_DED_TOP.u_voq_mgr.u_free.rd_ptr_reg) + 16) % u_env.IBUF_CELLS;
    egress_address = (int'(`GSF_DED_TOP.u_reasm.u_free.rd_ptr_reg) + 16) % u_env.IBUF_CELLS;
    `GSF_DED_TOP.u_voq_mgr.u_free.u_ram.u_core.u_copy0.u_model.flip_bit(ingress_address, 0);
    `GSF_DED_TOP.u_voq_mgr.u_free.u_ram.u_core.u_copy0.u_model.flip_bit(ingress_address, 3);
    `GSF_DED_TOP.u_reasm.u_free.u_free_ram.u_core.u_copy0.u_model.flip_bit(egress_address, 1);
    `GSF_DED_TOP.u_reasm.u_free.u_free_ram.u_core.u_copy0.u_model.flip_bit(egress_address, 5);
    $display("ded: free FIFO entries %0d (ingress) and %0d (egress) of node 0 hit",
             ingress_address, egress_address);

    random_traffic(packet_count(20), 64, 3000, 1'b1);
    u_env.drain(400000);
    ded_traffic_again();
    ded_end_checks(1'b1);
    ded_expect_ecc(0, '0, ded_source(`GSF_ECC_VOQ) | ded_source(`GSF_ECC_REASM));
    ded_expect_interrupts(0, 32'(1) << DED_INT_ECC_REPAIR);
  endtask

  // ----------------------------------------------------------------------------
  // VOQ link pointer
  // ----------------------------------------------------------------------------
  // One copy of the next pointer of a queued cell is hit right after the
  // segmenter writes it. The dequeue reads the good copy and the pointer is
  // repaired.
  task automatic test_ded_voq_link();
    int address;
    int writes;
    int dest;
    dest = NODES > 1 ? 1 : 0;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    u_env.send(0, dest, 1, 4000);

    writes = 0;
    address = -1;
    while (address < 0) begin
      @(negedge clk);
      if (`GSF_DED_TOP.u_voq_mgr.u_link.u_nxt.u_core.u_copy0.u_model.en &&
          `GSF_DED_TOP.u_voq_mgr.u_link.u_nxt.u_core.u_copy0.u_model.we) begin
        writes++;
        if (writes == 10)
          address = int'(`GSF_DED_TOP.u_voq_mgr.u_link.u_nxt.u_core.u_copy0.u_model.addr);
      end
    end
    @(negedge clk);
    `GSF_DED_TOP.u_voq_mgr.u_link.u_nxt.u_core.u_copy0.u_model.flip_bit(address, 2);
    `GSF_DED_TOP.u_voq_mgr.u_link.u_nxt.u_core.u_copy0.u_model.flip_bit(address, 7);
    $display("ded: next pointer of slot %0d of node 0 hit", address);

    u_env.drain(200000);
    ded_traffic_again();
    ded_end_checks(1'b1);
    ded_expect_ecc(0, '0, ded_source(`GSF_ECC_VOQ));
    ded_expect_interrupts(0, 32'(1) << DED_INT_ECC_REPAIR);
  endtask

  // ----------------------------------------------------------------------------
  // Resequencing window entry
  // ----------------------------------------------------------------------------
  // A 9,216-byte packet into node 0 over skewed links stores cells out of order.
  // A stored entry of a middle cell gets two flipped bits after its write. The
  // entry is released as a lost marker, the packet is discarded as incomplete,
  // LOST is not counted, and the slot stays in the window until reset.
  task automatic test_ded_window();
    int source;
    int id;
    int bank;
    int address;
    logic hit;
    source = NODES > 1 ? 1 : 0;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    set_skew(0, 64 / (LINKS - 1) + 1);
    u_env.link_delay[16*u_env.fabric_port(0, LINKS-1)+:16] = 16'd64;
    u_env.permit_loss("window RAM entry hit");
    u_env.send(source, 0, 2, 9216);
    id = u_env.u_sb.packets - 1;

    bank = -1;
    while (bank < 0) begin
      @(negedge clk);
      if (`GSF_DED_TOP.u_reseq.u_rel.win_we &&
          `GSF_DED_TOP.u_reseq.u_rel.win_ent[`GSF_SLOT_W+:2] == DED_POS_MIDDLE) begin
        bank = int'(`GSF_DED_TOP.u_reseq.u_rel.win_index[1:0]);
        address = int'({`GSF_DED_TOP.u_reseq.u_rel.win_flow,
                        `GSF_DED_TOP.u_reseq.u_rel.win_index[5:2]});
      end
    end

    // The bank model takes the write at the edge after the request
    hit = 1'b0;
    while (!hit) begin
      @(negedge clk);
      case (bank)
        0: hit = `GSF_DED_TOP.u_reseq.u_rel.g_bank[0].u_window_ram.u_core.u_copy0.u_model.we;
        1: hit = `GSF_DED_TOP.u_reseq.u_rel.g_bank[1].u_window_ram.u_core.u_copy0.u_model.we;
        2: hit = `GSF_DED_TOP.u_reseq.u_rel.g_bank[2].u_window_ram.u_core.u_copy0.u_model.we;
        default:
        hit = `GSF_DED_TOP.u_reseq.u_rel.g_bank[3].u_window_ram.u_core.u_copy0.u_model.we;
      endcase
    end
    @(negedge clk);
    case (bank)
      0: begin
        `GSF_DED_TOP.u_reseq.u_rel.g_bank[0].u_window_ram.u_core.u_copy0.u_model.flip_bit(address, 1);
        `GSF_DED_TOP.u_reseq.u_rel.g_bank[0].u_window_ram.u_core.u_copy0.u_model.flip_bit(address, 4);
      end
      1: begin
        `GSF_DED_TOP.u_reseq.u_rel.g_bank[1].u_window_ram.u_core.u_copy0.u_model.flip_bit(address, 1);
        `GSF_DED_TOP.u_reseq.u_rel.g_bank[1].u_window_ram.u_core.u_copy0.u_model.flip_bit(address, 4);
      end
      2: begin
        `GSF_DED_TOP.u_reseq.u_rel.g_bank[2].u_window_ram.u_core.u_copy0.u_model.flip_bit(address, 1);
        `GSF_DED_TOP.u_reseq.u_rel.g_bank[2].u_window_ram.u_core.u_copy0.u_model.flip_bit(address, 4);
      end
      default: begin
        `GSF_DED_TOP.u_reseq.u_rel.g_bank[3].u_window_ram.u_core.u_copy0.u_model.flip_bit(address, 1);
        `GSF_DED_TOP.u_reseq.u_rel.g_bank[3].u_window_ram.u_core.u_copy0.u_model.flip_bit(address, 4);
      end
    endcase
    $display("ded: window bank %0d entry %0d of node 0 hit", bank, address);
    ded_expect_discard(id);
    u_env.window_leak[0] = 1;

    u_env.drain(200000);
    ded_check_discarded(id);
    ded_traffic_again();
    ded_end_checks(1'b0);
    ded_check_discarded(id);
    ded_expect_discards(0, 0, 1);
    for (int node = 1; node < NODES; node++) ded_expect_discards(node, 0, 0);
    ded_expect_ecc(0, ded_source(`GSF_ECC_RESEQ), '0);
    ded_expect_interrupts(0, 32'(1) << DED_INT_ECC_UNCORR);
  endtask

  // ----------------------------------------------------------------------------
  // Stored payload
  // ----------------------------------------------------------------------------
  // A payload half of the fifth cell of a packet gets two flipped bits in the
  // ingress buffer of node 0. The transmitter sends the cell with a zero
  // payload, and the egress discards the packet by its CRC-32.
  task automatic test_ded_payload();
    int dest;
    int id;
    int writes;
    int address;
    dest = NODES > 1 ? 1 : 0;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    u_env.send(0, dest, 3 % CLASSES, 2000);
    id = u_env.u_sb.packets - 1;

    writes = 0;
    address = -1;
    while (address < 0) begin
      @(negedge clk);
      if (`GSF_DED_TOP.u_ibuf_arb.gen_bank[0].u_ram.u_core.u_copy0.u_model.en &&
          `GSF_DED_TOP.u_ibuf_arb.gen_bank[0].u_ram.u_core.u_copy0.u_model.we &&
          int'(`GSF_DED_TOP.u_ibuf_arb.gen_bank[0].u_ram.u_core.u_copy0.u_model.addr) >=
          `GSF_CTRL_SLOTS) begin
        writes++;
        if (writes == 5)
          address = int'(`GSF_DED_TOP.u_ibuf_arb.gen_bank[0].u_ram.u_core.u_copy0.u_model.addr);
      end
    end
    @(negedge clk);
    `GSF_DED_TOP.u_ibuf_arb.gen_bank[0].u_ram.u_core.u_copy0.u_model.flip_bit(address, 9);
    `GSF_DED_TOP.u_ibuf_arb.gen_bank[0].u_ram.u_core.u_copy0.u_model.flip_bit(address, 100);
    $display("ded: payload half of slot %0d of node 0 hit", address);
    ded_expect_discard(id);

    u_env.drain(200000);
    ded_check_discarded(id);
    ded_traffic_again();
    ded_end_checks(1'b0);
    ded_check_discarded(id);
    ded_expect_discards(dest, 1, 0);
    for (int node = 0; node < NODES; node++) if (node != dest) ded_expect_discards(node, 0, 0);
    ded_expect_ecc(0, ded_source(`GSF_ECC_IBUF), '0);
    ded_expect_interrupts(0, 32'(1) << DED_INT_ECC_UNCORR);
  endtask

  // ----------------------------------------------------------------------------
  // Peer controller entry RAM
  // ----------------------------------------------------------------------------
  // A credit entry waiting in the peer controller of node 0 gets two flipped
  // bits. It goes out empty, refresh repairs the relation, and every packet
  // is delivered.
  task automatic test_ded_peer_ctl();
    int address;
    int writes;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    random_traffic(packet_count(10), 64, 3000, 1'b1);

    writes = 0;
    address = -1;
    while (address < 0) begin
      @(negedge clk);
      if (`GSF_DED_TOP.u_peer_ctl.u_batch.u_tx.u_entry_ram.u_core.u_copy0.u_model.wr_en) begin
        writes++;
        if (writes == 3)
          address = int'(
              `GSF_DED_TOP.u_peer_ctl.u_batch.u_tx.u_entry_ram.u_core.u_copy0.u_model.wr_addr);
      end
    end
    @(negedge clk);
    `GSF_DED_TOP.u_peer_ctl.u_batch.u_tx.u_entry_ram.u_core.u_copy0.u_model.flip_bit(address, 6);
    `GSF_DED_TOP.u_peer_ctl.u_batch.u_tx.u_entry_ram.u_core.u_copy0.u_model.flip_bit(address, 20);
    $display("ded: peer controller entry %0d of node 0 hit", address);

    u_env.drain(400000);
    ded_traffic_again();
    ded_end_checks(1'b1);
    ded_expect_ecc(0, ded_source(`GSF_ECC_GRANT), '0);
    ded_expect_interrupts(0, 32'(1) << DED_INT_ECC_UNCORR);
  endtask

  // ----------------------------------------------------------------------------
  // Egress buffer payload half
  // ----------------------------------------------------------------------------
`define GSF_DED_EBUF(bank) `GSF_DED_TOP.u_ebuf_arb.g_bank[bank].u_half_ram.u_core.u_copy0.u_model

  localparam int DED_EBUF_BANKS = 4;
  localparam int DED_EBUF_WORDS = 2048;
  localparam int DED_EBUF_WINDOW = 40;
  localparam int DED_EBUF_FIRST_SEQ = 4;
  localparam int DED_EBUF_LAST_SEQ = 30;
  localparam int DED_EBUF_LENGTH = 2000;

  // Cycle of the last write into each word of the egress buffer banks of node 0
  longint ded_ebuf_written[DED_EBUF_BANKS][DED_EBUF_WORDS];

  initial begin
    for (int bank = 0; bank < DED_EBUF_BANKS; bank++)
    for (int address = 0; address < DED_EBUF_WORDS; address++)
    ded_ebuf_written[bank][address] = -1;
  end

  task automatic ded_ebuf_note(input int bank, input logic enable, input logic write,
                               input int address);
    if (enable && write && address >= 0 && address < DED_EBUF_WORDS)
      ded_ebuf_written[bank][address] = u_env.cycle;
  endtask

  always @(negedge clk) begin
    ded_ebuf_note(0, `GSF_DED_EBUF(0).en, `GSF_DED_EBUF(0).we, int'(`GSF_DED_EBUF(0).addr));
    ded_ebuf_note(1, `GSF_DED_EBUF(1).en, `GSF_DED_EBUF(1).we, int'(`GSF_DED_EBUF(1).addr));
    ded_ebuf_note(2, `GSF_DED_EBUF(2).en, `GSF_DED_EBUF(2).we, int'(`GSF_DED_EBUF(2).addr));
    ded_ebuf_note(3, `GSF_DED_EBUF(3).en, `GSF_DED_EBUF(3).we, int'(`GSF_DED_EBUF(3).addr));
  end

  task automatic ded_ebuf_flip(input int bank, input int address);
    case (bank)
      0: begin
        `GSF_DED_EBUF(0).flip_bit(address, 9);
        `GSF_DED_EBUF(0).flip_bit(address, 100);
      end
      1: begin
        `GSF_DED_EBUF(1).flip_bit(address, 9);
        `GSF_DED_EBUF(1).flip_bit(address, 100);
      end
      2: begin
        `GSF_DED_EBUF(2).flip_bit(address, 9);
        `GSF_DED_EBUF(2).flip_bit(address, 100);
      end
      default: begin
        `GSF_DED_EBUF(3).flip_bit(address, 9);
        `GSF_DED_EBUF(3).flip_bit(address, 100);
      end
    endcase
  endtask

  // Slot of a middle cell of the first packet of the flow handed to the
  // resequencer of node 0 in this cycle, or -1
  task automatic ded_ebuf_handoff(input int source, input int class_index, output int slot,
                                  output int flow_sequence);
    logic [`GSF_EDESC_W-1:0] desc;
    slot = -1;
    flow_sequence = -1;
    for (int link = 0; link < LINKS; link++) begin
      desc = `GSF_DED_TOP.rx_data_desc[link*`GSF_EDESC_W+:`GSF_EDESC_W];
      if (`GSF_DED_TOP.rx_data_valid[link] && `GSF_DED_TOP.rx_data_ready[link] &&
          desc[`GSF_ED_SRC] == u_env.id_of(source) && int'(desc[`GSF_ED_CLASS]) == class_index &&
          int'(desc[`GSF_ED_FSEQ]) >= DED_EBUF_FIRST_SEQ &&
          int'(desc[`GSF_ED_FSEQ]) <= DED_EBUF_LAST_SEQ) begin
        slot = int'(desc[`GSF_ED_SLOT]);
        flow_sequence = int'(desc[`GSF_ED_FSEQ]);
      end
    end
  endtask

  // Three packets of one flow go into node 0 over skewed links. A payload half
  // of a middle cell of the first gets two flipped bits in the egress buffer
  // after the receiver wrote it and before its release. The reassembly read
  // finds the error, so the first packet is discarded as CRC_BAD and counts
  // once in ECC_UNCORR, and the two packets behind it are delivered.
  task automatic test_ded_ebuf();
    int     source;
    int     class_index;
    int     ids      [3];
    int     flow_sequence;
    int     slot;
    int     address;
    int     bank;
    int     halves;
    int     waited;
    longint placed;
    logic   released;
    source = NODES > 1 ? 1 : 0;
    class_index = 1 % CLASSES;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    set_skew(0, 64 / (LINKS - 1) + 1);
    u_env.apb_write(0, u_env.REG_INT_ENABLE, 32'(1) << DED_INT_ECC_UNCORR);
    u_env.wait_cycles(2);
    if (u_env.irq[0] !== 1'b0) u_env.fail("irq of node 0 high before the error");

    for (int index = 0; index < 3; index++) begin
      ids[index] = u_env.u_sb.packets;
      u_env.send(source, 0, class_index, DED_EBUF_LENGTH);
    end

    // Both halves of the slot are written shortly before the hand-off. The L
    // and R halves of even slots sit in banks 0 and 1, those of odd slots in
    // banks 2 and 3, at word slot / 2.
    bank = -1;
    waited = 0;
    while (bank < 0 && waited < 100000) begin
      @(negedge clk);
      waited++;
      ded_ebuf_handoff(source, class_index, slot, flow_sequence);
      if (slot < 0) continue;
      address = slot / 2;
      halves = 0;
      for (int half = 0; half < 2; half++) begin
        if (ded_ebuf_written[2*(slot%2)+half][address] >= u_env.cycle - DED_EBUF_WINDOW)
          halves++;
      end
      if (halves == 2) bank = 2 * (slot % 2);
      else
        $display("ded: cell %0d in slot %0d passed over, %0d of its halves written at word %0d",
                 flow_sequence, slot, halves, address);
    end
    if (bank < 0) begin
      u_env.fail("no middle cell of the first packet found with its two halves");
      return;
    end
    ded_ebuf_flip(bank, address);
    placed = u_env.cycle;
    $display("ded: cycle %0d: egress buffer bank %0d word %0d (slot %0d, flow sequence %0d) of node 0 hit",
             placed, bank, address, slot, flow_sequence);
    ded_expect_discard(ids[0]);

    // The release must come after the error was placed, or the test proves nothing
    released = 1'b0;
    waited = 0;
    while (!released && waited < 20000) begin
      @(negedge clk);
      waited++;
      released = `GSF_DED_TOP.rel_desc_valid && `GSF_DED_TOP.rel_desc_ready &&
          !`GSF_DED_TOP.rel_desc[`GSF_RD_LOST] && int'(`GSF_DED_TOP.rel_desc[`GSF_RD_SLOT]) == slot;
    end
    if (!released) u_env.fail($sformatf("slot %0d not released after the error was placed", slot));
    else $display("ded: slot %0d released %0d cycles after the error", slot, u_env.cycle - placed);

    u_env.drain(200000);
    ded_check_discarded(ids[0]);
    for (int index = 1; index < 3; index++) begin
      if (u_env.u_sb.packet_state[ids[index]] != DED_STATE_DELIVERED)
        u_env.fail($sformatf("packet %0d behind the discarded one not delivered", ids[index]));
    end
    if (u_env.irq[0] !== 1'b1) u_env.fail("irq of node 0 low after the uncorrectable read");

    ded_traffic_again();
    ded_end_checks(1'b0);
    ded_check_discarded(ids[0]);
    ded_expect_discards(0, 1, 0);
    for (int node = 1; node < NODES; node++) ded_expect_discards(node, 0, 0);
    for (int event_index = `GSF_EV_DUPLICATE; event_index <= `GSF_EV_BEYOND; event_index++)
    ded_expect_counter(0, u_env.REG_NODE_CNT + 12'(4 * event_index), $sformatf(
                       "node event %0d", event_index), 0, 0);
    ded_expect_counter(0, DED_ECC_UNCORR_CNT + 12'(4 * `GSF_ECC_EBUF), "ECC_UNCORR source EBUF",
                       1, 1);
    ded_expect_ecc(0, ded_source(`GSF_ECC_EBUF), '0);
    ded_expect_interrupts(0, 32'(1) << DED_INT_ECC_UNCORR);

    // Clearing the cause drops the level
    u_env.apb_write(0, u_env.REG_INT_STATUS, 32'(1) << DED_INT_ECC_UNCORR);
    u_env.wait_cycles(3);
    if (u_env.irq[0] !== 1'b0) u_env.fail("irq of node 0 still high after the cause was cleared");
  endtask

  // ----------------------------------------------------------------------------
  // Egress buffer payload half at the output read
  // ----------------------------------------------------------------------------
  localparam int DED_OUT_WAIT = 20000;
  localparam int DED_OUT_HOLD = 3000;

  // Read request on one word of one bank in this cycle
  function automatic logic ded_ebuf_reading(input int bank, input int address);
    case (bank)
      0: return `GSF_DED_EBUF(0).en && !`GSF_DED_EBUF(0).we && int'(`GSF_DED_EBUF(0).addr) == address;
      1: return `GSF_DED_EBUF(1).en && !`GSF_DED_EBUF(1).we && int'(`GSF_DED_EBUF(1).addr) == address;
      2: return `GSF_DED_EBUF(2).en && !`GSF_DED_EBUF(2).we && int'(`GSF_DED_EBUF(2).addr) == address;
      default:
      return `GSF_DED_EBUF(3).en && !`GSF_DED_EBUF(3).we && int'(`GSF_DED_EBUF(3).addr) == address;
    endcase
  endfunction

  // Only check bits are flipped, so the data read back is the data written and
  // the beat sent as read must still pass the sink's payload check
  task automatic ded_ebuf_flip_check(input int bank, input int address);
    int width;
    width = $bits(`GSF_DED_EBUF(0).mem[0]);
    case (bank)
      0: begin
        `GSF_DED_EBUF(0).flip_bit(address, width - 2);
        `GSF_DED_EBUF(0).flip_bit(address, width - 3);
      end
      1: begin
        `GSF_DED_EBUF(1).flip_bit(address, width - 2);
        `GSF_DED_EBUF(1).flip_bit(address, width - 3);
      end
      2: begin
        `GSF_DED_EBUF(2).flip_bit(address, width - 2);
        `GSF_DED_EBUF(2).flip_bit(address, width - 3);
      end
      default: begin
        `GSF_DED_EBUF(3).flip_bit(address, width - 2);
        `GSF_DED_EBUF(3).flip_bit(address, width - 3);
      end
    endcase
  endtask

  // Reads of one word until the count is reached or the wait runs out
  task automatic ded_ebuf_wait_reads(input int bank, input int address, input int wanted,
                                     input int cycles, output int seen);
    int waited;
    seen   = 0;
    waited = 0;
    while (seen < wanted && waited < cycles) begin
      @(negedge clk);
      waited++;
      if (ded_ebuf_reading(bank, address)) seen++;
    end
  endtask

  // Three packets of one flow go into node 0 while its m_axis_tready is held
  // low. A payload half of a middle cell of the first is hit after reassembly
  // has read it for the CRC pass, so the packet completes with a good CRC-32
  // and only the output read finds the error. The beat is sent as read, the
  // packet counts in PKT_OUT, and ECC_UNCORR counts exactly once.
  task automatic test_ded_ebuf_output();
    int     source;
    int     class_index;
    int     ids           [3];
    int     flow_sequence;
    int     slot;
    int     address;
    int     bank;
    int     halves;
    int     waited;
    int     reads;
    longint placed;
    source = NODES > 1 ? 1 : 0;
    class_index = 1 % CLASSES;
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    set_skew(0, 64 / (LINKS - 1) + 1);
    u_env.apb_write(0, u_env.REG_INT_ENABLE, 32'(1) << DED_INT_ECC_UNCORR);
    u_env.wait_cycles(2);
    if (u_env.irq[0] !== 1'b0) u_env.fail("irq of node 0 high before the error");
    u_env.sink_stall[15:0] = 16'd1000;

    for (int index = 0; index < 3; index++) begin
      ids[index] = u_env.u_sb.packets;
      u_env.send(source, 0, class_index, DED_EBUF_LENGTH);
    end

    // Cell choice as in top_ded_ebuf
    bank = -1;
    waited = 0;
    while (bank < 0 && waited < 100000) begin
      @(negedge clk);
      waited++;
      ded_ebuf_handoff(source, class_index, slot, flow_sequence);
      if (slot < 0) continue;
      address = slot / 2;
      halves = 0;
      for (int half = 0; half < 2; half++) begin
        if (ded_ebuf_written[2*(slot%2)+half][address] >= u_env.cycle - DED_EBUF_WINDOW)
          halves++;
      end
      if (halves == 2) bank = 2 * (slot % 2);
      else
        $display("ded: cell %0d in slot %0d passed over, %0d of its halves written at word %0d",
                 flow_sequence, slot, halves, address);
    end
    if (bank < 0) begin
      u_env.fail("no middle cell of the first packet found with its two halves");
      return;
    end

    // CRC pass read, then the error
    ded_ebuf_wait_reads(bank, address, 1, DED_OUT_WAIT, reads);
    if (reads != 1) begin
      u_env.fail($sformatf("bank %0d word %0d (slot %0d) never read by reassembly", bank, address,
                           slot));
      return;
    end
    @(negedge clk);
    ded_ebuf_flip_check(bank, address);
    placed = u_env.cycle;
    $display("ded: cycle %0d: egress buffer bank %0d word %0d (slot %0d, flow sequence %0d) of node 0 hit after its CRC pass read",
             placed, bank, address, slot, flow_sequence);

    // No read of the word while the output is held
    ded_ebuf_wait_reads(bank, address, 1, DED_OUT_HOLD, reads);
    if (reads != 0) u_env.fail($sformatf("word read again %0d cycles after the error with m_axis_tready low",
                                         u_env.cycle - placed));
    if (u_env.u_sb.packet_state[ids[0]] == DED_STATE_DELIVERED)
      u_env.fail("first packet delivered with m_axis_tready low");

    // Output read
    u_env.sink_stall[15:0] = 16'd0;
    ded_ebuf_wait_reads(bank, address, 1, DED_OUT_WAIT, reads);
    if (reads != 1) u_env.fail("output never read the word after m_axis_tready was released");
    else $display("ded: output read the word %0d cycles after the error", u_env.cycle - placed);

    u_env.drain(200000);
    for (int index = 0; index < 3; index++) begin
      if (u_env.u_sb.packet_state[ids[index]] != DED_STATE_DELIVERED)
        u_env.fail($sformatf("packet %0d of the hit flow not delivered", ids[index]));
    end
    if (u_env.irq[0] !== 1'b1) u_env.fail("irq of node 0 low after the uncorrectable output read");

    ded_traffic_again();
    ded_end_checks(1'b1);
    ded_expect_counter(0, DED_ECC_UNCORR_CNT + 12'(4 * `GSF_ECC_EBUF), "ECC_UNCORR source EBUF",
                       1, 1);
    ded_expect_ecc(0, ded_source(`GSF_ECC_EBUF), '0);
    ded_expect_interrupts(0, 32'(1) << DED_INT_ECC_UNCORR);

    u_env.apb_write(0, u_env.REG_INT_STATUS, 32'(1) << DED_INT_ECC_UNCORR);
    u_env.wait_cycles(3);
    if (u_env.irq[0] !== 1'b0) u_env.fail("irq of node 0 still high after the cause was cleared");
  endtask

`undef GSF_DED_EBUF

  // ----------------------------------------------------------------------------
  // Resequencer ready queue and run ends
  // ----------------------------------------------------------------------------
`define GSF_DED_READY0 `GSF_DED_TOP.u_reseq.u_rel.u_ready_ram.u_core.u_copy0.u_model
`define GSF_DED_READY1 `GSF_DED_TOP.u_reseq.u_rel.u_ready_ram.u_core.gen_mirror.u_copy1.u_model
`define GSF_DED_END0 `GSF_DED_TOP.u_reseq.u_rel.u_end_ram.u_core.u_copy0.u_model
`define GSF_DED_END1 `GSF_DED_TOP.u_reseq.u_rel.u_end_ram.u_core.gen_mirror.u_copy1.u_model

  localparam int DED_RQ_READY = 0;
  localparam int DED_RQ_END = 1;
  localparam int DED_RQ_SKIP = 8;
  localparam int DED_RQ_ATTEMPTS = 200;
  localparam int DED_RQ_READ_WAIT = 2000;
  localparam int DED_RQ_PLACE_WAIT = 30000;
  localparam int DED_RQ_CLASSES = 2;
  localparam int DED_RQ_LATER = 4;
  localparam int DED_RQ_LATER_LENGTH = 1000;
  localparam int DED_RQ_LATER_DRAIN = 40000;
  localparam int DED_INT_LOST = 16;

  function automatic string ded_rq_name(input int ram);
    return ram == DED_RQ_READY ? "ready queue word" : "run end";
  endfunction

  // Write request of copy 0 in this cycle, both copies being written together
  function automatic logic ded_rq_writing(input int ram, output int address);
    if (ram == DED_RQ_READY) begin
      address = int'(`GSF_DED_READY0.wr_addr);
      return `GSF_DED_READY0.wr_en;
    end
    address = int'(`GSF_DED_END0.wr_addr);
    return `GSF_DED_END0.wr_en;
  endfunction

  function automatic logic ded_rq_reading(input int ram, input int address);
    if (ram == DED_RQ_READY)
      return `GSF_DED_READY0.rd_en && int'(`GSF_DED_READY0.rd_addr) == address;
    return `GSF_DED_END0.rd_en && int'(`GSF_DED_END0.rd_addr) == address;
  endfunction

  task automatic ded_rq_flip(input int ram, input int address);
    if (ram == DED_RQ_READY) begin
      `GSF_DED_READY0.flip_bit(address, 0);
      `GSF_DED_READY0.flip_bit(address, 2);
      `GSF_DED_READY1.flip_bit(address, 1);
      `GSF_DED_READY1.flip_bit(address, 3);
    end else begin
      `GSF_DED_END0.flip_bit(address, 0);
      `GSF_DED_END0.flip_bit(address, 2);
      `GSF_DED_END1.flip_bit(address, 1);
      `GSF_DED_END1.flip_bit(address, 3);
    end
  endtask

  // A packet that may now be lost, before or after its source accepted it
  task automatic ded_allow_loss(input int id);
    if (u_env.u_sb.packet_fate[id] != DED_FATE_DELIVER) return;
    u_env.u_sb.packet_fate[id] = DED_FATE_MAY_LOSE;
    if (u_env.u_sb.packet_state[id] != DED_STATE_QUEUED) begin
      u_env.u_sb.expect_pkt_in[u_env.u_sb.packet_source[id]]--;
      u_env.u_sb.may_lose_in[u_env.u_sb.packet_source[id]]++;
    end
  endtask

  // Source node of a flow index, or -1
  function automatic int ded_rq_node(input int flow);
    for (int node = 0; node < NODES; node++)
      if (int'(u_env.id_of(node)) == flow / CLASSES) return node;
    return -1;
  endfunction

  // Flows of the stimulus: classes 0 and 1 from every node but node 0
  function automatic logic ded_rq_active(input int flow);
    return flow >= 0 && ded_rq_node(flow) > 0 && flow % CLASSES < DED_RQ_CLASSES;
  endfunction

  // Both copies are hit just after a write. A hit counts only when the word is
  // read before it is written again, because a fresh write re-encodes it, so
  // the test moves on to the next write until one is read. A run end word is
  // addressed by flow. The flow field of a ready queue word is told from the
  // writes before the hit, as the one of its two ends that always names a
  // flow of the stimulus, and the flow is -1 when that can't be told.
  task automatic ded_rq_place(input int ram, output logic hit, output int address,
                              output int flow, output int attempts);
    int          data_width;
    int          flow_width;
    int          writes;
    int          waited;
    int          written;
    int          low_flow;
    int          high_flow;
    logic        low_ok;
    logic        high_ok;
    logic [31:0] data;
    data_width = $bits(`GSF_DED_TOP.u_reseq.u_rel.u_ready_ram.rdata);
    flow_width = $clog2(u_env.BUILD_NODES * CLASSES);
    low_ok = 1'b1;
    high_ok = 1'b1;
    low_flow = -1;
    high_flow = -1;
    hit = 1'b0;
    writes = 0;
    attempts = 0;
    address = -1;
    flow = -1;
    waited = 0;
    while (!hit && attempts < DED_RQ_ATTEMPTS && waited < DED_RQ_PLACE_WAIT) begin
      do begin
        @(negedge clk);
        waited++;
        if (ded_rq_writing(ram, written)) begin
          writes++;
          data = 32'(`GSF_DED_READY0.wr_data) & ((32'd1 << data_width) - 1);
          low_flow = int'(data & ((32'd1 << flow_width) - 1));
          high_flow = int'(data >> (data_width - flow_width));
          if (ram == DED_RQ_READY) begin
            low_ok &= ded_rq_active(low_flow);
            high_ok &= ded_rq_active(high_flow);
          end
        end else begin
          written = -1;
        end
      end while ((written < 0 || writes <= DED_RQ_SKIP) && waited < DED_RQ_PLACE_WAIT);
      if (written < 0) return;
      address = written;
      if (ram == DED_RQ_END) flow = ded_rq_active(address) ? address : -1;
      else if (low_ok && !high_ok) flow = low_flow;
      else if (high_ok && !low_ok) flow = high_flow;
      else flow = -1;

      // The model takes the write at the edge after the request
      @(negedge clk);
      waited++;
      ded_rq_flip(ram, address);
      attempts++;
      repeat (DED_RQ_READ_WAIT) begin
        if (ded_rq_reading(ram, address)) begin
          hit = 1'b1;
          break;
        end
        if (ded_rq_writing(ram, written) && written == address) break;
        @(negedge clk);
        waited++;
      end
    end
  endtask

  // Undelivered packets of a list and their cells
  task automatic ded_rq_missing(input int first, input int last, output int packets,
                                output int cells);
    packets = 0;
    cells = 0;
    for (int id = first; id < last; id++) begin
      if (u_env.u_sb.packet_state[id] != DED_STATE_DELIVERED) begin
        packets++;
        cells += u_env.u_sb.packet_cells(u_env.u_sb.packet_length[id]);
      end
    end
  endtask

  // Flows of the stimulus that the hit may touch: the hit flow, or every one
  // when the flow is not known
  function automatic logic ded_rq_touched(input int hit_flow, input int node,
                                          input int class_index);
    if (hit_flow < 0) return node > 0 && class_index < DED_RQ_CLASSES;
    return int'(u_env.id_of(node)) * CLASSES + class_index == hit_flow;
  endfunction

  // Nodes 1 to 3 each send one 9,216-byte packet in classes 0 and 1 into node
  // 0 over skewed links, so six flows are released in runs and the ready
  // queue holds several at once. Both copies of a ready queue word or of a run
  // end of node 0 are hit after a write and before the read. Only the hit
  // flow may lose cells that were sent before the error, each must be
  // declared lost at the egress (LOST, and the packet discarded with a
  // count), and at most the slots of one window can leak. Traffic on every
  // other flow and later packets of the hit flow must all be delivered.
  task automatic test_ded_reseq_queue(input int ram);
    int          first_id;
    int          first_last;
    int          other_first;
    int          other_last;
    int          later_first;
    int          later_last;
    int          address;
    int          hit_flow;
    int          attempts;
    int          dest;
    int          missing;
    int          missing_cells;
    int          later_missing;
    int          later_cells;
    int          other_missing;
    int          other_cells;
    int          leak_bound;
    int          lost;
    int          incomplete;
    int          headless;
    logic        hit;
    logic [31:0] interrupts;
    if (NODES < 4) begin
      u_env.fail("ded_reseq tests need four nodes");
      return;
    end
    u_env.bring_up_all();
    if (u_env.errors != 0) return;
    set_skew(0, 64 / (LINKS - 1) + 1);
    u_env.link_delay[16*u_env.fabric_port(0, LINKS-1)+:16] = 16'd64;
    u_env.apb_write(0, u_env.REG_INT_ENABLE, 32'(1) << DED_INT_ECC_UNCORR);

    first_id = u_env.u_sb.packets;
    for (int node = 1; node < NODES; node++)
    for (int class_index = 0; class_index < DED_RQ_CLASSES; class_index++)
    u_env.send(node, 0, class_index, 9216);
    first_last = u_env.u_sb.packets;
    u_env.permit_loss($sformatf("resequencer %0s hit", ded_rq_name(ram)));
    ded_rq_place(ram, hit, address, hit_flow, attempts);
    if (!hit) begin
      u_env.fail($sformatf("no %0s of node 0 read back after %0d hits", ded_rq_name(ram), attempts));
      return;
    end
    if (hit_flow >= 0)
      $display("ded: cycle %0d: both copies of %0s %0d of node 0 hit and read (attempt %0d), flow from node %0d class %0d",
               u_env.cycle, ded_rq_name(ram), address, attempts, ded_rq_node(hit_flow),
               hit_flow % CLASSES);
    else
      $display("ded: cycle %0d: both copies of %0s %0d of node 0 hit and read (attempt %0d), flow not known, every flow of the stimulus may lose",
               u_env.cycle, ded_rq_name(ram), address, attempts);
    for (int id = first_id; id < first_last; id++) begin
      if (ded_rq_touched(hit_flow, u_env.u_sb.packet_source[id], u_env.u_sb.packet_class[id]))
        ded_allow_loss(id);
    end
    u_env.drain(200000);
    ded_rq_missing(first_id, first_last, missing, missing_cells);
    $display("ded: stimulus: %0d of %0d packets (%0d cells) not delivered", missing,
             first_last - first_id, missing_cells);

    // Every other flow
    other_first = u_env.u_sb.packets;
    for (int index = 0; index < packet_count(2); index++) begin
      for (int node = 0; node < NODES; node++) begin
        for (int class_index = 0; class_index < CLASSES; class_index++) begin
          dest = random_range(0, NODES - 1);
          if (dest == 0 && ded_rq_touched(hit_flow, node, class_index)) dest = 1 + node % (NODES - 1);
          u_env.send(node, dest, class_index, random_range(64, 3000));
        end
      end
    end
    other_last = u_env.u_sb.packets;
    u_env.drain(400000);
    ded_rq_missing(other_first, other_last, other_missing, other_cells);
    $display("ded: other flows: %0d of %0d packets not delivered", other_missing,
             other_last - other_first);
    if (other_missing != 0)
      u_env.fail($sformatf("%0d packets of other flows not delivered", other_missing));

    // Hit flow again
    later_first = u_env.u_sb.packets;
    for (int index = 0; index < DED_RQ_LATER; index++) begin
      for (int node = 1; node < NODES; node++)
      for (int class_index = 0; class_index < DED_RQ_CLASSES; class_index++)
      if (ded_rq_touched(hit_flow, node, class_index))
        u_env.send(node, 0, class_index, DED_RQ_LATER_LENGTH);
    end
    later_last = u_env.u_sb.packets;
    u_env.drain(DED_RQ_LATER_DRAIN);
    ded_rq_missing(later_first, later_last, later_missing, later_cells);
    $display("ded: hit flow after the error: %0d of %0d packets not delivered", later_missing,
             later_last - later_first);
    if (later_missing != 0)
      u_env.fail($sformatf("%0d of %0d packets of the hit flow sent after the error not delivered",
                           later_missing, later_last - later_first));

    // Model, fabric and the other nodes
    u_env.u_sb.final_check();
    u_env.check_fabric();
    for (int node = 0; node < NODES; node++) begin
      u_env.check_node_counters(node, node != 0);
      u_env.check_losses(node);
      if (node != 0) begin
        u_env.check_idle_space(node);
        u_env.check_clean_interrupts(node);
      end
    end

    // Losses of node 0 declared and bounded
    leak_bound = missing_cells < `GSF_WINDOW ? missing_cells : `GSF_WINDOW;
    ras_expect_leak(0, 0, leak_bound);
    u_env.read_counter(0, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_LOST), lost);
    u_env.read_counter(0, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_INCOMPLETE), incomplete);
    u_env.read_counter(0, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_HEADLESS), headless);
    $display("ded: node 0 LOST %0d, INCOMPLETE %0d, HEADLESS %0d", lost, incomplete, headless);
    if (missing > 0 && lost == 0)
      u_env.fail($sformatf("%0d packets of the hit flow missing and no sequence declared lost",
                           missing));
    if (missing > 0 && incomplete + headless == 0)
      u_env.fail($sformatf("%0d packets of the hit flow missing and no discard counted", missing));
    if (lost > missing_cells)
      u_env.fail($sformatf("LOST %0d above the %0d cells of the missing packets", lost,
                           missing_cells));
    ded_expect_counter(0, u_env.REG_NODE_CNT + 12'(4 * `GSF_EV_CRC_BAD), "CRC_BAD", 0, 0);
    for (int event_index = `GSF_EV_DUPLICATE; event_index <= `GSF_EV_BEYOND; event_index++)
    ded_expect_counter(0, u_env.REG_NODE_CNT + 12'(4 * event_index), $sformatf(
                       "node event %0d", event_index), 0, 0);
    ded_expect_ecc(0, ded_source(`GSF_ECC_RESEQ), '0);
    interrupts = 32'(1) << DED_INT_ECC_UNCORR;
    if (lost > 0) interrupts |= 32'(1) << DED_INT_LOST;
    ded_expect_interrupts(0, interrupts);
    if (u_env.irq[0] !== 1'b1) u_env.fail("irq of node 0 low after the uncorrectable read");
  endtask

`undef GSF_DED_READY0
`undef GSF_DED_READY1
`undef GSF_DED_END0
`undef GSF_DED_END1

`undef GSF_DED_TOP
