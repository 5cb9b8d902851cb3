// ============================================================================
// gsf_common_binds.sv
// Checker binds for FIFOs and RAM wrappers
// ============================================================================

bind gsf_fifo gsf_fifo_chk #(
    .DEPTH(DEPTH)
) u_gsf_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .full (full),
    .pop  (pop),
    .empty(empty),
    .count(count)
);

bind gsf_ram_1p gsf_ram_chk #(
    .ADDR_W ($clog2(DEPTH)),
    .LATENCY(1 + READ_REG)
) u_gsf_ram_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .rd_req (req && !we),
    .rd_addr(addr),
    .wr_req (req && we),
    .wr_addr(addr),
    .rvalid (rvalid)
);

bind gsf_ram_mirror_1p gsf_ram_chk #(
    .ADDR_W($clog2(DEPTH))
) u_gsf_ram_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .rd_req (req && !we),
    .rd_addr(addr),
    .wr_req (req && we),
    .wr_addr(addr),
    .rvalid (rvalid)
);

bind gsf_ram_2p gsf_ram_chk #(
    .ADDR_W($clog2(DEPTH))
) u_gsf_ram_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .rd_req (rd_req),
    .rd_addr(rd_addr),
    .wr_req (wr_req),
    .wr_addr(wr_addr),
    .rvalid (rvalid)
);

bind gsf_ram_mirror_2p gsf_ram_chk #(
    .ADDR_W($clog2(DEPTH))
) u_gsf_ram_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .rd_req (rd_req),
    .rd_addr(rd_addr),
    .wr_req (wr_req),
    .wr_addr(wr_addr),
    .rvalid (rvalid)
);
