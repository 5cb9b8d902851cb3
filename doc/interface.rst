====================================
Garryowen-SF Interface Specification
====================================

1 Overview
==========

Garryowen-SF connects one packet port to a cell fabric of independent
planes. Every node has one link per plane, and link n of every node runs to
fabric element n, which switches each cell to its destination node on the
same plane. The ingress cuts packets into 64-byte cells, queues them per
destination and class, and sprays the cells of one flow over every usable
plane. The egress puts the cells of each flow back in order, reassembles and
checks the packets, and sends them out. A cell leaves its source only
against an end-to-end credit that the destination granted out of its own
free buffer space, so a fabric element never holds a cell that its
destination can't take.

A flow is one (source node, destination node, class). The ingress keeps one
virtual output queue (VOQ) per (destination, class), with index
destination * CLASSES + class. The egress keeps one resequencing window and
one reassembly context per (source, class), with index
source * CLASSES + class.

1.1 Builds
----------

Two builds of one top level (``gsf_top``) are shipped, ``gsf_top_small``
and ``gsf_top_large``, with the parameters in this table. Wire formats and
the register map are the same in both.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Parameter
     - Small
     - Large
     - Top-level parameter
   * - Nodes (destinations and sources)
     - 16
     - 64
     - ``NODES``
   * - Classes
     - 4
     - 8
     - ``CLASSES``
   * - VOQs, egress flows
     - 64
     - 512
     - NODES * CLASSES
   * - Links (planes)
     - 4
     - 6
     - ``LINKS``
   * - Ingress buffer, cells
     - 1,024
     - 2,048
     - ``IBUF_CELLS``
   * - Egress buffer, cells
     - 1,024
     - 2,048
     - ``EBUF_CELLS``
   * - Data slots per buffer (buffer less the 32-slot control pool)
     - 992
     - 2,016
     -

1.2 Clock and reset
-------------------

The block has one clock, ``clk``, at 64 MHz, and every port is synchronous
to its rising edge. The PCS delivers its words already retimed to ``clk``,
so there is no clock crossing. There is one synchronous active-low reset,
``rst_n`` (section 10).

1.3 Limits
----------

The limits that verification needs are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Quantity
     - Value
   * - Packet length
     - 64 to 9,216 bytes
   * - Cell payload
     - 56 bytes
   * - Cells per packet, including the 4-byte CRC-32
     - ceil((L + 4) / 56), 2 to 165
   * - Demand beyond cells granted, per VOQ
     - at most 192 cells
   * - Credit unit
     - 8 cells
   * - Resequencing window
     - 64 sequences per flow
   * - Flow sequence, link sequence
     - 11 bits, 6 bits
   * - Unacknowledged cells per link
     - at most 32
   * - Entries per control cell
     - at most 13
   * - Count fields
     - 15 bits, cumulative within an epoch
   * - Epoch
     - 8 bits, values 1 to 255, 0 means none

2 Ports
=======

2.1 Clock, reset and interrupt
------------------------------

The global signals are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 64 MHz
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``irq``
     - out
     - 1
     - Interrupt, level, active high (section 9.8)

2.2 Packet input
----------------

The packet input is an AXI4-Stream slave with the signals in this table.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_axis_tvalid``
     - in
     - 1
     - Beat valid
   * - ``s_axis_tready``
     - out
     - 1
     - Beat accepted when high together with ``s_axis_tvalid``
   * - ``s_axis_tdata``
     - in
     - 64
     - Packet bytes, byte k of the beat in bits 8k + 7 to 8k, byte 0 first
   * - ``s_axis_tkeep``
     - in
     - 8
     - Byte k valid when bit k is set
   * - ``s_axis_tlast``
     - in
     - 1
     - Last beat of the packet
   * - ``s_axis_tdest``
     - in
     - 6
     - Destination node
   * - ``s_axis_tuser``
     - in
     - 3
     - Class

A packet is the sequence of accepted beats up to and including the one with
``s_axis_tlast`` set. ``s_axis_tdest`` and ``s_axis_tuser`` are sampled on
the first beat of a packet and ignored on the others. ``s_axis_tkeep`` must
be contiguous from bit 0 on every beat, and all ones on every beat except
the last. The packet length L is the number of bytes with their keep bit
set. Other ``s_axis_tkeep`` patterns are not supported.

A packet whose ``s_axis_tdest`` is not below NODES or whose ``s_axis_tuser``
is not below CLASSES is dropped whole and counted as ``DROP_DEST``. The
other drop causes are given in section 6.3. A dropped packet is still
accepted beat by beat, so ``s_axis_tready`` never waits for the end of a
dropped packet. ``s_axis_tready`` is low during reset and initialization,
and while ``CTRL.ENABLE`` is 0 outside a packet. It can also be low for
single cycles of internal backpressure, and the source must hold the beat
as AXI4-Stream requires. ``s_axis_tready`` is driven from a register and
takes a write to ``CTRL.ENABLE`` into account in the cycle after the access
phase. Beats are taken into a two-beat input buffer, and the segmenter
works on each one at least a cycle after it was accepted.

2.3 Packet output
-----------------

The packet output is an AXI4-Stream master with the signals in this table.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_axis_tvalid``
     - out
     - 1
     - Beat valid
   * - ``m_axis_tready``
     - in
     - 1
     - Beat taken when high together with ``m_axis_tvalid``
   * - ``m_axis_tdata``
     - out
     - 64
     - Packet bytes, same byte order as the input
   * - ``m_axis_tkeep``
     - out
     - 8
     - Contiguous from bit 0, all ones except on the last beat
   * - ``m_axis_tlast``
     - out
     - 1
     - Last beat of the packet
   * - ``m_axis_tid``
     - out
     - 6
     - Source node, constant over the packet
   * - ``m_axis_tuser``
     - out
     - 3
     - Class, constant over the packet

Only packets that passed their CRC-32 check are output, without the CRC
bytes, each one whole and without interleaving. The last beat of a packet of
L bytes has ``m_axis_tkeep`` = 2^(L mod 8) - 1, or 0xFF when L is a multiple
of 8. The output holds its beat while ``m_axis_tready`` is low and never
drops a packet for backpressure. ``m_axis_tvalid`` can be low between beats.
Every output is driven from a flop, and ``m_axis_tready`` reaches only a
two-beat output buffer before its first flop.
Packets of one flow leave in the order in which the source accepted them,
less those dropped or discarded. The order between flows is free.

2.4 Control port
----------------

The control port is an APB4 slave with the signals in this table. Section
9.1 gives the access rules.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_apb_psel``
     - in
     - 1
     - Select
   * - ``s_apb_penable``
     - in
     - 1
     - Access phase
   * - ``s_apb_pwrite``
     - in
     - 1
     - Write when high
   * - ``s_apb_paddr``
     - in
     - 12
     - Byte address
   * - ``s_apb_pwdata``
     - in
     - 32
     - Write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - Write byte strobes
   * - ``s_apb_pprot``
     - in
     - 3
     - Ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - Read data in the cycle that completes a read, zero in every other
       cycle
   * - ``s_apb_pready``
     - out
     - 1
     - High in the cycle that completes an access, low in setup phases,
       wait states, idle cycles and reset
   * - ``s_apb_pslverr``
     - out
     - 1
     - High in the cycle that completes an access to an unmapped address

2.5 Fabric links
----------------

Each link n has the PCS signals in this table, packed at bit n (one-bit
signals) or bits 32n + 31 to 32n (words).

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``pcs_tx_data``
     - out
     - LINKS * 32
     - Transmit word
   * - ``pcs_tx_ctl``
     - out
     - LINKS
     - Byte 0 of the transmit word is a control character
   * - ``pcs_tx_ready``
     - in
     - LINKS
     - The PCS takes the transmit word in this cycle
   * - ``pcs_rx_data``
     - in
     - LINKS * 32
     - Receive word
   * - ``pcs_rx_ctl``
     - in
     - LINKS
     - Byte 0 of the receive word is a control character
   * - ``pcs_rx_valid``
     - in
     - LINKS
     - A receive word is present in this cycle
   * - ``pcs_lane_up``
     - in
     - LINKS
     - The PCS lane is synchronized

Byte 0 of a word is bits 7:0 and goes first on the wire, and byte 3 is bits
31:24. Only byte 0 can be a control character, and the other bytes are
always data. A transmit word is held until a cycle with ``pcs_tx_ready``
high takes it. A receive word is present only in cycles with
``pcs_rx_valid`` high, and the words of one cell need not be in consecutive
cycles on either side.

3 Link formats
==============

3.1 Words
---------

A link carries idle words, link control words and cells. The first word of
each is marked by a control character in byte 0, with the codes in this
table.

.. list-table::
   :header-rows: 1
   :widths: 22 10 10 58

   * - Word
     - Byte 0
     - ctl
     - Use
   * - Idle
     - 0xBC
     - 1
     - Fills every cycle with nothing else to send, carries training
       state and identity
   * - Link control word (LCW)
     - 0xDC
     - 1
     - ACK, NAK and credit limit
   * - Data cell start
     - 0xFB
     - 1
     - Word 0 of a data cell
   * - Control cell start
     - 0x5C
     - 1
     - Word 0 of a control cell
   * - Cell word 1 to 15
     - any
     - 0
     - Rest of the cell

A cell is 16 words. An idle word or an LCW is sent only between cells. A
receiver ignores a word with ctl set and any other code, and a word with
ctl clear outside a cell. A word with ctl set inside a cell ends that cell
as a framing error (section 5.3) and is then taken as a word of its own.

3.2 Idle word
-------------

The idle word has the fields in this table. Bits that are not listed are
sent as zero and ignored on receipt. A received word is a valid idle word
when ctl is set and byte 0 is 0xBC, whatever its other bits hold.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Content
   * - 7:0
     - Code
     - 0xBC
   * - 9:8
     - State
     - Training state: 0 reset, 1 locked, 2 ready (3 is taken as reset)
   * - 21:16
     - Node
     - Sender's ``NODE_ID``
   * - 26:24
     - Plane
     - Sender's plane, which for a node is the link number

3.3 Link control word
---------------------

The LCW has the fields in this table. Bits 15 and 23:22 are sent as zero and
ignored on receipt.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Content
   * - 7:0
     - Code
     - 0xDC
   * - 13:8
     - ACK
     - Next link sequence expected by the sender's receiver. Every
       sequence before it is acknowledged.
   * - 14
     - NAK
     - Resend from the ACK sequence
   * - 21:16
     - Limit
     - Credit limit in link sequence space (section 5.4)
   * - 31:24
     - CRC-8
     - CRC over bits 23:0

The CRC-8 uses the polynomial x^8 + x^2 + x + 1 (0x07) reflected, so bit 0
of the word is shifted in first, with an initial value of zero and no final
XOR. The CRC register bit 0 is placed in word bit 24. Its check value over
the ASCII string "123456789" is 0x20. As an example, an LCW with ACK 5, NAK 0
and limit 37 is 0x0625_05DC. An LCW with a bad CRC-8 is ignored and
counted as ``LCW_ERR``.

3.4 Cell header
---------------

Words 0 and 1 of a cell hold the 64-bit header, bits 31:0 in word 0 and
bits 63:32 in word 1. Words 2 to 15 hold the 56 payload bytes in order, so
payload byte j is byte j mod 4 of word 2 + j / 4 (integer division). The
header fields are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Data cell content
   * - 7:0
     - Delimiter
     - 0xFB data, 0x5C control
   * - 13:8
     - Link sequence
     - Go-back-N sequence on this link
   * - 19:14
     - Destination
     - Node the fabric element routes the cell to
   * - 25:20
     - Source
     - Sending node
   * - 28:26
     - Class
     - Traffic class
   * - 39:29
     - Flow sequence
     - Sequence of the cell within its flow
   * - 40
     - First
     - First cell of the packet
   * - 41
     - Last
     - Last cell of the packet
   * - 47:42
     - Byte count
     - Valid payload bytes, 1 to 56
   * - 63:48
     - CRC-16
     - Over header bits 47:8 and the payload

The CRC-16 uses the polynomial x^16 + x^12 + x^5 + 1 (0x1021) reflected, as
CRC-16/KERMIT, with an initial value of zero and no final XOR. It runs over
header bytes 1 to 5 (bits 15:8 first, then up to bits 47:40) and then the 56
payload bytes in wire order, each byte least significant bit first. The CRC
register bit 0 is placed in header bit 48. Its check value over
"123456789" is 0x2189. A receiver checks the CRC over all 56 payload bytes,
whatever the byte count. The CRC of a cell is the XOR of the CRC of its
header bytes followed by 56 zero bytes and the CRC of its payload alone,
because the CRC is linear and starts from zero.

3.5 Packets in cells
--------------------

The segmenter appends the packet CRC-32 to the L packet bytes and cuts the
L + 4 bytes into ceil((L + 4) / 56) cells. Byte k of the extended packet is
payload byte k - 56c of cell c, counting cells from 0. Every cell but the
last has a byte count of 56, and the last has (L + 4) - 56 * (cells - 1).
The payload bytes of the last cell beyond its byte count are zero. The first
cell has the First bit set and the last cell the Last bit, and no packet has
fewer than two cells.

The packet CRC-32 is the Ethernet CRC: polynomial 0x04C11DB7 reflected, an
initial value of all ones and a final XOR with all ones, over the L packet
bytes. It is appended least significant byte first right after byte L - 1,
and the egress strips it. Over the L + 4 bytes the CRC register before the
final XOR ends at the residue 0xDEBB_20E3. The check value over
"123456789" is 0xCBF4_3926.

The example in this table is a packet of 64 bytes with values 0x00 to 0x3F,
sent from node 3 to node 5 in class 2 with flow sequences 0 and 1 and link
sequences 0 and 1. Its CRC-32 is 0x100E_CE8C, sent as bytes 0x8C, 0xCE, 0x0E,
0x10.

.. list-table::
   :header-rows: 1
   :widths: 10 20 20 50

   * - Cell
     - Byte count
     - Payload
     - Header (bits 63:0)
   * - 0
     - 56
     - packet bytes 0 to 55
     - 0x50F1_E100_0831_40FB
   * - 1
     - 12
     - packet bytes 56 to 63, CRC bytes, 44 zero bytes
     - 0xBDD4_3200_2831_41FB

4 Control cells
===============

4.1 Header
----------

A control cell carries credit entries and resync messages from one node to
one peer. It uses the cell header of section 3.4 with the delimiter 0x5C and
with three fields reused as given in this table.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Control cell content
   * - 28:26
     - Opcode
     - Resync or mask message (section 4.4)
   * - 34:29
     - Plane mask
     - Sender's reachable planes (``STATUS.LOCAL_MASK``), taken when the
       cell is built, so a cell built while no link is up carries zero.
       Bits 39:35 are zero.
   * - 41:40
     - Position
     - Both bits set
   * - 47:42
     - Entry count
     - Number of entries, 0 to 13

4.2 Payload
-----------

