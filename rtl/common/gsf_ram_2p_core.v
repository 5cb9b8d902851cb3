// ============================================================================
// gsf_ram_2p_core.v
// Two-port SECDED RAM with scrub, one or two copies
// ============================================================================

`include "gsf_defs.vh"

// With MIRROR set, every word is held in two SECDED copies in separate
// arrays and a read returns whichever copy decodes. Copy 0 is u_copy0 and
// copy 1 is gen_mirror.u_copy1.
//
// A port read of the address the port writes in the same cycle returns
// unreliable data, as the macros have no conflict handling. The wrapper
// never creates such a conflict itself: scrub reads skip the address being
// written and write-backs wait while their address is being read.
module gsf_ram_2p_core #(
    parameter DEPTH  = 64,
    parameter DATA_W = 32,
    parameter MIRROR = 0
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     rd_req,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire                     rvalid,
    output wire [       DATA_W-1:0] rdata,
    output wire                     rd_err_corr,
    output wire                     rd_err_uncorr,
    input  wire                     wr_req,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [       DATA_W-1:0] wr_data,
    input  wire                     scrub_en,
    output reg                      err_corr,
    output reg                      err_uncorr,
    output reg                      err_repair
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam CODE_W = `GSF_ECC_W(DATA_W);
  localparam integer LAST_INDEX = DEPTH - 1;

  // ----------------------------------------------------------------------------
  // Port slot choice
  // ----------------------------------------------------------------------------
  reg wb_pending_reg;
  reg [ADDR_W-1:0] wb_addr_reg;
  reg [DATA_W-1:0] wb_data_reg;
  reg [ADDR_W-1:0] scrub_addr_reg;

  // Read slot: port read, else scrub read
  wire scrub_go = !rd_req && scrub_en && !(wr_req && (wr_addr == scrub_addr_reg));
  wire sram_rd_en = rd_req || scrub_go;
  wire [ADDR_W-1:0] sram_rd_addr = rd_req ? rd_addr : scrub_addr_reg;

  // Write slot: port write, else pending write-back
  wire wb_go = !wr_req && wb_pending_reg && !(sram_rd_en && (sram_rd_addr == wb_addr_reg));
  wire sram_wr_en = wr_req || wb_go;
  wire [ADDR_W-1:0] sram_wr_addr = wr_req ? wr_addr : wb_addr_reg;
  wire [DATA_W-1:0] sram_wr_data = wr_req ? wr_data : wb_data_reg;
  wire [CODE_W-1:0] sram_wr_code;
  wire [CODE_W-1:0] code0;
  wire [CODE_W-1:0] code1;

  gsf_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(sram_wr_data),
      .code(sram_wr_code)
  );

  // ----------------------------------------------------------------------------
  // Storage
  // ----------------------------------------------------------------------------
  gsf_sram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_W)
  ) u_copy0 (
      .clk    (clk),
      .rd_en  (sram_rd_en),
      .rd_addr(sram_rd_addr),
      .rd_data(code0),
      .wr_en  (sram_wr_en),
      .wr_addr(sram_wr_addr),
      .wr_data(sram_wr_code)
  );

  generate
    if (MIRROR != 0) begin : gen_mirror
      gsf_sram_2p #(
          .DEPTH(DEPTH),
          .WIDTH(CODE_W)
      ) u_copy1 (
          .clk    (clk),
          .rd_en  (sram_rd_en),
          .rd_addr(sram_rd_addr),
          .rd_data(code1),
          .wr_en  (sram_wr_en),
          .wr_addr(sram_wr_addr),
          .wr_data(sram_wr_code)
      );
    end else begin : gen_single
      assign code1 = code0;
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Read tracking
  // ----------------------------------------------------------------------------
  reg              read_reg;
  reg              port_read_reg;
  reg              conflict_reg;
  reg [ADDR_W-1:0] read_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_reg      <= 1'b0;
      port_read_reg <= 1'b0;
      conflict_reg  <= 1'b0;
    end else begin
      read_reg      <= sram_rd_en;
      port_read_reg <= rd_req;
      conflict_reg  <= sram_wr_en && (sram_wr_addr == sram_rd_addr);
    end
  end

  always @(posedge clk) begin
    if (sram_rd_en) begin
      read_addr_reg <= sram_rd_addr;
    end
  end

  // ----------------------------------------------------------------------------
  // Decode and copy choice
  // ----------------------------------------------------------------------------
  wire [DATA_W-1:0] data0;
  wire [DATA_W-1:0] data1;
  wire              single0;
  wire              single1;
  wire              double0;
  wire              double1;

  /* verilator lint_off PINCONNECTEMPTY */
  gsf_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec0 (
      .code      (code0),
      .data      (data0),
      .code_fixed(),
      .err_single(single0),
      .err_double(double0)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */
  gsf_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec1 (
      .code      (code1),
      .data      (data1),
      .code_fixed(),
      .err_single(single1),
      .err_double(double1)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire both_bad = double0 && double1;
  wire one_bad = double0 != double1;
  wire any_single = single0 || single1;
  wire needs_fix = !both_bad && (any_single || one_bad);

  assign rvalid        = port_read_reg;
  assign rdata         = double0 ? data1 : data0;
  // A read that met a write to its address returns unreliable data that the
  // owner replaces by forwarding, so it reports no error.
  assign rd_err_corr   = port_read_reg && needs_fix && !conflict_reg;
  assign rd_err_uncorr = port_read_reg && both_bad && !conflict_reg;

  // ----------------------------------------------------------------------------
  // Write-back of corrected words
  // ----------------------------------------------------------------------------
  // Port reads and scrub reads both schedule write-backs. One is held at a
  // time, and an error found while one is pending is left to the next scrub
  // pass.
  // A word read while its address was written is not trusted, and a port
  // write to the address before the write-back makes the corrected word
  // stale. Either way the write-back is dropped.
  wire wb_set = read_reg && needs_fix && !conflict_reg && !(wr_req && (wr_addr == read_addr_reg));
  wire wb_cancel = wr_req && (wr_addr == wb_addr_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_pending_reg <= 1'b0;
    end else if (wb_set && (!wb_pending_reg || wb_go)) begin
      wb_pending_reg <= 1'b1;
    end else if (wb_go || wb_cancel) begin
      wb_pending_reg <= 1'b0;
    end
  end

  // The word is taken on every read that finds the holding register free,
  // so its enable does not wait for the decode. It matters only once
  // wb_pending_reg is set.
  always @(posedge clk) begin
    if (read_reg && (!wb_pending_reg || wb_go)) begin
      wb_addr_reg <= read_addr_reg;
      wb_data_reg <= rdata;
    end
  end

  // ----------------------------------------------------------------------------
  // Scrub walk
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_addr_reg <= {ADDR_W{1'b0}};
    end else if (scrub_go) begin
      if (scrub_addr_reg == LAST_INDEX[ADDR_W-1:0]) begin
        scrub_addr_reg <= {ADDR_W{1'b0}};
      end else begin
        scrub_addr_reg <= scrub_addr_reg + 1'b1;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Error pulses
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      err_corr   <= 1'b0;
      err_uncorr <= 1'b0;
      err_repair <= 1'b0;
    end else begin
      err_corr   <= read_reg && any_single && !conflict_reg;
      err_uncorr <= read_reg && both_bad && !conflict_reg;
      err_repair <= read_reg && one_bad && !conflict_reg;
    end
  end

endmodule
