// ============================================================================
// gsf_regs_map.vh
// Register offsets of the register file
// ============================================================================

// Included inside every module that decodes register addresses, so it has
// no include guard.
localparam [11:0] A_ID              = 12'h000;
localparam [11:0] A_VERSION         = 12'h004;
localparam [11:0] A_BUILD           = 12'h008;
localparam [11:0] A_BUFFERS         = 12'h00C;
localparam [11:0] A_CTRL            = 12'h010;
localparam [11:0] A_NODE_ID         = 12'h014;
localparam [11:0] A_STATUS          = 12'h018;
localparam [11:0] A_PEER_PRESENT_LO = 12'h020;
localparam [11:0] A_PEER_PRESENT_HI = 12'h024;
localparam [11:0] A_PEER_RESYNC_LO  = 12'h028;
localparam [11:0] A_PEER_RESYNC_HI  = 12'h02C;
localparam [11:0] A_IBUF_FREE       = 12'h030;
localparam [11:0] A_EBUF_FREE       = 12'h034;
localparam [11:0] A_EBUF_UNRESERVED = 12'h038;
localparam [11:0] A_LINK_ENABLE     = 12'h040;
localparam [11:0] A_LINK_STATUS     = 12'h060;
localparam [11:0] A_LINK_STATUS_END = 12'h074;
localparam [11:0] A_INT_STATUS      = 12'h080;
localparam [11:0] A_INT_ENABLE      = 12'h084;
localparam [11:0] A_STRICT_LEVEL    = 12'h0A0;
localparam [11:0] A_QUANTUM0        = 12'h0A4;
localparam [11:0] A_QUANTUM1        = 12'h0A8;
localparam [11:0] A_WEIGHT0         = 12'h0AC;
localparam [11:0] A_WEIGHT1         = 12'h0B0;
localparam [11:0] A_SHAPER_RATE     = 12'h0B4;
localparam [11:0] A_SHAPER_BURST    = 12'h0B8;
localparam [11:0] A_AGE_TIME        = 12'h0C0;
localparam [11:0] A_REFRESH_TIME    = 12'h0C4;
localparam [11:0] A_LOSS_TIMEOUT    = 12'h0C8;
localparam [11:0] A_RESYNC_TIMER    = 12'h0CC;
localparam [11:0] A_CTRL_GAP        = 12'h0D0;
localparam [11:0] A_REPLAY_TIMEOUT  = 12'h0D4;
localparam [11:0] A_ACK_TIMER       = 12'h0D8;
localparam [11:0] A_RX_TIMEOUT      = 12'h0DC;
localparam [11:0] A_REPLAY_LIMIT    = 12'h0E0;
localparam [11:0] A_CRC_WINDOW      = 12'h0E4;
localparam [11:0] A_CRC_THRESHOLD   = 12'h0E8;
localparam [11:0] A_VOQ_SEL         = 12'h100;
localparam [11:0] A_VOQ_DATA        = 12'h104;
localparam [11:0] A_VOQ_OCC         = 12'h108;
localparam [11:0] A_VOQ_CMD         = 12'h10C;
localparam [11:0] A_NODE_CNT        = 12'h400;
localparam [11:0] A_NODE_CNT_END    = 12'h460;
localparam [11:0] A_LINK_CNT        = 12'h500;
localparam [11:0] A_LINK_CNT_END    = 12'h67C;
localparam [11:0] A_ECC_CNT         = 12'h700;
localparam [11:0] A_ECC_CNT_END     = 12'h75C;