The payload is fourteen 32-bit little-endian words, word w being payload
bytes 4w to 4w + 3. Word 0 holds the epochs with the fields in this table.
Words 1 to 13 hold the entries, and the words past the entry count are
zero.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Content
   * - 7:0
     - Forward epoch
     - Sender's copy of the epoch of the relation sender to receiver,
       which the receiver owns
   * - 15:8
     - Reverse epoch
     - Epoch of the relation receiver to sender, which the sender owns
   * - 23:16
     - Held epoch
     - State cell only. The epoch of the relation sender to receiver that
       the sender held before the freeze, zero in other cells.
   * - 24
     - Held
     - State cell only. Set when the sender holds that epoch, clear when it
       was reset and holds none.
   * - 31:25
     - Reserved
     - Zero

The credit relation from source S to destination D has one epoch, owned by
D (section 7.8), and each entry is checked against it. Requests and returns
go from S to D and are checked against the forward epoch, which must equal
D's epoch of S to D. Grants go from D to S and are checked against the
reverse epoch, which must equal S's copy of that same epoch.

4.3 Entries
-----------

Every entry has the type in bits 31:29 and the class in bits 28:26. The
types and their body fields are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 8 14 10 68

   * - Type
     - Name
     - Direction
     - Body
   * - 0
     - Empty
     - any
     - Ignored
   * - 1
     - Request
     - S to D
     - Bits 25:11 cumulative demand in cells. Bits 10:0 next flow sequence
       of the VOQ, the sequence its next dequeued cell will carry.
   * - 2
     - Grant
     - D to S
     - Bits 25:11 cumulative cells granted. Bits 10:0 zero.
   * - 3
     - Return
     - S to D
     - Bits 25:11 the source's cumulative used count after the return
       (cells dequeued plus cells given up). Bits 10:0 the cumulative count
       of cells given up, modulo 2,048.
   * - 4
     - Mask acknowledgement
     - any
     - Bits 5:0 the plane mask being acknowledged. Class zero.
   * - 5
     - State
     - S to D
     - Bit 25 set when the VOQ is inside a packet (a cell of it has been
       dequeued and its last cell has not). Bits 24:16 the demand not yet
       used, Dv - Uv, at most 511. Bits 10:0 the next flow sequence of the
       VOQ.
   * - 6
     - Done
     - D to S
     - Bits 10:0 the next expected sequence (A) of the flow at D.
   * - 7
     - Reserved
     - any
     - Ignored

Entries are processed in order. The fields that a type does not use are
zero. Counts are 15 bits and cumulative within an epoch, and every count
restarts at each new epoch. A receiver keeps the newer of its stored and the
received value, where x is newer than y when (x - y) mod 2^15 is between 1
and 2^14 - 1. A lost or reordered entry is therefore repaired by the next
one, and an old one never lowers a stored count.

4.4 Opcodes
-----------

The opcode acts on the cell before its entries are processed. A cell
carries one opcode. The opcodes waiting for one peer take turns in the
cyclic order done, state, freeze, resync request, mask. After a cell with an
opcode, the next turn for that peer goes to the first waiting opcode that
follows it in this order, wrapping from mask to done. An opcode that is due
again before the others have had their turn, such as a freeze repeated every
``RESYNC_TIMER`` + 1 cycles, therefore waits for them.

Done and state entries count only in a cell of their own opcode. They
travel in sets of one entry per class, and a cell holds at most one set,
whole. A state entry is held back until the state opcode has the turn for
its peer and while the done sequence for that peer runs. A done entry is
held back until the done opcode has the turn and while a state cell is due.
A set also waits while the batch of its peer holds another set, and a batch
without room for the whole set is sent first. A cell that holds done or
state entries carries their opcode.

A message that is due for a peer leaves in one of the next five cells to
that peer, because at most one cell of each other opcode goes first. Peers
are served round-robin, so at most NODES - 1 cells to other peers come
between two cells to a peer with a message due, unless that peer is waiting
for the rest of its done entries. A due message therefore leaves within 5 x
NODES control cells. The opcodes are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 8 16 12 64

   * - Code
     - Name
     - Direction
     - Meaning
   * - 0
     - None
     - any
     - Entries only
   * - 1
     - Resync request
     - S to D
     - Asks D to resync the relation S to D
   * - 2
     - Freeze
     - D to S
     - Step 1 of a resync. The reverse epoch holds D's new epoch, or 0
       when D was reset and has not yet learnt one.
   * - 3
     - State
     - S to D
     - Step 2. The forward epoch echoes the epoch of the freeze being
       answered. The cell holds one state entry per class.
   * - 4
     - Done
     - D to S
     - Step 3. The reverse epoch holds the new epoch. The cell holds one
       done entry per class.
   * - 5
     - Mask
     - any
     - Advertises a changed plane mask and asks for a mask
       acknowledgement
   * - 6, 7
     - Reserved
     -
     - The cell is discarded

4.5 Control cell handling
-------------------------

A node sends control cells only to present peers, and entries for a peer that
is not present are discarded. An entry word read from the batch RAM with an
uncorrectable error is sent as an empty entry, and so is a grant in a cell
that starts after a resync of its relation has started (section 7.8 step 1)
or a grant ahead of the last done entry of a done cell (section 7.8 step 4).
It holds the entries for one peer for up to
``CTRL_GAP`` cycles so that several share a cell, and a cell leaves as soon as
it holds 13 entries. Entries for both directions of a pair go into the same
cell in the order they were made, except that the state set of a state cell
is placed ahead of the other entries of the cell.

While a state set is in the batch of a peer, whole or in part, the other
entries for that peer use only the room that the set does not need. A
request, return or grant that finds no such room makes the cell leave at
once. A state set still partly in the batch stays behind for a later cell,
which it enters whole, so it never holds back the entries of its peer. This
matters while a relation thaws (section 7.8 step 5), when requests and
returns for the peer can come between the state entries of one set. While a
done set is only partly in the batch, the cell waits for the rest of it,
which comes from the done sequence alone, and other entries for that peer
use only the room the set does not need. A cell with an opcode other than 0
does not wait for ``CTRL_GAP``, and a state cell leaves when it holds the
entry of the last class.

No control cell is sent between reset and the first rise of ``CTRL.ENABLE``.
After that, cells are sent whatever the value of ``CTRL.ENABLE``. A freeze
covers every class of the relation. A received control cell is discarded whole and counted as
``CTRL_DROP`` when its source is not below NODES or not present, when its
destination is not the own ``NODE_ID``, when its opcode is reserved, when its
entry count exceeds 13, or when reading it from the egress buffer reports an
uncorrectable error. Every control cell accepted by its link receiver
(section 5.3) is counted as ``CTRL_RX``, and every one handed to a link as
``CTRL_TX``.

A control cell is counted as ``CTRL_TX`` when the spray unit first hands it
to a link, and its request, return and grant entries are counted with it as
``REQUEST``, ``RETURN`` and ``GRANT``. A control cell that the spray unit
discards (section 6.8) is not counted, and neither are its entries. A cell
that a link hands back stays counted once, whether it is placed again or
discarded.

Each link receiver hands its control cells to a queue of its own, and the
peer controller takes cells from the queues round-robin. Received entries
wait for the done sequence of section 7.8 only while it reads the marks of
its peer's flows, never while its done entries wait for room in a batch. A
control cell that finds its queue full is discarded whole, its slot goes
back to the control pool, and it is counted as ``CTRL_RX`` and
``CTRL_DROP``. It is not held in the receiver, because a data cell behind it
would then find no room and be dropped. Nothing is lost for good, because every control cell content is
repaired when a cell is lost. Counts are cumulative and refreshed (sections
4.3 and 7.6), and freeze, state and mask cells are repeated every
``RESYNC_TIMER`` + 1 cycles until answered (section 7.8).

No queue depth can absorb the worst case, since every link can deliver a
control cell in every 16 cycles while the peer controller reads a cell in
two half reads and hands on its entries one a cycle. The depth is instead
the largest that keeps every control slot of the egress within the 32 of
the control pool. A receiver holds up to four (one taken in advance and
three between slot and hand-off) and the peer controller one, so the depth
is (31 / LINKS) - 4 rounded down, which is 3 in the small build and 1 in the
large. A control cell therefore never finds the control pool empty.

The plane mask in the header of every received control cell from a present
peer replaces that peer's mask (section 6.8). A cell with the mask opcode is
answered with a mask acknowledgement entry holding the received mask.

5 Link layer
============

Each direction of a link runs go-back-N with 6-bit link sequences and at
most 32 cells unacknowledged. The fabric element runs the same link layer on
its side, so this section holds for both ends.

5.1 Training
------------

A link trains by exchanging idle words. The local training state starts at
reset when the link enters training. It moves to locked after four
consecutive received words that are valid idle words (section 3.2). Any
other received word restarts that count, and cycles with
``pcs_rx_valid`` low do not. It moves from locked to ready when the last
idle word received reports locked or ready. Within training the local state
never moves back. The link enters up when the local state is ready, the
last idle word received reports ready, and nine transmit words have been
taken by the PCS since the local state became ready, so that at least eight
idle words reporting ready have been sent. The far end
therefore sees ready before any LCW of this end. An LCW that reaches it
while it is still training is ignored and sent again by the 256-cycle rule
of section 5.4, and no cell is sent before the far end's own first LCW has
given credit.

On entry to up, the transmit and receive sequences start from zero, the
credit limit is zero (no cell may be sent), and the receiver sends an LCW at
once. LCWs and cells received outside up and draining are ignored, and an
LCW with a bad CRC-8 is counted as ``LCW_ERR`` only in up and draining.

5.2 Transmitter
---------------

The transmitter keeps the oldest unacknowledged sequence U, the next new
sequence N and the credit limit M. It sends a new cell with sequence N when
(N - U) mod 64 is below 32 and (M - N) mod 64 is between 1 and 32, and then
increments N. Every cell sent is kept in the replay list until it is
acknowledged. Between cells it sends a pending LCW for its receiver, and an
idle word when it has nothing else. A control cell waiting for the link is
sent ahead of a waiting data cell.

An LCW with a good CRC-8 updates the transmitter. Its limit replaces M. Its
ACK value a acknowledges the sequences from U up to a - 1 when
(a - U) mod 64 is not above (N - U) mod 64, and is otherwise ignored. Each
acknowledged cell is removed from the replay list and its ingress slot is
freed. When the NAK bit is set, the transmitter replays from a, and a NAK
with a equal to N starts no replay.

A replay resends the unacknowledged cells from the named sequence up to
N - 1 in order, with their original sequences, headers and payloads read
again from the ingress buffer. It starts at the next cell boundary and
needs no credit, because its sequences are already below the limit. New
cells follow the replay. With cells unacknowledged and no ACK progress for
``REPLAY_TIMEOUT`` cycles, the transmitter replays from U. The replay timer
counts every cycle, including cycles of PCS backpressure, and restarts at
every ACK progress and every replay start. A NAK that arrives during a
replay restarts it from its own ACK value. Each replay is counted as
``REPLAY``. Replays that follow one another without ACK progress are
counted, and reaching ``REPLAY_LIMIT`` of them fails the link.

When a payload half is not read from the ingress buffer in time, the
transmitter sends the word it holds, counts ``UNDERRUN`` once for the cell
and raises the ``UNDERRUN`` interrupt. The far end finds a bad CRC-16 and
the cell is replayed. A draining link sends no new cell, and a descriptor
waiting on it goes back to the spray unit.

5.3 Receiver
------------

The receiver keeps the next expected sequence E. A cell that completes with
a good CRC-16 and link sequence E is accepted, counted as ``CELL_RX``, and E
increments. A cell with a bad CRC-16, or one cut short by a control
character, is counted as ``CRC_ERR``. A cell with a good CRC-16 and another
sequence, a duplicate included, is counted as ``SEQ_ERR``. Both are
dropped and their egress slot is returned. On the first such error the
receiver sends an LCW with NAK set and ACK E, and then drops every cell
until it accepts sequence E again. Later LCWs of that episode carry NAK
clear, so a second error in one episode, or a lost NAK, is recovered by the
far end's replay timeout.

The receiver claims an egress slot at word 0 of a cell, from the data pool
for a data cell and from the control pool for a control cell, and holds it
by word 2. A cell that finds no slot in its pool, and would have been
accepted, is dropped but counted in E as if accepted, so the link does not
stall. It is not counted as ``CELL_RX``, but as ``NO_SLOT``, and it raises
the ``NO_SLOT`` interrupt. A cell whose buffer write misses the ten-cycle
deadline is handled in the same way and also counts ``WRITE_LATE``. A cell
is handed to the resequencer or the peer controller only after both of its
halves are written.

Data slots are taken from a stage of LINKS free slots that the egress fills
from its free FIFO and that all receivers of the node share. A receiver
asks the stage for a slot from a register in the cycle after word 0, and
the stage answers from its own register one cycle later. The answer is
either a slot, which the receiver always takes, or a refusal, after which
the cell runs on as ``NO_SLOT``. A slot leaves the free data slots in the
cycle of the request. When several receivers ask in one cycle, they get
the oldest staged slots in link order, one each. No staged slot is
therefore held by a receiver that has no cell for it. The stage takes one
slot per cycle from the free FIFO while no slot is being returned, and at
least one in two cycles otherwise, so it refills faster than the receivers
can start cells (one per receiver in 16 cycles). Staged slots count as free
data slots. While grants stay within the free data slots (section 7.2), a
granted data cell always finds a staged slot. A data cell is dropped as
``NO_SLOT`` only when it was sent without a grant, when it finds the
hand-off full, or when more slots were taken without a reservation than
section 11.3 allows. A free FIFO entry lost to a double-bit error in both
copies (section 11.3) takes a slot that no reservation holds (section
7.2). Control slots are taken from the
control pool in advance, one for each receiver. A receiver reports the
control slot it used from a register in the cycle after word 0, and the
pool gives it the next one at least two cycles later.

A receiver holds at most three cells between slot and hand-off, so the
resequencer must take each data cell before the third cell behind it
starts. A control cell is offered to the control cell queue of its link in
one cycle only, and when the queue is full it is discarded as given in
section 4.5. A control cell therefore never holds up the cells behind it.
While the resequencer keeps its bound, a data cell is dropped as
``NO_SLOT`` only when the stage holds no slot for it. Cells leave the
hand-off in the order in which they took their slots.

5.4 Acknowledgement and credit
------------------------------

The receiver sends an LCW with NAK clear and ACK E when four cells have been
accepted since its last LCW, when ``ACK_TIMER`` cycles have passed since it
accepted a cell that no LCW has covered yet, and when 256 cycles have passed
since its last LCW. The limit it sends is (E + 32) mod 64, because the
egress buffer has room reserved for every cell the fabric can deliver. A
node therefore never withholds link credit. A fabric element sets its own
limit from its buffer space.

Link credits are a limit in link sequence space, so a replay uses no new
credit and a dropped cell leaks none.

5.5 Link states
---------------

Each link is in one of the states given in this table.

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - Code
     - State
     - Behaviour
   * - 0
     - Disabled
     - Sends idle words in training state reset. Received idle words
       update only the far-end fields of ``LINK_STATUS``.
   * - 1
     - Training
     - Sends idle words with the local training state (section 5.1).
   * - 2
     - Up
     - Carries cells and LCWs. Counts toward the local plane mask and is a
       candidate for spray.
   * - 3
     - Draining
     - Carries LCWs, replays and received cells, sends no new cell, and is
       out of the plane mask and of the spray choice.
   * - 4
     - Down
     - As disabled.

The transmitter and receiver of a link act on its state one cycle after
the state changes, so a cell may start, and a descriptor may be taken, in
the first cycle of draining or down.

