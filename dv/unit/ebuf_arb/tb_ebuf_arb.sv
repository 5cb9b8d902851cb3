// ============================================================================
// tb_ebuf_arb.sv
// Egress buffer arbiter deadline and data testbench
// ============================================================================
`include "gsf_defs.vh"

module tb_ebuf_arb;

  localparam LINKS = 6;
  localparam EBUF_CELLS = 1024;
  localparam SW = `GSF_SLOT_W;
  localparam HW = `GSF_HALF_W;
  localparam READERS = 4;
  localparam MAX_CYCLES = 200000;

  // ----------------------------------------------------------------------------
  // Device under test
  // ----------------------------------------------------------------------------
  logic                clk;
  logic                rst_n;
  logic [   LINKS-1:0] rx_wr_valid;
  logic [   LINKS-1:0] rx_wr_ready;
  logic [LINKS*SW-1:0] rx_wr_slot;
  logic [   LINKS-1:0] rx_wr_half;
  logic [LINKS*HW-1:0] rx_wr_data;
  logic [ READERS-1:0] rd_valid;
  logic [ READERS-1:0] rd_ready;
  logic [      SW-1:0] rd_slot       [READERS];
  logic [ READERS-1:0] rd_half;
  logic [ READERS-1:0] rsp_valid;
  logic [ READERS-1:0] rsp_uncorr;
  logic [      HW-1:0] rsp_data      [READERS];
  logic                ev_write_late;
  logic                init_done;
  logic                ecc_corr;
  logic                ecc_uncorr;

  gsf_ebuf_arb #(
      .LINKS     (LINKS),
      .EBUF_CELLS(EBUF_CELLS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .scrub_en      (1'b1),
      .rx_wr_valid   (rx_wr_valid),
      .rx_wr_ready   (rx_wr_ready),
      .rx_wr_slot    (rx_wr_slot),
      .rx_wr_half    (rx_wr_half),
      .rx_wr_data    (rx_wr_data),
      .crc_rd_valid  (rd_valid[1:0]),
      .crc_rd_ready  (rd_ready[1:0]),
      .crc_rd_slot   ({rd_slot[1], rd_slot[0]}),
      .crc_rsp_valid (rsp_valid[1:0]),
      .crc_rsp_uncorr(rsp_uncorr[1:0]),
      .crc_rsp_data  ({rsp_data[1], rsp_data[0]}),
      .out_rd_valid  (rd_valid[2]),
      .out_rd_ready  (rd_ready[2]),
      .out_rd_slot   (rd_slot[2]),
      .out_rd_half   (rd_half[2]),
      .out_rsp_valid (rsp_valid[2]),
      .out_rsp_uncorr(rsp_uncorr[2]),
      .out_rsp_data  (rsp_data[2]),
      .pc_rd_valid   (rd_valid[3]),
      .pc_rd_ready   (rd_ready[3]),
      .pc_rd_slot    (rd_slot[3]),
      .pc_rd_half    (rd_half[3]),
      .pc_rsp_valid  (rsp_valid[3]),
      .pc_rsp_uncorr (rsp_uncorr[3]),
      .pc_rsp_data   (rsp_data[3]),
      .ev_write_late (ev_write_late),
      .init_done     (init_done),
      .ecc_corr      (ecc_corr),
      .ecc_uncorr    (ecc_uncorr)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ----------------------------------------------------------------------------
  // Model
  // ----------------------------------------------------------------------------
  logic [HW-1:0] memory        [      2] [EBUF_CELLS];
  bit            written       [      2] [EBUF_CELLS];
  int            wait_cycles   [  LINKS];
  int            max_wait;
  int            read_wait     [READERS];
  int            max_read_wait;
  int            writes_done;
  int            reads_done;
  int            late_events;
  int            failures;
  int            cycle;
  int            mode;
  int            max_latency;

  // Reads in flight per reader, oldest first. A read may be made in any
  // cycle until its answer, so every value its half held since the request
  // is accepted.
  typedef struct {
    bit            half;
    int            slot;
    int            age;
    logic [HW-1:0] values[$];
  } read_t;

  read_t pending[READERS][$];

  task automatic fail(input string message);
    failures++;
    if (failures <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  function automatic logic [HW-1:0] random_half();
    logic [HW-1:0] value;
    for (int word = 0; word < HW / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  // Every link owns one slot range, so writes never collide on a slot
  task automatic offer_write(input int link, input int half);
    int slot;
    slot = link * (EBUF_CELLS / LINKS) + ($urandom % (EBUF_CELLS / LINKS));
    rx_wr_valid[link]       <= 1'b1;
    rx_wr_slot[link*SW+:SW] <= SW'(slot);
    rx_wr_half[link]        <= half[0];
    rx_wr_data[link*HW+:HW] <= random_half();
  endtask

  // Readers 0 and 1 are the CRC ports of banks L and R
  task automatic offer_read(input int reader);
    int slot;
    int half;
    half = (reader < 2) ? reader : $urandom % 2;
    slot = $urandom % EBUF_CELLS;
    if (!written[half][slot]) return;
    rd_valid[reader] <= 1'b1;
    rd_slot[reader]  <= SW'(slot);
    rd_half[reader]  <= half[0];
  endtask

  // Initialization clears both halves of every slot
  task automatic clear_model();
    for (int half = 0; half < 2; half++) begin
      for (int slot = 0; slot < EBUF_CELLS; slot++) begin
        memory[half][slot]  = '0;
        written[half][slot] = 1'b1;
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      cycle <= cycle + 1;

      // Responses in request order, no earlier than two cycles after it
      for (int reader = 0; reader < READERS; reader++) begin
        foreach (pending[reader][index]) pending[reader][index].age++;
        if (rsp_valid[reader]) begin
          if (pending[reader].size() == 0) begin
            fail($sformatf("reader %0d response without a request", reader));
          end else begin
            read_t oldest;
            bit    matched;
            oldest  = pending[reader].pop_front();
            matched = 1'b0;
            foreach (oldest.values[index]) if (rsp_data[reader] === oldest.values[index]) matched = 1'b1;
            if (!matched) fail($sformatf("reader %0d data", reader));
            if (oldest.age < 2) fail($sformatf("reader %0d response timing", reader));
            if (oldest.age > max_latency) max_latency = oldest.age;
          end
          if (rsp_uncorr[reader]) fail("uncorrectable flag");
        end
      end

      // Writes
      for (int link = 0; link < LINKS; link++) begin
        if (rx_wr_valid[link]) begin
          if (rx_wr_ready[link]) begin
            memory[rx_wr_half[link]][rx_wr_slot[link*SW+:SW]]  = rx_wr_data[link*HW+:HW];
            for (int reader = 0; reader < READERS; reader++) begin
              foreach (pending[reader][index]) begin
                if (pending[reader][index].half == rx_wr_half[link] &&
                    pending[reader][index].slot == int'(rx_wr_slot[link*SW+:SW]))
                  pending[reader][index].values.push_back(rx_wr_data[link*HW+:HW]);
              end
            end
            written[rx_wr_half[link]][rx_wr_slot[link*SW+:SW]] = 1'b1;
            if (wait_cycles[link] + 1 > max_wait) max_wait = wait_cycles[link] + 1;
            if (wait_cycles[link] + 1 > `GSF_RX_WRITE_DEADLINE)
              fail($sformatf("link %0d write late", link));
            wait_cycles[link] = 0;
            writes_done++;
            rx_wr_valid[link] <= 1'b0;
          end else begin
            wait_cycles[link]++;
          end
        end
      end

      // Reads, data taken after this cycle's writes
      for (int reader = 0; reader < READERS; reader++) begin
        if (rd_valid[reader]) begin
          if (rd_ready[reader]) begin
            read_t request;
            request.half   = rd_half[reader];
            request.slot   = int'(rd_slot[reader]);
            request.age    = 0;
            request.values = {memory[rd_half[reader]][rd_slot[reader]]};
            pending[reader].push_back(request);
            if (read_wait[reader] + 1 > max_read_wait) max_read_wait = read_wait[reader] + 1;
            read_wait[reader] = 0;
            reads_done++;
            rd_valid[reader] <= 1'b0;
          end else begin
            read_wait[reader]++;
          end
        end
      end

      if (ev_write_late) late_events++;

      // Mode 0: every link writes the same half in the same cycle, aligned
      // cells of 16 cycles. Mode 1: random offers. Readers always busy.
      for (int link = 0; link < LINKS; link++) begin
        if (!rx_wr_valid[link] || rx_wr_ready[link]) begin
          if (mode == 0) begin
            if (cycle % 16 == 8) offer_write(link, 0);
            if (cycle % 16 == 15) offer_write(link, 1);
          end else if (($urandom % 100) < 12) begin
            offer_write(link, $urandom % 2);
          end
        end
      end
      for (int reader = 0; reader < READERS; reader++) begin
        if (!rd_valid[reader] || rd_ready[reader]) offer_read(reader);
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Sequence
  // ----------------------------------------------------------------------------
  initial begin
    failures      = 0;
    cycle         = 0;
    mode          = 1;
    max_wait      = 0;
    max_read_wait = 0;
    writes_done   = 0;
    reads_done    = 0;
    late_events   = 0;
    for (int link = 0; link < LINKS; link++) wait_cycles[link] = 0;
    max_latency   = 0;
    for (int reader = 0; reader < READERS; reader++) begin
      read_wait[reader] = 0;
      rd_slot[reader]   = '0;
    end
    clear_model();
    rst_n       = 1'b0;
    rx_wr_valid = '0;
    rx_wr_slot  = '0;
    rx_wr_half  = '0;
    rx_wr_data  = '0;
    rd_valid    = '0;
    rd_half     = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Fill with random writes, then all links together, then random again
    repeat (40000) @(posedge clk);
    mode = 0;
    repeat (30000) @(posedge clk);

    // Reset in mid-traffic, after which initialization clears the banks
    @(negedge clk);
    clear_model();
    rst_n       = 1'b0;
    rx_wr_valid = '0;
    rd_valid    = '0;
    for (int link = 0; link < LINKS; link++) wait_cycles[link] = 0;
    for (int reader = 0; reader < READERS; reader++) begin
      read_wait[reader] = 0;
      pending[reader].delete();
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (30000) @(posedge clk);
    mode = 1;
    repeat (40000) @(posedge clk);
    mode = 2;
    repeat (50) @(posedge clk);

    if (late_events != 0) fail($sformatf("%0d late write events", late_events));
    if (reads_done < 1000) fail("reads starved");
    $display(
        "tb_ebuf_arb: %0d writes, worst write %0d cycles, %0d reads, worst read wait %0d cycles, worst read latency %0d cycles",
        writes_done, max_wait, reads_done, max_read_wait, max_latency);
    if (failures == 0) $display("TEST PASS tb_ebuf_arb");
    else $display("TEST FAIL tb_ebuf_arb: %0d check(s) failed", failures);
    $finish;
  end

  // ----------------------------------------------------------------------------
  // Watchdog
  // ----------------------------------------------------------------------------
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $display("TEST FAIL tb_ebuf_arb: watchdog");
    $finish;
  end

endmodule
