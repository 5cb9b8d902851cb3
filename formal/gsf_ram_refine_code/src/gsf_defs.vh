// ============================================================================
// gsf_defs.vh
// Shared widths, codes and formats
// ============================================================================
`ifndef GSF_DEFS_VH
`define GSF_DEFS_VH

// ----------------------------------------------------------------------------
// Wire field widths (same in both builds)
// ----------------------------------------------------------------------------
`define GSF_NODE_W          6
`define GSF_CLASS_W         3
`define GSF_FSEQ_W          11
`define GSF_LSEQ_W          6
`define GSF_POS_W           2
`define GSF_BCNT_W          6
`define GSF_CRC16_W         16
`define GSF_CRC32_W         32
`define GSF_PLANE_W         3
`define GSF_MASK_W          6
`define GSF_EPOCH_W         8
`define GSF_COUNT_W         15
`define GSF_SLOT_W          11
`define GSF_LINKS_MAX       6

// ----------------------------------------------------------------------------
// Cell geometry
// ----------------------------------------------------------------------------
`define GSF_CELL_WORDS      16
`define GSF_HDR_WORDS       2
`define GSF_PAYLOAD_BYTES   56
`define GSF_HALF_BYTES      28
`define GSF_HALF_W          224
`define GSF_PAYLOAD_W       448
`define GSF_HDR_W           64
`define GSF_PKT_MIN_BYTES   64
`define GSF_PKT_MAX_BYTES   9216
`define GSF_PKT_MAX_CELLS   165
`define GSF_DEMAND_CAP      192
`define GSF_CREDIT_CELLS    8
`define GSF_WINDOW          64
`define GSF_REPLAY_DEPTH    32
`define GSF_CTRL_SLOTS      32
`define GSF_CTRL_ENTRIES    13
`define GSF_BATCH_CYCLES    64
`define GSF_TX_READ_DEADLINE  7
`define GSF_RX_WRITE_DEADLINE 10
`define GSF_SPRAY_HORIZON   16

// ----------------------------------------------------------------------------
// Link word codes (byte 0, flagged as a control character)
// ----------------------------------------------------------------------------
`define GSF_K_IDLE          8'hBC
`define GSF_K_LCW           8'hDC
`define GSF_K_DATA          8'hFB
`define GSF_K_CTRL          8'h5C