The transitions and their causes are given in this table. A link trains
only after ``STATUS.INIT_DONE`` is set. The failure causes are those of
section 5.7.

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - From
     - To
     - Cause
   * - Disabled
     - Training
     - ``LINK_ENABLE`` bit set and ``pcs_lane_up`` high
   * - Training
     - Up
     - Training complete (section 5.1)
   * - Training
     - Disabled
     - ``LINK_ENABLE`` bit cleared
   * - Training
     - Down
     - ``pcs_lane_up`` low
   * - Up
     - Draining
     - ``LINK_ENABLE`` bit cleared (hitless removal)
   * - Up
     - Down
     - A failure cause
   * - Draining
     - Disabled
     - Replay list empty and ``STATUS.MASK_ACKED`` set for
       ``LOSS_TIMEOUT`` consecutive cycles
   * - Draining
     - Down
     - A failure cause
   * - Down
     - Training
     - ``LINK_ENABLE`` bit set, ``pcs_lane_up`` high, and at least 64
       cycles in down
   * - Down
     - Disabled
     - ``LINK_ENABLE`` bit cleared

A failure beats a cleared enable bit in the same cycle. A link that fails
while draining is in down for one cycle, which raises the interrupt,
records the cause and starts the resync, and then goes to disabled because
its enable bit is clear. Setting the enable bit again while a link drains
does not stop the drain. The link finishes draining, goes to disabled and
then trains.

5.6 Removal and re-admission
----------------------------

Clearing the enable bit of an up link removes it without loss. The link
leaves the spray choice at once and its plane leaves the local mask. The
new mask is sent to every present peer with the mask opcode, every
``RESYNC_TIMER`` + 1 cycles until each has acknowledged it, and peers stop
spraying toward this node on that plane. The link keeps receiving, so cells
already in the fabric on that plane still arrive, and it keeps replaying
until its own cells are acknowledged. It is disabled once its replay list has
been empty and every present peer has acknowledged the mask for
``LOSS_TIMEOUT`` consecutive cycles. The count restarts whenever either
condition drops. Setting the bit again trains the link, and on entry
to up its plane rejoins the mask and is advertised in the same way.

5.7 Link failure
----------------

A link fails on the causes in this table, of which only lane loss applies
in training. The cause is recorded in ``LINK_STATUS.CAUSE``, and when
several occur in one cycle the lowest code is recorded.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Cause
     - Condition
   * - 1
     - Lane loss
     - ``pcs_lane_up`` low
   * - 2
     - Receive timeout
     - No received activity for ``RX_TIMEOUT`` cycles in up or draining.
       Activity is a valid idle word, an LCW with a good CRC-8 or a cell
       with a good CRC-16.
   * - 3
     - Replay limit
     - ``REPLAY_LIMIT`` consecutive replays without ACK progress
   * - 4
     - CRC errors
     - ``CRC_THRESHOLD`` CRC errors (``CRC_ERR`` plus ``LCW_ERR``) within one
       window. Windows of ``CRC_WINDOW`` cycles follow one another from the
       entry to up, and the count restarts with each window. A
       ``CRC_ERR`` and an ``LCW_ERR`` in one cycle count as two, and errors
       outside up and draining are not counted.
   * - 5
     - Far end left ready
     - An idle word with a training state other than ready received in up
       or draining

On failure the link enters down and raises its ``LINK_DOWN`` interrupt. Its
transmitter stops at once. Its waiting descriptor, if any, is sprayed again
on another link, or discarded when no up link may carry it (section 6.8).
Every cell on its replay list is freed, and each data cell among them is
counted as ``CELL_LOST``. A cell in progress, one whose buffer reads have
started whether or not a word of it has been sent, is cut, freed with the
replay list and counted as ``CELL_LOST`` when it is a data cell. Its
receiver drops any partial cell. Its plane leaves the local mask, and the
node starts a resync with every present peer in both directions (section
7.8). Every entry to down does so, lane loss in training included.

6 Ingress
=========

6.1 Segmentation
----------------

The segmenter accepts one beat per cycle, with no idle cycle needed between
packets. It computes the packet CRC-32, cuts the extended packet into cells
(section 3.5), and takes one ingress data slot from the free FIFO per cell.
For each cell it writes the payload into the ingress buffer and a link RAM
entry holding the next pointer, position bits, byte count and the CRC-16 of
the payload. The cells of a packet form a private chain until the last beat,
when the whole packet is spliced onto its VOQ in one operation and counted
as ``PKT_IN``. The scheduler sees none of its cells before then.

6.2 Admission
-------------

A packet is admitted at its first beat when the occupancy of its VOQ is
below the VOQ's drop threshold. The occupancy is the number of cells queued
on the VOQ. It includes every packet accepted before this one and not yet
dequeued. Dequeues in the last few cycles before the check may or may not
be seen, so the decision near the threshold is timing dependent. The
packet's own length is not part of the check, so a VOQ can exceed its
threshold by less than one packet.

6.3 Drop causes
---------------

A dropped packet has its chain returned to the free FIFO and increments one
counter. The chains of dropped packets are joined into one list that is
returned a slot at a time, so a dropped packet never holds the input. A
runt that holds a single slot can keep it for the first cell of the next
packet, and a kept slot goes back to the free FIFO within a few cycles when
no packet takes it. The causes are given in this table, in order of
priority.

.. list-table::
   :header-rows: 1
   :widths: 30 30 20

   * - Cause
     - Detected at
     - Counter
   * - Destination or class outside the build
     - First beat
     - ``DROP_DEST``
   * - Length below 64 bytes
     - Last beat
     - ``DROP_RUNT``
   * - Occupancy at or above the threshold
     - First beat
     - ``DROP_REFUSED``
   * - Length above 9,216 bytes
     - Beat that passes byte 9,216
     - ``DROP_GIANT``
   * - No free data slot for a cell
     - Beat that needs the slot
     - ``DROP_NOBUF``

The counter is that of the first row that applies to the packet, except
that between a giant and a missing slot the cause detected first decides.
A runt therefore counts as ``DROP_RUNT`` whatever its admission answer and
its free slots, and the rest of any dropped packet is accepted and
discarded. A packet of one beat asks for no admission check. A refusal or a
missing slot is counted once the packet has passed 64 bytes, and a giant or
a missing slot once the admission answer is an accept, so the counter can
move a few cycles after the beat that decided it. Clearing ``CTRL.ENABLE``
drops nothing, because a packet in progress is completed.

6.4 VOQ lists and request cursor
--------------------------------

Each VOQ is a linked list of cells in the ingress link RAM, with head, tail
and occupancy in the VOQ state RAM. The link RAM entry of a packet's first
cell also holds the packet's cell count and a link to the first cell of the
next packet on the same VOQ.

The credit table keeps per VOQ a request cursor and the first slot of the
VOQ's last queued packet. The cursor is the first slot of the first packet
not yet covered by demand, or an at-end state when every queued packet is
covered. When a packet is queued onto a VOQ whose cursor is at end, the
cursor is set directly to the packet's first slot, no link is written, and
the packet is covered at once when it fits under the demand cap.
Otherwise the link to the new packet is written into the first-cell entry
of the last queued packet. That packet is never yet covered by demand
(otherwise the cursor would be at end), so it has not been sent or freed. In
both cases the new packet becomes the last queued packet. A splice never
writes into another VOQ's list. A cursor read answered after the cursor has
moved is discarded.

6.5 Demand
----------

The credit table keeps per VOQ the cumulative demand Dv, the cumulative
granted count Gv and the cumulative used count Uv (cells dequeued plus cells
given up), all 15-bit counts of section 4.3. The cursor advances one whole
packet at a time, reading that packet's cell count n and next link from its
first-cell entry, as long as Dv + n - Gv is at most 192. Each step adds n to
Dv and moves the cursor to the next packet, or to at end after the last queued
packet. Demand therefore always ends on a packet boundary and is never more
than 192 cells beyond the cells granted, which exceeds the largest packet (165
cells). When Dv moves, a request entry with Dv and the VOQ's next flow
sequence is queued for the destination. A VOQ sends requests only while its
destination is present, not frozen, and has a known epoch.

6.6 Scheduling
--------------

A VOQ is eligible when it holds cells, its balance Gv - Uv is positive, and
its destination is neither frozen by a resync nor unreachable (section 6.8).
One cell is chosen per decision. When an eligible VOQ exists in a class at
or above ``STRICT_LEVEL``, the highest such class is served. Otherwise the
classes below the level are visited round-robin in ascending order, and a
visited class sends up to its quantum of cells while it has an eligible VOQ.
The visit ends when the quantum is spent or the class has no eligible VOQ,
and unused quantum is not carried over. Within a class the destination is
chosen round-robin per cell, starting after the last destination served in
that class.

A VOQ stays eligible while a pick of it is outstanding, but it is not picked
again until that pick is answered (section 12). A visited class whose
eligible VOQs all have a pick outstanding therefore keeps its visit and the
rest of its quantum, and the cycle is lent to the first class after it in
round-robin order that has a VOQ ready to pick and has borrowed fewer than
its quantum minus one cells. Each borrowed cell is taken off the borrower's
next visit, which sends its quantum less the cells borrowed, and at least one
cell. A class with no eligible VOQ owes nothing. Every class in DWRR thus
sends its quantum per round while it stays eligible, and one VOQ per class is
enough for the total dequeue rate. In the same way, a cycle in which every
eligible VOQ of the strict classes has a pick outstanding goes to the class
below that the rules above select.

The scheduler registers the destination states and its configuration before
they reach a pick. A destination that becomes frozen or unreachable in cycle
t can still be picked in cycle t, and not after it. A cell picked for a
destination that is unreachable when it reaches the spray unit is
discarded there (section 6.8). A write to
``CTRL.ENABLE``, ``STRICT_LEVEL`` or ``QUANTUMn`` reaches the picks one cycle
after the other units see it.

A dequeue removes the head cell of the VOQ, adds one to Uv, takes the VOQ's
next flow sequence and hands the cell descriptor to the spray unit. The
dequeue sustains 0.375 cells per cycle in total and 0.25 cells per cycle
from one VOQ, which is the rate of back-to-back 64-byte packets.

6.7 Flow sequences
------------------

Each VOQ has an 11-bit next flow sequence, which is the flow sequence of its
next dequeued cell and increments modulo 2,048 at each dequeue. It is zero
after initialization and is set to the A value of the done message at the
end of each resync (section 7.8).

6.8 Spray
---------

The node keeps per peer the plane mask last received from it in a control cell
header, which holds every plane of the build after initialization. A data cell
for destination d may use a link that is up, has link credit and room in its
replay list, and whose plane is set in d's mask, and d is unreachable when no
link is up with its plane in the mask. A control cell may use any link that is
up and set in its destination's mask, or any link that is up while that mask
is zero.

Each cell goes to the qualifying link that can start it soonest. The start
time counts the rest of the cell in transmission, a waiting control cell and
pending LCWs. Ties are broken round-robin, starting after the link last
chosen. A link does not qualify in the cycle after its receiver takes an
LCW, because its start time is then being updated. A data cell is handed to a link only when that link can start it
within 16 cycles, so a link holds at most one waiting descriptor and queueing
adds at most 16 cycles of skew between links. A descriptor offered to a link
that stops qualifying before taking it is placed again. Control cells are
handed out ahead of data cells. A model need not predict which link a cell
takes, only that the rules of sections 5 and 8 hold.

The spray unit places at most one descriptor per cycle. It has three
sources: control cells, descriptors handed back by links that left up, and
data cells. Each source has a one-entry holding register in front of the
choice. A descriptor that finds no qualifying link while a link that is up
may carry it is held there, and the next descriptor of that source waits
until it is placed. A link that leaves up offers its waiting descriptor
back from the second cycle after it leaves up. The offers of several links
are granted one at a time, round-robin, from a grant registered in the
cycle before, so the spray unit sees a descriptor handed back from the
third cycle.

A descriptor that no up link may carry is discarded when it reaches the
choice, so a held descriptor waits only for a busy link of its own
destination and never holds up another destination. This covers a data
cell whose destination is unreachable and a control cell whose
destination's mask is not zero and holds no up link. A discarded data cell
has its slot returned to the free FIFO and is not counted at the source.
Its flow sequence is never sent, so the egress declares it lost after the
loss timeout (section 8.3) and the credit it used is accounted there. A
discarded control cell has its slot returned to the control pool, and its
content is repaired by the refresh and repeats of section 4.5. While no
link is up at all, a control cell waits instead, so the cells of a resync
started before training ends are not lost. The slots of discards share
the release port of link 0. Link 0 goes first, but a discarded slot that
is already offered keeps the port until it is taken.

6.9 Flush
---------

A flush command (``VOQ_CMD.FLUSH``) takes effect at the first packet
boundary of the VOQ after the VOQ manager has accepted it. When no cell of
the packet at the head of the VOQ has been dequeued, that is at once.
Otherwise the flush is held, and the packet is sent to its end first, so
the egress never holds a packet left open by a flush. While the flush is
held the VOQ is scheduled one cell at a time, at most one cell every five
cycles. The flush takes effect with the dequeue of the packet's last cell.

The flush removes every packet then queued on the VOQ, including packets
queued while it was held, and returns their slots to the free FIFO.
Packets queued after it has taken effect stay. The cursor of the VOQ goes
to at end. If Dv is newer than Uv, the flushed demand Dv - Uv is given up
at once. Uv becomes Dv, Gv is raised to Dv when older, the given-up count
Xv grows by Dv - Uv, and one return entry is sent (section 7.7). A later
grant at or below the new Gv adds no balance (section 7.5).

A flush is accepted within 16 cycles even while an earlier flush is still
being carried out. A flush of a VOQ whose flush is held joins the held one,
and the two take effect together with one return entry.

7 End-to-end credits
====================

All counts in this section are 15-bit cells, cumulative within the epoch
of their relation, and compared in the modular order of section 4.3. "x
newer than y" means that order, and "x - y" is taken modulo 2^15.

7.1 Source accounting
---------------------

The source keeps per VOQ the demand Dv, granted count Gv, used count Uv and
given-up count Xv (cells given up by returns). The balance is Gv - Uv when
Gv is newer than Uv, and zero otherwise. A request carries Dv and is sent
when Dv moves (section 6.5). A grant entry whose count is newer than Gv
replaces Gv. The demand cap of section 6.5 is measured against Gv.

7.2 Egress accounting
---------------------

The egress keeps per flow the demand, reserved, granted and accounted counts
(Df, Rf, Gf, Af), the return point Pf of the last return applied and the
given-up count Xf modulo 2,048. A request whose demand is newer than Df
replaces Df. Af counts the cells of the flow that arrived in its window,
were declared lost, or were given up by returns. The egress holds
Df >= Rf >= Gf and Rf >= Af in modular order at every cycle. Af can pass Gf
for a while, because a return can overtake cells sent before a flush. An
arriving cell is therefore checked against the flow's reservation Rf, not
against Gf.

