// ============================================================================
// gsf_tb_pkg.sv
// Testbench constants, CRC functions and payload generator
// ============================================================================
`include "gsf_defs.vh"

package gsf_tb_pkg;

  // ----------------------------------------------------------------------------
  // CRC parameters
  // ----------------------------------------------------------------------------
  localparam logic [15:0] CRC16_POLY_REFLECTED = 16'h8408;
  localparam logic [15:0] CRC16_INIT = `GSF_CRC16_INIT;
  localparam logic [7:0] CRC8_POLY_REFLECTED = 8'hE0;
  localparam logic [7:0] CRC8_INIT = 8'h00;

  // ----------------------------------------------------------------------------
  // Fabric-element counters, one 32-bit field each
  // ----------------------------------------------------------------------------
  localparam int FC_RX_CELL = 0;
  localparam int FC_RX_CRC = 1;
  localparam int FC_RX_SEQ = 2;
  localparam int FC_RX_LCW_ERR = 3;
  localparam int FC_TX_NEW = 4;
  localparam int FC_TX_REPLAY = 5;
  localparam int FC_TX_RESENT = 6;
  localparam int FC_NAK_TX = 7;
  localparam int FC_NAK_RX = 8;
  localparam int FC_INJ_RX = 9;
  localparam int FC_INJ_TX = 10;
  localparam int FC_NAK_LOST = 11;
  localparam int FC_LINK_UP = 12;
  localparam int FC_FRAMING = 13;
  localparam int FC_RX_CTRL = 14;
  localparam int FC_INJ_LCW = 15;
  localparam int FC_DROPPED = 16;
  localparam int FC_COUNT = 17;
  localparam int FC_W = 32 * FC_COUNT;

  // ----------------------------------------------------------------------------
  // Fabric-element cell hooks, one 64-bit setting each
  // ----------------------------------------------------------------------------
  localparam int HOOK_OFF = 0;
  localparam int HOOK_COUNT = 1;
  localparam int HOOK_DROP = 2;
  localparam int HOOK_DELAY = 3;

  localparam int HOOK_MODE_LSB = 0;
  localparam int HOOK_SOURCE_LSB = 2;
  localparam int HOOK_DEST_LSB = 8;
  localparam int HOOK_CLASS_LSB = 14;
  localparam int HOOK_LAST_BIT = 17;
  localparam int HOOK_TYPE_LSB = 18;
  localparam int HOOK_DELAY_LSB = 32;

  // ----------------------------------------------------------------------------
  // Fabric-element rewrite of mask cells from one source
  // ----------------------------------------------------------------------------
  localparam int MANGLE_OFF = 0;
  localparam int MANGLE_DEST = 1;
  localparam int MANGLE_COUNT = 2;

  localparam int MANGLE_MODE_LSB = 0;
  localparam int MANGLE_SOURCE_LSB = 2;

  function automatic logic [31:0] mangle_build(input int mode, input logic [5:0] source);
    logic [31:0] setting;
    setting = 32'd0;
    setting[MANGLE_MODE_LSB+:2] = 2'(mode);
    setting[MANGLE_SOURCE_LSB+:6] = source;
    return setting;
  endfunction

  // Data cells of one flow, all of them or only last cells
  function automatic logic [63:0] hook_data_build(
      input int mode, input logic [5:0] source, input logic [5:0] dest,
      input logic [2:0] class_index, input logic last_only, input int delay);
    logic [63:0] setting;
    setting = 64'd0;
    setting[HOOK_MODE_LSB+:2] = 2'(mode);
    setting[HOOK_SOURCE_LSB+:6] = source;
    setting[HOOK_DEST_LSB+:6] = dest;
    setting[HOOK_CLASS_LSB+:3] = class_index;
    setting[HOOK_LAST_BIT] = last_only;
    setting[HOOK_DELAY_LSB+:16] = 16'(delay);
    return setting;
  endfunction

  // Control entries of one type and class from one node to another
  function automatic logic [63:0] hook_entry_build(
      input int mode, input logic [5:0] source, input logic [5:0] dest,
      input logic [2:0] class_index, input logic [2:0] entry_type, input int delay);
    logic [63:0] setting;
    setting = 64'd0;
    setting[HOOK_MODE_LSB+:2] = 2'(mode);
    setting[HOOK_SOURCE_LSB+:6] = source;
    setting[HOOK_DEST_LSB+:6] = dest;
    setting[HOOK_CLASS_LSB+:3] = class_index;
    setting[HOOK_TYPE_LSB+:3] = entry_type;
    setting[HOOK_DELAY_LSB+:16] = 16'(delay);
    return setting;
  endfunction

  // ----------------------------------------------------------------------------
  // Control cell match word of the fabric-element model
  // ----------------------------------------------------------------------------
  localparam int CM_COUNT = 0;
  localparam int CM_CLASS = 15;
  localparam int CM_TYPE = 18;
  localparam int CM_DEST = 21;
  localparam int CM_ENABLE = 31;
  localparam logic [2:0] ENTRY_REQUEST = 3'd1;
  localparam logic [2:0] ENTRY_GRANT = 3'd2;
  localparam logic [2:0] CTRL_OPCODE_RESERVED = 3'd6;

  // Entry of a type, class and count in a control cell to one node
  function automatic logic [31:0] ctrl_match_build(input logic [5:0] dest, input logic [2:0] kind,
                                                   input logic [2:0] class_index,
                                                   input logic [14:0] count);
    logic [31:0] match;
    match = 32'd0;
    match[CM_ENABLE] = 1'b1;
    match[CM_DEST+:6] = dest;
    match[CM_TYPE+:3] = kind;
    match[CM_CLASS+:3] = class_index;
    match[CM_COUNT+:15] = count;
    return match;
  endfunction

  // ----------------------------------------------------------------------------
  // CRC-16 over header bytes 1 to 5 and payload bytes 8 to 63 of a cell
  // ----------------------------------------------------------------------------
  function automatic logic [15:0] crc16_byte(input logic [15:0] crc, input logic [7:0] value);
    logic [15:0] next;
    next = crc ^ {8'h00, value};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (next[0]) next = (next >> 1) ^ CRC16_POLY_REFLECTED;
      else next = next >> 1;
    end
    return next;
  endfunction

  function automatic logic [15:0] cell_crc16(input logic [511:0] frame);
    logic [15:0] crc;
    crc = CRC16_INIT;
    for (int byte_index = 1; byte_index < 64; byte_index++) begin
      if (byte_index < 6 || byte_index >= 8) crc = crc16_byte(crc, frame[8*byte_index+:8]);
    end
    return crc;
  endfunction

  function automatic logic cell_crc_ok(input logic [511:0] frame);
    return cell_crc16(frame) == frame[48+:16];
  endfunction

  function automatic logic [511:0] cell_seal(input logic [511:0] frame);
    logic [511:0] sealed;
    sealed = frame;
    sealed[48+:16] = cell_crc16(frame);
    return sealed;
  endfunction

  // ----------------------------------------------------------------------------
  // CRC-8 over bits 23:0 of a link control word, bit 0 first
  // ----------------------------------------------------------------------------
  function automatic logic [7:0] lcw_crc8(input logic [23:0] body);
    logic [7:0] crc;
    crc = CRC8_INIT;
    for (int bit_index = 0; bit_index < 24; bit_index++) begin
      if (crc[0] ^ body[bit_index]) crc = (crc >> 1) ^ CRC8_POLY_REFLECTED;
      else crc = crc >> 1;
    end
    return crc;
  endfunction

  function automatic logic [31:0] lcw_build(input logic [5:0] ack, input logic nak,
                                            input logic [5:0] limit);
    logic [23:0] body;
    body = 24'd0;
    body[7:0] = `GSF_K_LCW;
    body[`GSF_LCW_ACK_LSB+:6] = ack;
    body[`GSF_LCW_NAK_BIT] = nak;
    body[`GSF_LCW_LIMIT_LSB+:6] = limit;
    return {lcw_crc8(body), body};
  endfunction

  function automatic logic [31:0] idle_build(input logic [1:0] state, input logic [5:0] node,
                                             input logic [2:0] plane);
    logic [31:0] word;
    word = 32'd0;
    word[7:0] = `GSF_K_IDLE;
    word[`GSF_IDLE_STATE_LSB+:2] = state;
    word[`GSF_IDLE_NODE_LSB+:6] = node;
    word[`GSF_IDLE_PLANE_LSB+:3] = plane;
    return word;
  endfunction

  // ----------------------------------------------------------------------------
  // Packet CRC-32 (reflected Ethernet polynomial)
  // ----------------------------------------------------------------------------
  function automatic logic [31:0] crc32_byte(input logic [31:0] crc, input logic [7:0] value);
    logic [31:0] next;
    next = crc ^ {24'd0, value};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (next[0]) next = (next >> 1) ^ 32'hEDB8_8320;
      else next = next >> 1;
    end
    return next;
  endfunction

  // ----------------------------------------------------------------------------
  // Packet payload: the first bytes carry the packet number and length
  // ----------------------------------------------------------------------------
  function automatic logic [7:0] payload_byte(input int packet, input int length, input int index,
                                              input int seed);
    logic [31:0] mix;
    if (index < 4) return 8'(packet >> (8 * index));
    if (index < 6) return 8'(length >> (8 * (index - 4)));
    mix = 32'(packet) * 32'h9E37_79B1 ^ 32'(index) * 32'h85EB_CA6B ^ 32'(seed);
    mix = mix ^ (mix >> 15);
    mix = mix * 32'h2C1B_3C6D;
    mix = mix ^ (mix >> 12);
    return mix[7:0];
  endfunction

  // Xorshift generator, one state per user so that runs repeat
  function automatic logic [31:0] rand_next(input logic [31:0] state);
    logic [31:0] next;
    next = (state == 32'd0) ? 32'h1234_5678 : state;
    next = next ^ (next << 13);
    next = next ^ (next >> 17);
    next = next ^ (next << 5);
    return next;
  endfunction

  // Cells a packet of the given length takes, CRC-32 included
  function automatic int packet_cells(input int length);
    return (length + 4 + `GSF_PAYLOAD_BYTES - 1) / `GSF_PAYLOAD_BYTES;
  endfunction

endpackage
