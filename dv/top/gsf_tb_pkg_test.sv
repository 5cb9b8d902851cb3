// ============================================================================
// gsf_tb_pkg_test.sv
// Testbench CRC functions against the specification examples
// ============================================================================
`include "gsf_defs.vh"

module gsf_tb_pkg_test;

  import gsf_tb_pkg::*;

  int errors;

  task automatic expect_value(input logic [63:0] seen, input logic [63:0] expected,
                              input logic [8*24-1:0] what);
    if (seen !== expected) begin
      errors++;
      $display("pkg_test: %0s is 0x%0h, expected 0x%0h", what, seen, expected);
    end
  endtask

  initial begin
    logic [ 15:0] crc16;
    logic [  7:0] crc8;
    logic [ 31:0] crc32;
    logic [  7:0] packet[68];
    logic [511:0] frame;
    errors = 0;

    // Check values over "123456789"
    crc16  = 16'd0;
    crc8   = 8'd0;
    crc32  = 32'hFFFF_FFFF;
    for (int index = 0; index < 9; index++) begin
      crc16 = crc16_byte(crc16, 8'h31 + 8'(index));
      crc32 = crc32_byte(crc32, 8'h31 + 8'(index));
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (crc8[0] ^ ((8'h31 + 8'(index)) >> bit_index & 8'd1) ? 1'b1 : 1'b0)
          crc8 = (crc8 >> 1) ^ CRC8_POLY_REFLECTED;
        else crc8 = crc8 >> 1;
      end
    end
    expect_value(crc16, 16'h2189, "CRC-16 check value");
    expect_value(crc8, 8'h20, "CRC-8 check value");
    expect_value(crc32 ^ 32'hFFFF_FFFF, 32'hCBF4_3926, "CRC-32 check value");

    // Link control word example
    expect_value(lcw_build(6'd5, 1'b0, 6'd37), 32'h0625_05DC, "LCW example");

    // Two-cell packet example: node 3 to node 5, class 2
    crc32 = 32'hFFFF_FFFF;
    for (int index = 0; index < 64; index++) begin
      packet[index] = 8'(index);
      crc32 = crc32_byte(crc32, packet[index]);
    end
    crc32 = crc32 ^ 32'hFFFF_FFFF;
    expect_value(crc32, 32'h100E_CE8C, "packet CRC-32");
    for (int index = 0; index < 4; index++) packet[64+index] = crc32[8*index+:8];
    crc32 = 32'hFFFF_FFFF;
    for (int index = 0; index < 68; index++) crc32 = crc32_byte(crc32, packet[index]);
    expect_value(crc32, `GSF_CRC32_RESIDUE, "CRC-32 residue");

    for (int cell_index = 0; cell_index < 2; cell_index++) begin
      frame = '0;
      frame[`GSF_HDR_DELIM] = `GSF_K_DATA;
      frame[`GSF_HDR_LSEQ] = 6'(cell_index);
      frame[`GSF_HDR_DEST] = 6'd5;
      frame[`GSF_HDR_SRC] = 6'd3;
      frame[`GSF_HDR_CLASS] = 3'd2;
      frame[`GSF_HDR_FSEQ] = 11'(cell_index);
      frame[40+`GSF_POS_FIRST] = cell_index == 0;
      frame[40+`GSF_POS_LAST] = cell_index == 1;
      frame[`GSF_HDR_BCNT] = cell_index == 0 ? 6'd56 : 6'd12;
      for (int index = 0; index < 56; index++) begin
        if (56 * cell_index + index < 68) frame[64+8*index+:8] = packet[56*cell_index+index];
      end
      frame = cell_seal(frame);
      expect_value(frame[63:0], cell_index == 0 ? 64'h50F1_E100_0831_40FB : 64'hBDD4_3200_2831_41FB,
                   "cell header example");
    end

    if (errors == 0) $display("TEST PASS tb_pkg_selftest");
    else $display("TEST FAIL tb_pkg_selftest: %0d mismatches", errors);
    $finish;
  end

endmodule