Unreserved free space is a counter that starts at the number of data slots
when initialization ends and never falls below zero. It is at most the free
egress data slots less the sum over flows of Rf - Af, and equal to it when
no cell is in receipt and the counter has not stopped at zero. This table
gives its change on each event.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Change of unreserved free space
   * - Data cell arrives and is accepted into a window
     - None (one slot fewer, Af + 1)
   * - Cell output, or discarded by reassembly
     - + 1
   * - Sequence declared lost
     - + 1
   * - Return
     - Minus the change of Rf - Af, never the raw returned count (section
       7.7)
   * - Reservation of n cells
     - - n
   * - Cell in receipt, or dropped by a link receiver or the resequencer
     - None
   * - Egress free FIFO entry dropped as uncorrectable in both copies
       (section 11.3)
     - - 1, two cycles after the read that drops it

A reservation never takes the last two slots of unreserved free space, so
the counter is at least 2 after every reservation. These two guard slots
are for the takes that hold no reservation: a free FIFO entry lost in both
copies, and a cell accepted past its flow's reservation. The free slot of
a lost entry is gone in the cycle after the read, and the counter loses it
one cycle later, so a reservation decided in the cycle of the read or in
the next does not see the loss. The sum over flows of Rf - Af stays within
the free data slots in every cycle, and no granted cell is dropped for want
of a slot, as long as at most two such takes occur between a reservation
and the next slot freed (section 11.3 gives the bound). A take that finds the counter at
zero is owed, at most 7 cells, and taken from the next increases, and no
reservation is made while any cell is owed.
``EBUF_UNRESERVED`` reads the counter as the reservation of the next cycle
sees it.

A duplicate, stale or beyond-window cell is never counted in Af, and its
slot goes back to the free FIFO without changing the counter. A cell
accepted into the window of a flow whose Af has reached Rf had no
reservation (a cell sent before a reset of this node). It is not counted in
Af and takes one from unreserved free space, owed when the counter is at
zero, and its output or discard gives it back.

A source that sends data cells without grants is outside this protocol.
After it, ``EBUF_FREE`` and ``EBUF_UNRESERVED`` can stay wrong until reset,
and the egress can then grant cells it has no slot for.

7.3 Reservation
---------------

A flow needs a reservation when Df is newer than Rf. The egress reserves the
whole difference Df - Rf in one step, which is whole packets and at most
192 cells beyond the cells granted, and only when unreserved free space
exceeds it by at least two cells (section 7.2). A difference above 192 cells is reserved as 192. The next flow to
reserve is picked by class, round-robin over the classes with up to
``WEIGHT`` picks per visit (zero counts as one), and then round-robin over
the sources within the class. A class with no flow to reserve at its turn
is skipped. When the picked request does not fit, every other
reservation is held until it fits, and ``RESERVE_WAIT`` is counted once.
Space freed by an update of the grant RAM is counted one cycle after the
space that update takes, so a reservation decided in the cycle after it
sees the smaller value and can wait one cycle longer.
Grants from existing reservations continue meanwhile. Because every packet
that starts has room to finish, reassembly can't fill the buffer with
packets that never complete.

7.4 Grants
----------

A flow can be granted while Gf is older than Rf. A grant entry carries the
new cumulative Gf. Each grant adds whole credits of 8 cells, except that the
last grant of a reservation stops at Rf, so the cells added are
min(8k, Rf - Gf) for k credits. A grant of g cells is issued only when the
span of the flow (the cells present in its window plus Gf - Af) plus g is at
most 64, when the port shaper allows a grant, and when the class has k
credits of weight left in its current visit. A cell is present from its
arrival until a release run has passed it, in whichever epoch that happens,
so cells of the old epoch still owed to release after a done count in the
span of the new one.

One grant entry covers the largest k that these allow, and one grant is
decided at a time. The shaper is a token bucket that adds ``SHAPER_RATE`` /
65,536 cells of tokens per cycle. It allows a grant while it holds at least
8 cells of tokens. A grant takes the tokens it may use (at most 64 cells)
when it is decided and gives back at once the part it did not grant, so it
removes exactly g cells. When ``SHAPER_BURST`` is below 8 (zero counts as
one), the shaper allows a grant with k = 1 while its tokens are not below
zero, and that grant can take them down to 8 cells below zero. The bucket
holds at most ``SHAPER_BURST`` cells of tokens while no flow can be granted,
and ``SHAPER_BURST`` + 8 cells while a flow can be granted and its grant
waits for its turn. No token is dropped while a grant waits, so with flows
kept ready to be granted the cells granted in any interval of T cycles are
within ``SHAPER_BURST`` + 8 cells of T x ``SHAPER_RATE`` / 65,536. A
``SHAPER_RATE`` of zero turns the shaper off.
The classes with a grantable flow are visited round-robin with up to
``WEIGHT`` credits per visit, where a short last grant counts as one credit,
and within a class the sources are visited round-robin. Each grant entry sent,
refreshes included, is counted as ``GRANT``. The span rule keeps every granted
cell's sequence inside the window when it arrives, so no cell is dropped
beyond the window in correct operation.

7.5 Grant receipt
-----------------

A source accepts a grant entry when the reverse epoch matches its copy of the
relation's epoch and it is not frozen toward the sender, or has taken the
done cell of the resync (section 7.8 step 5). A grant for a class that is
still frozen is then ignored and not counted. A grant count newer
than Gv replaces Gv. A grant at or below Gv, as after a flush or a return,
is ignored and adds no balance. The source answers it with its current
request and, when Xv is not zero, its current return, so a lost return is
repaired by the next grant. A grant below Gv is counted as ``GRANT_LATE``.
A grant entry with a wrong epoch is ignored and counted as
``STALE_EPOCH``.

7.6 Refresh
-----------

Requests, returns and grants are repeated so that a lost entry can't stall
a flow. Every ``REFRESH_TIME`` cycles the source examines every VOQ once.
It resends the current request (Dv and next flow sequence) when Dv is newer
than Gv, and the current return when Xv is not zero, whether or not a
request is resent. A lost return with no grant pending is therefore
repaired. A VOQ frozen by a resync sends neither. In the same way the
egress resends the current grant Gf of every flow whose Gf is newer than
Af. Both are idempotent because counts are cumulative. The order of
the examinations within a period is free.

7.7 Aging and returns
---------------------

A VOQ whose balance is positive and which has held no cell for ``AGE_TIME``
cycles since its last dequeue or applied grant returns its balance. The VOQs
are examined in scan passes of 4 * NODES * CLASSES cycles (256 small, 2,048
large). The first pass that finds the VOQ aged takes it out of scheduling,
and the next returns the balance, so the return comes between ``AGE_TIME``
and ``AGE_TIME`` plus three passes after the VOQ went idle. A return
of n cells adds n to Xv and sets Uv to Uv + n, and a flush gives up
Dv - Uv (section 6.9). A return entry carries the new Uv, and Xv modulo
2,048, and is counted as ``RETURN``.

The egress applies a return entry when its used count is newer than Pf. The
cells given up are the received given-up count less Xf, modulo 2,048, and they
are added to Af. The egress then advances Gf to the used count when that is
newer, Rf to Gf when Gf is newer, and Df to Rf when Rf is newer, and stores
the two received counts in Pf and Xf. Unreserved free space changes by the
cells given up less the rise of Rf. After a flush this leaves exactly the
cells still in flight reserved, and the egress never grants the flushed
demand, so no cell is released twice. A grant already in flight for the
flushed VOQ adds no balance at the source.

7.8 Resync
----------

The relation from source S to destination D has an epoch owned by D, with
values 1 to 255 and 0 meaning none. Every request and return carries it as
the forward epoch and every grant as the reverse epoch. Initialization sets
every epoch to none and marks every relation that D owns as reset. No
relation runs in epoch 0, so a credit entry is taken only when its epoch
equals a held epoch other than 0. A resync is triggered at D by any of these
events:

- a failure of one of D's own links (with every present S)
- ``CTRL.ENABLE`` rising at D, including its first rise after reset, or a
  peer becoming present while enabled
- a resync request from S
- a request or return from S whose forward epoch is not D's epoch, while no
  resync with S is in progress

A trigger for a relation already in resync is ignored, and so is a trigger
for a peer that is not present. A source sends a
resync request to every present peer when its own link fails, when
``CTRL.ENABLE`` rises, when a peer becomes present, and when it receives a
grant with a wrong epoch while not frozen, and it repeats the request every
``RESYNC_TIMER`` + 1 cycles until it receives a freeze. No request is sent
to a peer toward which S is frozen and whose done cell it has not yet
taken, because the resync in progress already covers the trigger. Such a
request would be ignored by D and repeated after the done, which would
start one more resync for every trigger that comes during a resync. S also
sends a resync request to D alone when the credit count word of one of its
VOQs toward D reads with an uncorrectable error while S is not frozen toward
D (section 11.1). A resync runs in these steps.

1. D counts ``RESYNC`` and raises the ``RESYNC`` interrupt. When D holds an
   epoch it advances it by one (255 wraps to 1) and takes it as the freeze
   epoch F. When D was reset, F is 0. D stops granting to S (a grant already
   made and not yet in a cell is discarded, and stays counted in Gf),
   ignores every request and return from S (counting them as
   ``STALE_EPOCH``), and sends a freeze with reverse epoch F every
   ``RESYNC_TIMER`` + 1 cycles until it receives a state cell whose forward
   epoch is F. A state cell with any other forward epoch is ignored, and so
   are the state cells that repeat it during the drain.
2. S on a freeze whose epoch is not its own current epoch becomes frozen
   toward D. It stops dequeuing data for D and sets Gv to Uv in every VOQ
   toward D, so no balance remains and the granted cells not yet sent stay
   in the demand not yet used. It stops sending requests and returns to D.
   It answers with a state cell that echoes the freeze epoch, holds its
   held epoch in word 0 (held bit clear when it holds none), and holds one
   state entry per class with the demand not yet used, the inside-a-packet
   bit and the next flow sequence. It repeats the state cell every
   ``RESYNC_TIMER`` + 1 cycles while frozen, echoing the latest freeze, and
   answers a repeated freeze with the state cell again. The state entries of
   a state cell are read while S is frozen with the freeze epoch that the
   cell echoes, after that freeze was taken, so each next flow sequence is
   past every cell dequeued toward D before it. State entries read for
   another freeze epoch, or read while S was not frozen, are not sent. A
   state set not yet in a cell is dropped when S takes a freeze with a new
   epoch or a done that changes its freeze epoch, and when S leaves the
   frozen state. A state cell already being sent when the done is taken
   still leaves, and the done that answers it is ignored.
   A freeze whose epoch equals S's current epoch is a late
   copy and is ignored. Epoch 0 means no epoch and no relation ever runs in
   it, so a freeze with epoch 0 from a reset owner is always answered.
3. When F is 0, D on the state cell sets F to one past the epoch S reported
   (1 when S reported none), sends a freeze with the new F, and repeats
   steps 1 and 2 for it without counting ``RESYNC`` again. The state
   entries of that first cell are not used. A D that was reset takes the
   next flow sequence of each state entry as the flow's A and its mark,
   arms no timers, and until the resync with S is done drops every data
   cell from S at the header without taking a slot.
   Any other D records a mark for each flow of S and arms its loss timer up
   to it. The mark is the reported next sequence when S holds an epoch, and
   A + (Gf - Af), taken when the state entry is handled, when S reported
   none. A class without a state entry in the cell is carried as if S had
   reported no epoch, and gets the mark A + (Gf - Af), taken at the end of
   the cell. D checks every ``RESYNC_TIMER`` + 1 cycles, once at least
   ``LOSS_TIMEOUT`` cycles have passed since it took the state cell, whether
   every flow of S has reached its mark with no cell stored, no timer
   running and no cell or lost marker still to be released to reassembly.
   A flow that is idle short of its mark has its timer armed again up to
   the mark. When every flow has reached its mark D goes on with step 4.
   The drain therefore lasts at least ``LOSS_TIMEOUT`` cycles. When every
   flow of S has reached its mark by the time D checks, D starts step 4 at
   most 2 x ``LOSS_TIMEOUT`` + ``RESYNC_TIMER`` + 7 x CLASSES + 5 cycles
   after the cycle in which it took the state cell. This bound assumes that
   the check is not held up by data cells arriving at the resequencer, by
   request or state entries of another peer or by the check or done
   sequence of another peer, because each of these goes ahead of the check.
4. D carries each flow of S into the new epoch. When S holds an epoch, the
   opening reservation of the flow is the smaller of its Rf - Af at this
   point and the demand not yet used that S reported, and the rest returns
   to unreserved free space. When S reported that the VOQ is not inside a
   packet, D discards the flow's open packet (counted as ``INCOMPLETE``),
   because its last cell was lost. When S reported no epoch, D releases
   Rf - Af to unreserved free space and discards S's open packets (counted
   as ``INCOMPLETE``), and the opening reservation is zero. D sets its
   epoch to F, sets each flow's Df and Rf to its opening reservation and
   Gf, Af, Pf and Xf to zero, clears the reset mark, and sends a done cell
   with reverse epoch F and the A of each class. Grants resume from the
   opening reservation. A grant made before the last done entry is in the
   batch is discarded, and the refresh sends it again. This holds for a
   done cell sent again as a repair too, which is built while the relation
   runs.
5. S on a done cell accepts it only when frozen and its reverse epoch is the
   epoch that ends the resync it answered: the latest freeze epoch, or after
   a freeze with epoch 0 the epoch after the one S reported in its state
   cell (1 when it reported none). S takes that epoch, and for each
   class sets the VOQ's next flow sequence to the A received, sets Dv to
   Dv - Uv (which can exceed 192), sets Gv, Uv and Xv to zero, and leaves
   the frozen state. In the same step it computes its new demand and queues
   its request, before it accepts any grant of the new epoch. A done cell at
   any other time is ignored. Each class leaves the frozen state at its own
   done entry. S stays frozen toward D, repeats the state cell and accepts
   a later done cell of the same epoch until one done cell has held the
   entries of every class. Meanwhile the classes that have left the frozen
   state send and take credit entries, a repeated freeze leaves them running
   and a later done entry for them is ignored. A grant that follows the done
   entries in the same cell belongs to the new epoch and is taken.

D answers a state cell that echoes its current epoch or epoch 0, received
after the done cell, with a done cell of the same epoch again, each entry
holding the flow's A as it then stands, which repairs a lost done cell. A
trigger that comes while a done cell of the relation waits to leave, or is
being built again for a repair, starts the resync once that cell has left,
and no state cell is answered again while the start waits.
``PEER_RESYNC`` shows a peer while either direction with it is in resync.
The drain in step 3 lasts at least the loss timeout, which must exceed the
largest fabric latency of data cells and control entries alike, so no cell
or entry from before the resync arrives after the done cell. The loss timer
rules of section 8.3 apply to the marks.

A VOQ whose count word was lost holds no balance from the read that found
the error until the done cell, and its queued packets leave after it as
after any resync. The read comes from the next operation on the VOQ, a
packet queued on it included, and at the latest from the next scan pass
(section 7.7). Six messages lie on the way: the resync request, the freeze,
the state cell, the done cell, the fresh request and its first grant. Each
reaches its peer within ``LOSS_TIMEOUT`` cycles, and the drain of step 3
adds at most 2 x ``LOSS_TIMEOUT`` + ``RESYNC_TIMER`` + 7 x CLASSES + 5
cycles. With no control cell lost, the VOQ can therefore be dequeued again
within 8 x ``LOSS_TIMEOUT`` + ``RESYNC_TIMER`` + 7 x CLASSES + 5 cycles of
the read. Each lost resync request, freeze or state cell adds up to
``RESYNC_TIMER`` + 1 cycles, and each lost request or grant up to
``REFRESH_TIME`` cycles. Reservation waits for free egress space (section
7.3) are not included.

