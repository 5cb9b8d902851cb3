// ============================================================================
// tb_reasm.sv
// Reassembly and output testbench with the egress buffer
// ============================================================================
`include "gsf_defs.vh"

module tb_reasm;

  localparam NODES = 16;
  localparam CLASSES = 4;
  localparam LINKS = 4;
  localparam EBUF_CELLS = 1024;
  localparam FLOWS = NODES * CLASSES;
  localparam FLOW_W = $clog2(FLOWS);
  localparam CLASS_IW = $clog2(CLASSES);
  localparam SW = `GSF_SLOT_W;
  localparam HW = `GSF_HALF_W;
  localparam RDW = `GSF_RDESC_W;
  localparam DATA_SLOTS = EBUF_CELLS - `GSF_CTRL_SLOTS;
  localparam MAX_CYCLES = 3000000;

  // ----------------------------------------------------------------------------
  // Devices under test
  // ----------------------------------------------------------------------------
  logic                    clk;
  logic                    rst_n;
  logic                    init_done;
  logic                    cfg_enable;
  logic                    s_rel_valid;
  logic                    s_rel_ready;
  logic [         RDW-1:0] s_rel_desc;
  logic                    crc_rd_valid;
  logic                    crc_rd_ready;
  logic [          SW-1:0] crc_rd_slot;
  logic                    crc_rd_half;
  logic                    crc_rsp_valid;
  logic                    crc_rsp_uncorr;
  logic [          HW-1:0] crc_rsp_data;
  logic                    out_rd_valid;
  logic                    out_rd_ready;
  logic [          SW-1:0] out_rd_slot;
  logic                    out_rd_half;
  logic                    out_rsp_valid;
  logic                    out_rsp_uncorr;
  logic [          HW-1:0] out_rsp_data;
  logic                    pc_rsp_valid;
  logic                    pc_rsp_uncorr;
  logic [          HW-1:0] pc_rsp_data;
  logic                    pc_rd_ready;
  logic                    m_axis_tvalid;
  logic                    m_axis_tready;
  logic [            63:0] m_axis_tdata;
  logic [             7:0] m_axis_tkeep;
  logic                    m_axis_tlast;
  logic [ `GSF_NODE_W-1:0] m_axis_tid;
  logic [`GSF_CLASS_W-1:0] m_axis_tuser;
  logic [       LINKS-1:0] dslot_valid;
  logic [    LINKS*SW-1:0] dslot;
  logic [       LINKS-1:0] dslot_pop;
  logic [       LINKS-1:0] cslot_valid;
  logic [    LINKS*SW-1:0] cslot;
  logic [       LINKS-1:0] cslot_pop;
  logic [       LINKS-1:0] ret_valid;
  logic [       LINKS-1:0] ret_ready;
  logic [    LINKS*SW-1:0] ret_slot;
  logic [       LINKS-1:0] ret_ctrl;
  logic                    rsq_free_valid;
  logic                    rsq_free_ready;
  logic [          SW-1:0] rsq_free_slot;
  logic                    pc_free_valid;
  logic                    pc_free_ready;
  logic [          SW-1:0] pc_free_slot;
  logic [             1:0] space_cells;
  logic [            SW:0] free_count;
  logic                    ev_pkt_out;
  logic                    ev_crc_bad;
  logic                    ev_incomplete;
  logic                    ev_headless;
  logic                    ecc_corr;
  logic                    ecc_uncorr;
  logic                    ecc_repair;
  logic [       LINKS-1:0] rx_wr_valid;
  logic [       LINKS-1:0] rx_wr_ready;
  logic [    LINKS*SW-1:0] rx_wr_slot;
  logic [       LINKS-1:0] rx_wr_half;
  logic [    LINKS*HW-1:0] rx_wr_data;
  logic                    ev_write_late;
  logic                    buf_corr;
  logic                    buf_uncorr;

  gsf_ebuf_arb #(
      .LINKS     (LINKS),
      .EBUF_CELLS(EBUF_CELLS)
  ) u_buf (
      .clk           (clk),
      .rst_n         (rst_n),
      .scrub_en      (1'b1),
      .rx_wr_valid   (rx_wr_valid),
      .rx_wr_ready   (rx_wr_ready),
      .rx_wr_slot    (rx_wr_slot),
      .rx_wr_half    (rx_wr_half),
      .rx_wr_data    (rx_wr_data),
      .crc_rd_valid  (crc_rd_valid),
      .crc_rd_ready  (crc_rd_ready),
      .crc_rd_slot   (crc_rd_slot),
      .crc_rd_half   (crc_rd_half),
      .crc_rsp_valid (crc_rsp_valid),
      .crc_rsp_uncorr(crc_rsp_uncorr),
      .crc_rsp_data  (crc_rsp_data),
      .out_rd_valid  (out_rd_valid),
      .out_rd_ready  (out_rd_ready),
      .out_rd_slot   (out_rd_slot),
      .out_rd_half   (out_rd_half),
      .out_rsp_valid (out_rsp_valid),
      .out_rsp_uncorr(out_rsp_uncorr),
      .out_rsp_data  (out_rsp_data),
      .pc_rd_valid   (1'b0),
      .pc_rd_ready   (pc_rd_ready),
      .pc_rd_slot    ('0),
      .pc_rd_half    (1'b0),
      .pc_rsp_valid  (pc_rsp_valid),
      .pc_rsp_uncorr (pc_rsp_uncorr),
      .pc_rsp_data   (pc_rsp_data),
      .ev_write_late (ev_write_late),
      .ecc_corr      (buf_corr),
      .ecc_uncorr    (buf_uncorr)
  );

  gsf_reasm #(
      .NODES     (NODES),
      .CLASSES   (CLASSES),
      .LINKS     (LINKS),
      .EBUF_CELLS(EBUF_CELLS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .scrub_en      (1'b1),
      .cfg_enable    (cfg_enable),
      .s_rel_valid   (s_rel_valid),
      .s_rel_ready   (s_rel_ready),
      .s_rel_desc    (s_rel_desc),
      .crc_rd_valid  (crc_rd_valid),
      .crc_rd_ready  (crc_rd_ready),
      .crc_rd_slot   (crc_rd_slot),
      .crc_rd_half   (crc_rd_half),
      .crc_rsp_valid (crc_rsp_valid),
      .crc_rsp_uncorr(crc_rsp_uncorr),
      .crc_rsp_data  (crc_rsp_data),
      .out_rd_valid  (out_rd_valid),
      .out_rd_ready  (out_rd_ready),
      .out_rd_slot   (out_rd_slot),
      .out_rd_half   (out_rd_half),
      .out_rsp_valid (out_rsp_valid),
      .out_rsp_uncorr(out_rsp_uncorr),
      .out_rsp_data  (out_rsp_data),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tid    (m_axis_tid),
      .m_axis_tuser  (m_axis_tuser),
      .dslot_valid   (dslot_valid),
      .dslot         (dslot),
      .dslot_pop     (dslot_pop),
      .cslot_valid   (cslot_valid),
      .cslot         (cslot),
      .cslot_pop     (cslot_pop),
      .ret_valid     (ret_valid),
      .ret_ready     (ret_ready),
      .ret_slot      (ret_slot),
      .ret_ctrl      (ret_ctrl),
      .rsq_free_valid(rsq_free_valid),
      .rsq_free_ready(rsq_free_ready),
      .rsq_free_slot (rsq_free_slot),
      .pc_free_valid (pc_free_valid),
      .pc_free_ready (pc_free_ready),
      .pc_free_slot  (pc_free_slot),
      .space_cells   (space_cells),
      .free_count    (free_count),
      .ev_pkt_out    (ev_pkt_out),
      .ev_crc_bad    (ev_crc_bad),
      .ev_incomplete (ev_incomplete),
      .ev_headless   (ev_headless),
      .ecc_corr      (ecc_corr),
      .ecc_uncorr    (ecc_uncorr),
      .ecc_repair    (ecc_repair)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ----------------------------------------------------------------------------
  // Packets and cells
  // ----------------------------------------------------------------------------
  typedef byte unsigned bytes_t[$];

  typedef struct {
    int flow;
    bit            lost;
    bit [1:0]      pos;
    int            bcnt;
    int            slot;
    logic [HW-1:0] left;
    logic [HW-1:0] right;
    int            id;
    bit            written;
  } cell_t;

  localparam KIND_GOOD = 0;
  localparam KIND_BAD_CRC = 1;
  localparam KIND_LOST = 2;
  localparam KIND_HEADLESS = 3;

  bytes_t packet_data      [int];
  int     expect_packets   [     FLOWS] [$];
  cell_t  make_queue       [         $];
  cell_t  release_queue    [     FLOWS] [$];
  bit     last_faulty      [     FLOWS];
  int     packet_id;
  int     cell_id;
  int     first_beat;
  int     last_beat;
  int     failures;
  int     cycle;
  int     count_good;
  int     count_crc_bad;
  int     count_incomplete;
  int     count_headless;
  int     seen_pkt_out;
  int     seen_crc_bad;
  int     seen_incomplete;
  int     seen_headless;
  int     slotted_released;
  int     space_total;
  int     beats_out;
  int     busy_cycles;
  int     active_flows;
  int     ready_percent;
  int     fault_percent;
  bit     slot_held        [EBUF_CELLS];

  task automatic fail(input string message);
    failures++;
    if (failures <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // Bytewise reflected CRC-32, written apart from the design
  function automatic bit [31:0] crc32_bytes(input bytes_t data);
    bit [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (data[index]) begin
      crc = crc ^ {24'd0, data[index]};
      for (int step = 0; step < 8; step++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  function automatic int pick_length();
    int choice;
    choice = $urandom % 100;
    if (choice < 10) return 1 + $urandom % 60;
    if (choice < 25) begin
      case ($urandom % 8)
        0: return 52;
        1: return 53;
        2: return 56;
        3: return 108;
        4: return 109;
        5: return 110;
        6: return 111;
        default: return 112;
      endcase
    end
    if (choice < 27) return 9216;
    return 64 + $urandom % (1518 - 64 + 1);
  endfunction

  // Build one packet, split it into cells and apply at most one fault
  task automatic make_packet(input int flow);
    bytes_t        data;
    bytes_t        wire_bytes;
    bit     [31:0] crc;
    int            length;
    int            cells;
    int            kind;
    int            victim;
    cell_t         piece;
    length = pick_length();
    data   = {};
    for (int index = 0; index < length; index++) data.push_back(8'($urandom));
    crc        = crc32_bytes(data);
    wire_bytes = data;
    for (int index = 0; index < 4; index++) wire_bytes.push_back(crc[index*8+:8]);
    cells = (wire_bytes.size() + 55) / 56;

    kind  = KIND_GOOD;
    if (!last_faulty[flow] && ($urandom % 100) < fault_percent) begin
      kind = 1 + $urandom % 3;
      if (kind == KIND_HEADLESS && cells == 1) kind = KIND_BAD_CRC;
    end
    last_faulty[flow] = (kind != KIND_GOOD);
    victim = $urandom % cells;

    case (kind)
      KIND_GOOD: begin
        packet_data[packet_id] = data;
        expect_packets[flow].push_back(packet_id);
        count_good++;
      end
      KIND_BAD_CRC: begin
        wire_bytes[$urandom%wire_bytes.size()] ^= 8'(1 + $urandom % 255);
        count_crc_bad++;
      end
      KIND_LOST: count_incomplete++;
      default:   count_headless++;
    endcase
    packet_id++;

    for (int index = 0; index < cells; index++) begin
      piece.flow  = flow;
      piece.lost  = (kind == KIND_LOST) && (index == victim);
      piece.pos   = {index == cells - 1, index == 0};
      piece.bcnt  = (index == cells - 1) ? wire_bytes.size() - 56 * index : 56;
      piece.slot  = 0;
      piece.left  = '0;
      piece.right = '0;
      piece.id    = cell_id++;
      piece.written = 1'b0;
      for (int offset = 0; offset < 56; offset++) begin
        if (56 * index + offset < wire_bytes.size()) begin
          if (offset < 28) piece.left[offset*8+:8] = wire_bytes[56*index+offset];
          else piece.right[(offset-28)*8+:8] = wire_bytes[56*index+offset];
        end
      end
      if (!(kind == KIND_HEADLESS && index == 0)) make_queue.push_back(piece);
    end
  endtask

  // ----------------------------------------------------------------------------
  // Receiver side: slots and buffer writes
  // ----------------------------------------------------------------------------
  int    link_stage[LINKS];
  cell_t link_cell [LINKS];

  function automatic logic [RDW-1:0] release_desc(input cell_t piece);
    logic [RDW-1:0] desc;
    desc = '0;
    if (piece.lost) begin
      desc[`GSF_RD_LOST] = 1'b1;
    end else begin
      desc[`GSF_RD_SLOT] = SW'(piece.slot);
      desc[`GSF_RD_POS]  = piece.pos;
      desc[`GSF_RD_BCNT] = 6'(piece.bcnt);
    end
    desc[`GSF_RD_SRC]   = 6'(piece.flow >> CLASS_IW);
    desc[`GSF_RD_CLASS] = 3'(piece.flow & (CLASSES - 1));
    return desc;
  endfunction

  task automatic release_slot(input int slot);
    if (!slot_held[slot]) fail($sformatf("slot %0d freed but not in use", slot));
    slot_held[slot] = 1'b0;
  endtask

  int rel_flow;
  bit side_on;
  cell_t piece;
  int out_flow;
  bytes_t out_bytes;
  bit out_open;
  int out_tid;
  int out_tuser;
  int side_state;
  int side_slot;

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      cycle <= cycle + 1;

      // Buffer writes finish a piece, which then waits for release
      for (int link = 0; link < LINKS; link++) begin
        if (rx_wr_valid[link] && rx_wr_ready[link]) begin
          if (link_stage[link] == 1) begin
            link_stage[link] <= 2;
            rx_wr_half[link] <= 1'b1;
            rx_wr_data[link*HW+:HW] <= link_cell[link].right;
          end else begin
            link_stage[link]  <= 0;
            rx_wr_valid[link] <= 1'b0;
            foreach (release_queue[link_cell[link].flow][index]) begin
              if (release_queue[link_cell[link].flow][index].id == link_cell[link].id) begin
                release_queue[link_cell[link].flow][index].written = 1'b1;
              end
            end
          end
        end
      end
      dslot_pop <= '0;
      for (int link = 0; link < LINKS; link++) begin
        if (link_stage[link] == 0 && !dslot_pop[link] && make_queue.size() != 0 && link == (cycle % LINKS)) begin
          if (make_queue[0].lost) begin
            make_queue[0].written = 1'b1;
            release_queue[make_queue[0].flow].push_back(make_queue[0]);
            void'(make_queue.pop_front());
          end else if (dslot_valid[link]) begin
            link_cell[link] = make_queue.pop_front();
            link_cell[link].slot = int'(dslot[link*SW+:SW]);
            if (slot_held[link_cell[link].slot])
              fail($sformatf("slot %0d handed out twice", link_cell[link].slot));
            if (link_cell[link].slot < `GSF_CTRL_SLOTS) fail("data slot from the control pool");
            slot_held[link_cell[link].slot] = 1'b1;
            release_queue[link_cell[link].flow].push_back(link_cell[link]);
            dslot_pop[link]         <= 1'b1;
            link_stage[link]        <= 1;
            rx_wr_valid[link]       <= 1'b1;
            rx_wr_slot[link*SW+:SW] <= SW'(link_cell[link].slot);
            rx_wr_half[link]        <= 1'b0;
            rx_wr_data[link*HW+:HW] <= link_cell[link].left;
          end
        end
      end

      // Release in flow order, flows interleaved at random
      if (s_rel_valid && s_rel_ready) begin
        if (!release_queue[rel_flow][0].lost) slotted_released++;
        void'(release_queue[rel_flow].pop_front());
        s_rel_valid <= 1'b0;
      end
      if (!s_rel_valid || s_rel_ready) begin
        int start;
        start = $urandom % active_flows;
        for (int step = 0; step < active_flows; step++) begin
          int flow;
          flow = (start + step) % active_flows;
          if (release_queue[flow].size() != 0 && release_queue[flow][0].written) begin
            rel_flow    <= flow;
            s_rel_valid <= 1'b1;
            s_rel_desc  <= release_desc(release_queue[flow][0]);
            break;
          end
        end
      end

      // Slots coming back from output and discard
      if (u_dut.out_free_valid && u_dut.out_free_ready) release_slot(int'(u_dut.out_free_slot));
      if (u_dut.disc_free_valid && u_dut.disc_free_ready) release_slot(int'(u_dut.disc_free_slot));

      // Side returns: bad cells, resequencer drops, control cells
      if (ret_valid[0] && ret_ready[0]) ret_valid[0] <= 1'b0;
      if (rsq_free_valid && rsq_free_ready) begin
        release_slot(int'(rsq_free_slot));
        rsq_free_valid <= 1'b0;
      end
      if (pc_free_valid && pc_free_ready) pc_free_valid <= 1'b0;
      cslot_pop <= '0;
      if (side_on && !ret_valid[0] && !rsq_free_valid && !pc_free_valid && ($urandom % 100) < 3) begin
        if (cslot_valid[1] && !cslot_pop[1] && ($urandom % 2)) begin
          cslot_pop[1] <= 1'b1;
          if ($urandom % 2) begin
            ret_valid[0]    <= 1'b1;
            ret_slot[0+:SW] <= cslot[SW+:SW];
            ret_ctrl[0]     <= 1'b1;
          end else begin
            pc_free_valid <= 1'b1;
            pc_free_slot  <= cslot[SW+:SW];
          end
        end
      end
      if (link_stage[LINKS-1] == 0 && !dslot_pop[LINKS-1] && dslot_valid[LINKS-1] && !ret_valid[LINKS-1] &&
          !rsq_free_valid && side_on && (cycle % LINKS) != LINKS - 1 && ($urandom % 100) < 2) begin
        dslot_pop[LINKS-1] <= 1'b1;
        if (slot_held[dslot[(LINKS-1)*SW+:SW]]) fail("slot handed out twice");
        slot_held[dslot[(LINKS-1)*SW+:SW]] = 1'b1;
        if ($urandom % 2) begin
          ret_valid[LINKS-1]         <= 1'b1;
          ret_slot[(LINKS-1)*SW+:SW] <= dslot[(LINKS-1)*SW+:SW];
          ret_ctrl[LINKS-1]          <= 1'b0;
        end else begin
          rsq_free_valid <= 1'b1;
          rsq_free_slot  <= dslot[(LINKS-1)*SW+:SW];
        end
      end
      if (ret_valid[LINKS-1] && ret_ready[LINKS-1]) begin
        release_slot(int'(ret_slot[(LINKS-1)*SW+:SW]));
        ret_valid[LINKS-1] <= 1'b0;
      end

      // Packet port
      if (m_axis_tvalid) busy_cycles++;
      if (m_axis_tvalid && m_axis_tready) begin
        int valid_bytes;
        beats_out++;
        if (beats_out == 1) first_beat = cycle;
        last_beat   = cycle;
        valid_bytes = 0;
        for (int lane = 0; lane < 8; lane++) begin
          if (m_axis_tkeep[lane]) begin
            if (lane != valid_bytes) fail("tkeep not contiguous");
            valid_bytes++;
            out_bytes.push_back(m_axis_tdata[lane*8+:8]);
          end
        end
        if (!m_axis_tlast && valid_bytes != 8) fail("short beat before tlast");
        if (valid_bytes == 0) fail("empty beat");
        if (out_open && (out_tid != m_axis_tid || out_tuser != m_axis_tuser))
          fail("tid or tuser changed in a packet");
        out_open  = 1'b1;
        out_tid   = m_axis_tid;
        out_tuser = m_axis_tuser;
        if (m_axis_tlast) begin
          out_flow = (out_tid << CLASS_IW) | out_tuser;
          if (out_flow >= FLOWS || expect_packets[out_flow].size() == 0) begin
            fail($sformatf("unexpected packet on flow %0d", out_flow));
          end else begin
            int id;
            id = expect_packets[out_flow].pop_front();
            if (out_bytes != packet_data[id]) begin
              fail($sformatf(
                   "packet %0d on flow %0d: %0d bytes, expected %0d or data differs",
                   id,
                   out_flow,
                   out_bytes.size(),
                   packet_data[id].size()
                   ));
            end
            packet_data.delete(id);
          end
          out_bytes = {};
          out_open  = 1'b0;
        end
      end
      m_axis_tready <= ($urandom % 100) < ready_percent;

      if (ev_pkt_out) seen_pkt_out++;
      if (ev_crc_bad) seen_crc_bad++;
      if (ev_incomplete) seen_incomplete++;
      if (ev_headless) seen_headless++;
      space_total += space_cells;
      if (ev_write_late) fail("buffer write late");
    end
  end

  // ----------------------------------------------------------------------------
  // Sequence
  // ----------------------------------------------------------------------------
  task automatic run_packets(input int packets, input int flows, input int ready_p,
                             input int fault_p);
    active_flows  = flows;
    side_on       = 1'b1;
    ready_percent = ready_p;
    fault_percent = fault_p;
    for (int index = 0; index < packets; index++) begin
      while (make_queue.size() > 400) @(posedge clk);
      make_packet($urandom % flows);
    end
  endtask

  // Reset in mid-traffic: whatever was in flight is gone, and a lost marker
  // waits at s_rel from the first cycle after the reset
  task automatic reset_midway();
    run_packets(200, 8, 60, 20);
    repeat (1500) @(posedge clk);
    @(negedge clk);
    rst_n          = 1'b0;
    s_rel_valid    = 1'b0;
    rx_wr_valid    = '0;
    dslot_pop      = '0;
    cslot_pop      = '0;
    ret_valid      = '0;
    rsq_free_valid = 1'b0;
    pc_free_valid  = 1'b0;
    repeat (3) @(negedge clk);
    make_queue.delete();
    packet_data.delete();
    for (int flow = 0; flow < FLOWS; flow ++) begin
      expect_packets[flow].delete();
      release_queue[flow].delete();
      last_faulty[flow] = 1'b1;
    end
    for (int slot = 0; slot < EBUF_CELLS; slot++) slot_held[slot] = 1'b0;
    for (int link = 0; link < LINKS; link++) link_stage[link] = 0;
    count_good       = 0;
    count_crc_bad    = 0;
    count_incomplete = 1;
    count_headless   = 0;
    seen_pkt_out     = 0;
    seen_crc_bad     = 0;
    seen_incomplete  = 0;
    seen_headless    = 0;
    slotted_released = 0;
    space_total      = 0;
    out_open         = 1'b0;
    out_bytes        = {};
    piece            = '{default: 0};
    piece.lost       = 1'b1;
    piece.written    = 1'b1;
    release_queue[0].push_back(piece);
    rst_n       = 1'b1;
    rel_flow    = 0;
    s_rel_valid = 1'b1;
    s_rel_desc  = release_desc(piece);
    while (!init_done) begin
      @(negedge clk);
      if (s_rel_ready && !init_done) fail("release taken during initialization");
    end
    if (free_count != DATA_SLOTS) fail($sformatf("free count %0d after reset", free_count));
  endtask

  task automatic drain();
    int quiet;
    int remaining;
    quiet = 0;
    ready_percent = 100;
    side_on = 1'b0;
    while (quiet < 2000) begin
      @(posedge clk);
      remaining = make_queue.size();
      for (int flow = 0; flow < FLOWS; flow ++) remaining += release_queue[flow].size();
      if (remaining == 0 && !m_axis_tvalid && ret_valid == '0 && !rsq_free_valid && !pc_free_valid)
        quiet++;
      else quiet = 0;
    end
  endtask

  initial begin
    failures         = 0;
    cycle            = 0;
    packet_id        = 0;
    cell_id          = 0;
    first_beat       = 0;
    last_beat        = 0;
    count_good       = 0;
    count_crc_bad    = 0;
    count_incomplete = 0;
    count_headless   = 0;
    seen_pkt_out     = 0;
    seen_crc_bad     = 0;
    seen_incomplete  = 0;
    seen_headless    = 0;
    slotted_released = 0;
    space_total      = 0;
    beats_out        = 0;
    busy_cycles      = 0;
    active_flows     = 1;
    ready_percent    = 100;
    fault_percent    = 0;
    out_open         = 1'b0;
    out_bytes        = {};
    rel_flow         = 0;
    side_on          = 1'b0;
    for (int flow = 0; flow < FLOWS; flow ++) last_faulty[flow] = 1'b0;
    for (int slot = 0; slot < EBUF_CELLS; slot++) slot_held[slot] = 1'b0;
    for (int link = 0; link < LINKS; link++) link_stage[link] = 0;
    rst_n          = 1'b0;
    cfg_enable     = 1'b1;
    s_rel_valid    = 1'b0;
    s_rel_desc     = '0;
    m_axis_tready  = 1'b1;
    dslot_pop      = '0;
    cslot_pop      = '0;
    ret_valid      = '0;
    ret_slot       = '0;
    ret_ctrl       = '0;
    rsq_free_valid = 1'b0;
    rsq_free_slot  = '0;
    pc_free_valid  = 1'b0;
    pc_free_slot   = '0;
    rx_wr_valid    = '0;
    rx_wr_slot     = '0;
    rx_wr_half     = '0;
    rx_wr_data     = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);
    if (free_count != DATA_SLOTS) fail($sformatf("free count %0d after init", free_count));

    // Good packets of every size on one flow, full rate
    run_packets(300, 1, 100, 0);
    drain();

    // Eight flows, faults and backpressure
    run_packets(1500, 8, 60, 20);
    drain();

    reset_midway();
    drain();

    // Heavy backpressure, sixteen flows
    run_packets(600, 16, 15, 10);
    drain();

    // Output throughput with an always-ready port
    beats_out   = 0;
    busy_cycles = 0;
    run_packets(600, 4, 100, 0);
    drain();

    for (int flow = 0; flow < FLOWS; flow ++) begin
      if (expect_packets[flow].size() != 0) begin
        fail($sformatf("flow %0d: %0d packets never came out", flow, expect_packets[flow].size()));
      end
    end
    if (seen_pkt_out != count_good)
      fail($sformatf("pkt_out %0d, expected %0d", seen_pkt_out, count_good));
    if (seen_crc_bad != count_crc_bad)
      fail($sformatf("crc_bad %0d, expected %0d", seen_crc_bad, count_crc_bad));
    if (seen_incomplete != count_incomplete) begin
      fail($sformatf("incomplete %0d, expected %0d", seen_incomplete, count_incomplete));
    end
    if (seen_headless != count_headless)
      fail($sformatf("headless %0d, expected %0d", seen_headless, count_headless));
    if (space_total != slotted_released)
      fail($sformatf("space %0d, released %0d", space_total, slotted_released));
    if (free_count != DATA_SLOTS) fail($sformatf("free count %0d at the end", free_count));
    if (cslot_valid != '1) fail("control slots missing");

    for (int slot = 0; slot < EBUF_CELLS; slot++) begin
      if (slot_held[slot]) fail($sformatf("slot %0d never came back", slot));
    end
    $display("tb_reasm: %0d good, %0d bad CRC, %0d incomplete, %0d headless packets", count_good,
             count_crc_bad, count_incomplete, count_headless);
    $display("tb_reasm: last phase %0d beats in %0d cycles (%0d per mille)", beats_out,
             last_beat - first_beat + 1, 1000 * beats_out / (last_beat - first_beat + 1));
    if (failures == 0) $display("TEST PASS tb_reasm");
    else $display("TEST FAIL tb_reasm: %0d check(s) failed", failures);
    $finish;
  end

  // ----------------------------------------------------------------------------
  // Watchdog
  // ----------------------------------------------------------------------------
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $display("TEST FAIL tb_reasm: watchdog");
    $finish;
  end

endmodule
