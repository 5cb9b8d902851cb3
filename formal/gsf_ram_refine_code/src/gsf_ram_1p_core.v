// ============================================================================
// gsf_ram_1p_core.v
// Single-port SECDED RAM with scrub, one or two copies
// ============================================================================

`include "gsf_defs.vh"

// With MIRROR set, every word is held in two SECDED copies in separate
// arrays and a read returns whichever copy decodes. Copy 0 is u_copy0 and
// copy 1 is gen_mirror.u_copy1. Error injection goes through the model's
// flip_bit task in either copy.
//
// With READ_REG set, the decoded word of every read is registered, and
// that register is also the word of the write-back. rvalid, rdata and the
// read error flags then come one cycle later, from flops.
//
// READ_CODE registers the stored code word straight off the macro and
// decodes it behind the register, so the macro's slow clock-to-out meets no
// logic on the way to the write-back and the error pulses. The write-back
// is decided a cycle later, from the register, and is written to the
// address of the last read. With READ_REG the same register is the read
// register, and the answer keeps its latency but leaves through the
// decoder. Without it the answer is still decoded straight off the macro,
// for an owner that takes it in the read cycle.
module gsf_ram_1p_core #(
    parameter DEPTH     = 1024,
    parameter DATA_W    = 32,
    parameter MIRROR    = 0,
    parameter READ_REG  = 0,
    parameter READ_CODE = 0
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     req,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [       DATA_W-1:0] wdata,
    output wire                     rvalid,
    output wire [       DATA_W-1:0] rdata,
    output wire                     rd_err_corr,
    output wire                     rd_err_uncorr,
    input  wire                     scrub_en,
    output reg                      err_corr,
    output reg                      err_uncorr,
    output reg                      err_repair
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam CODE_W = `GSF_ECC_W(DATA_W);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam CODE_LATE = (READ_CODE != 0);

  // ----------------------------------------------------------------------------
  // Port slot choice
  // ----------------------------------------------------------------------------
  reg               wb_pending_reg;
  reg  [ADDR_W-1:0] scrub_addr_reg;
  wire [ADDR_W-1:0] wb_addr;
  wire [DATA_W-1:0] wb_data;

  // Port access first, then a pending write-back, then a scrub read
  wire              scrub_hold;
  wire              wb_go = !req && wb_pending_reg;
  wire              scrub_go = !req && !wb_pending_reg && scrub_en && !scrub_hold;
  wire              port_write = req && we;

  wire              sram_en = req || wb_go || scrub_go;
  wire              sram_we = port_write || wb_go;
  wire [ADDR_W-1:0] sram_addr = req ? addr : wb_go ? wb_addr : scrub_addr_reg;
  wire [DATA_W-1:0] sram_wdata = (req || CODE_LATE) ? wdata : wb_data;
  wire [CODE_W-1:0] port_wcode;
  wire [CODE_W-1:0] sram_wcode;
  wire [CODE_W-1:0] code0;
  wire [CODE_W-1:0] code1;

  gsf_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(sram_wdata),
      .code(port_wcode)
  );

  // ----------------------------------------------------------------------------
  // Storage
  // ----------------------------------------------------------------------------
  gsf_sram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_W)
  ) u_copy0 (
      .clk  (clk),
      .en   (sram_en),
      .we   (sram_we),
      .addr (sram_addr),
      .wdata(sram_wcode),
      .rdata(code0)
  );

  generate
    if (MIRROR != 0) begin : gen_mirror
      gsf_sram_1p #(
          .DEPTH(DEPTH),
          .WIDTH(CODE_W)
      ) u_copy1 (
          .clk  (clk),
          .en   (sram_en),
          .we   (sram_we),
          .addr (sram_addr),
          .wdata(sram_wcode),
          .rdata(code1)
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
  reg [ADDR_W-1:0] read_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_reg      <= 1'b0;
      port_read_reg <= 1'b0;
    end else begin
      read_reg      <= sram_en && !sram_we;
      port_read_reg <= req && !we;
    end
  end

  always @(posedge clk) begin
    if (sram_en && !sram_we) begin
      read_addr_reg <= sram_addr;
    end
  end

  // ----------------------------------------------------------------------------
  // Decode and copy choice
  // ----------------------------------------------------------------------------
  wire [CODE_W-1:0] read_code0;
  wire [CODE_W-1:0] read_code1;
  wire              checked;

  generate
    if (CODE_LATE) begin : gen_code_reg
      reg [CODE_W-1:0] code0_reg;
      reg [CODE_W-1:0] code1_reg;
      reg              checked_reg;

      always @(posedge clk) begin
        if (read_reg) begin
          code0_reg <= code0;
          code1_reg <= code1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          checked_reg <= 1'b0;
        end else begin
          checked_reg <= read_reg;
        end
      end

      assign read_code0 = code0_reg;
      assign read_code1 = code1_reg;
      assign checked    = checked_reg;
    end else begin : gen_code_direct
      assign read_code0 = code0;
      assign read_code1 = code1;
      assign checked    = read_reg;
    end
  endgenerate

  wire [DATA_W-1:0] data0;
  wire [DATA_W-1:0] data1;
  // Only the late write-back uses the corrected code words
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CODE_W-1:0] fixed0;
  wire [CODE_W-1:0] fixed1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire              single0;
  wire              single1;
  wire              double0;
  wire              double1;

  gsf_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec0 (
      .code      (read_code0),
      .data      (data0),
      .code_fixed(fixed0),
      .err_single(single0),
      .err_double(double0)
  );

  gsf_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec1 (
      .code      (read_code1),
      .data      (data1),
      .code_fixed(fixed1),
      .err_single(single1),
      .err_double(double1)
  );

  wire both_bad = double0 && double1;
  wire one_bad = double0 != double1;
  wire any_single = single0 || single1;
  wire needs_fix = !both_bad && (any_single || one_bad);

  wire [DATA_W-1:0] read_data = double0 ? data1 : data0;

  // ----------------------------------------------------------------------------
  // Write-back of corrected words
  // ----------------------------------------------------------------------------
  generate
    if (CODE_LATE) begin : gen_wb_late
      // The word and its address stay where the read left them, in the code
      // register and read_addr_reg, until the next read is issued. A read in
      // the cycle after this one, or a port write to its address, drops the
      // write-back. The scrub therefore skips the two cycles after each
      // read, so that no decode result steers the macro's port.
      reg  keep_reg;

      wire read_issue = sram_en && !sram_we;
      wire port_hit = port_write && (addr == read_addr_reg);

      always @(posedge clk) begin
        if (!rst_n) begin
          keep_reg <= 1'b0;
        end else begin
          keep_reg <= read_reg && !read_issue && !port_hit;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          wb_pending_reg <= 1'b0;
        end else if (read_issue || port_hit || wb_go) begin
          wb_pending_reg <= 1'b0;
        end else if (keep_reg && needs_fix) begin
          wb_pending_reg <= 1'b1;
        end
      end

      // The corrected code word of the copy that decodes is written back
      // as it is, so the write-back does not run through the encoder too
      assign scrub_hold = read_reg || keep_reg;
      assign wb_addr    = read_addr_reg;
      assign wb_data    = read_data;
      assign sram_wcode = req ? port_wcode : (double0 ? fixed1 : fixed0);
    end else begin : gen_wb_early
      reg [ADDR_W-1:0] wb_addr_reg;
      reg [DATA_W-1:0] wb_data_reg;

      // Port reads and scrub reads both schedule write-backs. One is held at
      // a time, and an error found while one is pending is left to the next
      // scrub pass.
      // A port write to the address in this cycle or any later cycle before
      // the write-back makes the corrected word stale, so the write-back is
      // dropped. With READ_REG the holding register is the read register, so
      // every read replaces the pending word. The write-back of the older
      // word is then dropped unless it is made in the same cycle.
      wire wb_set = read_reg && needs_fix && !(port_write && (addr == read_addr_reg));
      wire wb_cancel = port_write && (addr == wb_addr_reg);
      wire wb_take = read_reg && ((READ_REG != 0) || !wb_pending_reg || wb_go);

      always @(posedge clk) begin
        if (!rst_n) begin
          wb_pending_reg <= 1'b0;
        end else if ((READ_REG != 0) && read_reg) begin
          wb_pending_reg <= wb_set;
        end else if (wb_set && (!wb_pending_reg || wb_go)) begin
          wb_pending_reg <= 1'b1;
        end else if (wb_go || wb_cancel) begin
          wb_pending_reg <= 1'b0;
        end
      end

      // The word is taken on every read that finds the holding register
      // free, so its enable does not wait for the decode. It matters only
      // once wb_pending_reg is set.
      always @(posedge clk) begin
        if (wb_take) begin
          wb_addr_reg <= read_addr_reg;
          wb_data_reg <= read_data;
        end
      end

      assign scrub_hold = 1'b0;
      assign wb_addr    = wb_addr_reg;
      assign wb_data    = wb_data_reg;
      assign sram_wcode = port_wcode;
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Read port
  // ----------------------------------------------------------------------------
  generate
    if (CODE_LATE && (READ_REG != 0)) begin : gen_read_code
      reg rvalid_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          rvalid_reg <= 1'b0;
        end else begin
          rvalid_reg <= port_read_reg;
        end
      end

      // The error flags also follow scrub reads and are valid only with
      // rvalid. An owner that times its answers by its own grant leaves
      // rvalid open, and rvalid_reg is then removed.
      assign rvalid        = rvalid_reg;
      assign rdata         = read_data;
      assign rd_err_corr   = checked && needs_fix;
      assign rd_err_uncorr = checked && both_bad;
    end else if (CODE_LATE) begin : gen_read_direct
      wire [DATA_W-1:0] port_data0;
      wire [DATA_W-1:0] port_data1;
      wire              port_single0;
      wire              port_single1;
      wire              port_double0;
      wire              port_double1;

      /* verilator lint_off PINCONNECTEMPTY */
      gsf_secded_dec #(
          .DATA_W(DATA_W)
      ) u_port_dec0 (
          .code      (code0),
          .data      (port_data0),
          .code_fixed(),
          .err_single(port_single0),
          .err_double(port_double0)
      );
      /* verilator lint_on PINCONNECTEMPTY */

      /* verilator lint_off PINCONNECTEMPTY */
      gsf_secded_dec #(
          .DATA_W(DATA_W)
      ) u_port_dec1 (
          .code      (code1),
          .data      (port_data1),
          .code_fixed(),
          .err_single(port_single1),
          .err_double(port_double1)
      );
      /* verilator lint_on PINCONNECTEMPTY */

      wire port_both_bad = port_double0 && port_double1;
      wire port_fix = !port_both_bad && (port_single0 || port_single1 ||
          (port_double0 != port_double1));

      assign rvalid        = port_read_reg;
      assign rdata         = port_double0 ? port_data1 : port_data0;
      assign rd_err_corr   = port_read_reg && port_fix;
      assign rd_err_uncorr = port_read_reg && port_both_bad;
    end else if (READ_REG != 0) begin : gen_read_reg
      reg rvalid_reg;
      reg err_corr_reg;
      reg err_uncorr_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          rvalid_reg     <= 1'b0;
          err_corr_reg   <= 1'b0;
          err_uncorr_reg <= 1'b0;
        end else begin
          rvalid_reg     <= port_read_reg;
          err_corr_reg   <= port_read_reg && needs_fix;
          err_uncorr_reg <= port_read_reg && both_bad;
        end
      end

      assign rvalid        = rvalid_reg;
      assign rdata         = wb_data;
      assign rd_err_corr   = err_corr_reg;
      assign rd_err_uncorr = err_uncorr_reg;
    end else begin : gen_read_comb
      assign rvalid        = port_read_reg;
      assign rdata         = read_data;
      assign rd_err_corr   = port_read_reg && needs_fix;
      assign rd_err_uncorr = port_read_reg && both_bad;
    end
  endgenerate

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
      err_corr   <= checked && any_single;
      err_uncorr <= checked && both_bad;
      err_repair <= checked && one_bad;
    end
  end

endmodule