7.9 Credit table pipeline
-------------------------

Every updater of a credit RAM word enters one read-modify-write pipeline,
with one operation selected per cycle. Stage S0 selects by fixed priority
dequeue, packet and flush events, freeze, grant and done, retry, cursor step
and scan, and presents the read address. Credit entries from the peer
controller wait in a two-entry buffer whose ready depends only on its own
fill, so an entry enters S0 no earlier than the cycle after it is accepted,
and one entry per cycle still flows while S0 takes them. A flush event
first clears the VOQ's balance bit at the transmit scheduler and enters S0
no earlier than the next cycle (section 12). S1 registers the read data. S2
takes the newest copy of the word, searching the S3 register first, then the
two history entries, newest first, and only then the read data, and computes
the new word. S3 writes the word. The history holds what S3 held in the last
two cycles, whether or not it wrote. The read data is never used when a
newer copy matches, because the RAM returns an undefined value for a read of
the word written at the same edge. A count word read with an uncorrectable
error is replaced in S2 by the rebuilt word of section 11.1, which holds one
cell of granted count for the one pick of the VOQ that can already be in the
pipeline, and S3 clears the VOQ's balance bit at the transmit scheduler.
No unit keeps a copy of a credit word across cycles. The priority order is
internal, and only the absence of a lost update is visible.

A freeze is answered one class a cycle, in the order the freezes came, and
every state entry carries a stamp of the freeze epoch it was read for:
whether the epoch is 0, and its low four bits. The peer controller keeps a
state entry only while its relation is frozen and the stamp matches the
freeze epoch in force. The stamp tells an epoch apart from 0 and from the
next epoch. Before an entry arrives, its relation can leave the frozen
state or move to one of these two, and any further move needs a state cell
read after the entry, unless the owner is reset while an older state entry
of the relation is on its way too.

8 Egress
========

8.1 Cell receipt
----------------

A data cell accepted by a link receiver (section 5.3) is handed to the
resequencer with its slot, source, class, flow sequence, position bits and
byte count. A data cell whose source is not below NODES or whose class is
not below CLASSES can't have been granted, so it is dropped, its slot
freed, and it is counted as ``BEYOND``. The destination field of a data
cell is not checked. A control cell is handed to the peer controller, which
reads it from the egress buffer and returns its slot to the control pool.

8.2 Resequencing
----------------

The resequencer keeps per flow the next expected sequence A (11 bits, zero
after initialization) and a window of 64 entries indexed by sequence modulo
64. An entry stays owed from the moment A passes its sequence until a
release run has read it, and the owed start O of a flow is the oldest
sequence whose entry is still owed (A when none is). A data cell with flow
sequence s is handled by d = (s - A) mod 2,048 and by (s - O) mod 2,048 as
given in this table.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - d
     - Outcome
     - Counter
   * - 0, s - O below 64
     - Released at once, A increments
     -
   * - 1 to 63, entry empty, s - O below 64
     - Stored in the window
     -
   * - 1 to 63, entry present
     - Dropped as a duplicate, slot freed
     - ``DUPLICATE``
   * - 0, or 1 to 63 with the entry empty, s - O 64 or more
     - Dropped beyond the window, slot freed, ``BEYOND`` interrupt
     - ``BEYOND``
   * - 64 to 1,023
     - Dropped beyond the window, slot freed, ``BEYOND`` interrupt
     - ``BEYOND``
   * - 1,024 to 2,047
     - Dropped as stale (behind A), slot freed
     - ``STALE``

A cell 64 or more past O would take the entry of a cell that is still to be
released, so it is dropped instead and no stored cell is ever replaced. The
span rule of section 7.4 keeps granted cells below O + 64, so only a source
that breaks the rule reaches this row. O is read in the cycle after the cell
is taken from its receiver, and the release reads an entry a few cycles
before its cell leaves on the release port. Seen from the ports, a cell with
d below 64 and no duplicate is therefore released or stored when s is less
than 64 past the oldest sequence of its flow not yet passed on the release
port (lost markers included). Otherwise it is either released or stored, or
dropped beyond the window.

A stored or released cell is counted in the flow's Af at the egress
scheduler. After A's cell is released, the present entries that follow are
released in sequence order, at most one per cycle, and A moves past each.
A release step, lost markers included, waits while the egress scheduler
has fewer than three free places for the counts of earlier steps, so no
accounting event is lost whatever the mix of flows. Arrivals and a release
run proceed together. A cell is taken from its receiver
within the hand-off bound of section 5.3 whatever the release side is doing,
because the releases owed to a flow are merged into one queue entry per
flow and never wait for room. Release backpressure, loss expiries and
requests from the peer controller therefore never hold up an arrival past
that bound. Cells from several links can reach the
resequencer in one cycle, and the order in which it takes them is free.
Order within a flow comes only from the flow sequences.

The release owed to a flow is one ready queue entry holding the flow and
the start of its run, while the end of the run is kept per flow and moves
with every later run until the entry is taken. The start is also kept per
flow. All three are mirrored words (section 11.3). When a queue word or a
run end is read with an uncorrectable error in both copies, the flow stays
marked as queued, so its later runs join the owed release and can't
overtake it. A repair run then queues the flow again from its kept start
up to its current A, so every cell is released in order and none is lost.
A lost run end is repaired within 16 cycles of the read that found it. A
lost queue word does not name its flow, which is found once every entry
that was in the queue at the error has been taken, at most NODES x CLASSES
entries, and is queued again within 16 cycles after that. Repairs are made
one at a time, and none starts while the flow of a lost queue word is being
found, so a second error waits for the first to be repaired. A repair takes
the next issue slot of the resequencer ahead of the link receivers and the
peer controller, so both bounds hold whatever those ports offer, and each
repair holds those ports back by one slot at most.

8.3 Loss timeout
----------------

A flow has at most one loss timer, which holds an armed sequence and its
arming time. A cell stored with no timer running for its flow arms one with
its own sequence. The timer expires in the first cycle in which
``LOSS_TIMEOUT`` cycles have passed since arming, the difference being
taken over the full 16-bit range. A request to arm a flow whose timer is
running is ignored. A
request whose next flow sequence is between 1 and 1,023 ahead of A, and a
resync mark (section 7.8), arm a timer in the same way when none is running,
which finds a loss at the tail of a burst. When the timer expires, every
sequence from A up to, but not including, the armed sequence that has not
arrived is declared lost, in order, and release continues through the present
entries that follow. A timer whose armed sequence A has already passed
expires without effect. In both cases, if cells remain stored after the
expiry, a new timer is armed at once for the lowest of them.

Each lost sequence counts as ``LOST``, raises the ``LOST`` interrupt, adds
one to the flow's Af, and is passed to reassembly as a lost marker in its
place in sequence order.

8.4 Reassembly
--------------

Reassembly keeps per flow an open packet chain and a discard state, and
handles each released cell or lost marker in order as given in this table.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Input and flow state
     - Outcome
   * - First cell, no open packet
     - Opens a packet
   * - First cell, packet open
     - Discards the open packet (``INCOMPLETE``), opens a new one
   * - Other cell, packet open
     - Appended. A last cell completes the packet.
   * - Other cell, no open packet, not discarding
     - Discarded, counts ``HEADLESS``, starts discarding unless it is a last
       cell
   * - Other cell, discarding
     - Discarded. A last cell ends discarding.
   * - First cell, discarding
     - Ends discarding and opens a packet
   * - Lost marker, packet open
     - Discards the open packet (``INCOMPLETE``), starts discarding
   * - Lost marker, no open packet, not discarding
     - Counts ``INCOMPLETE``, starts discarding
   * - Lost marker, discarding
     - No further count
   * - Resync discard (section 7.8), packet open
     - Discards the open packet (``INCOMPLETE``)
   * - Resync discard, no packet open
     - No effect. A flow that is discarding goes on discarding.
   * - Broken first cell (see below), packet open
     - Chained onto the open packet and discarded with it, counting
       ``INCOMPLETE`` and ``CRC_BAD``

Reassembly reads each cell once as it is chained and runs the packet CRC-32
over its byte count of bytes. A completed packet whose CRC register ends at
the residue 0xDEBB_20E3 is placed on the output list. Any other completed
packet, or one in which a read reported an uncorrectable error, is
discarded and counted as ``CRC_BAD``. A packet is also discarded as
``CRC_BAD`` when one of its cells is broken, which is a byte count of 0 or
above 56, a cell other than the last with a byte count other than 56, a
packet of one cell with a byte count of 4 or less, or a packet longer than
165 cells. Every discarded cell has its slot freed. Reassembly does not
depend on ``CTRL.ENABLE``.

Reassembly takes one released cell or lost marker per cycle. It falls behind
that rate only when a CRC read is refused on a bank (section 12), or when
completed packets wait to be linked onto the output list, because that link
write and the chaining of a cell share one link RAM write per cycle.

8.5 Output
----------

Output sends the packets of the output list in the order in which they
completed, without the 4 CRC bytes (section 2.3), and frees each slot when
its cell has been sent. It counts ``PKT_OUT`` one cycle after the last
beat and does not depend on ``CTRL.ENABLE``. An uncorrectable error on an output read can't
stop a packet that has started, so the beat is sent as read and the packet
counts as ``PKT_OUT``. The error is counted only in ``ECC_UNCORR`` and
raises the ``ECC_UNCORR`` interrupt.

9 Registers
===========

9.1 Access
----------

The registers are 32 bits wide on word-aligned byte offsets of the 12-bit
``s_apb_paddr``, and ``s_apb_paddr[1:0]`` are ignored. A write completes in
the first cycle of its access phase. A read has two wait states, in which
``s_apb_pready`` is low and ``s_apb_prdata`` is zero, and completes in the
third cycle of its access phase. A read returns the value that the register
holds in the first cycle of its access phase. The port accepts an access
from the first cycle after reset, and the setup phase of the next access can
follow the completing cycle directly. ``s_apb_pready``, ``s_apb_pslverr``
and ``s_apb_prdata`` are driven from registers. They are low from the first
rising edge that samples ``rst_n`` low until reset ends.
An access to an offset that is not listed in the map completes with
``s_apb_pslverr`` high, a read returns zero and a write changes nothing.
``s_apb_pprot`` is ignored. A write changes only the byte lanes whose
``s_apb_pstrb`` bit is set, and a write with ``s_apb_pstrb`` all zero changes
nothing. A written value is used by the design from the cycle after the
access phase. Bits that no field covers read as zero. The map is the same in
both builds, and fields, registers and counters for nodes, classes or links
that a build does not have read as zero and ignore writes without an error.

The access types and the wait states of their reads and writes are given in
this table. An access to an unmapped offset has the same wait states.

.. list-table::
   :header-rows: 1
   :widths: 10 62 14 14

   * - Type
     - Behaviour
     - Read wait states
     - Write wait states
   * - RW
     - Read and write.
     - 2
     - 0
   * - RO
     - Read only. A write is ignored without an error.
     - 2
     - 0
   * - W1C
     - Read. Writing 1 to a bit clears it, writing 0 leaves it. An event
       that sets a bit in the cycle of the clearing write sets it again.
     - 2
     - 0
   * - WO
     - Write only, reads as zero. Writing 1 to a bit starts an action.
     - 2
     - 0
   * - CNT
     - Counter. Read, and a write with any strobe set clears it to zero
       whatever the write data (section 9.7).
     - 2
     - 0

9.2 Address map
---------------

The map is given in this table. Per-link and per-class registers repeat at
the stride shown, and the counter blocks are listed in section 9.7.

.. list-table::
   :header-rows: 1
   :widths: 14 20 8 14 44

   * - Offset
     - Name
     - Type
     - Reset
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x4753_4600
     - Block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x0001_0000
     - Major version in bits 31:16, minor in bits 15:0
   * - 0x008
     - ``BUILD``
     - RO
     - 0x0000_4410 (small), 0x0000_6840 (large)
     - Nodes, classes and links of the build
   * - 0x00C
     - ``BUFFERS``
     - RO
     - 0x0400_0400 (small), 0x0800_0800 (large)
     - Ingress and egress buffer sizes in cells
   * - 0x010
     - ``CTRL``
     - RW
     - 0x0000_0000
     - Enable and scrub enable
   * - 0x014
     - ``NODE_ID``
     - RW
     - 0x0000_0000
     - Own node identifier
   * - 0x018
     - ``STATUS``
     - RO
     - 0x0000_0000
     - Initialization done, mask state
   * - 0x020
     - ``PEER_PRESENT_LO``
     - RW
     - 0x0000_0000
     - Peer-present bits for nodes 0 to 31
   * - 0x024
     - ``PEER_PRESENT_HI``
     - RW
     - 0x0000_0000
     - Peer-present bits for nodes 32 to 63
   * - 0x028
     - ``PEER_RESYNC_LO``
     - RO
     - 0x0000_0000
     - Resync in progress with nodes 0 to 31
   * - 0x02C
     - ``PEER_RESYNC_HI``
     - RO
     - 0x0000_0000
     - Resync in progress with nodes 32 to 63
   * - 0x030
     - ``IBUF_FREE``
     - RO
     - 0x0000_0000
     - Free ingress data slots
   * - 0x034
     - ``EBUF_FREE``
     - RO
     - 0x0000_0000
     - Free egress data slots
   * - 0x038
     - ``EBUF_UNRESERVED``
     - RO
     - 0x0000_0000
     - Unreserved egress free space
   * - 0x040
     - ``LINK_ENABLE``
     - RW
     - 0x0000_0000
     - One enable bit per link
   * - 0x060 + 4 * link
     - ``LINK_STATUS``
     - RO
     - 0x0000_0000
     - State, training, far-end identity and last failure cause per link
       (links 0 to 5)
   * - 0x080
     - ``INT_STATUS``
     - W1C
     - 0x0000_0000
     - Interrupt causes
   * - 0x084
     - ``INT_ENABLE``
     - RW
     - 0x0000_0000
     - Interrupt enables, one per cause bit
   * - 0x0A0
     - ``STRICT_LEVEL``
     - RW
     - 0x0000_0004 (small), 0x0000_0008 (large)
     - Lowest strict-priority class
   * - 0x0A4, 0x0A8
     - ``QUANTUM0``, ``QUANTUM1``
     - RW
     - 0x0808_0808 (``QUANTUM1`` 0 in the small build)
     - DWRR quantum in cells, 8 bits per class
   * - 0x0AC, 0x0B0
     - ``WEIGHT0``, ``WEIGHT1``
     - RW
     - 0x0101_0101 (``WEIGHT1`` 0 in the small build)
     - Egress grant weight in credits, 8 bits per class
   * - 0x0B4
     - ``SHAPER_RATE``
     - RW
     - 0x0000_2492
     - Egress shaper fill rate, 1/65,536 cell per cycle
   * - 0x0B8
     - ``SHAPER_BURST``
     - RW
     - 0x0000_0040
     - Egress shaper depth in cells
   * - 0x0C0
     - ``AGE_TIME``
     - RW
     - 0x0000_1000
     - Idle balance return time, cycles
   * - 0x0C4
     - ``REFRESH_TIME``
     - RW
     - 0x0000_0800
     - Request and grant refresh time, cycles
   * - 0x0C8
     - ``LOSS_TIMEOUT``
     - RW
     - 0x0000_0400
     - Resequencer loss timeout and link drain time, cycles
   * - 0x0CC
     - ``RESYNC_TIMER``
     - RW
     - 0x0000_0800
     - Resync and mask retry interval less one, cycles
   * - 0x0D0
     - ``CTRL_GAP``
     - RW
     - 0x0000_0040
     - Longest hold of a control entry for batching, cycles
   * - 0x0D4
     - ``REPLAY_TIMEOUT``
     - RW
     - 0x0000_0100
     - Replay after this many cycles without ACK progress
   * - 0x0D8
     - ``ACK_TIMER``
     - RW
     - 0x0000_0020
     - Longest delay of a cumulative ACK, cycles
   * - 0x0DC
     - ``RX_TIMEOUT``
     - RW
     - 0x0000_0400
     - Link receive timeout, cycles
   * - 0x0E0
     - ``REPLAY_LIMIT``
     - RW
     - 0x0000_0008
     - Consecutive replays that fail a link
   * - 0x0E4
     - ``CRC_WINDOW``
     - RW
     - 0x0000_1000
     - CRC error window, cycles
   * - 0x0E8
     - ``CRC_THRESHOLD``
     - RW
     - 0x0000_0008
     - CRC errors in one window that fail a link
   * - 0x100
     - ``VOQ_SEL``
     - RW
     - 0x0000_0000
     - VOQ index for indirect access and flush
   * - 0x104
     - ``VOQ_DATA``
     - RW
     - 0x0000_0000
     - Drop threshold to write, or the one read
   * - 0x108
     - ``VOQ_OCC``
     - RO
     - 0x0000_0000
     - Occupancy read by the last read command
   * - 0x10C
     - ``VOQ_CMD``
     - WO, RO
     - 0x0000_0000
     - Read, write and flush commands, busy flag
   * - 0x400 + 4 * event
     - ``NODE_CNT``
     - CNT
     - 0x0000_0000
     - Node counters, one per node event (section 9.7)
   * - 0x500 + 0x40 * link + 4 * event
     - ``LINK_CNT``
     - CNT
     - 0x0000_0000
     - Link counters, one per link event (section 9.7)
   * - 0x700 + 4 * source
     - ``ECC_CORR``
     - CNT
     - 0x0000_0000
     - Corrected single-bit errors per RAM source
   * - 0x720 + 4 * source
     - ``ECC_UNCORR``
     - CNT
     - 0x0000_0000
     - Uncorrectable errors per RAM source
   * - 0x740 + 4 * source
     - ``ECC_REPAIR``
     - CNT
     - 0x0000_0000
     - Mirrored-copy repairs per RAM source

