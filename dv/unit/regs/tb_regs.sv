// ============================================================================
// tb_regs.sv
// Register file and link health unit test
// ============================================================================
`include "gsf_defs.vh"

module tb_regs #(
    parameter NODES      = 16,
    parameter CLASSES    = 4,
    parameter LINKS      = 4,
    parameter IBUF_CELLS = 1024,
    parameter EBUF_CELLS = 1024
);

  localparam VOQS = NODES * CLASSES;
  localparam VOQ_W = $clog2(VOQS);
  localparam NODE_EVENTS = 25;
  localparam LINK_EVENTS = 10;
  localparam SOURCES = 8;
  localparam COUNTERS = NODE_EVENTS + LINKS * LINK_EVENTS + 3 * SOURCES;
  localparam WATCHDOG = 2000000;

  // Register offsets
  localparam [11:0] R_ID = 12'h000;
  localparam [11:0] R_VERSION = 12'h004;
  localparam [11:0] R_BUILD = 12'h008;
  localparam [11:0] R_BUFFERS = 12'h00C;
  localparam [11:0] R_CTRL = 12'h010;
  localparam [11:0] R_NODE_ID = 12'h014;
  localparam [11:0] R_STATUS = 12'h018;
  localparam [11:0] R_PEER_PRESENT_LO = 12'h020;
  localparam [11:0] R_PEER_PRESENT_HI = 12'h024;
  localparam [11:0] R_PEER_RESYNC_LO = 12'h028;
  localparam [11:0] R_PEER_RESYNC_HI = 12'h02C;
  localparam [11:0] R_IBUF_FREE = 12'h030;
  localparam [11:0] R_EBUF_FREE = 12'h034;
  localparam [11:0] R_EBUF_UNRESERVED = 12'h038;
  localparam [11:0] R_LINK_ENABLE = 12'h040;
  localparam [11:0] R_LINK_STATUS = 12'h060;
  localparam [11:0] R_INT_STATUS = 12'h080;
  localparam [11:0] R_INT_ENABLE = 12'h084;
  localparam [11:0] R_STRICT_LEVEL = 12'h0A0;
  localparam [11:0] R_RX_TIMEOUT = 12'h0DC;
  localparam [11:0] R_REPLAY_LIMIT = 12'h0E0;
  localparam [11:0] R_CRC_WINDOW = 12'h0E4;
  localparam [11:0] R_CRC_THRESHOLD = 12'h0E8;
  localparam [11:0] R_LOSS_TIMEOUT = 12'h0C8;
  localparam [11:0] R_AGE_TIME = 12'h0C0;
  localparam [11:0] R_VOQ_SEL = 12'h100;
  localparam [11:0] R_VOQ_DATA = 12'h104;
  localparam [11:0] R_VOQ_OCC = 12'h108;
  localparam [11:0] R_VOQ_CMD = 12'h10C;

  // Register kinds in the table
  localparam K_NONE = 0;
  localparam K_RO = 1;
  localparam K_RW = 2;

  // Link states and causes
  localparam [2:0] S_DISABLED = 3'd0;
  localparam [2:0] S_TRAINING = 3'd1;
  localparam [2:0] S_UP = 3'd2;
  localparam [2:0] S_DRAINING = 3'd3;
  localparam [2:0] S_DOWN = 3'd4;

  // Link event positions
  localparam E_REPLAY_LIM = 2;
  localparam E_UNDERRUN = 4;
  localparam E_CRC_ERR = 6;
  localparam E_NO_SLOT = 8;
  localparam E_LCW_ERR = 9;

  // ----------------------------------------------------------------------------
  // Clock, reset and DUT
  // ----------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // The units of the top level take their reset from a flop of rst_n
  logic unit_rst_n = 1'b0;
  always @(posedge clk) unit_rst_n <= rst_n;

  logic                         psel = 1'b0;
  logic                         penable = 1'b0;
  logic                         pwrite = 1'b0;
  logic [                 11:0] paddr = 12'd0;
  logic [                 31:0] pwdata = 32'd0;
  logic [                  3:0] pstrb = 4'd0;
  logic [                  2:0] pprot = 3'd0;
  logic [                 31:0] prdata;
  logic                         pready;
  logic                         pslverr;
  logic                         irq;
  logic                         init_done = 1'b0;
  logic                         cfg_enable;
  logic                         cfg_enable_next;
  logic [      `GSF_NODE_W-1:0] cfg_node_id;
  logic [            NODES-1:0] cfg_peer_present;
  logic [                  3:0] cfg_strict_level;
  logic [        CLASSES*8-1:0] cfg_quantum;
  logic [        CLASSES*8-1:0] cfg_class_weight;
  logic [                 15:0] cfg_shaper_rate;
  logic [                 15:0] cfg_shaper_burst;
  logic [                 15:0] cfg_age_time;
  logic [                 15:0] cfg_refresh_time;
  logic [                 15:0] cfg_loss_timeout;
  logic [                 15:0] cfg_resync_timer;
  logic [                  7:0] cfg_ctrl_gap;
  logic [                 15:0] cfg_replay_timeout;
  logic [                 15:0] cfg_ack_timer;
  logic [                  7:0] cfg_replay_limit;
  logic                         scrub_en;
  logic                         flush_valid;
  logic                         flush_ready = 1'b0;
  logic [            VOQ_W-1:0] flush_voq;
  logic                         ind_req_valid;
  logic                         ind_req_ready = 1'b0;
  logic                         ind_req_write;
  logic [            VOQ_W-1:0] ind_req_voq;
  logic [                 15:0] ind_req_wdata;
  logic                         ind_rsp_valid = 1'b0;
  logic [                 15:0] ind_rsp_threshold = 16'd0;
  logic [                 15:0] ind_rsp_occupancy = 16'd0;
  logic [            LINKS-1:0] pcs_rx_valid = '0;
  logic [            LINKS-1:0] pcs_rx_ctl = '0;
  logic [         LINKS*32-1:0] pcs_rx_data = '0;
  logic [            LINKS-1:0] pcs_tx_ready = '0;
  logic [            LINKS-1:0] pcs_lane_up = '0;
  logic [          LINKS*2-1:0] peer_train_state = '0;
  logic [            LINKS-1:0] rx_activity = '0;
  logic [          LINKS*6-1:0] peer_node_id = '0;
  logic [          LINKS*3-1:0] peer_plane = '0;
  logic [            LINKS-1:0] replay_empty = '1;
  logic                         mask_acked = 1'b1;
  logic [          LINKS*3-1:0] link_state;
  logic [          LINKS*2-1:0] train_state;
  logic [            LINKS-1:0] link_admit;
  logic [                  5:0] local_mask;
  logic                         resync_all;
  logic [      NODE_EVENTS-1:0] ev_node = '0;
  logic [LINKS*LINK_EVENTS-1:0] ev_link = '0;
  logic [          SOURCES-1:0] ecc_corr = '0;
  logic [          SOURCES-1:0] ecc_uncorr = '0;
  logic [          SOURCES-1:0] ecc_repair = '0;
  logic [                 11:0] ibuf_free = 12'd0;
  logic [                 11:0] ebuf_free = 12'd0;
  logic [                 11:0] ebuf_unreserved = 12'd0;
  logic [            NODES-1:0] peer_resync = '0;

  gsf_regs #(
      .NODES     (NODES),
      .CLASSES   (CLASSES),
      .LINKS     (LINKS),
      .IBUF_CELLS(IBUF_CELLS),
      .EBUF_CELLS(EBUF_CELLS)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .unit_rst_n        (unit_rst_n),
      .s_apb_psel        (psel),
      .s_apb_penable     (penable),
      .s_apb_pwrite      (pwrite),
      .s_apb_paddr       (paddr),
      .s_apb_pwdata      (pwdata),
      .s_apb_pstrb       (pstrb),
      .s_apb_pprot       (pprot),
      .s_apb_prdata      (prdata),
      .s_apb_pready      (pready),
      .s_apb_pslverr     (pslverr),
      .irq               (irq),
      .init_done         (init_done),
      .cfg_enable        (cfg_enable),
      .cfg_enable_next   (cfg_enable_next),
      .cfg_node_id       (cfg_node_id),
      .cfg_peer_present  (cfg_peer_present),
      .cfg_strict_level  (cfg_strict_level),
      .cfg_quantum       (cfg_quantum),
      .cfg_class_weight  (cfg_class_weight),
      .cfg_shaper_rate   (cfg_shaper_rate),
      .cfg_shaper_burst  (cfg_shaper_burst),
      .cfg_age_time      (cfg_age_time),
      .cfg_refresh_time  (cfg_refresh_time),
      .cfg_loss_timeout  (cfg_loss_timeout),
      .cfg_resync_timer  (cfg_resync_timer),
      .cfg_ctrl_gap      (cfg_ctrl_gap),
      .cfg_replay_timeout(cfg_replay_timeout),
      .cfg_ack_timer     (cfg_ack_timer),
      .cfg_replay_limit  (cfg_replay_limit),
      .scrub_en          (scrub_en),
      .flush_valid       (flush_valid),
      .flush_ready       (flush_ready),
      .flush_voq         (flush_voq),
      .ind_req_valid     (ind_req_valid),
      .ind_req_ready     (ind_req_ready),
      .ind_req_write     (ind_req_write),
      .ind_req_voq       (ind_req_voq),
      .ind_req_wdata     (ind_req_wdata),
      .ind_rsp_valid     (ind_rsp_valid),
      .ind_rsp_threshold (ind_rsp_threshold),
      .ind_rsp_occupancy (ind_rsp_occupancy),
      .pcs_rx_valid      (pcs_rx_valid),
      .pcs_rx_ctl        (pcs_rx_ctl),
      .pcs_rx_data       (pcs_rx_data),
      .pcs_tx_ready      (pcs_tx_ready),
      .pcs_lane_up       (pcs_lane_up),
      .peer_train_state  (peer_train_state),
      .rx_activity       (rx_activity),
      .peer_node_id      (peer_node_id),
      .peer_plane        (peer_plane),
      .replay_empty      (replay_empty),
      .mask_acked        (mask_acked),
      .link_state        (link_state),
      .train_state       (train_state),
      .link_admit        (link_admit),
      .local_mask        (local_mask),
      .resync_all        (resync_all),
      .ev_node           (ev_node),
      .ev_link           (ev_link),
      .ecc_corr          (ecc_corr),
      .ecc_uncorr        (ecc_uncorr),
      .ecc_repair        (ecc_repair),
      .ibuf_free         (ibuf_free),
      .ebuf_free         (ebuf_free),
      .ebuf_unreserved   (ebuf_unreserved),
      .peer_resync       (peer_resync)
  );

  // ----------------------------------------------------------------------------
  // Bookkeeping
  // ----------------------------------------------------------------------------
  integer errors = 0;
  string  first_error = "";
  integer cycle = 0;
  string  test_name = "regs";

  task automatic fail(input string message);
    begin
      if (errors == 0) first_error = message;
      errors = errors + 1;
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAIL %s: watchdog at cycle %0d", test_name, cycle);
      $finish;
    end
  end

  // ----------------------------------------------------------------------------
  // Spec model: counter layout
  // ----------------------------------------------------------------------------
  // Returns the model index of the counter at a byte offset, -1 for a
  // counter that reads zero, -2 for an offset that is no counter.
  function automatic integer counter_at(input logic [11:0] a);
    integer link;
    integer event_index;
    integer source;
    begin
      counter_at = -2;
      if (a >= 12'h400 && a <= 12'h460) begin
        counter_at = (a - 12'h400) / 4;
      end else if (a >= 12'h500 && a < 12'h680) begin
        link = (a - 12'h500) / 64;
        event_index = ((a - 12'h500) % 64) / 4;
        if (event_index < LINK_EVENTS) begin
          counter_at = (link < LINKS) ? NODE_EVENTS + link * LINK_EVENTS + event_index : -1;
        end
      end else if (a >= 12'h700 && a < 12'h760) begin
        source = ((a - 12'h700) % 32) / 4;
        counter_at = NODE_EVENTS + LINKS * LINK_EVENTS + ((a - 12'h700) / 32) * SOURCES + source;
        if ((a >= 12'h740) && !(source == 0 || source == 1 || source == 6)) counter_at = -1;
      end
    end
  endfunction

  function automatic [11:0] node_counter_addr(input integer event_index);
    node_counter_addr = 12'h400 + 4 * event_index;
  endfunction

  function automatic [11:0] link_counter_addr(input integer link, input integer event_index);
    link_counter_addr = 12'h500 + 64 * link + 4 * event_index;
  endfunction

  // Event vector in model order. Units in reset present no events.
  wire [COUNTERS-1:0] model_inc = {ecc_repair, ecc_uncorr, ecc_corr, ev_link, ev_node} &
      {COUNTERS{unit_rst_n}};

  // ----------------------------------------------------------------------------
  // Spec model: register map
  // ----------------------------------------------------------------------------
  function automatic integer is_mapped(input logic [11:0] a);
    begin
      is_mapped = 1;
      if (a == 12'h01C || a == 12'h03C || (a >= 12'h044 && a <= 12'h05C) ||
          (a >= 12'h078 && a <= 12'h07C) || (a >= 12'h088 && a <= 12'h09C) || a == 12'h0BC ||
          (a >= 12'h0EC && a <= 12'h0FC) || (a >= 12'h110 && a <= 12'h3FC) ||
          (a >= 12'h464 && a <= 12'h4FC) || (a >= 12'h680 && a <= 12'h6FC) || (a >= 12'h760)) begin
        is_mapped = 0;
      end
      if (a >= 12'h500 && a < 12'h680 && (((a - 12'h500) % 64) / 4) >= 10) is_mapped = 0;
    end
  endfunction

  // Plain RW and RO registers: kind, reset value and writable bits
  task automatic reg_info(input logic [11:0] a, output integer kind,
                          output logic [31:0] reset_value, output logic [31:0] writable);
    logic [31:0] node_mask;
    begin
      node_mask = (NODES >= 32) ? 32'hFFFF_FFFF : ((32'd1 << NODES) - 1);
      kind = K_NONE;
      reset_value = 32'd0;
      writable = 32'd0;
      case (a)
        R_ID: begin
          kind = K_RO;
          reset_value = 32'h4753_4600;
        end
        R_VERSION: begin
          kind = K_RO;
          reset_value = 32'h0001_0000;
        end
        R_BUILD: begin
          kind = K_RO;
          reset_value = (LINKS << 12) | (CLASSES << 8) | NODES;
        end
        R_BUFFERS: begin
          kind = K_RO;
          reset_value = (EBUF_CELLS << 16) | IBUF_CELLS;
        end
        R_NODE_ID: begin
          kind = K_RW;
          writable = 32'h3F;
        end
        R_PEER_PRESENT_LO: begin
          kind = K_RW;
          writable = node_mask;
        end
        R_PEER_PRESENT_HI: begin
          kind = K_RW;
          if (NODES == 64) writable = 32'hFFFF_FFFF;
          else if (NODES > 32) writable = (32'd1 << (NODES - 32)) - 1;
        end
        R_LINK_ENABLE: begin
          kind = K_RW;
          writable = (32'd1 << LINKS) - 1;
        end
        R_INT_ENABLE: begin
          kind = K_RW;
          writable = 32'h3FF00 | ((32'd1 << LINKS) - 1);
        end
        R_STRICT_LEVEL: begin
          kind = K_RW;
          reset_value = CLASSES;
          writable = 32'hF;
        end
        12'h0A4: begin
          kind = K_RW;
          reset_value = 32'h0808_0808;
          writable = 32'hFFFF_FFFF;
        end
        12'h0A8: begin
          kind = K_RW;
          reset_value = (CLASSES == 8) ? 32'h0808_0808 : 32'd0;
          writable = (CLASSES == 8) ? 32'hFFFF_FFFF : 32'd0;
        end
        12'h0AC: begin
          kind = K_RW;
          reset_value = 32'h0101_0101;
          writable = 32'hFFFF_FFFF;
        end
        12'h0B0: begin
          kind = K_RW;
          reset_value = (CLASSES == 8) ? 32'h0101_0101 : 32'd0;
          writable = (CLASSES == 8) ? 32'hFFFF_FFFF : 32'd0;
        end
        12'h0B4: begin
          kind = K_RW;
          reset_value = 32'h2492;
          writable = 32'hFFFF;
        end
        12'h0B8: begin
          kind = K_RW;
          reset_value = 32'h40;
          writable = 32'hFFFF;
        end
        12'h0C0: begin
          kind = K_RW;
          reset_value = 32'h1000;
          writable = 32'hFFFF;
        end
        12'h0C4: begin
          kind = K_RW;
          reset_value = 32'h800;
          writable = 32'hFFFF;
        end
        12'h0C8: begin
          kind = K_RW;
          reset_value = 32'h400;
          writable = 32'hFFFF;
        end
        12'h0CC: begin
          kind = K_RW;
          reset_value = 32'h800;
          writable = 32'hFFFF;
        end
        12'h0D0: begin
          kind = K_RW;
          reset_value = 32'h40;
          writable = 32'hFF;
        end
        12'h0D4: begin
          kind = K_RW;
          reset_value = 32'h100;
          writable = 32'hFFFF;
        end
        12'h0D8: begin
          kind = K_RW;
          reset_value = 32'h20;
          writable = 32'hFFFF;
        end
        12'h0DC: begin
          kind = K_RW;
          reset_value = 32'h400;
          writable = 32'hFFFF;
        end
        12'h0E0: begin
          kind = K_RW;
          reset_value = 32'h8;
          writable = 32'hFF;
        end
        12'h0E4: begin
          kind = K_RW;
          reset_value = 32'h1000;
          writable = 32'hFFFF;
        end
        12'h0E8: begin
          kind = K_RW;
          reset_value = 32'h8;
          writable = 32'hFF;
        end
        R_VOQ_SEL: begin
          kind = K_RW;
          writable = 32'h1FF;
        end
        R_VOQ_DATA: begin
          kind = K_RW;
          writable = 32'hFFFF;
        end
        R_VOQ_OCC: kind = K_RO;
        default:   kind = K_NONE;
      endcase
    end
  endtask

  // ----------------------------------------------------------------------------
  // Spec model: counters and interrupts
  // ----------------------------------------------------------------------------
  logic [31:0] model_cnt[COUNTERS];
  integer down_cycle[LINKS];
  logic [17:0] model_status;
  logic [17:0] model_enable;
  logic [LINKS*3-1:0] last_state;
  logic init_was;
  logic check_irq = 1'b1;
  logic check_sat = 1'b1;

  wire access = psel && penable;
  wire [17:0] int_valid = 18'h3FF00 | ((18'd1 << LINKS) - 1);
  wire [31:0] strobe_bits = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  function automatic logic any_link_event(input integer event_index);
    integer link;
    begin
      any_link_event = 1'b0;
      for (link = 0; link < LINKS; link++) begin
        any_link_event |= ev_link[link*LINK_EVENTS+event_index];
      end
    end
  endfunction

  always @(posedge clk) begin
    integer k;
    integer target;
    logic [17:0] cause;
    if (!rst_n) begin
      for (k = 0; k < COUNTERS; k++) model_cnt[k] = 32'd0;
      model_status = 18'd0;
      model_enable = 18'd0;
      last_state   = '0;
      init_was     = 1'b0;
    end else begin
      target = (access && pwrite && (pstrb != 4'd0)) ? counter_at(paddr & 12'hFFC) : -2;
      for (k = 0; k < COUNTERS; k++) begin
        if (k == target) begin
          model_cnt[k] = {31'd0, model_inc[k]};
        end else if (model_inc[k] && model_cnt[k] != 32'hFFFF_FFFF) begin
          model_cnt[k] = model_cnt[k] + 32'd1;
        end
      end

      cause = 18'd0;
      for (k = 0; k < LINKS; k++) begin
        cause[k] = (link_state[k*3+:3] == S_DOWN) && (last_state[k*3+:3] != S_DOWN);
        if (cause[k]) down_cycle[k] = cycle;
      end
      cause[8]  = unit_rst_n && ev_node[12];
      cause[9]  = unit_rst_n && any_link_event(E_NO_SLOT);
      cause[10] = (unit_rst_n && (|ecc_uncorr)) || dut.u_counters.err_uncorr;
      cause[11] = unit_rst_n && (ecc_repair[0] || ecc_repair[1] || ecc_repair[6]);
      cause[12] = unit_rst_n && any_link_event(E_UNDERRUN);
      cause[13] = unit_rst_n && ev_node[24];
      cause[14] = unit_rst_n && ev_node[17];
      cause[15] = unit_rst_n && init_done && !init_was;
      cause[16] = unit_rst_n && ev_node[13];
      if (access && pwrite && (paddr & 12'hFFC) == R_INT_STATUS) begin
        model_status = model_status & ~(pwdata[17:0] & strobe_bits[17:0]);
      end
      if (check_sat) begin
        cause[17] = dut.u_counters.saturated;
      end
      model_status = (model_status | cause) & int_valid;
      if (access && pwrite && (paddr & 12'hFFC) == R_INT_ENABLE) begin
        model_enable = ((model_enable & ~strobe_bits[17:0]) | (pwdata[17:0] & strobe_bits[17:0])) &
            int_valid;
      end
      last_state = link_state;
      init_was   = init_was || (unit_rst_n && init_done);
    end
  end

  // The APB outputs and irq are flops with a synchronous reset, so they are
  // zero from the first rising edge that samples rst_n low
  logic reset_sampled = 1'b0;

  always @(posedge clk) begin
    reset_sampled <= !rst_n;
  end

  // irq follows the model
  always @(negedge clk) begin
    #1;
    if (rst_n && check_irq && (irq !== |(model_status & model_enable))) begin
      fail($sformatf("irq %b, model status %h enable %h", irq, model_status, model_enable));
    end
    if (!rst_n && reset_sampled &&
        (irq !== 1'b0 || pready !== 1'b0 || prdata !== 32'd0 || pslverr !== 1'b0)) begin
      fail("outputs not zero during reset");
    end
  end

  // ----------------------------------------------------------------------------
  // APB driver
  // ----------------------------------------------------------------------------
  // Inputs change at the falling edge, outputs are sampled 1 ns later.
  // A read has two wait states and a write none.
  localparam integer READ_WAITS = 2;
  localparam integer WRITE_WAITS = 0;

  // Called 1 ns into the first access cycle. Returns in the cycle that
  // completes the transfer, after checking its wait states.
  task automatic wait_ready(input logic [11:0] a);
    integer waits;
    begin
      waits = 0;
      while (pready !== 1'b1 && waits < 8) begin
        if (prdata !== 32'd0 || pslverr !== 1'b0) begin
          fail($sformatf("prdata or pslverr set in a wait state at %h", a));
        end
        @(negedge clk);
        #1;
        waits++;
      end
      if (waits != (pwrite ? WRITE_WAITS : READ_WAITS)) begin
        fail($sformatf("%0d wait states on a %s at %h", waits, pwrite ? "write" : "read", a));
      end
    end
  endtask

  task automatic apb_access(input logic write, input logic [11:0] a, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    begin
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = write;
      paddr = a;
      pwdata = data;
      pstrb = write ? strb : 4'd0;
      @(negedge clk);
      penable = 1'b1;
      #1;
      wait_ready(a);
      rdata = prdata;
      err   = pslverr;
      @(posedge clk);
      #1;
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  task automatic apb_write(input logic [11:0] a, input logic [31:0] data);
    logic [31:0] unused;
    logic err;
    begin
      apb_access(1'b1, a, data, 4'hF, unused, err);
      if (err !== (is_mapped(a) == 0)) fail($sformatf("pslverr %b on write to %h", err, a));
    end
  endtask

  task automatic apb_read(input logic [11:0] a, output logic [31:0] data);
    logic err;
    begin
      apb_access(1'b0, a, 32'd0, 4'd0, data, err);
      if (err !== (is_mapped(a) == 0)) fail($sformatf("pslverr %b on read of %h", err, a));
    end
  endtask

  task automatic expect_read(input logic [11:0] a, input logic [31:0] value,
                             input logic [31:0] mask, input string what);
    logic [31:0] data;
    begin
      apb_read(a, data);
      if ((data & mask) !== (value & mask)) begin
        fail($sformatf("%s: read %h at %h, expected %h (mask %h)", what, data, a, value, mask));
      end
    end
  endtask

  // A counter read compares with the model in the access phase
  task automatic check_counter(input logic [11:0] a, input string what);
    logic [31:0] data;
    logic err;
    logic [31:0] expected;
    integer index;
    begin
      index = counter_at(a);
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = a;
      pstrb = 4'd0;
      @(negedge clk);
      penable = 1'b1;
      #1;
      expected = (index >= 0) ? model_cnt[index] : 32'd0;
      wait_ready(a);
      data = prdata;
      err = pslverr;
      if (err !== 1'b0 || data !== expected) begin
        fail($sformatf("%s: counter %h read %h, model %h", what, a, data, expected));
      end
      @(posedge clk);
      #1;
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  task automatic idle(input integer cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // ----------------------------------------------------------------------------
  // Random events
  // ----------------------------------------------------------------------------
  integer event_percent = 0;
  logic [7:0] ecc_corr_force = '0;
  logic [7:0] ecc_uncorr_force = '0;
  logic [7:0] ecc_repair_force = '0;
  logic [COUNTERS-1:0] event_enable = '1;
  logic [LINKS*LINK_EVENTS-1:0] link_event_force = '0;
  logic [NODE_EVENTS-1:0] node_event_force = '0;

  // Stimulus blocks sample 1 ns after the falling edge, so a task that
  // changes a force right after a falling edge is seen in that cycle.
  always @(negedge clk) begin
    integer k;
    logic [COUNTERS-1:0] draw;
    #1;
    for (k = 0; k < COUNTERS; k++) begin
      draw[k] = event_enable[k] && (($urandom % 100) < event_percent);
    end
    ev_node <= draw[NODE_EVENTS-1:0] | node_event_force;
    ev_link <= draw[NODE_EVENTS+:LINKS*LINK_EVENTS] | link_event_force;
    ecc_corr <= draw[NODE_EVENTS+LINKS*LINK_EVENTS+:SOURCES] | ecc_corr_force;
    ecc_uncorr <= draw[NODE_EVENTS+LINKS*LINK_EVENTS+SOURCES+:SOURCES] | ecc_uncorr_force;
    ecc_repair <= (draw[NODE_EVENTS+LINKS*LINK_EVENTS+2*SOURCES+:SOURCES] & 8'b0100_0011) |
        ecc_repair_force;
  end

  // ----------------------------------------------------------------------------
  // VOQ manager model
  // ----------------------------------------------------------------------------
  logic [15:0] voq_threshold[VOQS];
  logic [15:0] voq_occupancy[VOQS];
  integer rsp_delay = -1;
  logic rsp_write;
  logic [VOQ_W-1:0] rsp_voq;
  integer flush_count = 0;
  logic [VOQ_W-1:0] last_flush;
  integer ready_percent = 50;
  logic stale_rsp = 1'b0;

  always @(negedge clk) begin
    ind_req_ready <= init_done && (($urandom % 100) < ready_percent) && (rsp_delay < 0);
    flush_ready   <= init_done && (($urandom % 100) < ready_percent);
  end

  always @(posedge clk) begin
    ind_rsp_valid <= stale_rsp;
    if (stale_rsp) ind_rsp_threshold <= 16'hA5A5;
    if (rst_n && ind_req_valid && ind_req_ready) begin
      rsp_delay = 1 + ($urandom % 4);
      rsp_write = ind_req_write;
      rsp_voq   = ind_req_voq;
      if (ind_req_write) voq_threshold[ind_req_voq] = ind_req_wdata;
    end else if (rsp_delay > 0) begin
      rsp_delay = rsp_delay - 1;
      if (rsp_delay == 0) begin
        ind_rsp_valid     <= 1'b1;
        ind_rsp_threshold <= voq_threshold[rsp_voq];
        ind_rsp_occupancy <= voq_occupancy[rsp_voq];
        rsp_delay = -1;
      end
    end
    if (rst_n && flush_valid && flush_ready) begin
      flush_count = flush_count + 1;
      last_flush  = flush_voq;
    end
  end

  // ----------------------------------------------------------------------------
  // Reset
  // ----------------------------------------------------------------------------
  task automatic do_reset(input integer cycles);
    begin
      @(negedge clk);
      rst_n = 1'b0;
      psel = 1'b0;
      penable = 1'b0;
      repeat (cycles) @(negedge clk);
      rst_n = 1'b1;
    end
  endtask

  // Releases reset just after a rising edge, so a transfer started at the
  // next falling edge has its setup phase in the first cycle after reset
  task automatic do_reset_first(input integer cycles);
    begin
      @(negedge clk);
      rst_n = 1'b0;
      psel = 1'b0;
      penable = 1'b0;
      repeat (cycles) @(negedge clk);
      @(posedge clk);
      #1;
      rst_n = 1'b1;
    end
  endtask

  // ----------------------------------------------------------------------------
  // Test: access in the first cycle after reset
  // ----------------------------------------------------------------------------
  task automatic test_first_cycle;
    logic [31:0] data;
    logic err;
    begin
      // Reset ends at this falling edge, so the setup phase is the first
      // cycle after reset
      @(negedge clk);
      rst_n = 1'b0;
      event_percent = 30;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = R_ID;
      @(negedge clk);
      penable = 1'b1;
      #1;
      wait_ready(R_ID);
      if (pready !== 1'b1 || prdata !== 32'h4753_4600)
        fail($sformatf("first-cycle ID read %h", prdata));
      @(posedge clk);
      #1;
      psel = 1'b0;
      penable = 1'b0;

      // Counter read and write with the setup phase in the first cycle
      do_reset_first(2);
      check_counter(node_counter_addr(0), "first-cycle counter");
      do_reset_first(2);
      check_counter(link_counter_addr(LINKS - 1, E_CRC_ERR), "first-cycle link counter");
      do_reset_first(2);
      apb_access(1'b1, R_LOSS_TIMEOUT, 32'h1234, 4'hF, data, err);
      expect_read(R_LOSS_TIMEOUT, 32'h1234, 32'hFFFF_FFFF, "first-cycle write");
      if (cfg_loss_timeout !== 16'h1234) fail("cfg_loss_timeout not updated");
      event_percent = 0;
    end
  endtask

  // ----------------------------------------------------------------------------
  // Test: register map
  // ----------------------------------------------------------------------------
  task automatic test_register_map;
    integer word;
    integer kind;
    logic [11:0] a;
    logic [31:0] reset_value;
    logic [31:0] writable;
    logic [31:0] data;
    logic [31:0] value;
    logic [31:0] shadow[1024];
    logic [3:0] strb;
    logic err;
    integer round;
    begin
      do_reset(3);

      // Reset values and pslverr over the whole space
      for (word = 0; word < 1024; word++) begin
        a = word * 4;
        reg_info(a, kind, reset_value, writable);
        apb_access(1'b0, a, 32'd0, 4'd0, data, err);
        if (err !== (is_mapped(a) == 0)) fail($sformatf("pslverr %b reading %h", err, a));
        if (!is_mapped(a) && data !== 32'd0) fail($sformatf("unmapped %h reads %h", a, data));
        if (kind != K_NONE && data !== reset_value) begin
          fail($sformatf("reset value of %h is %h, expected %h", a, data, reset_value));
        end
        if (counter_at(a) == -1 && data !== 32'd0)
          fail($sformatf("absent counter %h reads %h", a, data));
        shadow[word] = reset_value;
      end

      // Byte-lane writes with random strobes
      for (round = 0; round < 6; round++) begin
        for (word = 0; word < 1024; word++) begin
          a = word * 4;
          reg_info(a, kind, reset_value, writable);
          if (kind == K_NONE) continue;
          value = $urandom;
          strb  = (round == 0) ? 4'hF : (round == 1) ? 4'h0 : 4'($urandom);
          apb_access(1'b1, a, value, strb, data, err);
          if (err !== 1'b0) fail($sformatf("pslverr writing %h", a));
          if (kind == K_RW) begin
            for (integer lane = 0; lane < 4; lane++) begin
              if (strb[lane]) begin
                shadow[word][lane*8+:8] = (shadow[word][lane*8+:8] & ~writable[lane*8+:8]) |
                    (value[lane*8+:8] & writable[lane*8+:8]);
              end
            end
          end
          expect_read(a, shadow[word], 32'hFFFF_FFFF, "byte-lane write");
        end
      end

      // Writes to unmapped offsets change nothing
      for (word = 0; word < 1024; word++) begin
        a = word * 4;
        if (is_mapped(a)) continue;
        apb_access(1'b1, a, 32'hFFFF_FFFF, 4'hF, data, err);
        if (err !== 1'b1) fail($sformatf("no pslverr writing unmapped %h", a));
      end
      for (word = 0; word < 1024; word++) begin
        a = word * 4;
        reg_info(a, kind, reset_value, writable);
        if (kind == K_RW) expect_read(a, shadow[word], 32'hFFFF_FFFF, "after unmapped writes");
      end

      // Configuration outputs follow the registers
      apb_write(12'h0A0, 32'h3);
      apb_write(12'h0A4, 32'h0010_0207);
      apb_write(12'h0AC, 32'h0300_0005);
      apb_write(12'h0E0, 32'h21);
      @(negedge clk);
      if (cfg_strict_level !== 4'h3) fail("cfg_strict_level");
      if (cfg_quantum[31:0] !== 32'h0110_0207) fail($sformatf("cfg_quantum %h", cfg_quantum));
      if (cfg_class_weight[31:0] !== 32'h0301_0105)
        fail($sformatf("cfg_class_weight %h", cfg_class_weight));
      if (cfg_replay_limit !== 8'h21) fail("cfg_replay_limit");

      // CTRL and NODE_ID, which ignores writes while enabled
      apb_write(R_NODE_ID, 32'h15);
      apb_write(R_CTRL, 32'h3);
      apb_write(R_NODE_ID, 32'h2A);
      expect_read(R_NODE_ID, 32'h15, 32'hFFFF_FFFF, "NODE_ID while enabled");
      expect_read(R_CTRL, 32'h3, 32'hFFFF_FFFF, "CTRL");
      if (!cfg_enable || !scrub_en || cfg_node_id !== 6'h15) fail("CTRL or NODE_ID outputs");
      apb_write(R_CTRL, 32'h0);
      apb_write(R_NODE_ID, 32'h2A);
      expect_read(R_NODE_ID, 32'h2A, 32'hFFFF_FFFF, "NODE_ID while disabled");

      // Status inputs
      ibuf_free = 12'd992;
      ebuf_free = 12'd990;
      ebuf_unreserved = 12'd700;
      peer_resync = '0;
      peer_resync[NODES-1] = 1'b1;
      peer_resync[0] = 1'b1;
      expect_read(R_IBUF_FREE, 32'd0, 32'hFFFF_FFFF, "IBUF_FREE before init");
      expect_read(R_STATUS, 32'h2, 32'hFFFF_FFFF, "STATUS before init");
      init_done = 1'b1;
      idle(2);
      expect_read(R_STATUS, 32'h3, 32'hFFFF_FFFF, "STATUS after init");
      expect_read(R_IBUF_FREE, 32'd992, 32'hFFFF_FFFF, "IBUF_FREE");
      expect_read(R_EBUF_FREE, 32'd990, 32'hFFFF_FFFF, "EBUF_FREE");
      expect_read(R_EBUF_UNRESERVED, 32'd700, 32'hFFFF_FFFF, "EBUF_UNRESERVED");
      expect_read(R_PEER_RESYNC_LO, (NODES > 32) ? 32'h0000_0001 : ((32'd1 << (NODES - 1)) | 32'd1),
                  32'hFFFF_FFFF, "PEER_RESYNC_LO");
      expect_read(R_PEER_RESYNC_HI, (NODES > 32) ? (32'd1 << (NODES - 33)) : 32'd0, 32'hFFFF_FFFF,
                  "PEER_RESYNC_HI");
      init_done = 1'b0;
      idle(2);
      expect_read(R_STATUS, 32'h3, 32'hFFFF_FFFF, "INIT_DONE cleared only by reset");
      mask_acked = 1'b0;
      expect_read(R_STATUS, 32'h1, 32'hFFFF_FFFF, "MASK_ACKED");
      mask_acked = 1'b1;
    end
  endtask

  // ----------------------------------------------------------------------------
  // Test: counters
  // ----------------------------------------------------------------------------
  function automatic [11:0] random_counter_addr;
    integer pick;
    begin
      pick = $urandom % 3;
      if (pick == 0) random_counter_addr = node_counter_addr($urandom % NODE_EVENTS);
      else if (pick == 1)
        random_counter_addr = link_counter_addr($urandom % 6, $urandom % LINK_EVENTS);
      else random_counter_addr = 12'h700 + 4 * ($urandom % 24);
    end
  endfunction

  logic [31:0] enc_data;
  logic [38:0] enc_code;

  gsf_secded_enc #(
      .DATA_W(32)
  ) u_enc (
      .data(enc_data),
      .code(enc_code)
  );

  task automatic preload_counter(input integer index, input logic [31:0] value);
    logic [38:0] code;
    begin
      // Wait until the scan is well past this counter, so no fold of it is
      // in flight, then write the RAM word and the model together.
      wait (dut.u_counters.scan_index_reg == ((index + 4) % COUNTERS));
      @(negedge clk);
      enc_data = value;
      #1;
      code = enc_code;
      dut.u_counters.u_ram.u_core.u_copy0.u_model.mem[index] = code;
      model_cnt[index] = value;
    end
  endtask

  task automatic test_counters;
    integer k;
    integer step;
    integer index;
    logic [11:0] a;
    logic [31:0] data;
    logic err;
    begin
      init_done = 1'b0;
      do_reset(3);
      init_done = 1'b1;

      // Single increments and clear
      event_percent = 0;
      idle(4);
      node_event_force[3] = 1'b1;
      @(negedge clk);
      node_event_force[3] = 1'b0;
      idle(2);
      check_counter(node_counter_addr(3), "single increment");
      if (model_cnt[3] !== 32'd1) fail("model did not count one event");
      apb_write(node_counter_addr(3), 32'd0);
      check_counter(node_counter_addr(3), "after clear");

      // A clear meeting an increment reads one afterwards
      for (step = 0; step < 40; step++) begin
        a = node_counter_addr(5);
        index = 5;
        node_event_force[5] = 1'b1;
        idle(step % 7);
        @(negedge clk);
        psel = 1'b1;
        penable = 1'b0;
        pwrite = 1'b1;
        paddr = a;
        pwdata = 32'hDEAD_BEEF;
        pstrb = 4'b0100;
        @(negedge clk);
        penable = 1'b1;
        @(posedge clk);
        #1;
        psel = 1'b0;
        penable = 1'b0;
        node_event_force[5] = 1'b0;
        @(negedge clk);
        if (model_cnt[index] !== 32'd1)
          fail($sformatf("model after clear with increment: %0d", model_cnt[index]));
        check_counter(a, "clear meeting an increment");
      end

      // A write with no strobe set does not clear
      node_event_force[9] = 1'b1;
      idle(3);
      node_event_force[9] = 1'b0;
      idle(2);
      apb_access(1'b1, node_counter_addr(9), 32'd0, 4'd0, data, err);
      if (err !== 1'b0) fail("pslverr on a counter write without strobes");
      if (model_cnt[9] == 32'd0) fail("model lost the events before a strobeless write");
      check_counter(node_counter_addr(9), "write without strobes");

      // Link, ECC and absent counters
      @(negedge clk);
      link_event_force[1*LINK_EVENTS+E_CRC_ERR] = 1'b1;
      idle(5);
      link_event_force = '0;
      check_counter(link_counter_addr(1, E_CRC_ERR), "link counter");
      check_counter(link_counter_addr(5, 0), "absent link counter");
      check_counter(12'h748, "repair counter without mirrored words");

      // Every counter at random rates, random reads and clears
      event_percent = 60;
      for (step = 0; step < 3000; step++) begin
        a = random_counter_addr();
        case ($urandom % 4)
          0: apb_write(a, $urandom);
          1: idle($urandom % 5);
          default: check_counter(a, "random traffic");
        endcase
      end

      // Every counter every cycle for a long run
      // Back-to-back reads take every other scan slot, the worst case for
      // the pending accumulators
      event_percent = 100;
      for (step = 0; step < 10000; step++)
      check_counter(random_counter_addr(), "every cycle, reads");
      idle(10000);
      for (k = 0; k < 1024; k++) begin
        a = k * 4;
        if (counter_at(a) != -2) check_counter(a, "every cycle");
      end
      event_percent = 0;
      idle(4);
      for (k = 0; k < 1024; k++) begin
        a = k * 4;
        if (counter_at(a) != -2) check_counter(a, "after the run");
      end

      // Single-bit error in a counter word is corrected, a double-bit error
      // raises ECC_UNCORR
      node_event_force[11] = 1'b1;
      idle(50);
      node_event_force[11] = 1'b0;
      idle(2);
      apb_write(R_INT_STATUS, 32'hFFFF_FFFF);
      wait (dut.u_counters.scan_index_reg == ((11 + 4) % COUNTERS));
      dut.u_counters.u_ram.u_core.u_copy0.u_model.flip_bit(11, 5);
      check_counter(node_counter_addr(11), "single-bit error");
      idle(3 * COUNTERS);
      check_counter(node_counter_addr(11), "single-bit error after a scan");
      expect_read(R_INT_STATUS, 32'd0, 32'h400, "no ECC_UNCORR for a single-bit error");
      wait (dut.u_counters.scan_index_reg == ((11 + 4) % COUNTERS));
      dut.u_counters.u_ram.u_core.u_copy0.u_model.flip_bit(11, 3);
      dut.u_counters.u_ram.u_core.u_copy0.u_model.flip_bit(11, 20);
      idle(3 * COUNTERS);
      expect_read(R_INT_STATUS, 32'h400, 32'h400, "ECC_UNCORR for a double-bit error");
      apb_write(node_counter_addr(11), 32'd0);
      check_counter(node_counter_addr(11), "cleared after a double-bit error");
      apb_write(R_INT_STATUS, 32'hFFFF_FFFF);

      // Saturation and the SATURATED interrupt
      apb_write(R_INT_STATUS, 32'hFFFF_FFFF);
      apb_write(R_INT_ENABLE, 32'h2_0000);
      apb_write(node_counter_addr(7), 32'd0);
      idle(4);
      preload_counter(7, 32'hFFFF_FFF0);
      check_counter(node_counter_addr(7), "preloaded");
      node_event_force[7] = 1'b1;
      idle(40);
      node_event_force[7] = 1'b0;
      check_counter(node_counter_addr(7), "saturated");
      if (model_cnt[7] !== 32'hFFFF_FFFF) fail("model did not saturate");
      idle(2 * COUNTERS + 8);
      expect_read(R_INT_STATUS, 32'h2_0000, 32'h2_0000, "SATURATED set");
      if (irq !== 1'b1) fail("irq for SATURATED");
      check_counter(node_counter_addr(7), "stays saturated");
      apb_write(node_counter_addr(7), 32'd0);
      check_counter(node_counter_addr(7), "cleared after saturation");
      apb_write(R_INT_STATUS, 32'h2_0000);
      idle(2);
      apb_write(R_INT_ENABLE, 32'h0);
    end
  endtask

  // ----------------------------------------------------------------------------
  // Test: interrupts
  // ----------------------------------------------------------------------------
  task automatic test_interrupts;
    integer step;
    logic [31:0] data;
    logic [31:0] expected;
    logic err;
    begin
      init_done = 1'b0;
      do_reset(3);
      idle(3);
      init_done = 1'b1;
      idle(2);
      expect_read(R_INT_STATUS, 32'h8000, 32'hFFFF_FFFF, "INIT_DONE cause");
      if (irq !== 1'b0) fail("irq with nothing enabled");
      apb_write(R_INT_ENABLE, 32'h8000);
      if (irq !== 1'b1) fail("irq after enable");
      apb_write(R_INT_STATUS, 32'h8000);
      if (irq !== 1'b0) fail("irq after W1C");

      // Each cause alone
      event_enable = '0;
      for (step = 8; step <= 16; step++) begin
        @(negedge clk);
        case (step)
          8: node_event_force[12] = 1'b1;
          9: link_event_force[(LINKS-1)*LINK_EVENTS+E_NO_SLOT] = 1'b1;
          12: link_event_force[E_UNDERRUN] = 1'b1;
          13: node_event_force[24] = 1'b1;
          14: node_event_force[17] = 1'b1;
          16: node_event_force[13] = 1'b1;
          default: ;
        endcase
        if (step == 10) ecc_uncorr_force = 8'h20;
        if (step == 11) ecc_repair_force = 8'h40;
        @(negedge clk);
        node_event_force = '0;
        link_event_force = '0;
        ecc_uncorr_force = '0;
        ecc_repair_force = '0;
        @(negedge clk);
        node_event_force = '0;
        link_event_force = '0;
        ecc_uncorr_force = '0;
        ecc_repair_force = '0;
        idle(2);
        if (step != 15) expect_read(R_INT_STATUS, 32'd1 << step, 32'h3_FFFF, "single cause");
        apb_write(R_INT_STATUS, 32'h3_FFFF);
      end

      // Random causes, enables and clears against the model
      event_enable  = '1;
      event_percent = 3;
      for (step = 0; step < 2000; step++) begin
        case ($urandom % 4)
          0: apb_write(R_INT_ENABLE, $urandom);
          1: apb_access(1'b1, R_INT_STATUS, $urandom, 4'($urandom), data, err);
          2: idle($urandom % 4);
          default: begin
            @(negedge clk);
            psel = 1'b1;
            penable = 1'b0;
            pwrite = 1'b0;
            paddr = R_INT_STATUS;
            @(negedge clk);
            penable = 1'b1;
            #1;
            expected = {14'd0, model_status};
            wait_ready(R_INT_STATUS);
            if (prdata !== expected) fail($sformatf("INT_STATUS %h, model %h", prdata, expected));
            @(posedge clk);
            #1;
            psel = 1'b0;
            penable = 1'b0;
          end
        endcase
      end
      event_percent = 0;
      idle(4);
      apb_write(R_INT_STATUS, 32'hFFFF_FFFF);
      apb_write(R_INT_ENABLE, 32'd0);
    end
  endtask


  // ----------------------------------------------------------------------------
  // Test: wait states and back-to-back transfers
  // ----------------------------------------------------------------------------
  // psel stays high from one transfer to the next, so every setup phase
  // directly follows the cycle that completed the transfer before it
  task automatic chain_access(input logic write, input logic [11:0] a, input logic [31:0] data,
                              input logic [31:0] expected, input string what);
    begin
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = write;
      paddr = a;
      pwdata = data;
      pstrb = write ? 4'hF : 4'd0;
      @(negedge clk);
      penable = 1'b1;
      #1;
      wait_ready(a);
      if (pslverr !== (is_mapped(a) == 0)) fail($sformatf("%s: pslverr %b at %h", what, pslverr, a));
      if (!write && prdata !== expected) begin
        fail($sformatf("%s: read %h at %h, expected %h", what, prdata, a, expected));
      end
      @(posedge clk);
      #1;
      penable = 1'b0;
    end
  endtask

  task automatic test_apb_wait;
    logic [31:0] data;
    logic [31:0] count;
    begin
      init_done = 1'b0;
      do_reset(3);
      init_done = 1'b1;
      event_percent = 0;
      idle(4);

      // One transfer of each access type
      apb_write(R_LOSS_TIMEOUT, 32'h0000_5A5A);
      expect_read(R_LOSS_TIMEOUT, 32'h0000_5A5A, 32'hFFFF_FFFF, "RW");
      apb_write(R_ID, 32'hFFFF_FFFF);
      expect_read(R_ID, 32'h4753_4600, 32'hFFFF_FFFF, "RO");
      expect_read(R_INT_STATUS, 32'h8000, 32'hFFFF_FFFF, "W1C");
      apb_write(R_INT_STATUS, 32'h8000);
      expect_read(R_INT_STATUS, 32'h0, 32'hFFFF_FFFF, "W1C after clear");
      apb_write(R_VOQ_CMD, 32'h0);
      expect_read(R_VOQ_CMD, 32'h0, 32'hFFFF_FFFF, "WO");
      node_event_force[2] = 1'b1;
      idle(3);
      node_event_force[2] = 1'b0;
      idle(2);
      check_counter(node_counter_addr(2), "CNT");
      apb_write(node_counter_addr(2), 32'd0);
      check_counter(node_counter_addr(2), "CNT after clear");
      apb_read(12'h01C, data);
      apb_write(12'h01C, 32'hFFFF_FFFF);

      // Back to back, alternating directions and kinds
      node_event_force[4] = 1'b1;
      idle(5);
      node_event_force[4] = 1'b0;
      idle(2);
      count = model_cnt[4];
      if (count == 32'd0) fail("model counted no events");
      chain_access(1'b1, R_AGE_TIME, 32'h0000_1111, 32'd0, "write");
      chain_access(1'b0, R_AGE_TIME, 32'd0, 32'h0000_1111, "read after write");
      chain_access(1'b1, R_AGE_TIME, 32'h0000_2222, 32'd0, "write after read");
      chain_access(1'b0, R_AGE_TIME, 32'd0, 32'h0000_2222, "second read after write");
      chain_access(1'b0, node_counter_addr(4), 32'd0, count, "counter read after read");
      chain_access(1'b0, R_ID, 32'd0, 32'h4753_4600, "read after counter read");
      chain_access(1'b0, node_counter_addr(4), 32'd0, count, "counter read after read");
      chain_access(1'b1, node_counter_addr(4), 32'd0, 32'd0, "counter clear after read");
      chain_access(1'b0, node_counter_addr(4), 32'd0, 32'd0, "counter read after clear");
      chain_access(1'b0, 12'h01C, 32'd0, 32'd0, "unmapped read");
      chain_access(1'b1, 12'h01C, 32'd0, 32'd0, "unmapped write");
      chain_access(1'b0, R_AGE_TIME, 32'd0, 32'h0000_2222, "read after unmapped write");
      @(negedge clk);
      psel = 1'b0;
      if (cfg_age_time !== 16'h2222) fail("cfg_age_time not updated");
      idle(4);
    end
  endtask

  // ----------------------------------------------------------------------------
  // Test: VOQ indirect access and flush
  // ----------------------------------------------------------------------------
  task automatic wait_not_busy(input integer limit);
    logic [31:0] data;
    integer waited;
    begin
      waited = 0;
      apb_read(R_VOQ_CMD, data);
      while (data[31]) begin
        apb_read(R_VOQ_CMD, data);
        waited = waited + 1;
        if (waited > limit) begin
          fail("VOQ command stays busy");
          return;
        end
      end
    end
  endtask

  task automatic test_voq;
    integer step;
    integer voq;
    logic [31:0] data;
    logic [15:0] threshold;
    integer flushes;
    logic err;
    begin
      init_done = 1'b0;
      do_reset(3);
      for (voq = 0; voq < VOQS; voq++) begin
        voq_threshold[voq] = IBUF_CELLS;
        voq_occupancy[voq] = $urandom % 500;
      end

      // A command during initialization waits for it
      apb_write(R_VOQ_SEL, 32'd3);
      apb_write(R_VOQ_CMD, 32'h1);
      idle(20);
      expect_read(R_VOQ_CMD, 32'h8000_0000, 32'hFFFF_FFFF, "busy during initialization");
      if (ind_req_valid) fail("ind_req during initialization");
      init_done = 1'b1;
      wait_not_busy(20);
      expect_read(R_VOQ_DATA, IBUF_CELLS, 32'hFFFF_FFFF, "threshold after init");
      expect_read(R_VOQ_OCC, voq_occupancy[3], 32'hFFFF_FFFF, "occupancy");

      // Busy rises in the cycle after the command write
      apb_write(R_VOQ_SEL, 32'd5);
      apb_write(R_VOQ_CMD, 32'h1);
      expect_read(R_VOQ_CMD, 32'h8000_0000, 32'h8000_0000, "busy after command");
      wait_not_busy(20);

      // Random reads, writes and flushes
      for (step = 0; step < 300; step++) begin
        voq = $urandom % VOQS;
        threshold = $urandom;
        apb_write(R_VOQ_SEL, voq);
        apb_write(R_VOQ_DATA, threshold);
        case ($urandom % 3)
          0: begin
            apb_write(R_VOQ_CMD, 32'h2);
            wait_not_busy(20);
            if (voq_threshold[voq] !== threshold) fail("write command did not reach the VOQ");
            expect_read(R_VOQ_DATA, threshold, 32'hFFFF_FFFF, "VOQ_DATA kept by a write");
          end
          1: begin
            apb_write(R_VOQ_CMD, 32'h1);
            wait_not_busy(20);
            expect_read(R_VOQ_DATA, voq_threshold[voq], 32'hFFFF_FFFF, "threshold read");
            expect_read(R_VOQ_OCC, voq_occupancy[voq], 32'hFFFF_FFFF, "occupancy read");
          end
          default: begin
            flushes = flush_count;
            apb_write(R_VOQ_CMD, 32'h4);
            wait_not_busy(20);
            if (flush_count != flushes + 1 || last_flush !== voq[VOQ_W-1:0]) fail("flush");
          end
        endcase
      end

      // Ignored writes: none or several bits, and while busy
      flushes = flush_count;
      apb_write(R_VOQ_CMD, 32'h0);
      expect_read(R_VOQ_CMD, 32'h0, 32'hFFFF_FFFF, "no command bit");
      apb_write(R_VOQ_CMD, 32'h6);
      expect_read(R_VOQ_CMD, 32'h0, 32'hFFFF_FFFF, "two command bits");
      apb_access(1'b1, R_VOQ_CMD, 32'h4, 4'b0010, data, err);
      expect_read(R_VOQ_CMD, 32'h0, 32'hFFFF_FFFF, "command without strobe");
      ready_percent = 0;
      apb_write(R_VOQ_CMD, 32'h4);
      apb_write(R_VOQ_CMD, 32'h4);
      ready_percent = 50;
      wait_not_busy(20);
      idle(10);
      if (flush_count != flushes + 1) fail("write while busy was not ignored");

      // Out-of-range index: busy for one cycle, nothing issued
      apb_write(R_VOQ_SEL, 32'h1FF);
      if (VOQS < 512) begin
        flushes = flush_count;
        @(negedge clk);
        psel = 1'b1;
        penable = 1'b0;
        pwrite = 1'b1;
        paddr = R_VOQ_CMD;
        pwdata = 32'h4;
        pstrb = 4'hF;
        @(negedge clk);
        penable = 1'b1;
        @(posedge clk);
        #1;
        psel = 1'b0;
        penable = 1'b0;
        @(negedge clk);
        #1;
        if (dut.voq_busy !== 1'b1) fail("no busy pulse for an index out of range");
        @(negedge clk);
        #1;
        if (dut.voq_busy !== 1'b0) fail("busy longer than one cycle for an index out of range");
        idle(10);
        if (flush_count != flushes) fail("out-of-range flush issued");
      end
    end
  endtask

  // ----------------------------------------------------------------------------
  // Link stimulus
  // ----------------------------------------------------------------------------
  // Received word kinds per link
  localparam W_NONE = 0;
  localparam W_IDLE = 1;
  localparam W_DATA = 2;
  logic [1:0] word_kind[LINKS];

  always @(negedge clk) begin
    integer link;
    logic [31:0] idle_word;
    #1;
    for (link = 0; link < LINKS; link++) begin
      pcs_rx_valid[link] <= (word_kind[link] != W_NONE);
      pcs_rx_ctl[link]   <= (word_kind[link] == W_IDLE);
      idle_word = {5'd0, 3'(link), 2'd0, 6'h2C, 6'd0, peer_train_state[link*2+:2], 8'hBC};
      pcs_rx_data[link*32+:32] <= (word_kind[link] == W_IDLE) ? idle_word : 32'h1234_5678;
    end
  end

  function automatic [2:0] state_of(input integer link);
    state_of = link_state[link*3+:3];
  endfunction

  task automatic expect_state(input integer link, input logic [2:0] state, input string what);
    begin
      if (state_of(link) !== state)
        fail($sformatf("link %0d: %s: state %0d, expected %0d", link, what, state_of(link), state));
    end
  endtask

  // Waits at most limit cycles for a state and returns the cycles waited
  task automatic wait_state(input integer link, input logic [2:0] state, input integer limit,
                            output integer waited, input string what);
    begin
      waited = 0;
      while (state_of(
          link
      ) !== state && waited <= limit) begin
        @(negedge clk);
        waited = waited + 1;
      end
      if (state_of(link) !== state)
        fail($sformatf("link %0d: %s: state %0d, waited for %0d", link, what, state_of(link), state
             ));
    end
  endtask

  integer resync_pulses = 0;
  integer up_cycle = 0;
  integer crc_link = 0;

  // One link event pulse
  task automatic pulse_link_event(input integer link, input integer event_index);
    begin
      @(negedge clk);
      link_event_force[link*LINK_EVENTS+event_index] = 1'b1;
      @(negedge clk);
      link_event_force = '0;
    end
  endtask

  // One CRC_ERR and/or LCW_ERR pulse at a cycle offset from entry to up
  task automatic crc_error_at(input integer offset, input logic crc, input logic lcw);
    begin
      while (cycle < up_cycle + offset) @(negedge clk);
      link_event_force[crc_link*LINK_EVENTS+E_CRC_ERR] = crc;
      link_event_force[crc_link*LINK_EVENTS+E_LCW_ERR] = lcw;
      @(negedge clk);
      link_event_force = '0;
    end
  endtask
  always @(posedge clk) if (rst_n && resync_all) resync_pulses <= resync_pulses + 1;

  // Trains one link to up, checking the training rules on the way
  task automatic train_link(input integer link);
    integer waited;
    integer takes;
    begin
      peer_train_state[link*2+:2] = 2'd0;
      pcs_tx_ready[link] = 1'b0;
      wait_state(link, S_TRAINING, 70, waited, "enter training");
      if (train_state[link*2+:2] !== 2'd0) fail("training starts from reset");

      // Three idle words, a data word, three idle words: still reset
      word_kind[link] = W_IDLE;
      idle(3);
      word_kind[link] = W_DATA;
      idle(1);
      word_kind[link] = W_IDLE;
      idle(3);
      word_kind[link] = W_NONE;
      idle(4);
      if (train_state[link*2+:2] !== 2'd0)
        fail($sformatf("link %0d locked without four idle words", link));

      // Gaps without words do not break a run
      word_kind[link] = W_IDLE;
      idle(1);
      word_kind[link] = W_NONE;
      idle(3);
      if (train_state[link*2+:2] !== 2'd1) fail($sformatf("link %0d did not lock", link));
      if (state_of(link) !== S_TRAINING) fail("left training early");

      // Far end locked: local ready
      peer_train_state[link*2+:2] = 2'd1;
      idle(3);
      if (train_state[link*2+:2] !== 2'd2) fail($sformatf("link %0d not ready", link));

      // Far end ready, but fewer than eight ready words sent
      peer_train_state[link*2+:2] = 2'd2;
      idle(10);
      expect_state(link, S_TRAINING, "up before sending ready words");
      for (takes = 0; takes < 8; takes++) begin
        pcs_tx_ready[link] = 1'b1;
        idle(1);
        pcs_tx_ready[link] = 1'b0;
        idle(2);
        expect_state(link, S_TRAINING, "up before eight ready words");
      end
      pcs_tx_ready[link] = 1'b1;
      wait_state(link, S_UP, 4, waited, "up after eight ready words");
      up_cycle = cycle;
      crc_link = link;
      if (train_state[link*2+:2] !== 2'd2) fail("train state in up");
      if (!link_admit[link] || !local_mask[link]) fail("up link not admitted");
    end
  endtask

  task automatic check_down(input integer link, input logic [2:0] cause,
                            input integer pulses_before, input string what);
    logic [31:0] data;
    begin
      expect_state(link, S_DOWN, what);
      if (link_admit[link] || local_mask[link]) fail("down link admitted");
      idle(2);
      if (resync_pulses != pulses_before + 1)
        fail($sformatf("%s: %0d resync pulses", what, resync_pulses - pulses_before));
      apb_read(R_LINK_STATUS + 4 * link, data);
      if (data[14:12] !== cause)
        fail($sformatf("%s: cause %0d, expected %0d", what, data[14:12], cause));
      if (data[2:0] !== S_DOWN) fail("LINK_STATUS.STATE");
      apb_read(R_INT_STATUS, data);
      if (!data[link]) fail($sformatf("%s: LINK_DOWN interrupt not set", what));
      apb_write(R_INT_STATUS, 32'd1 << link);
    end
  endtask

  // ----------------------------------------------------------------------------
  // Test: link states
  // ----------------------------------------------------------------------------
  task automatic test_links;
    integer link;
    integer waited;
    integer pulses;
    integer k;
    logic [31:0] data;
    logic [31:0] expected;
    begin
      init_done = 1'b0;
      do_reset(3);
      for (link = 0; link < LINKS; link++) word_kind[link] = W_NONE;
      replay_empty = '1;
      mask_acked = 1'b1;
      event_percent = 0;
      link = LINKS - 1;

      // No training before initialization
      pcs_lane_up = '1;
      apb_write(R_LINK_ENABLE, (32'd1 << LINKS) - 1);
      idle(10);
      for (k = 0; k < LINKS; k++) expect_state(k, S_DISABLED, "before INIT_DONE");
      apb_write(R_LINK_ENABLE, 32'd0);
      init_done = 1'b1;
      idle(3);
      apb_write(R_LOSS_TIMEOUT, 32'd64);
      apb_write(R_RX_TIMEOUT, 32'd0);

      // Lane must be up to train
      pcs_lane_up[link] = 1'b0;
      apb_write(R_LINK_ENABLE, 32'd1 << link);
      idle(10);
      expect_state(link, S_DISABLED, "lane down");
      pcs_lane_up[link] = 1'b1;
      train_link(link);

      // Status fields
      peer_node_id[link*6+:6] = 6'h2C;
      peer_plane[link*3+:3] = 3'(link);
      replay_empty[link] = 1'b0;
      apb_read(R_LINK_STATUS + 4 * link, data);
      expected = {
        5'd0, 3'(link), 2'd0, 6'h2C, 1'b0, 3'd0, 2'd0, 1'b0, 1'b1, 2'd2, 2'd2, 1'b0, S_UP
      };
      if (data !== expected) begin
        fail($sformatf("LINK_STATUS %h", data));
      end
      replay_empty[link] = 1'b1;
      if (LINKS < 6) expect_read(R_LINK_STATUS + 4 * 5, 32'd0, 32'hFFFF_FFFF, "absent link status");

      // Lane loss in up
      pulses = resync_pulses;
      pcs_lane_up[link] = 1'b0;
      idle(2);
      check_down(link, 3'd1, pulses, "lane loss");

      // At least 64 cycles in down
      pcs_lane_up[link] = 1'b1;
      wait_state(link, S_TRAINING, 80, waited, "down to training");
      if (cycle - down_cycle[link] < 64)
        fail($sformatf("left down after %0d cycles", cycle - down_cycle[link]));

      // Lane loss in training
      pulses = resync_pulses;
      idle(5);
      pcs_lane_up[link] = 1'b0;
      idle(2);
      check_down(link, 3'd1, pulses, "lane loss in training");

      // Down to disabled, training to disabled
      apb_write(R_LINK_ENABLE, 32'd0);
      idle(2);
      expect_state(link, S_DISABLED, "down to disabled");
      pcs_lane_up[link] = 1'b1;
      apb_write(R_LINK_ENABLE, 32'd1 << link);
      idle(4);
      expect_state(link, S_TRAINING, "re-enable");
      apb_write(R_LINK_ENABLE, 32'd0);
      idle(2);
      expect_state(link, S_DISABLED, "training to disabled");

      // Receive timeout
      apb_write(R_RX_TIMEOUT, 32'd100);
      apb_write(R_LINK_ENABLE, 32'd1 << link);
      train_link(link);
      for (k = 0; k < 8; k++) begin
        idle(60);
        rx_activity[link] = 1'b1;
        idle(1);
        rx_activity[link] = 1'b0;
      end
      expect_state(link, S_UP, "activity keeps the link up");
      pulses = resync_pulses;
      wait_state(link, S_DOWN, 110, waited, "receive timeout");
      if (waited < 99) fail($sformatf("receive timeout after %0d cycles", waited));
      idle(1);
      check_down(link, 3'd2, pulses, "receive timeout");
      apb_write(R_RX_TIMEOUT, 32'd0);

      // Replay limit, and zero disables it
      wait_state(link, S_TRAINING, 80, waited, "retrain");
      train_link(link);
      apb_write(R_REPLAY_LIMIT, 32'd0);
      pulse_link_event(link, E_REPLAY_LIM);
      idle(3);
      expect_state(link, S_UP, "replay limit disabled");
      apb_write(R_REPLAY_LIMIT, 32'd8);
      pulses = resync_pulses;
      pulse_link_event(link, E_REPLAY_LIM);
      idle(2);
      check_down(link, 3'd3, pulses, "replay limit");

      // CRC errors: three per window is fine, four in one window fails
      apb_write(R_CRC_WINDOW, 32'd64);
      apb_write(R_CRC_THRESHOLD, 32'd4);
      wait_state(link, S_TRAINING, 80, waited, "retrain");
      train_link(link);
      crc_error_at(10, 1'b1, 1'b0);
      crc_error_at(20, 1'b1, 1'b0);
      crc_error_at(30, 1'b1, 1'b0);
      crc_error_at(74, 1'b1, 1'b0);
      crc_error_at(84, 1'b0, 1'b1);
      crc_error_at(94, 1'b1, 1'b0);
      idle(5);
      expect_state(link, S_UP, "three errors per window");
      pulses = resync_pulses;
      crc_error_at(138, 1'b1, 1'b1);
      idle(3);
      expect_state(link, S_UP, "two errors");
      crc_error_at(148, 1'b1, 1'b1);
      idle(2);
      check_down(link, 3'd4, pulses, "CRC errors");
      apb_write(R_CRC_THRESHOLD, 32'd0);

      // Far end leaves ready
      wait_state(link, S_TRAINING, 80, waited, "retrain");
      train_link(link);
      pulses = resync_pulses;
      peer_train_state[link*2+:2] = 2'd1;
      idle(3);
      check_down(link, 3'd5, pulses, "far end left ready");

      // Hitless removal and re-admission
      peer_train_state[link*2+:2] = 2'd0;
      wait_state(link, S_TRAINING, 80, waited, "retrain");
      train_link(link);
      replay_empty[link] = 1'b0;
      apb_write(R_LINK_ENABLE, 32'd0);
      idle(2);
      expect_state(link, S_DRAINING, "removal");
      if (link_admit[link] || local_mask[link]) fail("draining link admitted");
      if (train_state[link*2+:2] !== 2'd2) fail("draining link leaves ready");
      idle(100);
      expect_state(link, S_DRAINING, "replay list not empty");
      mask_acked = 1'b0;
      replay_empty[link] = 1'b1;
      idle(100);
      expect_state(link, S_DRAINING, "mask not acknowledged");
      mask_acked = 1'b1;
      wait_state(link, S_DISABLED, 70, waited, "drain done");
      if (waited < 63) fail($sformatf("disabled %0d cycles after the drain conditions", waited));
      apb_write(R_LINK_ENABLE, 32'd1 << link);
      train_link(link);

      // Failure while draining
      replay_empty[link] = 1'b0;
      apb_write(R_LINK_ENABLE, 32'd0);
      idle(5);
      pulses = resync_pulses;
      expect_state(link, S_DRAINING, "second removal");
      pcs_lane_up[link] = 1'b0;
      idle(3);

      // Down lasts one cycle here, because the enable bit is already clear
      expect_state(link, S_DISABLED, "lane loss while draining, then disabled");
      if (cycle - down_cycle[link] > 4) fail("no pass through down while draining");
      if (resync_pulses != pulses + 1) fail("no resync for a failure while draining");
      apb_read(R_LINK_STATUS + 4 * link, data);
      if (data[14:12] !== 3'd1)
        fail($sformatf("cause %0d after lane loss while draining", data[14:12]));
      apb_read(R_INT_STATUS, data);
      if (!data[link]) fail("LINK_DOWN interrupt for a failure while draining");
      apb_write(R_INT_STATUS, 32'd1 << link);
      replay_empty[link] = 1'b1;
      pcs_lane_up[link]  = 1'b1;

      // Every link trains together
      apb_write(R_LINK_ENABLE, (32'd1 << LINKS) - 1);
      for (k = 0; k < LINKS; k++) if (k != link) train_link(k);
      wait_state(link, S_TRAINING, 80, waited, "retrain");
      train_link(link);
      if (local_mask !== 6'((1 << LINKS) - 1)) fail($sformatf("local mask %b", local_mask));
      expect_read(R_STATUS, ((1 << LINKS) - 1) << 8, 32'h3F00, "STATUS.LOCAL_MASK");
    end
  endtask

  // ----------------------------------------------------------------------------
  // Test: reset in mid-traffic
  // ----------------------------------------------------------------------------
  task automatic test_mid_reset;
    integer k;
    logic [11:0] a;
    begin
      init_done = 1'b1;
      event_percent = 50;
      apb_write(R_INT_ENABLE, 32'h3_FFFF);
      apb_write(R_STRICT_LEVEL, 32'd1);
      idle(500);
      do_reset(1);
      event_percent = 50;
      init_done = 1'b0;
      expect_read(R_STRICT_LEVEL, CLASSES, 32'hFFFF_FFFF, "STRICT_LEVEL after reset");
      expect_read(R_INT_ENABLE, 32'd0, 32'hFFFF_FFFF, "INT_ENABLE after reset");
      for (k = 0; k < LINKS; k++) expect_state(k, S_DISABLED, "after reset");
      idle(300);
      for (k = 0; k < 1024; k++) begin
        a = k * 4;
        if (counter_at(a) != -2) check_counter(a, "after a reset in traffic");
      end
      event_percent = 0;
    end
  endtask

  // ----------------------------------------------------------------------------
  // Test: units still running at the first edge after reset
  // ----------------------------------------------------------------------------
  // The units leave reset one cycle after the register file. At the first
  // edge after reset they still show init_done, a VOQ response and a pulse
  // on every event line, none of which may be taken.
  task automatic set_stale_events(input logic on);
    begin
      node_event_force = {NODE_EVENTS{on}};
      link_event_force = {(LINKS * LINK_EVENTS) {on}};
      ecc_corr_force   = {8{on}};
      ecc_uncorr_force = {8{on}};
      ecc_repair_force = {8{on}} & 8'b0100_0011;
    end
  endtask

  task automatic test_unit_reset;
    integer length;
    integer k;
    logic [11:0] a;
    begin
      for (length = 1; length <= 3; length++) begin
        // Running node
        init_done = 1'b1;
        event_percent = 40;
        apb_write(R_INT_ENABLE, 32'h3_FFFF);
        apb_write(R_VOQ_SEL, 32'd1);
        idle(300);
        expect_read(R_STATUS, 32'd1, 32'd1, "INIT_DONE before the reset");

        // Reset with a VOQ response still arriving from the old state
        stale_rsp = 1'b1;
        do_reset(length);
        event_percent = 0;
        stale_rsp = 1'b0;
        set_stale_events(1'b1);
        if (unit_rst_n !== 1'b0) fail("unit reset copy not low at the first edge");
        @(negedge clk);
        set_stale_events(1'b0);
        init_done = 1'b0;

        // Nothing from before the reset is seen
        expect_read(R_STATUS, 32'd0, 32'd1, $sformatf("INIT_DONE after a %0d-cycle reset", length));
        expect_read(R_INT_STATUS, 32'd0, 32'h3_FFFF,
                    $sformatf("INT_STATUS after a %0d-cycle reset", length));
        expect_read(R_VOQ_CMD, 32'd0, 32'hFFFF_FFFF, "VOQ_CMD after reset");
        expect_read(R_VOQ_DATA, 32'd0, 32'hFFFF_FFFF, "VOQ_DATA after reset");
        if (irq !== 1'b0) fail("irq after reset");
        for (k = 0; k < 1024; k++) begin
          a = k * 4;
          if (counter_at(a) >= 0) begin
            if (model_cnt[counter_at(a)] != 32'd0) fail($sformatf("model counts %h", a));
            check_counter(a, $sformatf("after a %0d-cycle reset", length));
          end
        end

        // Initialization ends later
        idle(50);
        expect_read(R_STATUS, 32'd0, 32'd1, "INIT_DONE while initializing");
        init_done = 1'b1;
        idle(2);
        expect_read(R_STATUS, 32'd1, 32'd1, "INIT_DONE after initialization");
        expect_read(R_INT_STATUS, 32'h0_8000, 32'h3_FFFF, "INIT_DONE cause");
        apb_write(R_INT_STATUS, 32'h3_FFFF);
      end
    end
  endtask

  // ----------------------------------------------------------------------------
  // Sequence
  // ----------------------------------------------------------------------------
  initial begin
    string  group;
    string  name;
    integer link;
    for (link = 0; link < LINKS; link++) word_kind[link] = W_NONE;
    if (!$value$plusargs("group=%s", group)) group = "all";
    test_name = {"regs_", group};
    if ($value$plusargs("name=%s", name)) test_name = name;
    $display("tb_regs: group %s", group);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    if (group == "all" || group == "apb") begin
      test_first_cycle();
      test_register_map();
    end
    if (group == "all" || group == "apb_wait") test_apb_wait();
    if (group == "all" || group == "counters") test_counters();
    if (group == "all" || group == "interrupts") test_interrupts();
    if (group == "all" || group == "voq") test_voq();
    if (group == "all" || group == "links") test_links();
    if (group == "all" || group == "reset") test_mid_reset();
    if (group == "all" || group == "unit_reset") test_unit_reset();

    idle(5);
    $display("tb_regs: %0d cycles", cycle);
    if (errors == 0) $display("TEST PASS %s", test_name);
    else $display("TEST FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
    $finish;
  end

endmodule