// Idle word: {plane[26:24], node[21:16], state[9:8], K_IDLE[7:0]}
`define GSF_IDLE_STATE_LSB  8
`define GSF_IDLE_STATE_W    2
`define GSF_IDLE_NODE_LSB   16
`define GSF_IDLE_PLANE_LSB  24
`define GSF_TRAIN_RESET     2'd0
`define GSF_TRAIN_LOCKED    2'd1
`define GSF_TRAIN_READY     2'd2

// Link control word: {crc8[31:24], rsvd[23:22], limit[21:16], rsvd[15], nak[14], ack[13:8], K_LCW[7:0]}
// The CRC-8 covers bits 23:0.
`define GSF_LCW_ACK_LSB     8
`define GSF_LCW_NAK_BIT     14
`define GSF_LCW_LIMIT_LSB   16
`define GSF_LCW_CRC_LSB     24

// ----------------------------------------------------------------------------
// Cell header, 64 bits, bit 0 is the first bit of word 0
// ----------------------------------------------------------------------------
`define GSF_HDR_DELIM       7:0
`define GSF_HDR_LSEQ        13:8
`define GSF_HDR_DEST        19:14
`define GSF_HDR_SRC         25:20
`define GSF_HDR_CLASS       28:26
`define GSF_HDR_FSEQ        39:29
`define GSF_HDR_POS         41:40
`define GSF_HDR_BCNT        47:42
`define GSF_HDR_CRC         63:48
`define GSF_HDR_CRC_COVER   47:8

// Position bits
`define GSF_POS_FIRST       0
`define GSF_POS_LAST        1

// Control cell header reuse: class = opcode, flow sequence = plane mask,
// byte count = entry count
`define GSF_OP_NONE         3'd0
`define GSF_OP_RESYNC_REQ   3'd1
`define GSF_OP_FREEZE       3'd2
`define GSF_OP_STATE        3'd3
`define GSF_OP_DONE         3'd4
`define GSF_OP_MASK         3'd5

// ----------------------------------------------------------------------------
// Control cell payload
// ----------------------------------------------------------------------------
// Word 0: {rsvd[31:16], epoch_reverse[15:8], epoch_forward[7:0]}
// epoch_forward belongs to the relation sender -> receiver (owned by the
// receiver), epoch_reverse to receiver -> sender (owned by the sender).
`define GSF_CC_EPOCH_FWD    7:0
`define GSF_CC_EPOCH_REV    15:8

// Entries, words 1 to 13: {type[31:29], class[28:26], body[25:0]}
`define GSF_ENT_TYPE        31:29
`define GSF_ENT_CLASS       28:26
`define GSF_ENT_COUNT       25:11
`define GSF_ENT_SEQ         10:0
`define GSF_ENT_MASK        5:0
`define GSF_ENT_GIVEN       10:0
// State entries only: these overlap the count field, which they do not carry
`define GSF_ENT_INSIDE_BIT  25
`define GSF_ENT_UNUSED      24:16
`define GSF_ENT_UNUSED_W    9
`define GSF_EPOCH_NONE      8'd0

// Word 0 of a state cell: the epoch the sender held before the freeze
`define GSF_CC_HELD_EPOCH   23:16
`define GSF_CC_HELD_BIT     24

`define GSF_ET_EMPTY        3'd0
`define GSF_ET_REQUEST      3'd1
`define GSF_ET_GRANT        3'd2
`define GSF_ET_RETURN       3'd3
`define GSF_ET_MASK_ACK     3'd4
`define GSF_ET_STATE        3'd5
`define GSF_ET_DONE         3'd6
// Used only between the credit units and the peer controller
`define GSF_ET_FREEZE       3'd7

// ----------------------------------------------------------------------------
// Internal descriptors
// ----------------------------------------------------------------------------
// Ingress cell descriptor, scheduler -> spray -> link transmitter
// {ctrl, crc16, bcnt, pos, fseq, class, dest, slot}
`define GSF_ID_SLOT         10:0
`define GSF_ID_DEST         16:11
`define GSF_ID_CLASS        19:17
`define GSF_ID_FSEQ         30:20
`define GSF_ID_POS          32:31
`define GSF_ID_BCNT         38:33
`define GSF_ID_CRC          54:39
`define GSF_ID_CTRL         55
`define GSF_IDESC_W         56

// Egress data descriptor, link receiver -> resequencer
// {bcnt, pos, fseq, class, src, slot}
`define GSF_ED_SLOT         10:0
`define GSF_ED_SRC          16:11
`define GSF_ED_CLASS        19:17
`define GSF_ED_FSEQ         30:20
`define GSF_ED_POS          32:31
`define GSF_ED_BCNT         38:33
`define GSF_EDESC_W         39

// Egress control descriptor, link receiver -> peer controller
// {entries, mask, opcode, src, slot}
`define GSF_EC_SLOT         10:0
`define GSF_EC_SRC          16:11
`define GSF_EC_OP           19:17
`define GSF_EC_MASK         25:20
`define GSF_EC_ENTRIES      29:26
`define GSF_ECDESC_W        30

// Release descriptor, resequencer -> reassembly
// {lost, bcnt, pos, class, src, slot}
`define GSF_RD_SLOT         10:0
`define GSF_RD_SRC          16:11
`define GSF_RD_CLASS        19:17
`define GSF_RD_POS          21:20
`define GSF_RD_BCNT         27:22
`define GSF_RD_LOST         28
`define GSF_RDESC_W         29

// Credit entry between the credit units and the peer controller
// {type, epoch, seq, count, class, peer}
`define GSF_CE_PEER         5:0
`define GSF_CE_CLASS        8:6
`define GSF_CE_COUNT        23:9
`define GSF_CE_SEQ          34:24
`define GSF_CE_EPOCH        42:35
`define GSF_CE_TYPE         45:43
`define GSF_CENT_W          46
// A state entry from the credit table carries the inside-a-packet bit in
// the top count bit, the stamp of the freeze epoch it was read for, and the
// demand not yet used (Dv - Uv), clipped to its entry field. The stamp tells
// epoch 0 and any two neighbouring epochs apart.
`define GSF_CE_INSIDE_BIT   23
`define GSF_CE_STAMP        22:18
`define GSF_CE_STAMP_W      5
`define GSF_CE_UNUSED       17:9
`define GSF_EPOCH_STAMP(e)  {|(e), e[3:0]}
// A FREEZE that repeats a state cell sets the low count bit, so the credit
// table leaves every VOQ that has had its done entry as it is. A FREEZE
// carries the stamp of its epoch in the sequence field.
`define GSF_CE_REPEAT_BIT   9
`define GSF_CE_SEQ_STAMP    28:24