Offsets 0x01C, 0x03C, 0x044 to 0x05C, 0x078 to 0x07C, 0x088 to 0x09C,
0x0BC, 0x0EC to 0x0FC, 0x110 to 0x3FC, 0x464 to 0x4FC, the link counter
offsets from event 10 to 15 of each link, 0x680 to 0x6FC and 0x760 to 0xFFC
are unmapped.

9.3 Control, identity and status fields
---------------------------------------

The fields of the control and status registers are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 20 10 8 62

   * - Register
     - Bits
     - Type
     - Field and meaning
   * - ``BUILD``
     - 7:0
     - RO
     - ``NODES``, 16 or 64
   * - ``BUILD``
     - 11:8
     - RO
     - ``CLASSES``, 4 or 8
   * - ``BUILD``
     - 15:12
     - RO
     - ``LINKS``, 4 or 6
   * - ``BUFFERS``
     - 15:0
     - RO
     - ``IBUF_CELLS``, ingress buffer slots including the control pool
   * - ``BUFFERS``
     - 31:16
     - RO
     - ``EBUF_CELLS``, egress buffer slots including the control pool
   * - ``CTRL``
     - 0
     - RW
     - ``ENABLE``. Starts traffic (section 10.3). Clearing it stops new
       work at packet and cell boundaries.
   * - ``CTRL``
     - 1
     - RW
     - ``SCRUB_EN``. Lets every RAM wrapper scrub in its idle port slots
       (every third idle slot for the buffer banks and the loss timer
       FIFO, section 11).
   * - ``NODE_ID``
     - 5:0
     - RW
     - ``ID``, own node number, placed in the source field of every cell
       and in idle words. A write while ``CTRL.ENABLE`` is 1 is ignored.
   * - ``STATUS``
     - 0
     - RO
     - ``INIT_DONE``, set when the initialization sequence has ended
       (section 10.2), cleared only by reset
   * - ``STATUS``
     - 1
     - RO
     - ``MASK_ACKED``, every present peer has acknowledged the current
       local plane mask (1 when no peer is present)
   * - ``STATUS``
     - 13:8
     - RO
     - ``LOCAL_MASK``, planes advertised to peers (bit n is link n, set
       while link n is up)
   * - ``PEER_PRESENT_LO``, ``_HI``
     - 31:0
     - RW
     - Bit n of LO is node n, bit n of HI is node 32 + n. Control cells,
       requests and grants are exchanged only with present peers. The own
       node can be present (looped fabric).
   * - ``PEER_RESYNC_LO``, ``_HI``
     - 31:0
     - RO
     - A bit is set while a resync with that node is in progress in either
       direction
   * - ``IBUF_FREE``
     - 11:0
     - RO
     - Entries in the ingress free FIFO (992 small, 2,016 large after
       initialization)
   * - ``EBUF_FREE``
     - 11:0
     - RO
     - Free egress data slots, counting the slots staged for the link
       receivers (992 small, 2,016 large after initialization)
   * - ``EBUF_UNRESERVED``
     - 11:0
     - RO
     - Unreserved egress free space as the next reservation sees it
       (section 7.2)

The three space registers read zero until ``STATUS.INIT_DONE`` is set.

9.4 Link fields
---------------

``LINK_ENABLE`` bit n enables link n (section 5.5). The fields of
``LINK_STATUS`` are given in this table. A link that the build does not
have reads zero.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``STATE``
     - 0 disabled, 1 training, 2 up, 3 draining, 4 down
   * - 5:4
     - ``TRAIN``
     - Local training state sent in idle words: 0 reset, 1 locked, 2 ready
   * - 7:6
     - ``PEER_TRAIN``
     - Training state in the last idle word received
   * - 8
     - ``LANE_UP``
     - Value of ``pcs_lane_up`` for this link
   * - 9
     - ``REPLAY_EMPTY``
     - No unacknowledged cell on this link
   * - 14:12
     - ``CAUSE``
     - Cause of the last entry to down: 0 none since reset, 1 lane loss,
       2 receive timeout, 3 replay limit, 4 CRC errors, 5 far end left
       ready
   * - 21:16
     - ``PEER_NODE``
     - Node identifier in the last idle word received
   * - 26:24
     - ``PEER_PLANE``
     - Plane number in the last idle word received

9.5 Scheduling, shaper and timer fields
---------------------------------------

The fields of the scheduling and timer registers are given in this table.
Class c has its 8-bit field in ``QUANTUM0`` (c below 4) or ``QUANTUM1``
(c from 4) at bits 8 * (c mod 4) + 7 to 8 * (c mod 4), and the same holds for
``WEIGHT0`` and ``WEIGHT1``. Timer values are in cycles of ``clk``.

.. list-table::
   :header-rows: 1
   :widths: 20 8 72

   * - Register
     - Bits
     - Meaning
   * - ``STRICT_LEVEL``
     - 3:0
     - Classes numbered at or above this value are served in strict
       priority, higher class first. A value at or above the number of
       classes makes every class share by DWRR.
   * - ``QUANTUMn``
     - 4 x 8
     - Cells a class may send per DWRR round. Zero is treated as one and
       still reads zero.
   * - ``WEIGHTn``
     - 4 x 8
     - Credits (8 cells) a class may be granted, or reservations it may
       pick, per weighted round at the egress. Zero is treated as one and
       still reads zero.
   * - ``SHAPER_RATE``
     - 15:0
     - Tokens added per cycle in units of 1/65,536 cell. 0x2492 is 1/7
       cell per cycle, the port's payload rate. Zero turns the shaper off.
   * - ``SHAPER_BURST``
     - 15:0
     - Bucket depth in cells
   * - ``AGE_TIME``
     - 15:0
     - A VOQ with a positive balance and no queued cell for this time
       returns its balance (section 7.7). Zero disables aging.
   * - ``REFRESH_TIME``
     - 15:0
     - Interval of request and grant refresh (section 7.6). Zero disables
       refresh.
   * - ``LOSS_TIMEOUT``
     - 15:0
     - Resequencer loss timeout (section 8.3), also the drain time of
       link removal and the least duration of a resync drain. Must exceed
       the largest fabric latency. Minimum 64.
   * - ``RESYNC_TIMER``
     - 15:0
     - Repeat interval of FREEZE, STATE, resync request and mask
       advertisements, and of the drain check of section 7.8, less one.
       The period is ``RESYNC_TIMER`` + 1 cycles. Minimum 64.
   * - ``CTRL_GAP``
     - 7:0
     - Longest time an entry waits for others to the same peer before its
       control cell is built. Zero sends at once.
   * - ``REPLAY_TIMEOUT``
     - 15:0
     - Cycles without ACK progress, with cells unacknowledged, before the
       transmitter replays from the oldest cell. Minimum 64.
   * - ``ACK_TIMER``
     - 15:0
     - Longest time from accepting a cell to sending an ACK that covers
       it. Minimum 1.
   * - ``RX_TIMEOUT``
     - 15:0
     - An up or draining link with no received activity for this time
       fails. Zero disables the check.
   * - ``REPLAY_LIMIT``
     - 7:0
     - A link fails when this many replays follow one another without ACK
       progress. Zero disables the check.
   * - ``CRC_WINDOW``
     - 15:0
     - Length of the CRC error window. Minimum 16.
   * - ``CRC_THRESHOLD``
     - 7:0
     - A link fails when this many CRC errors fall in one window. Zero
       disables the check.

Behaviour with a value below a stated minimum is not specified. A timer
change takes effect for intervals that start after the write.

9.6 VOQ indirect access and flush
---------------------------------

The drop threshold and the occupancy of a VOQ are reached through four
registers, because they live in the VOQ state RAM. The VOQ of destination d
and class c has index d * CLASSES + c. Their fields are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 16 8 8 68

   * - Register
     - Bits
     - Type
     - Meaning
   * - ``VOQ_SEL``
     - 8:0
     - RW
     - VOQ index used by the next command. An index at or above
       NODES * CLASSES makes the command do nothing (``BUSY`` still pulses
       for one cycle).
   * - ``VOQ_DATA``
     - 15:0
     - RW
     - Threshold written by a write command. A read command replaces it
       with the VOQ's threshold when it completes.
   * - ``VOQ_OCC``
     - 15:0
     - RO
     - Queued cells of the VOQ, captured by the last read command
   * - ``VOQ_CMD``
     - 0
     - WO
     - ``READ``. Reads threshold and occupancy of ``VOQ_SEL``.
   * - ``VOQ_CMD``
     - 1
     - WO
     - ``WRITE``. Writes ``VOQ_DATA[15:0]`` as the threshold of ``VOQ_SEL``
       and leaves ``VOQ_DATA`` and ``VOQ_OCC`` unchanged.
   * - ``VOQ_CMD``
     - 2
     - WO
     - ``FLUSH``. Flushes ``VOQ_SEL`` (section 6.9).
   * - ``VOQ_CMD``
     - 31
     - RO
     - ``BUSY``. Set from the write that starts a command until it has
       completed. A write to ``VOQ_CMD`` while ``BUSY`` is set is ignored.

Exactly one of bits 2:0 must be set in a command write, and a write with none
or several of them set is ignored. ``BUSY`` is set in the cycle after the
command write. A read or write command completes when the VOQ manager has
answered, and a flush when the VOQ manager has accepted it, which is within 16
cycles in both cases once initialization has ended. ``VOQ_SEL`` and
``VOQ_DATA`` must not be written while ``BUSY`` is set. The occupancy is the
number of cells on the VOQ's list, that is, of whole packets queued and not
yet dequeued. The thresholds are set to the ingress buffer size (1,024 or
2,048) by the initialization sequence.

9.7 Counters
------------

Every counter is 32 bits wide. It increments by one in each cycle in which
its event is reported, stops at 0xFFFF_FFFF and never wraps. A write with
any strobe set clears it. When a clearing write and an increment fall in the
same cycle, the write takes effect first and the increment is then counted,
so the counter reads 1 afterwards. A read returns every event reported
before its access phase. Reset clears every counter. The counters are held
in a RAM with SECDED, and an uncorrectable error in it sets the
``ECC_UNCORR`` interrupt cause without being counted in any ECC counter.
The node counters sit at 0x400 + 4 * event with the events given in this
table.

.. list-table::
   :header-rows: 1
   :widths: 8 8 22 62

   * - Event
     - Offset
     - Name
     - Counts
   * - 0
     - 0x400
     - ``PKT_IN``
     - Packets accepted and queued on a VOQ
   * - 1
     - 0x404
     - ``DROP_RUNT``
     - Packets dropped below 64 bytes
   * - 2
     - 0x408
     - ``DROP_GIANT``
     - Packets dropped above 9,216 bytes
   * - 3
     - 0x40C
     - ``DROP_REFUSED``
     - Packets refused at admission (threshold)
   * - 4
     - 0x410
     - ``DROP_NOBUF``
     - Packets dropped for want of a free ingress slot
   * - 5
     - 0x414
     - ``DROP_DEST``
     - Packets dropped for a destination or class outside the build
   * - 6
     - 0x418
     - ``PKT_OUT``
     - Packets sent complete on ``m_axis``
   * - 7
     - 0x41C
     - ``CRC_BAD``
     - Packets discarded for a bad CRC-32
   * - 8
     - 0x420
     - ``INCOMPLETE``
     - Packets discarded for a lost cell
   * - 9
     - 0x424
     - ``HEADLESS``
     - Packets discarded for a missing first cell
   * - 10
     - 0x428
     - ``DUPLICATE``
     - Cells dropped already present in the window
   * - 11
     - 0x42C
     - ``STALE``
     - Cells dropped behind the next expected sequence
   * - 12
     - 0x430
     - ``BEYOND``
     - Cells dropped beyond the 64-entry window
   * - 13
     - 0x434
     - ``LOST``
     - Sequences declared lost by the loss timeout
   * - 14
     - 0x438
     - ``CTRL_TX``
     - Control cells handed to a link
   * - 15
     - 0x43C
     - ``CTRL_RX``
     - Control cells accepted in sequence with a good CRC-16
   * - 16
     - 0x440
     - ``STALE_EPOCH``
     - Credit entries ignored for a wrong epoch or during a resync, and the
       done entries of a done cell that is ignored (section 7.8 step 5)
   * - 17
     - 0x444
     - ``RESYNC``
     - Resyncs started by this node as the owner of a relation
   * - 18
     - 0x448
     - ``CTRL_DROP``
     - Received control cells discarded whole, including those that found
       their queue full (section 4.5)
   * - 19
     - 0x44C
     - ``REQUEST``
     - Request entries sent in control cells
   * - 20
     - 0x450
     - ``RETURN``
     - Return entries sent in control cells
   * - 21
     - 0x454
     - ``GRANT_LATE``
     - Grant entries received below Gv (section 7.5)
   * - 22
     - 0x458
     - ``GRANT``
     - Grant entries sent in control cells
   * - 23
     - 0x45C
     - ``RESERVE_WAIT``
     - Reservations that had to wait for unreserved space
   * - 24
     - 0x460
     - ``WRITE_LATE``
     - Cycles in which one or more egress buffer writes missed the
       ten-cycle deadline

