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
  localparam HEADER_W = 40;
  localparam PAYLOAD_W = 448;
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