// ----------------------------------------------------------------------------
// Buffer halves and arbiter ports
// ----------------------------------------------------------------------------
`define GSF_HALF_L          1'b0
`define GSF_HALF_R          1'b1

// ----------------------------------------------------------------------------
// Link states
// ----------------------------------------------------------------------------
`define GSF_LINK_DISABLED   3'd0
`define GSF_LINK_TRAINING   3'd1
`define GSF_LINK_UP         3'd2
`define GSF_LINK_DRAINING   3'd3
`define GSF_LINK_DOWN       3'd4

// ----------------------------------------------------------------------------
// SECDED code width: data + Hamming bits + overall parity
// ----------------------------------------------------------------------------
`define GSF_ECC_W(d) \
  ((d) <= 4 ? (d) + 4 : (d) <= 11 ? (d) + 5 : (d) <= 26 ? (d) + 6 : \
   (d) <= 57 ? (d) + 7 : (d) <= 120 ? (d) + 8 : (d) + 9)

// ----------------------------------------------------------------------------
// CRC constants
// ----------------------------------------------------------------------------
`define GSF_CRC32_INIT      32'hFFFF_FFFF
`define GSF_CRC32_XOROUT    32'hFFFF_FFFF
`define GSF_CRC32_RESIDUE   32'hDEBB_20E3
`define GSF_CRC16_INIT      16'h0000

// ----------------------------------------------------------------------------
// Node event vector into the register file, one counter each
// ----------------------------------------------------------------------------
`define GSF_EV_PKT_IN       0
`define GSF_EV_DROP_RUNT    1
`define GSF_EV_DROP_GIANT   2
`define GSF_EV_DROP_REFUSED 3
`define GSF_EV_DROP_NOBUF   4
`define GSF_EV_DROP_DEST    5
`define GSF_EV_PKT_OUT      6
`define GSF_EV_CRC_BAD      7
`define GSF_EV_INCOMPLETE   8
`define GSF_EV_HEADLESS     9
`define GSF_EV_DUPLICATE    10
`define GSF_EV_STALE        11
`define GSF_EV_BEYOND       12
`define GSF_EV_LOST         13
`define GSF_EV_CTRL_TX      14
`define GSF_EV_CTRL_RX      15
`define GSF_EV_STALE_EPOCH  16
`define GSF_EV_RESYNC       17
`define GSF_EV_CTRL_DROP    18
`define GSF_EV_REQUEST      19
`define GSF_EV_RETURN       20
`define GSF_EV_GRANT_LATE   21
`define GSF_EV_GRANT        22
`define GSF_EV_RESERVE_WAIT 23
`define GSF_EV_WRITE_LATE   24
`define GSF_EV_COUNT        25

// Per-link event vector, LINKS groups of these
`define GSF_LEV_CELL_TX     0
`define GSF_LEV_REPLAY      1
`define GSF_LEV_REPLAY_LIM  2
`define GSF_LEV_CELL_LOST   3
`define GSF_LEV_UNDERRUN    4
`define GSF_LEV_CELL_RX     5
`define GSF_LEV_CRC_ERR     6
`define GSF_LEV_SEQ_ERR     7
`define GSF_LEV_NO_SLOT     8
`define GSF_LEV_LCW_ERR     9
`define GSF_LEV_COUNT       10

// ECC event sources, one bit each in the ECC vectors
`define GSF_ECC_VOQ         0
`define GSF_ECC_CREDIT      1
`define GSF_ECC_IBUF        2
`define GSF_ECC_REPLAY      3
`define GSF_ECC_EBUF        4
`define GSF_ECC_RESEQ       5
`define GSF_ECC_REASM       6
`define GSF_ECC_GRANT       7
`define GSF_ECC_COUNT       8

`endif