The link counters of link n sit at 0x500 + 0x40 * n + 4 * event with the
events given in this table.

.. list-table::
   :header-rows: 1
   :widths: 8 8 20 64

   * - Event
     - Offset
     - Name
     - Counts
   * - 0
     - 0x00
     - ``CELL_TX``
     - Cells sent for the first time (replays excluded)
   * - 1
     - 0x04
     - ``REPLAY``
     - Replays started, by NAK or by replay timeout
   * - 2
     - 0x08
     - ``REPLAY_LIM``
     - Link failures caused by the replay limit
   * - 3
     - 0x0C
     - ``CELL_LOST``
     - Data cells unacknowledged or in progress, freed when the link failed
   * - 4
     - 0x10
     - ``UNDERRUN``
     - Cells with a payload half not read in time, once per cell
   * - 5
     - 0x14
     - ``CELL_RX``
     - Cells accepted in sequence with a good CRC-16
   * - 6
     - 0x18
     - ``CRC_ERR``
     - Cells with a bad CRC-16 or broken framing
   * - 7
     - 0x1C
     - ``SEQ_ERR``
     - Cells with a good CRC-16 dropped for an unexpected sequence
   * - 8
     - 0x20
     - ``NO_SLOT``
     - Cells dropped for want of an egress slot
   * - 9
     - 0x24
     - ``LCW_ERR``
     - Link control words with a bad CRC-8

The ECC counters sit at three bases, one counter per RAM source s at
base + 4 * s, with the sources given in this table. The repair counters count
double-bit errors in one copy of a mirrored word that were repaired from
the other copy, and read zero for sources without mirrored words.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Source
     - Name
     - RAMs
   * - 0
     - ``VOQ``
     - Ingress link RAM, VOQ state RAM, ingress free FIFO
   * - 1
     - ``CREDIT``
     - Credit RAM
   * - 2
     - ``IBUF``
     - Ingress cell buffer (no repair)
   * - 3
     - ``REPLAY``
     - Replay RAM (no repair)
   * - 4
     - ``EBUF``
     - Egress cell buffer (no repair)
   * - 5
     - ``RESEQ``
     - Window RAM, flow state RAM, loss timer FIFO, release queue and run
       end RAMs
   * - 6
     - ``REASM``
     - Egress link RAM, egress free FIFO, reassembly RAM
   * - 7
     - ``GRANT``
     - Grant RAM, peer controller entry RAM and mark RAM

An error is counted once per read that finds it, including scrub reads.

9.8 Interrupts
--------------

``INT_STATUS`` holds one bit per cause, set in the cycle after the cause
occurs and held until software writes 1 to it. ``SATURATED`` is the exception,
because the counters are held in a RAM that a scan folds one counter at a
time. It is set within 2 * COUNTERS + 1 cycles of the event, where COUNTERS is
89 in the small build and 109 in the large. ``INT_ENABLE`` has the same
layout. The ``irq`` output is high while any bit of ``INT_STATUS &
INT_ENABLE`` is set, so it is a level, active high, and it follows a write to
either register in the next cycle. The causes are given in this table.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Bit
     - Name
     - Set when
   * - 5:0
     - ``LINK_DOWN``
     - Link n enters the down state (bit n)
   * - 8
     - ``BEYOND``
     - A cell is dropped beyond the window (node event 12)
   * - 9
     - ``NO_SLOT``
     - A cell is dropped for want of an egress slot on any link
   * - 10
     - ``ECC_UNCORR``
     - Any RAM reports an uncorrectable error
   * - 11
     - ``ECC_REPAIR``
     - Any mirrored RAM repairs a word from its other copy
   * - 12
     - ``UNDERRUN``
     - Any link transmitter underruns
   * - 13
     - ``WRITE_LATE``
     - An egress buffer write misses its deadline
   * - 14
     - ``RESYNC``
     - This node starts a resync as the owner of a relation
   * - 15
     - ``INIT_DONE``
     - The initialization sequence ends
   * - 16
     - ``LOST``
     - A sequence is declared lost
   * - 17
     - ``SATURATED``
     - Any counter reaches 0xFFFF_FFFF

10 Reset and initialization
===========================

10.1 Reset
----------

``rst_n`` is sampled at the rising edge of ``clk`` and must be low for at
least one cycle. Any longer reset is also legal. The block has one reset
and one clock domain, so a reset always resets the whole block. ``rst_n``
is taken into one flop per unit and per link direction, and each unit is
reset from its own flop, so these units enter and leave reset one cycle
after ``rst_n``. The register file is reset by ``rst_n`` itself, so an APB
transfer can start in the first cycle after reset. The segmenter, which
drives ``s_axis_tready``, and the flops that drive ``m_axis``,
``pcs_tx_data`` and ``pcs_tx_ctl`` are reset by ``rst_n`` as well as by
their unit's flop. Every register and every control flop takes its reset value, and RAM
contents are not reset.

Every output is driven from a register. At every rising edge that follows
one that samples ``rst_n`` low, the outputs are as given in this table,
whatever the length of the reset. This includes the first edge that
samples ``rst_n`` high again, so the packet and link ports accept no
transfer there. The packet and link outputs keep these values at the edge
after it as well, because their units are still in reset at that edge.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Output
     - Value during reset
   * - ``s_axis_tready``
     - 0
   * - ``m_axis_tvalid``
     - 0
   * - ``s_apb_pready``, ``s_apb_pslverr``, ``s_apb_prdata``
     - 0
   * - ``irq``
     - 0
   * - ``pcs_tx_data``, ``pcs_tx_ctl``
     - 0 (a data word of zero, which a receiver outside a cell ignores)

10.2 Initialization
-------------------

An initialization sequence starts in the first cycle after reset and writes
every state RAM. It fills each free FIFO with the data slots 32 and up, keeps
slots 0 to 31 of each buffer as the control pool, empties every VOQ and sets
its drop threshold to the ingress buffer size, clears every credit word
(cursor at end, counts and next flow sequence zero), sets every epoch to none
and marks every owned relation as reset, empties every window with A at
zero, and clears reassembly and grant state. Every word of both cell
buffers, both link RAMs, the replay RAM and both free FIFOs is written as
well, so a scrub read never finds a word without valid check bits. It ends
within 2,048 cycles in
the small build and 4,096 in the large, and then sets ``STATUS.INIT_DONE``
and the ``INIT_DONE`` interrupt cause.

Until it ends ``s_axis_tready`` is low, ``m_axis_tvalid`` is low, and every
link sends idle words in training state reset. The APB port works from the
first cycle after reset. A VOQ command written during initialization stays
busy and runs after it.

10.3 Start
----------

Software starts the node after ``STATUS.INIT_DONE`` by writing ``NODE_ID``,
``PEER_PRESENT_LO`` and ``_HI``, any timer it changes, ``LINK_ENABLE``, and
then ``CTRL.ENABLE``. Links train once ``INIT_DONE`` is set and their enable
bit is set. When ``CTRL.ENABLE`` rises, packet input opens, the node
advertises its plane mask to every present peer, and it starts a resync
with every present peer in both directions (section 7.8). Data for a
destination is dequeued only after the resync with it has completed and a
plane to it is usable.

Clearing ``CTRL.ENABLE`` closes packet input at the next packet boundary and
stops dequeuing and grant generation. The link layer, control cells,
resequencing, reassembly and output carry on, so a resync in progress still
completes and received packets still leave. The requests, returns and
grants already handed to the peer controller, mask messages and every
resync message are still sent.

10.4 Remote reset
-----------------

A node's reset is seen by its peers only through the fabric and the resync
protocol. The fabric elements see the node's links fail, with idle words in
training state reset once initialization runs, and cells they hold for it
are lost there. When the node is enabled again it sends a resync request to
every present peer and starts a resync as a reset owner (freeze epoch 0)
with each. A peer, as owner, finds that the node holds no epoch, so it
releases the node's reservations and discards its open packets. A peer, as
source, reports its epoch, and the reset node takes one past it, so no entry
from before the reset can match. Until the resync with a peer is done, the
reset node drops every data cell from that peer at the header without
taking a slot, and it takes the peer's reported next sequences as its A
values. A dropped cell is received at the link layer as usual (link
sequence, CRC-16, ACK, ``CELL_RX``) but takes no slot, writes nothing and
reaches no window. Cells still in the fabric from before the reset
therefore never reach a window. The resync drain, at least ``LOSS_TIMEOUT`` long, lets them
clear before grants resume.

11 Errors
=========

11.1 Outcomes
-------------

The outcome of every error is given in this table. Counters are node
counters unless marked as link counters, ECC counters count per RAM source,
and interrupts are ``INT_STATUS`` causes.

.. list-table::
   :header-rows: 1
   :widths: 28 44 16 12

   * - Error
     - Outcome
     - Counter
     - Interrupt
   * - Runt (below 64 bytes)
     - Packet dropped whole
     - ``DROP_RUNT``
     -
   * - Giant (above 9,216 bytes)
     - Packet dropped whole, rest of it accepted and discarded
     - ``DROP_GIANT``
     -
   * - Admission refused
     - Packet dropped whole
     - ``DROP_REFUSED``
     -
   * - Ingress buffer without a free data slot mid-packet
     - Packet dropped whole, its chain freed
     - ``DROP_NOBUF``
     -
   * - Destination or class outside the build
     - Packet dropped whole
     - ``DROP_DEST``
     -
   * - Link CRC-16 error or broken framing
     - Cell dropped, NAK on the first error, replay
     - ``CRC_ERR`` (link)
     -
   * - Link sequence error
     - Cell dropped, NAK on the first error, replay
     - ``SEQ_ERR`` (link)
     -
   * - LCW CRC-8 error
     - LCW ignored, repaired by the next LCW or the replay timeout
     - ``LCW_ERR`` (link)
     -
   * - Transmitter underrun
     - Stale word sent, cell fails its CRC-16 at the far end and is
       replayed
     - ``UNDERRUN`` (link)
     - ``UNDERRUN``
   * - Egress buffer write past its deadline
     - Cell dropped as if it found no slot
     - ``WRITE_LATE``, ``NO_SLOT`` (link)
     - ``WRITE_LATE``, ``NO_SLOT``
   * - Link failure
     - Link down, replay list and cell in progress freed, waiting
       descriptor sprayed again, resync with every present peer
     - ``CELL_LOST`` and, for the replay limit, ``REPLAY_LIM`` (link)
     - ``LINK_DOWN``
   * - Cell for a destination that no up link reaches, at the spray unit
     - Cell discarded, slot freed, its sequence declared lost at the
       egress (section 6.8)
     - ``LOST`` at the egress
     -
   * - Duplicate cell
     - Cell dropped, slot freed
     - ``DUPLICATE``
     -
   * - Stale cell
     - Cell dropped, slot freed
     - ``STALE``
     -
   * - Cell beyond the window, or from a source or class outside the
       build
     - Cell dropped, slot freed
     - ``BEYOND``
     - ``BEYOND``
   * - No free egress slot
     - Cell dropped, counted in E but not as ``CELL_RX``
     - ``NO_SLOT`` (link)
     - ``NO_SLOT``
   * - Sequence missing past the loss timeout
     - Declared lost, packet discarded
     - ``LOST``
     - ``LOST``
   * - Packet CRC-32 bad, or a broken cell (section 8.4)
     - Packet discarded, slots freed
     - ``CRC_BAD``
     -
   * - Packet incomplete (lost cell)
     - Packet discarded, slots freed
     - ``INCOMPLETE``
     -
   * - Packet without its first cell
     - Cells discarded up to the next last or first cell
     - ``HEADLESS``
     -
   * - Credit entry with a wrong epoch
     - Entry ignored, resync triggered when the relation is not in
       resync
     - ``STALE_EPOCH``
     -
   * - Control cell malformed or from an absent peer
     - Cell discarded whole
     - ``CTRL_DROP``
     -
   * - SECDED single-bit error
     - Corrected on read and written back in a later idle port slot
     - ``ECC_CORR``
     -
   * - SECDED double-bit error in one copy of a mirrored word
     - Repaired from the other copy and written back
     - ``ECC_REPAIR``
     - ``ECC_REPAIR``
   * - SECDED double-bit error in both copies of a mirrored word
     - At most the cells it points to are lost (declared lost at the
       egress), and at most the slots it points to leak until reset, as
       given per word in section 11.3
     - ``ECC_UNCORR``
     - ``ECC_UNCORR``
   * - SECDED double-bit error in a window RAM entry
     - Released as a lost marker in its place, so the packet is
       discarded. The slot leaks until reset. The cell was already counted
       in Af, so ``LOST`` is not counted and Af does not move.
     - ``ECC_UNCORR``
     - ``ECC_UNCORR``
   * - SECDED double-bit error in a descriptor field (position, byte
       count) of the link RAM
     - Cell sent as read, packet discarded at the egress by its CRC-32
       or as incomplete or headless
     - ``ECC_UNCORR``
     - ``ECC_UNCORR``
   * - SECDED double-bit error in a stored payload half or a payload
       CRC-16
     - Cell sent with a zero payload (section 11.2), packet discarded at
       the egress by its CRC-32
     - ``ECC_UNCORR``
     - ``ECC_UNCORR``
   * - SECDED double-bit error in a replay RAM entry
     - Read for a replay, the cell is sent with the header fields as read
       and a zero payload and the packet is discarded at the egress. Read
       to free the entry, its slot is not freed (one slot leaks) and
       ``CELL_LOST`` is not counted.
     - ``ECC_UNCORR``
     - ``ECC_UNCORR``
   * - SECDED double-bit error in a received control cell
     - Control cell discarded, repaired by refresh or resync retries
     - ``CTRL_DROP``, ``ECC_UNCORR``
     - ``ECC_UNCORR``
   * - SECDED double-bit error in the egress payload at output
     - Beat sent as read, packet counted as ``PKT_OUT``
     - ``ECC_UNCORR``
     - ``ECC_UNCORR``
   * - SECDED double-bit error in a peer controller entry word
     - Entry sent empty, repaired by refresh or resync retries
     - ``ECC_UNCORR``
     - ``ECC_UNCORR``
   * - SECDED double-bit error in a peer controller mark word
     - The flow's mark is taken as absent, so the drain waits only for the
       flow to go idle
     - ``ECC_UNCORR``
     - ``ECC_UNCORR``
   * - SECDED double-bit error in the counter RAM
     - Counter used as read
     -
     - ``ECC_UNCORR``
   * - SECDED double-bit error in a credit count word, read by an
       operation on its VOQ
     - The word is rebuilt with zero counts, and with the demand not yet
       used and the inside-a-packet bit from the cursor word. The VOQ
       takes no further pick (a pick already made still sends its cell),
       sends no request or return and takes no grant until the done cell
       of a resync, which S asks D for (section 7.8). The queued packets
       then leave and none is lost. The next flow sequence is
       taken as read. If the error hit it, D declares the sequences up
       to the reported one lost at the drain, which discards the packet
       S was inside, if any.
     - ``ECC_UNCORR``, ``RESYNC`` at D
     - ``ECC_UNCORR``, ``RESYNC`` at D
   * - SECDED double-bit error in any other state word (grant, flow
       state, reassembly, loss timer)
     - Word used as read. Software can restore consistent state only by
       a reset, which peers see as a remote reset.
     - ``ECC_UNCORR``
     - ``ECC_UNCORR``

