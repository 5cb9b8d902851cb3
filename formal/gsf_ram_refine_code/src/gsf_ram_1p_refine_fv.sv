// ============================================================================
// gsf_ram_1p_refine_fv.sv
// SECDED single-port core against the error-free core
// ============================================================================
`include "gsf_defs.vh"

module gsf_ram_1p_refine_fv #(
    parameter DEPTH  = 8,
    parameter DATA_W = 19,
    parameter MIRROR = 0,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input wire clk,
    input wire rst_n,

    // Free choices of the environment, shared by both cores
    input wire              env_req,
    input wire              env_we,
    input wire [ADDR_W-1:0] env_addr,
    input wire [DATA_W-1:0] env_wdata,
    input wire              env_scrub,
    input wire [ADDR_W-1:0] env_probe
);

  localparam CODE_W = `GSF_ECC_W(DATA_W);

  // ----------------------------------------------------------------------------
  // Real core
  // ----------------------------------------------------------------------------
  wire              real_rvalid;
  wire [DATA_W-1:0] real_rdata;
  wire              real_rd_err_corr;
  wire              real_rd_err_uncorr;
  wire              real_err_corr;
  wire              real_err_uncorr;
  wire              real_err_repair;

  gsf_ram_1p_core #(
      .DEPTH (DEPTH),
      .DATA_W(DATA_W),
      .MIRROR(MIRROR)
  ) u_real (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (env_req),
      .we           (env_we),
      .addr         (env_addr),
      .wdata        (env_wdata),
      .rvalid       (real_rvalid),
      .rdata        (real_rdata),
      .rd_err_corr  (real_rd_err_corr),
      .rd_err_uncorr(real_rd_err_uncorr),
      .scrub_en     (env_scrub),
      .err_corr     (real_err_corr),
      .err_uncorr   (real_err_uncorr),
      .err_repair   (real_err_repair)
  );

  // ----------------------------------------------------------------------------
  // Abstract core
  // ----------------------------------------------------------------------------
  wire              abstract_rvalid;
  wire [DATA_W-1:0] abstract_rdata;
  wire              abstract_rd_err_corr;
  wire              abstract_rd_err_uncorr;
  wire              abstract_err_corr;
  wire              abstract_err_uncorr;
  wire              abstract_err_repair;

  gsf_ram_1p_core_abstract #(
      .DEPTH (DEPTH),
      .DATA_W(DATA_W),
      .MIRROR(MIRROR)
  ) u_abstract (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (env_req),
      .we           (env_we),
      .addr         (env_addr),
      .wdata        (env_wdata),
      .rvalid       (abstract_rvalid),
      .rdata        (abstract_rdata),
      .rd_err_corr  (abstract_rd_err_corr),
      .rd_err_uncorr(abstract_rd_err_uncorr),
      .scrub_en     (env_scrub),
      .err_corr     (abstract_err_corr),
      .err_uncorr   (abstract_err_uncorr),
      .err_repair   (abstract_err_repair)
  );

  // ----------------------------------------------------------------------------
  // Reset and probed word
  // ----------------------------------------------------------------------------
  // Both cores leave the first cycle in reset. Later resets are free.
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end

  // Reads are compared at one probed address, free at the start and fixed
  // after it. The proof holds for every probe, so for every word, and the
  // induction carries one word whatever the depth.
  reg [ADDR_W-1:0] probe_reg;

  always @(posedge clk) begin
    if (!started_reg) begin
      probe_reg <= env_probe;
    end
  end

  // ----------------------------------------------------------------------------
  // Last array read of the real core
  // ----------------------------------------------------------------------------
  // Every array read, port or scrub, records whether the abstract core
  // holds a written word at that address and which word it is.
  wire              array_read = u_real.sram_en && !u_real.sram_we;
  wire [ADDR_W-1:0] array_addr = u_real.sram_addr;

  reg  [ADDR_W-1:0] read_addr_reg;
  reg               read_written_reg;
  reg  [DATA_W-1:0] read_word_reg;
  reg  [ADDR_W-1:0] pulse_addr_reg;
  reg               pulse_allowed_reg;

  always @(posedge clk) begin
    if (array_read) begin
      read_addr_reg    <= array_addr;
      read_written_reg <= u_abstract.written[array_addr];
      read_word_reg    <= u_abstract.mem[array_addr];
    end
    pulse_addr_reg    <= read_addr_reg;
    pulse_allowed_reg <= u_real.read_reg && !read_written_reg;
  end

  wire [CODE_W-1:0] read_code;

  gsf_secded_enc #(
      .DATA_W(DATA_W)
  ) u_read_enc (
      .data(read_word_reg),
      .code(read_code)
  );

  // ----------------------------------------------------------------------------
  // Code lemma
  // ----------------------------------------------------------------------------
  // The code task proves that the decoded code of a word is that word with
  // no error flag, at every width used here. The lemma is assumed for the
  // word read back, because the solver is slow to find it inside the
  // induction at 86 bits.
  always @(*) begin
    if (u_real.code0 == read_code) begin
      assume ((u_real.data0 == read_word_reg) && !u_real.single0 && !u_real.double0);
    end
    if (u_real.code1 == read_code) begin
      assume ((u_real.data1 == read_word_reg) && !u_real.single1 && !u_real.double1);
    end
  end

  // ----------------------------------------------------------------------------
  // Refinement
  // ----------------------------------------------------------------------------
  wire probe_read = read_addr_reg == probe_reg;
  wire abstract_valid_read = abstract_rvalid && u_abstract.read_written_reg && probe_read;
  wire prop_rvalid = real_rvalid == abstract_rvalid;
  wire prop_rdata = !abstract_valid_read || (real_rdata == abstract_rdata);
  wire prop_rd_err = !abstract_valid_read || (!real_rd_err_corr && !real_rd_err_uncorr);
  wire real_pulse = real_err_corr || real_err_uncorr || real_err_repair;
  wire prop_err = !(real_pulse && (pulse_addr_reg == probe_reg)) || pulse_allowed_reg;

  // ----------------------------------------------------------------------------
  // Invariants
  // ----------------------------------------------------------------------------
  wire [CODE_W-1:0] probe_code;
  wire [CODE_W-1:0] probe_copy1;

  gsf_secded_enc #(
      .DATA_W(DATA_W)
  ) u_probe_enc (
      .data(u_abstract.mem[probe_reg]),
      .code(probe_code)
  );

  generate
    if (MIRROR != 0) begin : gen_mirror
      assign probe_copy1 = u_real.gen_mirror.u_copy1.u_model.mem[probe_reg];
    end else begin : gen_single
      assign probe_copy1 = probe_code;
    end
  endgenerate

  // The probed word, once written, holds the code of the abstract word in
  // each copy, and no write-back is pending for it
  wire probe_written = u_abstract.written[probe_reg];
  wire prop_store = !probe_written ||
                    ((u_real.u_copy0.u_model.mem[probe_reg] == probe_code) &&
                     (probe_copy1 == probe_code));
  wire prop_writeback = !(u_real.wb_pending_reg && (u_real.wb_addr == probe_reg)) ||
                        !probe_written;

  // The last array read matches the real core's own record of it
  wire [CODE_W-1:0] real_code1 = u_real.code1;
  wire prop_read = !u_real.read_reg ||
                   ((read_addr_reg == u_real.read_addr_reg) &&
                    (!probe_read ||
                     ((read_written_reg == probe_written) &&
                      (!read_written_reg ||
                       ((u_real.code0 == read_code) && (real_code1 == read_code))))));
  wire prop_port = !u_real.port_read_reg ||
                   (u_real.read_reg &&
                    (u_abstract.read_written_reg == read_written_reg) &&
                    (u_abstract.read_data_reg == read_word_reg));

  // ----------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------
  always @(*) begin
    if (started_reg) begin
      assert (prop_rvalid);
      assert (prop_rdata);
      assert (prop_rd_err);
      assert (prop_err);
      assert (prop_store);
      assert (prop_writeback);
      assert (prop_read);
      assert (prop_port);
    end
  end

endmodule
