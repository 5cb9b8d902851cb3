// ============================================================================
// tb_reasm.sv
// Reassembly and output testbench with the egress buffer
// ============================================================================
`include "gsf_defs.vh"

module tb_reasm;

`ifdef GSF_TB_LARGE
  localparam NODES = 64;
  localparam CLASSES = 8;
  localparam LINKS = 6;
  localparam EBUF_CELLS = 2048;
`else
  localparam NODES = 16;
  localparam CLASSES = 4;
  localparam LINKS = 4;
  localparam EBUF_CELLS = 1024;
`endif
  localparam FLOWS = NODES * CLASSES;
  localparam FLOW_W = $clog2(FLOWS);
  localparam CLASS_IW = $clog2(CLASSES);
  localparam SW = `GSF_SLOT_W;
  localparam HW = `GSF_HALF_W;
  localparam RDW = `GSF_RDESC_W;
  localparam DATA_SLOTS = EBUF_CELLS - `GSF_CTRL_SLOTS;
  localparam MAX_CYCLES = 3000000;
  localparam MIN_RATE = 0.95;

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
  logic                    drop_valid;
  logic                    drop_ready;
  logic [      FLOW_W-1:0] drop_flow;
  logic [             1:0] crc_rd_valid;
  logic [             1:0] crc_rd_ready;
  logic [        2*SW-1:0] crc_rd_slot;
  logic [             1:0] crc_rsp_valid;
  logic [             1:0] crc_rsp_uncorr;
  logic [        2*HW-1:0] crc_rsp_data;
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
  logic [       LINKS-1:0] dslot_req;
  logic [       LINKS-1:0] dslot_valid;
  logic [    LINKS*SW-1:0] dslot;
  logic [       LINKS-1:0] data_ask;
  logic                    side_ask;
  logic [       LINKS-1:0] data_wait;
  logic                    side_wait;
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

  assign dslot_req = data_ask | {side_ask, {(LINKS - 1) {1'b0}}};

  gsf_reasm #(
      .NODES     (NODES),
      .CLASSES   (CLASSES),
      .LINKS     (LINKS),
      .EBUF_CELLS(EBUF_CELLS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_rst_n    (rst_n),
      .init_done     (init_done),
      .scrub_en      (1'b1),
      .cfg_enable    (cfg_enable),
      .s_rel_valid   (s_rel_valid),
      .s_rel_ready   (s_rel_ready),
      .s_rel_desc    (s_rel_desc),
      .drop_valid    (drop_valid),
      .drop_ready    (drop_ready),
      .drop_flow     (drop_flow),
      .crc_rd_valid  (crc_rd_valid),
      .crc_rd_ready  (crc_rd_ready),
      .crc_rd_slot   (crc_rd_slot),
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
      .dslot_req     (dslot_req),
      .dslot_valid   (dslot_valid),
      .dslot         (dslot),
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
  // Cells, packets and checks
  // ----------------------------------------------------------------------------
  typedef byte unsigned bytes_t[$];

  typedef struct {
    int            flow;
    bit            lost;
    bit            drop;
    bit [1:0]      pos;
    int            bcnt;
    int            slot;
    logic [HW-1:0] left;
    logic [HW-1:0] right;
    int            id;
    bit            written;
    int            uncorr_half;
  } cell_t;

  typedef struct {
    int     flow;
    bytes_t data;
  } packet_t;

  // Faults a generated packet can carry
  localparam F_NONE = 0;
  localparam F_BAD_CRC = 1;
  localparam F_LOST = 2;
  localparam F_HEADLESS = 3;
  localparam F_TRUNCATED = 4;
  localparam F_UNCORR = 5;
  localparam F_DROP = 6;

  // Release policies
  localparam PICK_RANDOM = 0;
  localparam PICK_ROUND = 1;

  string   scenario;
  cell_t   release_queue [FLOWS] [$];
  int      failures;
  int      cycle;
  int      slotted_released;
  int      space_total;
  int      active_flows;
  int      ready_percent;
  int      stall_left;
  int      pick_policy;
  int      round_flow;
  bit      release_hold;
  bit      side_on;
  bit      slot_held     [EBUF_CELLS];

  // Counts seen at the ports and predicted by the model
  int      seen_pkt_out;
  int      seen_crc_bad;
  int      seen_incomplete;
  int      seen_headless;

  // Intake rate
  bit      measuring;
  int      measured_ops;
  int      measure_first;
  int      measure_last;
  int      valid_idle;
  int      bank_refused  [2];

  // Output rate
  bit      out_counting;
  int      out_beats;
  int      out_queued_cycles;

  task automatic fail(input string message);
    failures++;
    if (failures <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // ----------------------------------------------------------------------------
  // Reference model of the reassembly table
  // ----------------------------------------------------------------------------
  localparam M_IDLE = 0;
  localparam M_OPEN = 1;
  localparam M_DROP = 2;

  class reasm_model;
    int      state      [64];
    bit      taint      [64];
    cell_t   cells      [64] [$];
    packet_t expect_out [$];
    int      pkt_out;
    int      crc_bad;
    int      incomplete;
    int      headless;

    function new();
      clear();
    endfunction

    function void clear();
      for (int flow = 0; flow < 64; flow++) begin
        state[flow] = M_IDLE;
        taint[flow] = 1'b0;
        cells[flow].delete();
      end
      expect_out.delete();
      pkt_out    = 0;
      crc_bad    = 0;
      incomplete = 0;
      headless   = 0;
    endfunction

    // Bytewise reflected CRC-32, written apart from the design
    static function bit [31:0] crc32(input bytes_t data);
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

    function bit broken(input cell_t piece, input int count);
      bit first;
      bit last;
      first = piece.pos[0];
      last  = piece.pos[1];
      if (piece.bcnt == 0 || piece.bcnt > 56) return 1'b1;
      if (!last && piece.bcnt != 56) return 1'b1;
      if (first && last && piece.bcnt <= 4) return 1'b1;
      if (!last && count >= `GSF_PKT_MAX_CELLS) return 1'b1;
      return 1'b0;
    endfunction

    function void complete(input int flow);
      bytes_t    wire_bytes;
      bytes_t    data;
      bit [31:0] carried;
      packet_t   packet;
      wire_bytes = {};
      foreach (cells[flow][index]) begin
        for (int offset = 0; offset < cells[flow][index].bcnt; offset++) begin
          if (offset < 28) wire_bytes.push_back(cells[flow][index].left[offset*8+:8]);
          else wire_bytes.push_back(cells[flow][index].right[(offset-28)*8+:8]);
        end
      end
      data = wire_bytes[0:wire_bytes.size()-5];
      for (int index = 0; index < 4; index++) begin
        carried[index*8+:8] = wire_bytes[wire_bytes.size()-4+index];
      end
      if (!taint[flow] && crc32(data) == carried) begin
        packet.flow = flow;
        packet.data = data;
        expect_out.push_back(packet);
        pkt_out++;
      end else begin
        crc_bad++;
      end
      cells[flow].delete();
      state[flow] = M_IDLE;
    endfunction

    function void apply(input cell_t piece);
      int flow;
      bit first;
      bit last;
      flow  = piece.flow;
      first = piece.pos[0];
      last  = piece.pos[1];
      if (piece.drop) begin
        if (state[flow] == M_OPEN) incomplete++;
        cells[flow].delete();
        if (state[flow] != M_DROP) state[flow] = M_IDLE;
      end else if (piece.lost) begin
        if (state[flow] != M_DROP) incomplete++;
        cells[flow].delete();
        state[flow] = M_DROP;
      end else if (first) begin
        if (state[flow] == M_OPEN) incomplete++;
        cells[flow].delete();
        cells[flow].push_back(piece);
        taint[flow] = (piece.uncorr_half >= 0);
        state[flow] = M_OPEN;
        if (broken(piece, 1)) begin
          crc_bad++;
          cells[flow].delete();
          state[flow] = last ? M_IDLE : M_DROP;
        end else if (last) begin
          complete(flow);
        end
      end else if (state[flow] == M_OPEN) begin
        cells[flow].push_back(piece);
        if (piece.uncorr_half >= 0) taint[flow] = 1'b1;
        if (broken(piece, cells[flow].size())) begin
          crc_bad++;
          cells[flow].delete();
          state[flow] = last ? M_IDLE : M_DROP;
        end else if (last) begin
          complete(flow);
        end
      end else if (state[flow] == M_IDLE) begin
        headless++;
        state[flow] = last ? M_IDLE : M_DROP;
      end else if (last) begin
        state[flow] = M_IDLE;
      end
    endfunction
  endclass

  // ----------------------------------------------------------------------------
  // Stimulus
  // ----------------------------------------------------------------------------
  class reasm_stim;
    cell_t queue[$];
    int    next_id;

    function new();
      next_id = 0;
    endfunction

    function int pick_length();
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

    function cell_t marker(input int flow, input bit drop);
      cell_t piece;
      piece             = '{default: 0};
      piece.flow        = flow;
      piece.lost        = !drop;
      piece.drop        = drop;
      piece.id          = next_id++;
      piece.written     = 1'b1;
      piece.uncorr_half = -1;
      return piece;
    endfunction

    // Wire bytes cut into cells of 56 bytes, unused bytes random
    function void cut(input int flow, input bytes_t wire_bytes, output cell_t cells[$]);
      cell_t piece;
      int    count;
      count = (wire_bytes.size() + 55) / 56;
      cells = {};
      for (int index = 0; index < count; index++) begin
        piece             = '{default: 0};
        piece.flow        = flow;
        piece.pos         = {index == count - 1, index == 0};
        piece.bcnt        = (index == count - 1) ? wire_bytes.size() - 56 * index : 56;
        piece.id          = next_id++;
        piece.uncorr_half = -1;
        for (int offset = 0; offset < 56; offset++) begin
          if (offset < 28) piece.left[offset*8+:8] = 8'($urandom);
          else piece.right[(offset-28)*8+:8] = 8'($urandom);
          if (56 * index + offset < wire_bytes.size()) begin
            if (offset < 28) piece.left[offset*8+:8] = wire_bytes[56*index+offset];
            else piece.right[(offset-28)*8+:8] = wire_bytes[56*index+offset];
          end
        end
        cells.push_back(piece);
      end
    endfunction

    function bytes_t with_crc(input bytes_t data);
      bytes_t    wire_bytes;
      bit [31:0] crc;
      crc        = reasm_model::crc32(data);
      wire_bytes = data;
      for (int index = 0; index < 4; index++) wire_bytes.push_back(crc[index*8+:8]);
      return wire_bytes;
    endfunction

    function bytes_t random_bytes(input int length);
      bytes_t data;
      data = {};
      for (int index = 0; index < length; index++) data.push_back(8'($urandom));
      return data;
    endfunction

    function void submit(input cell_t cells[$]);
      foreach (cells[index]) queue.push_back(cells[index]);
    endfunction

    // One packet of the given length with at most one fault
    function void add_packet(input int flow, input int length, input int fault);
      bytes_t wire_bytes;
      cell_t  cells      [$];
      int     victim;
      wire_bytes = with_crc(random_bytes(length));
      if (fault == F_BAD_CRC) wire_bytes[$urandom%wire_bytes.size()] ^= 8'(1 + $urandom % 255);
      cut(flow, wire_bytes, cells);
      victim = $urandom % cells.size();
      case (fault)
        F_LOST: cells[victim] = marker(flow, 1'b0);
        F_HEADLESS: cells.delete(0);
        F_TRUNCATED: cells.delete(cells.size() - 1);
        F_UNCORR: cells[victim].uncorr_half = (cells[victim].bcnt > 28) ? $urandom % 2 : 0;
        F_DROP: begin
          cells.delete(cells.size() - 1);
          cells.push_back(marker(flow, 1'b1));
        end
        default: ;
      endcase
      submit(cells);
    endfunction

    function void add_marker(input int flow, input bit drop);
      queue.push_back(marker(flow, drop));
    endfunction
  endclass

  reasm_model model;
  reasm_stim  stim;

  task automatic add_packet(input int flow, input int length, input int fault);
    stim.add_packet(flow, length, fault);
  endtask

  task automatic add_marker(input int flow, input bit drop);
    stim.add_marker(flow, drop);
  endtask

  task automatic random_packets(input int packets, input int flows, input int fault_percent);
    int fault;
    active_flows = flows;
    for (int index = 0; index < packets; index++) begin
      while (stim.queue.size() > 400) @(posedge clk);
      fault = F_NONE;
      if (($urandom % 100) < fault_percent) fault = 1 + $urandom % 6;
      add_packet($urandom % flows, stim.pick_length(), fault);
      if (($urandom % 200) < fault_percent) add_marker($urandom % flows, $urandom % 2);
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

  // Two bit flips in one half make its next read uncorrectable
  task automatic spoil_half(input int slot, input int half);
        int first_bit;
    first_bit = $urandom % 200;
    // Banks are numbered {slot bit 0, half} and addressed by the slot above bit 0
    case ({slot[0], half[0]})
      2'd0: begin
        u_buf.g_bank[0].u_half_ram.u_core.u_copy0.u_model.flip_bit(slot >> 1, first_bit);
        u_buf.g_bank[0].u_half_ram.u_core.u_copy0.u_model.flip_bit(slot >> 1, first_bit + 9);
      end
      2'd1: begin
        u_buf.g_bank[1].u_half_ram.u_core.u_copy0.u_model.flip_bit(slot >> 1, first_bit);
        u_buf.g_bank[1].u_half_ram.u_core.u_copy0.u_model.flip_bit(slot >> 1, first_bit + 9);
      end
      2'd2: begin
        u_buf.g_bank[2].u_half_ram.u_core.u_copy0.u_model.flip_bit(slot >> 1, first_bit);
        u_buf.g_bank[2].u_half_ram.u_core.u_copy0.u_model.flip_bit(slot >> 1, first_bit + 9);
      end
      default: begin
        u_buf.g_bank[3].u_half_ram.u_core.u_copy0.u_model.flip_bit(slot >> 1, first_bit);
        u_buf.g_bank[3].u_half_ram.u_core.u_copy0.u_model.flip_bit(slot >> 1, first_bit + 9);
      end
    endcase
  endtask

  task automatic mark_written(input cell_t piece);
        foreach (release_queue[piece.flow][index]) begin
      if (release_queue[piece.flow][index].id == piece.id) begin
        release_queue[piece.flow][index].written = 1'b1;
      end
    end
  endtask

  // Spoiled halves are flipped after the edge that wrote them
  int     spoil_slot    [$];
  int     spoil_bank    [$];

  always @(negedge clk) begin
    while (spoil_slot.size() != 0) spoil_half(spoil_slot.pop_front(), spoil_bank.pop_front());
  end

  int     rel_flow;
  int     drop_item_flow;
  bytes_t out_bytes;
  bit     out_open;
  int     out_tid;
  int     out_tuser;
  int     asks_out;

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      cycle <= cycle + 1;

      // Buffer writes finish a cell, which then waits for release
      for (int link = 0; link < LINKS; link++) begin
        if (rx_wr_valid[link] && rx_wr_ready[link]) begin
          if (link_stage[link] == 1) begin
            link_stage[link] <= 2;
            rx_wr_half[link] <= 1'b1;
            rx_wr_data[link*HW+:HW] <= link_cell[link].right;
          end else begin
            link_stage[link]  <= 0;
            rx_wr_valid[link] <= 1'b0;
            if (link_cell[link].uncorr_half >= 0) begin
              spoil_slot.push_back(link_cell[link].slot);
              spoil_bank.push_back(link_cell[link].uncorr_half);
            end
            mark_written(link_cell[link]);
          end
        end
      end

      // A link asks for a slot one cycle and takes the cell at the queue head
      // when the stage answers, one cycle later. Takes come first, so a new
      // ask sees the head that it will take.
      for (int link = 0; link < LINKS; link++) begin
        data_ask[link]  <= 1'b0;
        data_wait[link] <= data_ask[link];
        if (data_wait[link]) begin
          if (dslot_valid[link]) begin
            link_cell[link] = stim.queue.pop_front();
            link_cell[link].slot = int'(dslot[link*SW+:SW]);
            if (slot_held[link_cell[link].slot])
              fail($sformatf("slot %0d handed out twice", link_cell[link].slot));
            if (link_cell[link].slot < `GSF_CTRL_SLOTS) fail("data slot from the control pool");
            slot_held[link_cell[link].slot] = 1'b1;
            release_queue[link_cell[link].flow].push_back(link_cell[link]);
            link_stage[link]        <= 1;
            rx_wr_valid[link]       <= 1'b1;
            rx_wr_slot[link*SW+:SW] <= SW'(link_cell[link].slot);
            rx_wr_half[link]        <= 1'b0;
            rx_wr_data[link*HW+:HW] <= link_cell[link].left;
          end
        end
      end

      // An ask still unanswered will take the head first, so a new ask looks
      // past it. A lost or dropped cell leaves the head only with no ask
      // unanswered, to keep the order of the queue.
      asks_out = $countones(data_ask);
      for (int link = 0; link < LINKS; link++) begin
        if (!data_ask[link] && !data_wait[link] && link_stage[link] == 0 &&
            stim.queue.size() > asks_out && link == (cycle % LINKS)) begin
          if (stim.queue[asks_out].lost || stim.queue[asks_out].drop) begin
            if (asks_out == 0) begin
              release_queue[stim.queue[0].flow].push_back(stim.queue[0]);
              void'(stim.queue.pop_front());
            end
          end else begin
            data_ask[link] <= 1'b1;
          end
        end
      end

      // Intake: the model sees operations in the order the design takes them
      if (measuring && measured_ops != 0 && queued() != 0 && !(s_rel_valid || drop_valid))
        valid_idle++;
      for (int bank = 0; bank < 2; bank++) begin
        if (measuring && crc_rd_valid[bank] && !crc_rd_ready[bank]) bank_refused[bank]++;
      end

      // Output: beats against cycles with a cell at the head of the queue
      if (out_counting && u_dut.u_out.u_port.queue_valid_reg[0]) begin
        out_queued_cycles++;
        if (u_dut.u_out.u_port.beat_valid && u_dut.u_out.u_port.beat_ready) out_beats++;
      end
      // A release and a drop taken in one cycle apply in that order
      if (s_rel_valid && s_rel_ready) begin
        if (!release_queue[rel_flow][0].lost) slotted_released++;
        model.apply(release_queue[rel_flow].pop_front());
        s_rel_valid <= 1'b0;
      end
      if (drop_valid && drop_ready) begin
        model.apply(release_queue[drop_item_flow].pop_front());
        drop_valid <= 1'b0;
      end
      if (measuring && ((s_rel_valid && s_rel_ready) || (drop_valid && drop_ready))) begin
        if (measured_ops == 0) measure_first = cycle;
        measure_last = cycle;
        measured_ops++;
      end

      // Next operations, one per port and on different flows
      if (!release_hold) begin
        bit rel_free;
        bit drop_free;
        int start;
        rel_free  = !s_rel_valid || s_rel_ready;
        drop_free = !drop_valid || drop_ready;
        start     = (pick_policy == PICK_ROUND) ? round_flow + 1 : $urandom % FLOWS;
        for (int step = 0; step < FLOWS; step++) begin
          int flow;
          flow = (start + step) % FLOWS;
          if ((s_rel_valid && !s_rel_ready && flow == rel_flow) ||
              (drop_valid && !drop_ready && flow == drop_item_flow))
            continue;
          if (release_queue[flow].size() != 0 && release_queue[flow][0].written) begin
            if (release_queue[flow][0].drop) begin
              if (drop_free) begin
                drop_free      = 1'b0;
                drop_item_flow <= flow;
                drop_valid     <= 1'b1;
                drop_flow      <= FLOW_W'(flow);
              end
            end else if (rel_free) begin
              rel_free    = 1'b0;
              rel_flow    <= flow;
              round_flow  <= flow;
              s_rel_valid <= 1'b1;
              s_rel_desc  <= release_desc(release_queue[flow][0]);
            end
          end
          if (!rel_free && !drop_free) break;
          if (pick_policy == PICK_ROUND && !rel_free) break;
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
      side_ask  <= 1'b0;
      side_wait <= side_ask;
      if (side_wait) begin
        if (dslot_valid[LINKS-1]) begin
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
      end else if (!side_ask && link_stage[LINKS-1] == 0 && !ret_valid[LINKS-1] && !rsq_free_valid &&
                   side_on && (cycle % LINKS) != LINKS - 1 && ($urandom % 100) < 2) begin
        side_ask <= 1'b1;
      end
      if (ret_valid[LINKS-1] && ret_ready[LINKS-1]) begin
        release_slot(int'(ret_slot[(LINKS-1)*SW+:SW]));
        ret_valid[LINKS-1] <= 1'b0;
      end

      // Packet port
      if (m_axis_tvalid && m_axis_tready) begin
        int valid_bytes;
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
          int flow;
          flow = (out_tid << CLASS_IW) | out_tuser;
          if (model.expect_out.size() == 0) begin
            fail($sformatf("unexpected packet on flow %0d", flow));
          end else begin
            packet_t expected;
            expected = model.expect_out.pop_front();
            if (expected.flow != flow) begin
              fail($sformatf("packet on flow %0d, expected flow %0d", flow, expected.flow));
            end else if (out_bytes != expected.data) begin
              fail($sformatf("flow %0d: %0d bytes, expected %0d or data differs", flow,
                             out_bytes.size(), expected.data.size()));
            end
          end
          out_bytes = {};
          out_open  = 1'b0;
        end
      end

      // Sink readiness: a percentage with occasional long stalls
      if (stall_left > 0) begin
        stall_left    <= stall_left - 1;
        m_axis_tready <= 1'b0;
      end else begin
        m_axis_tready <= ($urandom % 100) < ready_percent;
        if (ready_percent < 100 && ($urandom % 1000) == 0) stall_left <= 200 + $urandom % 400;
      end

      if (ev_pkt_out) seen_pkt_out++;
      if (ev_crc_bad) seen_crc_bad++;
      if (ev_incomplete) seen_incomplete++;
      if (ev_headless) seen_headless++;
      space_total += space_cells;
      if (ev_write_late) fail("buffer write late");
    end
  end

  // ----------------------------------------------------------------------------
  // Phases
  // ----------------------------------------------------------------------------
  function automatic int queued();
    int remaining;
    remaining = stim.queue.size();
    for (int flow = 0; flow < FLOWS; flow++) remaining += release_queue[flow].size();
    return remaining;
  endfunction

  task automatic drain();
    int quiet;
    quiet         = 0;
    ready_percent = 100;
    side_on       = 1'b0;
    release_hold  = 1'b0;
    while (quiet < 2000) begin
      @(posedge clk);
      if (queued() == 0 && !m_axis_tvalid && ret_valid == '0 && !rsq_free_valid &&
          !pc_free_valid && !s_rel_valid && !drop_valid)
        quiet++;
      else quiet = 0;
    end
  endtask

  // Counts, slots and output all agree with the model once drained
  task automatic check_settled(input string phase);
        if (model.expect_out.size() != 0) fail($sformatf("%s: %0d packets never came out", phase, model.expect_out.size()));
    if (seen_pkt_out != model.pkt_out)
      fail($sformatf("%s: PKT_OUT %0d, model %0d", phase, seen_pkt_out, model.pkt_out));
    if (seen_crc_bad != model.crc_bad)
      fail($sformatf("%s: CRC_BAD %0d, model %0d", phase, seen_crc_bad, model.crc_bad));
    if (seen_incomplete != model.incomplete)
      fail($sformatf("%s: INCOMPLETE %0d, model %0d", phase, seen_incomplete, model.incomplete));
    if (seen_headless != model.headless)
      fail($sformatf("%s: HEADLESS %0d, model %0d", phase, seen_headless, model.headless));
    if (space_total != slotted_released)
      fail($sformatf("%s: space %0d, released %0d", phase, space_total, slotted_released));
    $display("tb_reasm %s: %0d out, %0d CRC_BAD, %0d INCOMPLETE, %0d HEADLESS", phase,
             seen_pkt_out, seen_crc_bad, seen_incomplete, seen_headless);
  endtask

  // Open packets left by a phase would change the outcome of the next one
  task automatic close_flows();
    drain();
    active_flows = FLOWS;
    for (int flow = 0; flow < FLOWS; flow++) begin
      if (model.state[flow] != M_IDLE) add_marker(flow, 1'b1);
    end
  endtask

  task automatic check_slots();
        if (free_count != DATA_SLOTS) fail($sformatf("free count %0d at the end", free_count));
    if (cslot_valid != '1) fail("control slots missing");
    for (int slot = 0; slot < EBUF_CELLS; slot++) begin
      if (slot_held[slot]) fail($sformatf("slot %0d never came back", slot));
    end
  endtask


  // Cells written first, then released as fast as the design takes them
  // with the port always ready
  task automatic rate_run(input string name, input int flows, input int cells_wanted,
                          input int length_fixed);
    real rate;
    int  cells_made;
    int  packets_made;
    int  quiet;
    active_flows  = flows;
    packets_made  = 0;
    pick_policy   = PICK_ROUND;
    release_hold  = 1'b1;
    ready_percent = 100;
    cells_made    = 0;
    while (cells_made < cells_wanted) begin
      int length;
      length = (length_fixed != 0) ? length_fixed : 64 + $urandom % (1518 - 64 + 1);
      add_packet(packets_made % flows, length, F_NONE);
      packets_made++;
      cells_made += (length + 4 + 55) / 56;
    end
    while (stim.queue.size() != 0 || link_stage[0] != 0 || link_stage[1] != 0 ||
           link_stage[2] != 0 || link_stage[3] != 0)
      @(posedge clk);
    repeat (4) @(posedge clk);
    measured_ops  = 0;
    valid_idle    = 0;
    bank_refused  = '{0, 0};
    out_beats         = 0;
    out_queued_cycles = 0;
    out_counting      = 1'b1;
    measuring         = 1'b1;
    release_hold      = 1'b0;
    while (queued() != 0) @(posedge clk);
    measuring = 1'b0;
    rate = real'(measured_ops) / real'(measure_last - measure_first + 1);
    $display("tb_reasm %s: %0d cells in %0d cycles, %0.3f cells per cycle", name, measured_ops,
             measure_last - measure_first + 1, rate);

    // The output goes on after the last release
    quiet = 0;
    while (quiet < 200) begin
      @(posedge clk);
      quiet = u_dut.u_out.u_port.queue_valid_reg[0] ? 0 : quiet + 1;
    end
    out_counting = 1'b0;
    $display("tb_reasm %s: output %0d beats in %0d cycles with a cell queued, %0.3f beats per cycle",
             name, out_beats, out_queued_cycles, real'(out_beats) / real'(out_queued_cycles));
    $display("tb_reasm %s: CRC reads refused for another reader on %0d (L) and %0d (R) cycles",
             name, bank_refused[0], bank_refused[1]);
    if (valid_idle != 0) fail($sformatf("%s: the testbench left %0d idle cycles", name, valid_idle));
    if (rate < MIN_RATE) fail($sformatf("%s: %0.3f cells per cycle, below %0.2f", name, rate, MIN_RATE));
    pick_policy = PICK_RANDOM;
  endtask

  // Reset in mid-traffic: whatever was in flight is gone, and a lost marker
  // waits at s_rel from the first cycle after the reset
  task automatic reset_midway();
    cell_t piece;
    random_packets(200, 8, 20);
    repeat (1500) @(posedge clk);
    @(negedge clk);
    rst_n          = 1'b0;
    s_rel_valid    = 1'b0;
    drop_valid     = 1'b0;
    rx_wr_valid    = '0;
    data_ask       = '0;
    side_ask       = 1'b0;
    data_wait      = '0;
    side_wait      = 1'b0;
    cslot_pop      = '0;
    ret_valid      = '0;
    rsq_free_valid = 1'b0;
    pc_free_valid  = 1'b0;
    repeat (3) @(negedge clk);
    stim.queue.delete();
    model.clear();
    for (int flow = 0; flow < FLOWS; flow++) release_queue[flow].delete();
    for (int slot = 0; slot < EBUF_CELLS; slot++) slot_held[slot] = 1'b0;
    for (int link = 0; link < LINKS; link++) link_stage[link] = 0;
    seen_pkt_out     = 0;
    seen_crc_bad     = 0;
    seen_incomplete  = 0;
    seen_headless    = 0;
    slotted_released = 0;
    space_total      = 0;
    out_open         = 1'b0;
    out_bytes        = {};
    piece            = stim.marker(0, 1'b0);
    release_queue[0].push_back(piece);
    rst_n       = 1'b1;
    rel_flow    = 0;
    s_rel_valid = 1'b1;
    s_rel_desc  = release_desc(piece);
    while (!init_done) begin
      @(negedge clk);
      if ((s_rel_ready || drop_ready) && !init_done) fail("intake open during initialization");
    end
    if (free_count != DATA_SLOTS) fail($sformatf("free count %0d after reset", free_count));
  endtask

  // ----------------------------------------------------------------------------
  // Scenarios
  // ----------------------------------------------------------------------------
  task automatic scenario_random();
    side_on = 1'b1;
    ready_percent = 100;
    random_packets(300, 1, 0);
    drain();
    side_on = 1'b1;
    ready_percent = 60;
    random_packets(1500, 8, 20);
    drain();
    reset_midway();
    drain();
    side_on = 1'b1;
    ready_percent = 15;
    random_packets(600, 16, 10);
    close_flows();
    drain();
    check_settled("random");
  endtask

  task automatic scenario_rate();
    rate_run("one flow", 1, 900, 0);
    drain();
    rate_run("four flows interleaved", 4, 900, 0);
    drain();
    rate_run("sixty-four flows interleaved", 64, 900, 0);
    drain();

    // Packets that all end in the last cycles of the run leave the banks
    // to the CRC pass
    rate_run("eight flows of 110-cell packets", 8, 880, 110 * 56 - 4);
    drain();
    check_settled("rate");
  endtask

  // Every row of the reassembly table on its own flow
  task automatic scenario_table();
    bytes_t wire_bytes;
    cell_t  cells      [$];
    cell_t  broken     [$];
    active_flows = 16;

    // First cell, no open packet; other cell, packet open; last completes
    add_packet(0, 200, F_NONE);
    add_packet(0, 30, F_NONE);

    // First cell, packet open
    add_packet(1, 300, F_TRUNCATED);
    add_packet(1, 150, F_NONE);

    // Other cell, no open packet, not discarding: a middle and a last cell
    add_packet(2, 300, F_HEADLESS);
    wire_bytes = stim.with_crc(stim.random_bytes(100));
    stim.cut(2, wire_bytes, cells);
    cells.delete(0);
    stim.submit(cells);

    // Other cell, discarding, and first cell, discarding
    add_packet(3, 400, F_HEADLESS);
    add_packet(3, 120, F_NONE);
    add_marker(3, 1'b0);
    add_packet(3, 250, F_HEADLESS);
    add_packet(3, 90, F_NONE);

    // Lost marker: packet open, idle, discarding
    wire_bytes = stim.with_crc(stim.random_bytes(500));
    stim.cut(4, wire_bytes, cells);
    cells[2] = stim.marker(4, 1'b0);
    stim.submit(cells);
    add_marker(5, 1'b0);
    add_marker(5, 1'b0);
    add_packet(5, 70, F_NONE);

    // Broken first cell, packet open: a bad single cell and a short middle
    add_packet(6, 300, F_TRUNCATED);
    wire_bytes = stim.with_crc(stim.random_bytes(1));
    stim.cut(6, wire_bytes, broken);
    broken[0].bcnt = 3;
    stim.submit(broken);
    add_packet(7, 300, F_TRUNCATED);
    wire_bytes = stim.with_crc(stim.random_bytes(150));
    stim.cut(7, wire_bytes, broken);
    broken[0].bcnt = 40;
    stim.submit(broken);
    add_packet(7, 80, F_NONE);

    // Bad CRC on a single cell and on a long packet
    add_packet(8, 20, F_BAD_CRC);
    add_packet(8, 1500, F_BAD_CRC);
    add_packet(8, 64, F_NONE);

    // Last cell holding only CRC bytes, so the previous cell ends the packet
    add_packet(9, 54, F_NONE);
    add_packet(9, 108, F_NONE);
    add_packet(9, 110, F_NONE);
    close_flows();
    drain();
    check_settled("table");
    if (model.headless < 2 || model.incomplete < 5 || model.crc_bad < 4)
      fail("table rows not all reached");
  endtask

  // Broken cells by every byte count rule
  task automatic scenario_broken();
    bytes_t wire_bytes;
    cell_t  cells      [$];
    active_flows = 8;
    for (int round = 0; round < 30; round++) begin
      int flow;
      int rule;
      flow = $urandom % 8;
      rule = $urandom % 6;
      if (($urandom % 2) == 0) add_packet(flow, 200 + $urandom % 400, F_TRUNCATED);
      wire_bytes = stim.with_crc(stim.random_bytes(60 + $urandom % 400));
      stim.cut(flow, wire_bytes, cells);
      case (rule)
        0: cells[$urandom%cells.size()].bcnt = 0;
        1: cells[$urandom%cells.size()].bcnt = 57 + $urandom % 7;
        2: cells[0].bcnt = 1 + $urandom % 55;
        3: begin
          cells = cells[0:0];
          cells[0].pos  = 2'b11;
          cells[0].bcnt = 1 + $urandom % 4;
        end
        default: ;
      endcase
      stim.submit(cells);
      add_packet(flow, 64 + $urandom % 200, F_NONE);
    end

    // Longer than 165 cells, and exactly 165
    wire_bytes = stim.with_crc(stim.random_bytes(165 * 56 + 20));
    stim.cut(9, wire_bytes, cells);
    stim.submit(cells);
    add_packet(9, 165 * 56 - 4, F_NONE);
    add_packet(9, 100, F_NONE);
    active_flows = 10;
    close_flows();
    drain();
    check_settled("broken");
  endtask

  // Uncorrectable reads in every position of a packet
  task automatic scenario_uncorr();
    active_flows = 8;
    side_on      = 1'b1;
    for (int round = 0; round < 300; round++) begin
      add_packet($urandom % 8, stim.pick_length(), ($urandom % 3 == 0) ? F_UNCORR : F_NONE);
    end
    close_flows();
    drain();
    check_settled("uncorr");
    if (model.crc_bad < 50) fail("too few uncorrectable reads");
  endtask

  // The port holds back for long stretches and nothing is lost
  task automatic scenario_backpressure();
    side_on       = 1'b1;
    ready_percent = 5;
    random_packets(150, 16, 0);
    repeat (20000) @(posedge clk);
    ready_percent = 40;
    random_packets(800, 4, 10);
    close_flows();
    drain();
    check_settled("backpressure");
  endtask

  // A resync discard of a flow that is discarding after a lost run keeps it
  // discarding, so a lost marker of the same run behind the discard counts
  // nothing, and the next first cell opens a packet
  task automatic scenario_drop_discarding();
    active_flows = 8;
    add_packet(5, 300, F_TRUNCATED);
    add_marker(5, 1'b0);
    add_marker(5, 1'b0);
    add_marker(5, 1'b1);
    add_marker(5, 1'b0);
    add_packet(5, 100, F_NONE);
    drain();
    check_settled("drop while discarding");
    if (model.incomplete != 1 || model.headless != 0 || model.pkt_out != 1)
      fail("counts of a discard while discarding");
  endtask

  // Drops against every flow state, in order with releases of the flow
  task automatic scenario_drop();
    active_flows = 8;
    add_packet(0, 400, F_DROP);
    add_packet(0, 120, F_NONE);
    add_marker(1, 1'b1);
    add_packet(1, 90, F_NONE);
    add_packet(2, 300, F_HEADLESS);
    add_marker(2, 1'b1);
    add_packet(2, 150, F_NONE);
    add_marker(3, 1'b0);
    add_marker(3, 1'b1);
    add_packet(3, 60, F_NONE);
    add_packet(4, 200, F_NONE);
    add_marker(4, 1'b1);
    add_marker(4, 1'b1);
    add_packet(4, 200, F_NONE);
    drain();
    check_settled("drop directed");
    if (model.incomplete != 2 || model.headless != 1) fail("drop counts");

    // Drops mixed into random traffic, several flows at once
    side_on = 1'b1;
    ready_percent = 70;
    for (int round = 0; round < 600; round++) begin
      int flow;
      flow = $urandom % 8;
      add_packet(flow, stim.pick_length(), ($urandom % 4 == 0) ? F_DROP : F_NONE);
      if (($urandom % 5) == 0) add_marker($urandom % 8, 1'b1);
    end
    close_flows();
    drain();
    check_settled("drop random");
  endtask

  // ----------------------------------------------------------------------------
  // Sequence
  // ----------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    failures         = 0;
    cycle            = 0;
    model            = new();
    stim             = new();
    seen_pkt_out     = 0;
    seen_crc_bad     = 0;
    seen_incomplete  = 0;
    seen_headless    = 0;
    slotted_released = 0;
    space_total      = 0;
    active_flows     = 1;
    ready_percent    = 100;
    stall_left       = 0;
    pick_policy      = PICK_RANDOM;
    round_flow       = 0;
    release_hold     = 1'b0;
    measuring        = 1'b0;
    out_counting     = 1'b0;
    measured_ops     = 0;
    measure_first    = 0;
    measure_last     = 0;
    valid_idle       = 0;
    out_open         = 1'b0;
    out_bytes        = {};
    rel_flow         = 0;
    drop_item_flow   = 0;
    side_on          = 1'b0;
    for (int slot = 0; slot < EBUF_CELLS; slot++) slot_held[slot] = 1'b0;
    for (int link = 0; link < LINKS; link++) link_stage[link] = 0;
    rst_n          = 1'b0;
    cfg_enable     = 1'b1;
    s_rel_valid    = 1'b0;
    s_rel_desc     = '0;
    drop_valid     = 1'b0;
    drop_flow      = '0;
    m_axis_tready  = 1'b1;
    data_ask       = '0;
    side_ask       = 1'b0;
    data_wait      = '0;
    side_wait      = 1'b0;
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

    case (scenario)
      "random":       scenario_random();
      "rate":         scenario_rate();
      "table":        scenario_table();
      "broken":       scenario_broken();
      "uncorr":       scenario_uncorr();
      "backpressure": scenario_backpressure();
      "drop":         scenario_drop();
      "drop_discarding": scenario_drop_discarding();
      default:        fail($sformatf("unknown scenario %s", scenario));
    endcase
    check_slots();

    if (failures == 0) $display("TEST PASS tb_reasm %s", scenario);
    else $display("TEST FAIL tb_reasm %s: %0d check(s) failed", scenario, failures);
    $finish;
  end

  // ----------------------------------------------------------------------------
  // Watchdog
  // ----------------------------------------------------------------------------
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $display("tb_reasm: %0d queued, %0d to write, %0d packets expected, %0d free slots, %0d listed",
             queued(), stim.queue.size(), model.expect_out.size(), free_count,
             u_dut.u_out.list_count_reg);
    $display("tb_reasm: s_rel %b/%b drop %b/%b m_axis %b/%b ready %0d%%", s_rel_valid, s_rel_ready,
             drop_valid, drop_ready, m_axis_tvalid, m_axis_tready, ready_percent);
    $display("TEST FAIL tb_reasm %s: watchdog", scenario);
    $finish;
  end

endmodule
