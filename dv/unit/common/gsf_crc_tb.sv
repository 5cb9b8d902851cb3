// ============================================================================
// gsf_crc_tb.sv
// Testbench for the CRC-8, CRC-16 and CRC-32 updates
// ============================================================================

module gsf_crc_tb;

  // Check values over the ASCII string "123456789". CRC8_CHECK was computed
  // with a bitwise reflected CRC-8 (polynomial 0x07, init 0, no final XOR)
  // written in Python, apart from this design.
  localparam [31:0] CRC32_CHECK = 32'hCBF43926;
  localparam [15:0] CRC16_CHECK = 16'h2189;
  localparam [7:0] CRC8_CHECK = 8'h20;
  localparam [71:0] CHECK_STRING = {8'h39, 8'h38, 8'h37, 8'h36, 8'h35, 8'h34, 8'h33, 8'h32, 8'h31};

  // LCW with ACK 5, NAK 0 and limit 37 is 0x062505DC
  localparam [23:0] LCW_BODY = 24'h2505DC;
  localparam [7:0] LCW_CRC = 8'h06;

  localparam HEADER_W = 40;
  localparam PAYLOAD_W = 448;
  localparam HALF_W = 224;
  localparam WIDE_W = 512;
  localparam TRIALS = 200;

  // ----------------------------------------------------------------------------
  // Byte-wide and string-wide instances
  // ----------------------------------------------------------------------------
  reg  [31:0] crc32_byte_in;
  reg  [ 7:0] byte_data;
  wire [31:0] crc32_byte_out;
  reg  [15:0] crc16_byte_in;
  wire [15:0] crc16_byte_out;
  reg  [ 7:0] crc8_byte_in;
  wire [ 7:0] crc8_byte_out;
  wire [31:0] crc32_string_out;
  wire [15:0] crc16_string_out;
  wire [ 7:0] crc8_string_out;

  gsf_crc32 #(
      .DATA_W(8)
  ) u_crc32_byte (
      .crc_in (crc32_byte_in),
      .data   (byte_data),
      .crc_out(crc32_byte_out)
  );

  gsf_crc16 #(
      .DATA_W(8)
  ) u_crc16_byte (
      .crc_in (crc16_byte_in),
      .data   (byte_data),
      .crc_out(crc16_byte_out)
  );

  gsf_crc8 #(
      .DATA_W(8)
  ) u_crc8_byte (
      .crc_in (crc8_byte_in),
      .data   (byte_data),
      .crc_out(crc8_byte_out)
  );

  gsf_crc32 #(
      .DATA_W(72)
  ) u_crc32_string (
      .crc_in (32'hFFFFFFFF),
      .data   (CHECK_STRING),
      .crc_out(crc32_string_out)
  );

  gsf_crc16 #(
      .DATA_W(72)
  ) u_crc16_string (
      .crc_in (16'h0000),
      .data   (CHECK_STRING),
      .crc_out(crc16_string_out)
  );

  gsf_crc8 #(
      .DATA_W(72)
  ) u_crc8_string (
      .crc_in (8'h00),
      .data   (CHECK_STRING),
      .crc_out(crc8_string_out)
  );

  wire [7:0] crc8_lcw_out;

  gsf_crc8 #(
      .DATA_W(24)
  ) u_crc8_lcw (
      .crc_in (8'h00),
      .data   (LCW_BODY),
      .crc_out(crc8_lcw_out)
  );

  // ----------------------------------------------------------------------------
  // Widths used in the design, against a bit-serial reference
  // ----------------------------------------------------------------------------
  reg  [      31:0] random_crc32;
  reg  [      15:0] random_crc16;
  reg  [       7:0] random_crc8;
  reg  [      63:0] random_beat;
  reg  [HALF_W-1:0] random_half;
  wire [  32*8-1:0] crc32_lanes;
  wire [      15:0] crc16_half_out;
  wire [       7:0] crc8_word_out;

  genvar lanes;
  generate
    for (lanes = 1; lanes <= 8; lanes = lanes + 1) begin : gen_beat
      gsf_crc32 #(
          .DATA_W(8 * lanes)
      ) u_crc32_beat (
          .crc_in (random_crc32),
          .data   (random_beat[8*lanes-1:0]),
          .crc_out(crc32_lanes[32*(lanes-1)+:32])
      );
    end
  endgenerate

  gsf_crc16 #(
      .DATA_W(HALF_W)
  ) u_crc16_half (
      .crc_in (random_crc16),
      .data   (random_half),
      .crc_out(crc16_half_out)
  );

  gsf_crc8 #(
      .DATA_W(24)
  ) u_crc8_word (
      .crc_in (random_crc8),
      .data   (random_half[23:0]),
      .crc_out(crc8_word_out)
  );

  function [31:0] serial_crc;
    input [31:0] crc_in;
    input [31:0] poly;
    input [WIDE_W-1:0] bits;
    input integer count;
    integer step;
    reg feedback;
    begin
      serial_crc = crc_in;
      for (step = 0; step < count; step = step + 1) begin
        feedback   = serial_crc[0] ^ bits[step];
        serial_crc = serial_crc >> 1;
        if (feedback) begin
          serial_crc = serial_crc ^ poly;
        end
      end
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Cell CRC split into header and payload parts
  // ----------------------------------------------------------------------------
  reg  [ HEADER_W-1:0] header;
  reg  [PAYLOAD_W-1:0] payload;
  wire [         15:0] crc_whole;
  wire [         15:0] crc_header;
  wire [         15:0] crc_payload;
  wire [         15:0] crc_advanced;

  gsf_crc16 #(
      .DATA_W(HEADER_W + PAYLOAD_W)
  ) u_crc16_whole (
      .crc_in (16'h0000),
      .data   ({payload, header}),
      .crc_out(crc_whole)
  );

  gsf_crc16 #(
      .DATA_W(HEADER_W)
  ) u_crc16_header (
      .crc_in (16'h0000),
      .data   (header),
      .crc_out(crc_header)
  );

  gsf_crc16 #(
      .DATA_W(PAYLOAD_W)
  ) u_crc16_payload (
      .crc_in (16'h0000),
      .data   (payload),
      .crc_out(crc_payload)
  );

  gsf_crc16 #(
      .DATA_W(PAYLOAD_W)
  ) u_crc16_advance (
      .crc_in (crc_header),
      .data   ({PAYLOAD_W{1'b0}}),
      .crc_out(crc_advanced)
  );

  // ----------------------------------------------------------------------------
  // Checks
  // ----------------------------------------------------------------------------
  integer failures;
  integer index;
  integer trial;

  task fail;
    input [8*48-1:0] message;
    begin
      failures = failures + 1;
      if (failures <= 10) begin
        $display("ERROR: %0s", message);
      end
    end
  endtask

  initial begin
    #100000;
    $display("TEST FAIL gsf_crc_tb: watchdog");
    $finish;
  end

  initial begin
    failures = 0;

    // Check values, one byte at a time
    crc32_byte_in = 32'hFFFFFFFF;
    crc16_byte_in = 16'h0000;
    crc8_byte_in = 8'h00;
    for (index = 0; index < 9; index = index + 1) begin
      byte_data = CHECK_STRING[index*8+:8];
      #1;
      crc32_byte_in = crc32_byte_out;
      crc16_byte_in = crc16_byte_out;
      crc8_byte_in  = crc8_byte_out;
    end
    if ((crc32_byte_in ^ 32'hFFFFFFFF) !== CRC32_CHECK) fail("CRC-32 check value, bytewise");
    if (crc16_byte_in !== CRC16_CHECK) fail("CRC-16 check value, bytewise");
    if (crc8_byte_in !== CRC8_CHECK) fail("CRC-8 check value, bytewise");

    // Check values, whole string in one step
    #1;
    if ((crc32_string_out ^ 32'hFFFFFFFF) !== CRC32_CHECK) fail("CRC-32 check value, 72 bits");
    if (crc16_string_out !== CRC16_CHECK) fail("CRC-16 check value, 72 bits");
    if (crc8_string_out !== CRC8_CHECK) fail("CRC-8 check value, 72 bits");
    if (crc8_lcw_out !== LCW_CRC) fail("CRC-8 of the example LCW");

    // Random inputs at the widths the design uses
    for (trial = 0; trial < TRIALS; trial = trial + 1) begin
      random_crc32 = $urandom;
      random_crc16 = $urandom;
      random_crc8  = $urandom;
      random_beat  = {$urandom, $urandom};
      for (index = 0; index < HALF_W / 32; index = index + 1) begin
        random_half[index*32+:32] = $urandom;
      end
      #1;
      for (index = 1; index <= 8; index = index + 1) begin
        if (crc32_lanes[32*(index-1)+:32] !== serial_crc(
                random_crc32, 32'hEDB88320, {{(WIDE_W - 64) {1'b0}}, random_beat}, 8 * index
            )) begin
          fail("CRC-32 of a partial beat");
        end
      end
      if (crc16_half_out !== serial_crc(
              {16'd0, random_crc16}, 32'h8408, {{(WIDE_W - HALF_W) {1'b0}}, random_half}, HALF_W
          )) begin
        fail("CRC-16 of a half cell");
      end
      if (crc8_word_out !== serial_crc(
              {24'd0, random_crc8}, 32'hE0, {{(WIDE_W - HALF_W) {1'b0}}, random_half}, 24
          )) begin
        fail("CRC-8 of a word");
      end
    end

    // Header and payload contributions combine by XOR
    for (trial = 0; trial < TRIALS; trial = trial + 1) begin
      header = {$urandom, $urandom};
      for (index = 0; index < PAYLOAD_W / 32; index = index + 1) begin
        payload[index*32+:32] = $urandom;
      end
      #1;
      if (crc_whole !== (crc_advanced ^ crc_payload)) fail("CRC-16 header and payload split");
    end

    if (failures == 0) begin
      $display("TEST PASS gsf_crc_tb");
    end else begin
      $display("TEST FAIL gsf_crc_tb: %0d check(s) failed", failures);
    end
    $finish;
  end

endmodule