The mirrored words are the free FIFO entries of both buffers, the next
pointers of both link RAMs, the VOQ head, tail and counts, the request
cursor and last-packet slot of the credit table with its copy of the count
word's demand not yet used and inside-a-packet bit, the reassembly head and
tail, and the resequencer's ready queue, run starts and run ends. The
running CRC-32 of a packet is not mirrored, so an error in it discards the
packet as ``CRC_BAD``.

In the ingress and egress buffers a bank registers the stored word as read
and corrects it behind that register, one cycle after the read. The
corrected word waits for its write-back in the bank's read register, which
the next read of the bank overwrites. A write-back is therefore dropped
when the bank is read again in either of the two cycles after the read, or
before the bank has an idle port cycle. The word keeps its single-bit error
until the scrub pass or another read finds it again, and each of those
finds is counted in ``ECC_CORR``. Because a word is checked two cycles
after its read, the scrub of a buffer bank skips the two cycles after every
read of the bank, and a pass over an idle bank takes three cycles per
word. The resequencer's loss timer FIFO checks and writes back its words in
the same way, although its reads are answered straight from the macro.

11.2 Payload errors at the transmitter
--------------------------------------

When a link transmitter's read of a payload half, or of the payload CRC-16
of a cell, reports an uncorrectable error, the transmitter marks the cell's
replay entry. It sends that cell on every replay with all 56 payload bytes
zero and with a payload CRC-16 contribution of zero. Because the CRC-16 is
linear and starts from zero, a zero payload contributes zero, so the cell
carries a correct CRC-16 and the link accepts it. The packet's CRC-32 then
fails at the egress and the packet is discarded as ``CRC_BAD``.

The first copy is sent in the same way when the error is known before word
1, which holds the CRC-16, is built. When it is found later, the rest of
the payload goes out zeroed, the CRC-16 already sent fails at the far end,
and the marked cell is accepted on its replay. One upset therefore costs at
most one replay and never reaches the replay limit.

11.3 Double-bit errors in both copies
-------------------------------------

A mirrored word whose two copies both hold an uncorrectable error can't be
repaired, and the word is taken as pointing nowhere. The read that finds it
counts ``ECC_UNCORR`` for the RAM source of the word and raises the
``ECC_UNCORR`` interrupt. ``ECC_REPAIR`` does not count it. The cells that
the word points to are lost, and their slots, or the free slot that the
word holds, leak until reset. The resequencer's queue words and run ends
are the exception, because they are rebuilt from other state (section 8.2)
and lose nothing. No other cell is lost and no other slot leaks, so the
node goes on carrying every other flow.

The cells lost and the slots that can leak are given in this table for each
kind of mirrored word. A free count read at idle (``IBUF_FREE`` or
``EBUF_FREE``) is short by at most the slots given, and at idle
``EBUF_UNRESERVED`` equals ``EBUF_FREE``.

.. list-table::
   :header-rows: 1
   :widths: 30 36 34

   * - Word
     - Cells lost
     - Slots that can leak
   * - Ingress free FIFO entry
     - None
     - The one ingress slot that the entry holds
   * - Egress free FIFO entry
     - None
     - The one egress slot that the entry holds
   * - Ingress link RAM next pointer, or the link to the next packet's first
       cell
     - The cells behind it on the VOQ list
     - Their ingress slots
   * - VOQ head, tail and counts
     - The cells queued on the VOQ
     - Their ingress slots
   * - Request cursor and last-packet slot
     - The packets of the VOQ from the cursor to the tail
     - Their ingress slots
   * - Egress link RAM next pointer
     - The cells behind it on its reassembly chain or on the output list
     - Their egress slots
   * - Reassembly head and tail
     - The open packet of the flow
     - Its egress slots
   * - Resequencer ready queue word or run end
     - None
     - None
   * - Resequencer run start
     - None, as it is read only to repair a lost queue word or run end of
       its flow. When that happens too, the cells owed to the flow, which
       are never released and never counted as ``LOST``.
     - Their egress slots

A lost cell that had left its source with a flow sequence is declared lost
at its egress by the loss timeout (section 8.3). It counts as ``LOST``
there, and its packet is discarded as ``INCOMPLETE`` or ``HEADLESS``.

An egress free FIFO entry lost in both copies also takes one slot of
unreserved free space (section 7.2). Every reservation leaves two slots of
it, so the reservation rule holds when at most two slots are taken without
a reservation from the cycle before a reservation is decided until the next
slot is freed by output, discard or a declared loss. The takes that count
are free FIFO entries lost in both copies and cells accepted past their
flow's reservation. This table gives the cases that the bound covers.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Takes after the last reservation, before a slot is freed
     - Unreserved free space after them
     - Reservation rule
   * - One entry lost, read in the reservation's cycle or the one before
     - 1
     - Holds
   * - Two entries lost, in consecutive cycles or apart
     - 0
     - Holds
   * - One cell with no reservation, then one entry lost
     - 0
     - Holds
   * - A third take of either kind
     - 0, one cell owed
     - Exceeded by the cells owed until the next slot is freed

A third take needs a third entry upset in both copies, or a cell from
before a reset of this node, before the egress frees a single slot. While
any cell is owed no reservation is made, so the excess does not grow
through reservations and ends with the next freed slot. A granted cell that
arrives during the excess and finds no staged slot is dropped as
``NO_SLOT``. Its sequence is then declared lost by the loss timeout
(section 8.3) and counted as ``LOST``, and its packet is discarded as
``INCOMPLETE`` or ``HEADLESS``. The excess, the drop and the discard are
the whole outcome, so nothing hangs and every later packet is delivered.

No guard of fixed size removes this case. Cells already granted can't be
recalled, so when every reserved cell has been granted, one lost entry more
than the guard slots, before the first freed slot, leaves a granted cell
without a slot. The reservation rule therefore rests on the bound of this
section.

12 Concurrency
==============

This section gives the outcome wherever two requests can meet on one
address or resource. The credit RAM, VOQ state RAM, grant RAM and the other
state RAMs are each updated through one read-modify-write pipeline per RAM
with forwarding on a matching index (section 7.9), so two updates of one
word are never lost, whatever their timing. The cases are given in this
table.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Outcome
   * - APB write to a counter in the cycle of an increment
     - The write clears the counter first, and the increment is then
       counted, so the counter reads 1.
   * - APB read of a counter in the cycle of an increment
     - The read returns the value before the increment.
   * - APB write of 1 to an ``INT_STATUS`` bit in the cycle its cause occurs
     - The bit stays set.
   * - APB write to a configuration register during traffic
     - The new value is used from the next cycle, and by the transmit
       scheduler one cycle later (section 6.6). A timer interval already
       running finishes with the old value. ``NODE_ID`` ignores writes while
       ``CTRL.ENABLE`` is set.
   * - Splice and dequeue on one VOQ in the same or consecutive cycles
     - Both are applied in the order they enter the VOQ state pipeline.
       A dequeue sees the new packet only if the splice entered first.
       No cell is lost or sent twice.
   * - Two picks of one VOQ
     - The scheduler does not pick a VOQ again while an earlier pick of it
       is outstanding, so picks of one VOQ are at least four cycles apart
       (0.25 cells per cycle).
   * - Splice and admission check on one VOQ
     - The check sees every earlier accepted packet.
   * - Splice and cursor step on one VOQ
     - Applied in credit pipeline order. The splice either sets the cursor
       (cursor at end) or writes the link into the last queued packet,
       which the cursor step can't have passed (section 6.4).
   * - Splice and flush on one VOQ in the same cycle
     - The splice is applied first, so the new packet is flushed with the
       others.
   * - Flush command while an earlier flush is carried out
     - Accepted within 16 cycles and carried out after the earlier one.
   * - Grant and flush on one VOQ
     - In the same cycle the flush is applied first. The grant then adds no
       balance unless newer than the new Gv (section 7.5).
   * - Grant in flight and a return or flush
     - The late grant adds no balance and is answered with the current
       request and return. At the egress the return advances Gf past it, so
       the same cells never release reserved space twice.
   * - Grant and dequeue on one VOQ
     - Applied in credit pipeline order. A dequeue picked in the cycle the
       grant entry is accepted, or in the next cycle, is applied before the
       grant. No credit is lost and no cell is sent without balance.
   * - Flush and a pick of one VOQ
     - The credit table clears the VOQ's balance bit at the scheduler at
       least one cycle before it applies the flush, and reports no balance
       that an operation ahead of the flush raises. A pick made while the
       bit was still set is applied before the flush and uses the balance
       left before it. A cell of a packet queued after the flush is
       therefore never sent without balance.
   * - Flush during a dequeue
     - A dequeue ordered before the flush in the VOQ state pipeline sends
       its cell and counts in Uv. When that cell is not the last of its
       packet, the flush waits for the packet's last cell (section 6.9). A
       dequeue ordered after the flush finds the cells gone and is
       cancelled without using a sequence or balance. Every cell is either
       sent once or flushed.
   * - Cursor read answer and a splice or flush on one VOQ
     - An answer for a slot the cursor has left is discarded and the read
       is issued again.
   * - Two or more links completing cells in one cycle
     - Each receiver holds its own slot, given by the shared stage in link
       order, so no two share a slot. Their buffer writes are arbitrated,
       and each completes within ten cycles. The order in which the
       resequencer takes them is free, and order within a flow comes from
       flow sequences only.
   * - Egress buffer writes and reads on one bank
     - The buffer has four banks, the L and R halves of the even slots and
       of the odd slots. On each bank receiver writes go first,
       round-robin among links. A write is granted from the requests of one
       cycle and made in the next, so a link writes at most one half in two
       cycles. Its wait still counts against the ten-cycle deadline. Reads
       take the cycles left over. An output
       or peer controller read that has waited six cycles goes first, then
       the CRC pass, then the other reads round-robin. Each reader's
       requests wait in a queue of two, and its ready shows only that the
       queue has room. Answers come back in request order, two cycles after
       the read is made, so at least two cycles after the request is taken.
       Several writes late in one cycle count ``WRITE_LATE`` once, one
       cycle after the deadline passes.
   * - Control cells from several links in one cycle
     - Each is offered to its own link's queue, so none waits for another.
       A cell that finds its queue full is discarded (section 4.5).
       ``CTRL_RX`` and ``CTRL_DROP`` count every such cell, reported one a
       cycle.
   * - Two control cells from one peer on different links in one cycle
     - Order free. Counts are cumulative, so either order gives the same
       state.
   * - Scrub write-back and a port write to one address
     - The port write wins and the write-back of that address is dropped.
   * - Indirect VOQ access during traffic
     - A read returns threshold and occupancy from one pipeline slot. A
       threshold write applies to admission checks after it, and its order
       with a check in the same cycle is free.
   * - Ingress buffer reads by transmitters and writes
     - Transmitter reads have priority, oldest first and the lower link on
       a tie. A read request competes in the cycle it is raised, and its
       read data is registered, so the answer comes two to LINKS + 1 cycles
       after the request, within the transmitter's budget of seven cycles.
       A write is taken into a holding register of the arbiter (two for the
       segmenter, one for the peer controller) and waits there while reads
       use its bank. A read returns the newest write taken before the cycle
       in which it is served, a held one included, so a write taken before
       a read is raised is always seen by it.
   * - Replay RAM accesses by several transmitters
     - The transmitters share one single-port replay RAM. One request is
       granted per cycle, round-robin, from the requests of the cycle
       before, and a link granted in one cycle is passed over in the next.
       The access is made in the grant cycle and read data comes back two
       cycles after it. A transmitter has at most one access outstanding,
       so it is granted at most LINKS cycles after its request and has its
       read data at most LINKS + 2 cycles after it. Each transmitter writes
       a cell's entry before it reads it for a replay or a release.
   * - Loss timer expiry and arrival of the missing cell in one cycle
     - Order free. The cell is either released normally or, when the
       sequence was declared lost first, dropped as stale.
   * - Arming request for a flow whose timer runs
     - Ignored. The running timer keeps its armed sequence, which is moved
       to A once A passes it.
   * - Release run and arrivals on one flow
     - Both proceed, and a cell that arrives at A during a run is released
       in sequence.
   * - Reservation and return on one flow
     - Order free. Both are applied through the grant RAM pipeline.
   * - NAK during a replay, or replay during link backpressure
     - A NAK restarts the replay from its ACK value. A replay waits for
       ``pcs_tx_ready`` like any other word and keeps its sequences. The
       replay timer keeps counting during backpressure.
   * - Two receive errors in one episode
     - One NAK only. The second error is recovered by the far end's replay
       timeout.
   * - Several link failure causes, or a failure and a cleared enable bit,
       in one cycle
     - The lowest cause code is recorded, and the failure is taken before
       the enable bit.
   * - ``CRC_ERR`` and ``LCW_ERR`` on one link in one cycle
     - Both count toward ``CRC_THRESHOLD``.
   * - Freeze, state or done repeated, or crossing a finished resync
     - A freeze with the source's current epoch is ignored. A repeated
       freeze while frozen is answered with the state cell again. A state
       cell for the owner's current epoch is answered with a done cell of
       the same epoch again. A done cell is taken only while frozen and
       only for the epoch answered. A resync request during a resync with
       that source is ignored. A trigger while a done cell of the relation
       is being resent or waits to leave starts the resync after that cell.
   * - Several opcodes waiting for one peer
     - One per cell, in the cyclic order of section 4.4. Entries waiting
       for that peer go with the next cell.
   * - Grant entry while the source is frozen toward its sender
     - Ignored, until the done cell of the resync is taken. After it a
       grant for a class that has had its done entry is taken.
   * - Resync discard of a flow and its lost markers
     - The discard reaches reassembly after every cell and lost marker
       released to the flow before the drain ended.
   * - State set for a peer whose batch holds a set or lacks room for one
     - The set waits, and the batch leaves first. A state repeat therefore
       leaves in a cell of its own after the state cell that waits.
   * - Resync start with grants of the relation in the batch or on their
       way to it
     - Each is dropped or sent as an empty entry, except in a cell that
       started before the resync.
   * - Freeze entry right behind a done entry for the same peer at the
       credit table
     - The freeze is taken once the done has left S2, so the done's thaw
       never clears the destination's frozen state that the freeze set.
   * - Descriptor offered to a link that stops qualifying
     - Withdrawn and placed again on another link, or discarded when no up
       link may carry it (section 6.8).
   * - Link failure with descriptors waiting
     - The waiting descriptor is sprayed again on another link with its
       flow sequence unchanged, or discarded when no up link may carry it.
       When several links hand descriptors back at once, the order in
       which they are placed again is free.
