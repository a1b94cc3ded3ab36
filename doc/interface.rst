=========================
Piacenza-PCIeSW interface
=========================

Piacenza-PCIeSW is a nine-port PCI Express 5.0 switch with one x16 upstream
port and 32 downstream lanes that you strap as two x16, four x8 or eight x4
ports. It starts at the data link layer of each port and meets the physical
layer on a stream of 64 bits per lane. Software sees it as nine virtual
PCI-to-PCI bridges in configuration space and as one APB register block for the
controls that PCI Express does not define. This document gives everything that
is visible at the ports and registers, so that a testbench and a reference
model can be written from it alone.

Port numbers run from 0 to 8. Port 0 is the upstream port and ports 1 to 8 are
downstream ports. A port is active when the strap gives it lanes (ports 1 and 2
in x16 mode, 1 to 4 in x8 mode, 1 to 8 in x4 mode).

Top-level ports
===============

``pza_top`` has three parameters, which set the identity registers of all nine
bridges: ``VENDOR_ID`` (default 0x1F5A), ``DEVICE_ID`` (default 0x0E48) and
``REVISION_ID`` (default 0x01). Every port below other than ``clk``, ``pclk``,
the resets and the slot inputs is synchronous to the clock given. The valid,
ready, link status and request signals of a quad that is not the first quad of
an active port are ignored (inputs) or low (outputs). Data and marker signals
of a quad that belongs to no active port are ignored or low.

.. list-table::
   :header-rows: 1
   :widths: 22 6 9 12 51

   * - Port
     - Dir
     - Width
     - Clock
     - Meaning
   * - ``clk``
     - in
     - 1
     - n/a
     - Core clock, 533 MHz.
   * - ``rst_n``
     - in
     - 1
     - async
     - Core reset, active low. Assertion acts at once, release after two
       ``clk`` edges.
   * - ``strap_lane_mode``
     - in
     - 2
     - static
     - Lane strap, sampled when the core leaves reset.
   * - ``phy_rx_valid``
     - in
     - 12
     - ``clk``
     - Receive beat valid, per quad. Only the first quad of a port is used.
   * - ``phy_rx_data``
     - in
     - 12 x 256
     - ``clk``
     - Receive data, eight DWs per quad.
   * - ``phy_rx_tlp_start``
     - in
     - 12 x 8
     - ``clk``
     - Per DW, first DW (sequence DW) of a TLP.
   * - ``phy_rx_dllp_start``
     - in
     - 12 x 8
     - ``clk``
     - Per DW, first DW of a DLLP.
   * - ``phy_rx_end``
     - in
     - 12 x 8
     - ``clk``
     - Per DW, last DW (LCRC DW) of a TLP.
   * - ``phy_rx_bad_end``
     - in
     - 12 x 8
     - ``clk``
     - Per DW, with ``phy_rx_end``, the TLP is nullified.
   * - ``phy_tx_valid``
     - out
     - 12
     - ``clk``
     - Transmit beat valid, on the first quad of a port.
   * - ``phy_tx_data``
     - out
     - 12 x 256
     - ``clk``
     - Transmit data.
   * - ``phy_tx_tlp_start``
     - out
     - 12 x 8
     - ``clk``
     - Per DW, first DW of a TLP.
   * - ``phy_tx_dllp_start``
     - out
     - 12 x 8
     - ``clk``
     - Per DW, first DW of a DLLP.
   * - ``phy_tx_end``
     - out
     - 12 x 8
     - ``clk``
     - Per DW, last DW of a TLP.
   * - ``phy_tx_bad_end``
     - out
     - 12 x 8
     - ``clk``
     - Per DW, with ``phy_tx_end``, the TLP is nullified.
   * - ``phy_tx_ready``
     - in
     - 12
     - ``clk``
     - The PHY takes the beat. Only the first quad of a port is used.
   * - ``phy_link_up``
     - in
     - 12
     - ``clk``
     - The physical layer reports link up.
   * - ``phy_link_width``
     - in
     - 12 x 5
     - ``clk``
     - Trained lane count (1, 2, 4, 8, 16).
   * - ``phy_link_rate``
     - in
     - 12 x 3
     - ``clk``
     - Trained rate, 1 to 5 for 2.5, 5, 8, 16 and 32 GT/s.
   * - ``phy_hot_reset``
     - in
     - 12
     - ``clk``
     - The partner signals hot reset. Used on the upstream port only.
   * - ``phy_retrain_req``
     - out
     - 12
     - ``clk``
     - One-cycle pulse, retrain the link.
   * - ``phy_link_disable_req``
     - out
     - 12
     - ``clk``
     - Level, hold the link disabled.
   * - ``phy_hot_reset_req``
     - out
     - 12
     - ``clk``
     - Level, signal hot reset to the partner. Downstream ports only.
   * - ``hp_presence``
     - in
     - 8
     - async
     - Presence detect of the slot of port p at index p - 1.
   * - ``hp_attention_button``
     - in
     - 8
     - async
     - Attention button, high while pressed.
   * - ``hp_power_fault``
     - in
     - 8
     - async
     - Power fault, high while the fault lasts.
   * - ``hp_power_enable``
     - out
     - 8
     - ``clk``
     - Slot power on.
   * - ``hp_attention_led``
     - out
     - 8 x 2
     - ``clk``
     - Attention Indicator Control of the slot (1 on, 2 blink, 3 off).
   * - ``hp_power_led``
     - out
     - 8 x 2
     - ``clk``
     - Power Indicator Control of the slot (1 on, 2 blink, 3 off).
   * - ``pclk``
     - in
     - 1
     - n/a
     - APB clock, asynchronous to ``clk``, at most 533 MHz (the frequency
       the constraints time). It may stop between accesses and need not run
       while the APB port is unused.
   * - ``presetn``
     - in
     - 1
     - async
     - APB reset, active low.
   * - ``apb_psel``
     - in
     - 1
     - ``pclk``
     - APB select.
   * - ``apb_penable``
     - in
     - 1
     - ``pclk``
     - APB access phase.
   * - ``apb_pwrite``
     - in
     - 1
     - ``pclk``
     - APB write.
   * - ``apb_paddr``
     - in
     - 12
     - ``pclk``
     - APB byte address.
   * - ``apb_pwdata``
     - in
     - 32
     - ``pclk``
     - APB write data.
   * - ``apb_pstrb``
     - in
     - 4
     - ``pclk``
     - APB write strobes.
   * - ``apb_prdata``
     - out
     - 32
     - ``pclk``
     - APB read data.
   * - ``apb_pready``
     - out
     - 1
     - ``pclk``
     - APB ready.
   * - ``apb_pslverr``
     - out
     - 1
     - ``pclk``
     - APB error.
   * - ``mgmt_irq``
     - out
     - 1
     - ``clk``
     - Management interrupt, level (see ``IRQ_STATUS``).

PHY stream
==========

Lanes, quads and ports
----------------------

The PHY side is 12 quads of four lanes. Quads 0 to 3 are the upstream port.
The strap decides how quads 4 to 11 form downstream ports. A port's valid,
ready, link status and request signals are those of its first quad.

.. list-table::
   :header-rows: 1
   :widths: 20 16 16 16 16 16

   * - ``lane_mode``
     - Ports
     - Port 1
     - Port 2
     - Port 3
     - Port 4 to 8
   * - 0 (x16)
     - 1, 2
     - quads 4 to 7
     - quads 8 to 11
     - unused
     - unused
   * - 1 (x8)
     - 1 to 4
     - quads 4, 5
     - quads 6, 7
     - quads 8, 9
     - port 4 quads 10, 11, others unused
   * - 2 or 3 (x4)
     - 1 to 8
     - quad 4
     - quad 5
     - quad 6
     - port p quad p + 3

A port of q quads has a beat of 8q DWs. DW k of the beat is DW j = k mod 8 of
quad (first quad + k div 8), in ``data[32*j +: 32]`` of that quad, and its
markers are bit j of that quad's marker vectors. DW 0 is first on the wire, and
byte 0 of every DW is in bits 31:24. A link can train narrower or slower than
its strap. The beat keeps its width and the PHY delivers fewer valid beats.

Packets
-------

A TLP on the stream is a sequence DW, the TLP DWs and the LCRC DW. The sequence
DW is {20'b0, seq[11:0]}. The LCRC is the CRC of PCI Express Base
Specification, Revision 5.0, Section 3.6.2.1, over the 2-byte sequence field
{4'h0, seq} followed by the TLP bytes. It equals the IEEE 802.3 CRC-32 of those
bytes as zlib computes it, and its DW carries that value least significant byte
first: bits 31:24 hold CRC bits 7:0 and bits 7:0 hold CRC bits 31:24. The start
marker is on the sequence DW and the end marker on the LCRC DW. A bad end
(bad-end marker together with the end marker) marks a nullified TLP, whose
LCRC DW is inverted.

A DLLP is two DWs. DW 0 is the 4-byte body, byte 0 being the DLLP type. DW 1
holds the CRC-16 in bits 31:16 and zero in bits 15:0. The CRC-16 is the one
cocotbext-pcie packs: the reflected CRC with polynomial 0x100B (0xD008
reflected) and seed 0xFFFF over the four body bytes, complemented, with its
bits 7:0 in bits 31:24 and its bits 15:8 in bits 23:16.
The DLLP start marker is on DW 0, and DLLPs carry no end marker. A TLP or DLLP
can start on any DW and continue into the next beat. DWs outside a packet are
idle, are ignored on receive and are zero on transmit.

Receive
-------

A receive beat is taken in every cycle in which ``phy_rx_valid`` is high, and
the receive stream cannot be stalled. Inside a TLP, ``phy_rx_valid`` is low for
at most one cycle at a time and in at most one cycle of every 13, because the
PHY delivers a data stream without gaps apart from its rate-matching slots.
This bound holds at the strap width and full rate. A link trained narrower or
slower delivers valid beats in the share of cycles that its trained lanes times
rate give of the strap's, spread as evenly as that share allows, besides the
rate-matching slots. A longer gap inside a TLP happens only when the link goes
down, and the TLP then ends bad. The stream is packed as on the wire, so an x16 beat can
hold up to 7 TLP starts and 16 DLLPs (4 and 8 for x8, 2 and 4 for x4), and the
switch takes every one of them. The PHY model delivers beats in 12 of 13
cycles, which is the Gen5 rate after 128b/130b coding.

The stream is expected only while ``phy_link_up`` is high. Everything
received while it is low, and in the cycle in which it rises, is ignored. ``phy_link_width`` and ``phy_link_rate`` are sampled while
``phy_link_up`` is high and are expected to stay constant until it falls.

Each break of these rules is one Receiver Error of the port (see Errors): an
end outside a TLP, a TLP or DLLP start inside a TLP, and a TLP or DLLP start on
the second DW of a DLLP. The TLP in progress then ends bad, a DLLP cut short
is a Bad DLLP, and the new start is taken.

A start inside a TLP ends that TLP with its last DW before the start, wherever
the start falls in the beat, DW 0 included. The ingress sees a bad end and
frees what the TLP took. The cut TLP is not counted as a Bad TLP, because its
Receiver Error already counts the break. If its sequence number was
NEXT_RCV_SEQ, a Nak is scheduled unless one is, and it is never acknowledged,
so the partner sends it again. Behind a DLLP start, whatever is left of the cut
TLP lies outside a packet. Its DWs are ignored, and its end marker is an end
outside a TLP.

Transmit
--------

A transmit beat moves in every cycle in which ``phy_tx_valid`` and
``phy_tx_ready`` are both high. Once the beat with a TLP's start has moved,
every cycle with ``phy_tx_ready`` high carries the next beat of that TLP
(``phy_tx_valid`` high) until its end. A beat carries at most one TLP start,
at most two TLP ends and at most two DLLP starts. ``phy_tx_valid`` is low from the cycle after
``phy_link_up`` falls until the cycle after it rises. When the link leaves DL_Active in the middle of a TLP, the rest of the TLP
is not sent. On a link trained narrower or slower than its strap, the PHY
takes transmit beats in the share of cycles that its trained lanes times rate
give of the strap's, as on receive.

TLPs are packed. A TLP that is waiting when the one before it ends starts in
the same beat, right after that end or after the DLLPs placed in the DWs
between them. A TLP start therefore follows DW 0 of the beat or a DW of a
packet, never an idle DW. A DLLP never continues into the next beat.

The egress hands the link layer a packed stream of TLP DWs, with a start
marker and the DW of header DW 0, and an end marker with the DW of the last TLP
DW. A TLP starts at DW 0 of a beat, or packed three DWs after the end of the
TLP before it, which leaves two free DWs for that TLP's LCRC and the next
sequence number. Behind an end in the last two DWs of a beat, the packed TLP
starts at DW 1 or 2 of the next beat. A beat has at most one start. It can hold
the end of the TLP open when the beat began, the start of the next TLP and the
end of that TLP as well. The end marker then gives the second end, and the
close marker (``link_close``, with ``link_close_bad`` for a bad end) gives the
first, which lies three DWs before the start. The close marker is low in every
other beat.

The link layer offers packing with ``link_egress_pack`` while it can take a new
TLP. A start three DWs behind an end in the same beat is offered only while
``link_egress_pack`` is high, and a start at DW 1 or 2 only when it was high as
the ending beat was taken. A beat offered with a packed start is taken even if
``link_egress_pack`` falls while the beat waits for ``link_egress_ready``. The egress packs every waiting TLP, crossed or
local, into the beat where the one before it ends, whether it ends in that beat
or runs on into the next. The ending beat is the tail beat (the beat that holds
only the DWs carried past the last crossbar beat), the beat after an end in the
last two DWs, or the beat built from the last crossbar beat. At every width the
crossbar output offers the first beat of the next packet (a whole row at x16)
beside a packet's last beat, so that the egress can take both in one cycle. The link layer writes each
beat as one replay row, keeps the start and end row and DW of every TLP by
sequence number, and replays each TLP turned back to DW 0. On the wire a beat
therefore carries up to two TLP ends, each with its LCRC.

On a link trained narrower or slower than its strap, the beats already queued
take longer to reach the PHY, and an Ack owed meanwhile would wait behind the
packed TLP. Packing is therefore offered only while no Ack can fall due before
the queued beats have left, and never where that time is longer than the Ack
coalescing time (for example x2 at 8 GT/s or 32 GT/s on an x8 strap), so TLPs
on such a link often start at DW 0.

For back-to-back writes with a 4-DW header, the table gives the PHY beat slots
per TLP that the wire needs (sequence DW, header, payload and LCRC divided by
the beat's DWs, and at least one because a beat has one TLP start) and the
figures measured with the PHY taking 12 beats of 13.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Payload
     - x16 wire
     - x16 measured
     - x8 wire
     - x8 measured
     - x4 wire
     - x4 measured
   * - 64 bytes
     - 1.000
     - 1.000
     - 1.375
     - 1.375
     - 2.750
     - 2.750
   * - 132 bytes
     - 1.219
     - 1.225
     - 2.438
     - 2.442
     - 4.875
     - 4.875
   * - 256 bytes
     - 2.188
     - 2.192
     - 4.375
     - 4.375
     - 8.750
     - 8.750

The measured figures come from ``make test.link_x16_packing``,
``make test.link_slot3_x8_packing`` and ``make test.link_slot5_x4_packing``
(120 writes of each size, seed 1). A test fails when a batch takes more slots
than the wire needs plus one beat at the edge of the window and the DWs of the
DLLPs sent in it.

Through the switch, 48 writes stored while the partner holds its posted
credits, or streamed by the root to a narrower port, are measured for every
payload from 4 to 512 bytes by ``make test.tb_transmit_packing_every_x8_port1_stored``
and the other ``tb_transmit_packing_every`` tests (ports 1 and 3 at x8, ports
1 and 5 at x4, port 1 and the root at x16, where no port is narrower than the
root and only the stored case runs). The older tests
``tb_transmit_packing_x16``, ``_x8``, ``_x4``, the ``_132`` forms and the
``tb_transmit_packing_sizes`` sweeps run subsets of these sizes on port 1. A
test fails when a batch takes more beats than the wire figure with the DWs of
the DLLPs sent to the partner in it, plus one beat per batch and one DW per
DLLP. The sizes that still miss are listed with their figures as known
issues. At x8 and x4 they are short writes streamed through the switch and a
few sizes that miss by one beat in a batch.

At x16 a crossbar output moves one row of 32 payload DWs a cycle, and a row
carries one packet, so a write of P payload DWs needs ceil(P/32) cycles of its
output. The wire needs fewer beat slots for writes whose last row is short
(with the PHY taking 12 beats of 13, payloads of 33 to 53, 65 to 82 and 97 to
112 DWs), so the next write is not yet staged when one ends and the write
takes about ceil(P/32) times 12/13 beat slots. A 132-byte write takes 1.875
beats at x16 against the 1.219 of the wire. Writes just above those ranges
also miss, by up to 2%. These misses are known issues. Where the next packet
is staged, the output offers its first row beside a held last row and the
egress packs it.

Requests to the PHY
-------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Signal
     - Asserted
   * - ``phy_retrain_req``
     - For one cycle when REPLAY_NUM rolls over, when software writes 1 to
       Retrain Link of a downstream bridge, and once in each L1 stay of a
       downstream port that has a TLP waiting (Power management).
   * - ``phy_link_disable_req``
     - While Link Disable of the downstream bridge is set or the port is
       contained, and from then until the link has been DL_Inactive, even
       when both are cleared first.
   * - ``phy_hot_reset_req``
     - While Secondary Bus Reset of the downstream bridge or of the upstream
       bridge is set, and from then until the link has been DL_Inactive, even
       when it is cleared first. Also from the cycle the upstream port's
       ``phy_hot_reset`` rises or its link leaves DL_Active until the
       downstream port's ``phy_link_up`` has been low for a cycle (at least
       one cycle).

The PHY is expected to drop the link (``phy_link_up`` low) while link disable
or hot reset is requested, so that a partner can never replay an old TLP into a
new session.

Data link layer
===============

Link states
-----------

The data link layer of a port registers ``phy_link_up``, ``phy_link_width``,
``phy_link_rate`` and the Max_Payload_Size of its bridge at its inputs, so it
follows each of them one cycle later. It is DL_Inactive while the registered
``phy_link_up`` is low. When it rises the port enters DL_Init, exchanges Data
Link Feature DLLPs (Scaled Flow Control is the only feature offered), then
InitFC1 and InitFC2 for P, NP and CPL, and becomes DL_Active as PCI Express
Base Specification, Revision 5.0, Sections 3.2 to 3.4 give. TLPs are sent only
while DL_Active. In the cycle after ``phy_link_up`` falls the port returns to
DL_Inactive, and its sequence numbers, replay buffer, Ack state and partner
credits are cleared.

A partner can enter DL_Active and send its first TLP before the port has seen
its InitFC2, so received TLPs are judged and acknowledged from FC_INIT2 on. A
TLP that starts with the sequence number NEXT_RCV_SEQ ends FC_INIT2, as an
InitFC2 or UpdateFC DLLP would, whatever its LCRC turns out to be.
``link_dl_state`` reads DL_Active no later than the cycle in which the first
DWs of that TLP reach the ingress. If its LCRC is bad it is answered with a Nak
as in DL_Active, and the port stays DL_Active. A TLP with any other sequence
number is handled as the table under Ack and Nak gives and does not end
FC_INIT2.

The ingress of a port takes the DWs of a TLP in every cycle in which
``link_dl_state`` reads DL_Active and the port is not closed. The ingress reads
the link state from its link layer in the same cycle, not from port-down,
which falls a few cycles after DL_Active. A TLP that the link layer
acknowledges is therefore never dropped because port-down has not yet
followed the link. A downstream port is closed while Link Disable or Secondary
Bus Reset is set or containment is in force, and from then until its link has
been DL_Inactive. Port 0 is closed while ``phy_hot_reset`` is high. A TLP that
has started when the port closes or leaves DL_Active ends bad at the ingress,
which frees what it took.

Ack and Nak
-----------

Sequence numbers are 12 bits and count modulo 4,096. Both sides start with
NEXT_TRANSMIT_SEQ and NEXT_RCV_SEQ at 0 and ACKD_SEQ at 4,095. The receiver
judges the TLPs of a beat one after the other in wire order, each at its start
against NEXT_RCV_SEQ as the TLPs that ended before it in the same beat have
left it. Nothing is judged ahead of an earlier TLP's verdict.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Received TLP
     - Action
   * - Sequence number equal to NEXT_RCV_SEQ, good LCRC
     - Passed to the ingress with a good end. NEXT_RCV_SEQ advances, a
       scheduled Nak is cancelled and an Ack is owed.
   * - Sequence number equal to NEXT_RCV_SEQ, LCRC mismatch or bad end
       without inverted LCRC
     - Bad TLP. The ingress sees a bad end and frees what the TLP took. A Nak
       is scheduled unless one is.
   * - Sequence number equal to NEXT_RCV_SEQ, bad end with inverted LCRC
       (nullified)
     - The ingress sees a bad end and frees what the TLP took. No error, Ack
       or Nak.
   * - Sequence number among the 2,048 before NEXT_RCV_SEQ (duplicate)
     - Recognized at its start and never reaches the ingress, so it takes no
       storage. An Ack is owed, so that the partner purges it.
   * - Any other sequence number
     - Bad TLP. Recognized at its start and never reaches the ingress. A Nak
       is scheduled unless one is.

Because the events of a beat are applied in wire order, a good TLP after a bad
one in the same beat cancels the Nak, and a bad one after a good one schedules
it. An Ack or Nak always carries NEXT_RCV_SEQ - 1 as committed, never a value
that counts a TLP whose LCRC has not been checked. Acks are coalesced, and the
Ack owed for a TLP is sent within the limit given under Ack latency. A
scheduled Nak is sent before an Ack owed at the same time.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Transmitter event
     - Action
   * - New TLP
     - Gets NEXT_TRANSMIT_SEQ, is stored in the replay buffer and sent. At
       most 2,048 TLPs are unacknowledged, and the replay buffer (8 KiB per
       quad) must have room for the whole TLP.
   * - TLP whose source ends bad
     - Sent with a bad end and inverted LCRC. Its sequence number stays
       unused for the next TLP and its replay buffer space is handed back.
   * - Ack or Nak with a sequence number from ACKD_SEQ to NEXT_TRANSMIT_SEQ - 1
     - Every TLP up to that number is purged and ACKD_SEQ takes it. If any TLP
       was purged, REPLAY_NUM is cleared and REPLAY_TIMER restarts. A Nak
       then starts a replay of every TLP still stored.
   * - Ack or Nak with any other sequence number
     - Data Link Protocol Error, the DLLP is otherwise ignored. This cannot
       happen on a channel that loses but never reorders.
   * - REPLAY_TIMER expires
     - Replay Timer Timeout, and a replay of every TLP still stored.
   * - Replay started with REPLAY_NUM at 3
     - REPLAY_NUM rolls over to 0, REPLAY_NUM Rollover is reported and
       ``phy_retrain_req`` pulses. The replay goes on.

A replay resends the stored TLPs oldest first with their own sequence numbers,
and no new TLP is sent until it ends. A replay needs no credits, because the
replayed TLPs already hold theirs. A replay starts only after the TLP being
written to the replay buffer has ended, because the buffer has one port. A Nak
during a replay restarts it from the oldest stored TLP at the next TLP
boundary. TLPs that an Ack purges during a replay are skipped from the next
TLP boundary on.

The limit of 2,048 unacknowledged TLPs matters. With more TLPs stored than half
the sequence space, the duplicate window aliases and a replayed TLP can be
taken as new.

Ack latency
-----------

The Ack latency of a good TLP is counted in ``clk`` cycles, from the edge at
which the link layer takes the beat with the TLP's end to the edge at which the
PHY takes the beat with the first Ack that covers it. It must not exceed the
AckNak latency limit of PCI Express Base Specification, Revision 5.0, Section
3.6.3.1, for the trained rate and width and the Max_Payload_Size programmed in
Device Control of the port's bridge. Values above 512 bytes act as 512 bytes,
as everywhere in the switch. The limit in force is the one programmed when the
TLP ends, and a change of Max_Payload_Size takes effect within 3 cycles, also
while TLPs flow. The limits in symbol times are converted to cycles of
1.876 ns and rounded down. A symbol time is 0.25 ns at 32 GT/s and doubles at
each lower rate. The table gives the limits in cycles.

.. list-table::
   :header-rows: 1
   :widths: 20 20 12 12 12 12 12

   * - Trained rate
     - Max_Payload_Size
     - x1
     - x2
     - x4
     - x8
     - x16
   * - 32 GT/s
     - 128 bytes
     - 44
     - 29
     - 22
     - 21
     - 19
   * - 32 GT/s
     - 256 bytes
     - 68
     - 41
     - 28
     - 27
     - 22
   * - 32 GT/s
     - 512 bytes
     - 87
     - 51
     - 33
     - 24
     - 24
   * - 16 GT/s
     - 128 bytes
     - 88
     - 59
     - 45
     - 43
     - 38
   * - 16 GT/s
     - 256 bytes
     - 136
     - 83
     - 57
     - 54
     - 44
   * - 16 GT/s
     - 512 bytes
     - 174
     - 102
     - 66
     - 48
     - 48
   * - 8 GT/s
     - 128 bytes
     - 177
     - 119
     - 90
     - 86
     - 76
   * - 8 GT/s
     - 256 bytes
     - 272
     - 166
     - 114
     - 108
     - 89
   * - 8 GT/s
     - 512 bytes
     - 349
     - 205
     - 133
     - 97
     - 97
   * - 5 GT/s
     - 128 bytes
     - 307
     - 190
     - 132
     - 125
     - 105
   * - 5 GT/s
     - 256 bytes
     - 497
     - 285
     - 180
     - 168
     - 131
   * - 5 GT/s
     - 512 bytes
     - 650
     - 362
     - 218
     - 146
     - 146
   * - 2.5 GT/s
     - 128 bytes
     - 505
     - 272
     - 155
     - 142
     - 102
   * - 2.5 GT/s
     - 256 bytes
     - 886
     - 462
     - 251
     - 228
     - 153
   * - 2.5 GT/s
     - 512 bytes
     - 1,191
     - 616
     - 328
     - 183
     - 183

The tests below measure the worst latency at 32 GT/s, and on three links
trained narrower or slower than their strap. The idle tests (seed 1)
send 24 single 128-byte writes after at least 100 idle cycles and then 300
back to back, with Max_Payload_Size at 128 bytes and no TLPs from the port.
The loaded tests send a 128-byte write every 7 cycles while the port sends
writes of Max_Payload_Size back to back. Max_Payload_Size starts at 256 bytes
and is set to 512 bytes after 80 of the 160 writes. The trained tests are
loaded tests in which the PHY gives the link its share of receive and transmit
beats (1 in 16 cycles for x2 at 8 GT/s on an x8 strap). Every test fails when
any TLP is acknowledged later than its limit or not at all.

.. list-table::
   :header-rows: 1
   :widths: 8 20 16 10 10 36

   * - Width
     - Partner writes
     - Max_Payload_Size
     - Limit
     - Worst
     - Make target
   * - x16
     - single, after idle
     - 128 bytes
     - 19
     - 14
     - ``make test.link_x16_ack_latency``
   * - x16
     - back to back
     - 128 bytes
     - 19
     - 15
     - ``make test.link_x16_ack_latency``
   * - x16
     - port sending
     - 256 bytes
     - 22
     - 17
     - ``make test.link_x16_ack_latency_loaded``
   * - x16
     - port sending
     - 512 bytes
     - 24
     - 19
     - ``make test.link_x16_ack_latency_loaded``
   * - x8
     - single, after idle
     - 128 bytes
     - 21
     - 15
     - ``make test.link_slot3_x8_ack_latency``
   * - x8
     - back to back
     - 128 bytes
     - 21
     - 16
     - ``make test.link_slot3_x8_ack_latency``
   * - x8
     - port sending
     - 256 bytes
     - 27
     - 22
     - ``make test.link_slot3_x8_ack_latency_loaded``
   * - x8
     - port sending
     - 512 bytes
     - 24
     - 22
     - ``make test.link_slot3_x8_ack_latency_loaded``
   * - x4
     - single, after idle
     - 128 bytes
     - 22
     - 13
     - ``make test.link_slot5_x4_ack_latency``
   * - x4
     - back to back
     - 128 bytes
     - 22
     - 13
     - ``make test.link_slot5_x4_ack_latency``
   * - x4
     - port sending
     - 256 bytes
     - 28
     - 21
     - ``make test.link_slot5_x4_ack_latency_loaded``
   * - x4
     - port sending
     - 512 bytes
     - 33
     - 28
     - ``make test.link_slot5_x4_ack_latency_loaded``
   * - x2, 8 GT/s, x8 strap
     - port sending
     - 256 bytes
     - 166
     - 160
     - ``make test.link_slot3_x8_ack_latency_x2_8gts``
   * - x2, 8 GT/s, x8 strap
     - port sending
     - 512 bytes
     - 205
     - 176
     - ``make test.link_slot3_x8_ack_latency_x2_8gts``
   * - x2, 32 GT/s, x8 strap
     - port sending
     - 256 bytes
     - 41
     - 32
     - ``make test.link_slot3_x8_ack_latency_x2_32gts``
   * - x2, 32 GT/s, x8 strap
     - port sending
     - 512 bytes
     - 51
     - 44
     - ``make test.link_slot3_x8_ack_latency_x2_32gts``
   * - x16, 8 GT/s
     - port sending
     - 256 bytes
     - 89
     - 80
     - ``make test.link_x16_ack_latency_8gts``
   * - x16, 8 GT/s
     - port sending
     - 512 bytes
     - 97
     - 88
     - ``make test.link_x16_ack_latency_8gts``

Model checking
--------------

The Ack/Nak protocol was model-checked with rumur before the link layer RTL
was written (``make model``). Two Murphi models are kept in ``model/``. The
message model has one transmitter, one receiver and channels that drop or
corrupt TLPs and drop DLLPs but never reorder. The pipeline model follows the
RTL cycle by cycle: a receive beat with two TLP ends, the Ack/Nak stage a cycle
later, the purge table indexed by sequence number, the one-port replay RAM and
the replay drain. Both check delivery exactly once and in order, the replay
buffer against ACKD_SEQ and NEXT_TRANSMIT_SEQ, that no Ack or Nak falls outside
the window, and that from every state all TLPs can still be acknowledged.

.. list-table::
   :header-rows: 1
   :widths: 20 44 18 18

   * - Model
     - Size
     - States
     - Result
   * - Message
     - 2-bit sequence numbers, 2 stored TLPs
     - 922,208
     - no error, 16 s
   * - Message
     - 3-bit sequence numbers, 3 stored TLPs
     - 8,088,832
     - no error, 163 s
   * - Pipeline
     - 2-bit sequence numbers, 2 replay rows, one-row TLPs, two TLPs a beat
     - 781,230
     - no error, 164 s
   * - Pipeline
     - two-row TLPs, one TLP a beat, one message in flight
     - 379,677
     - no error, 125 s

Larger pipeline sizes (three rows, two-row TLPs and two TLPs a beat) ran past
five minutes and were cut down. The pipeline model leaves out Ack coalescing
delays beyond one cycle, retraining and the packer. With 3 stored TLPs and
2-bit sequence numbers the message model fails at once, which is the aliasing
that the limit above prevents.

Power management
----------------

ASPM is not supported. A downstream port that receives PM_Enter_L1 schedules
no TLP from the seventh cycle after the beat that ends the DLLP, although a TLP
scheduled before then can still start. It answers with PM_Request_Ack once
every TLP it sent has been acknowledged.

In L1 the PHY delivers no receive beats. After PM_Request_Ack the port sends no
TLP until ``phy_rx_valid`` has been low for 16 cycles and is then high again.
The 16 cycles are multiplied by the strap's lanes over the trained lanes and by
32 GT/s over the trained rate, each ratio rounded up to a power of two, because
a narrower or slower link leaves longer gaps in L0. A port that has a TLP
waiting in L1 pulses ``phy_retrain_req`` once to bring the link back to L0.

The upstream port asks for L1 with PM_Enter_L1 while the upstream bridge is in
D3hot, once it has had no TLP to send or to be acknowledged for 32 cycles in a
row. A TLP on its way from the configuration unit or the crossbar counts as one
to send, so the completion of the write that set D3hot is sent and acknowledged
first. The port then sends no TLP until the bridge is back in D0.

Routing
=======

Every TLP that passes the data link checks is checked and routed at the
ingress of its port, one header per cycle, in arrival order. The result is one
of the outcomes of ``route_kind_e``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Outcome
     - Effect
   * - ``ROUTE_PORT``
     - Forwarded to one egress port.
   * - ``ROUTE_BROADCAST``
     - Forwarded to every active downstream port. A copy for a port that is
       down is dropped.
   * - ``ROUTE_CONFIG``
     - Register access in a bridge of the switch (Configuration space).
   * - ``ROUTE_MESSAGE``
     - Consumed by the switch (messages of the table below).
   * - ``ROUTE_UNSUPPORTED``
     - A non-posted request is answered with an Unsupported Request
       completion. A posted request or completion is dropped. The error is
       logged in the ingress port's bridge.
   * - ``ROUTE_DROP``
     - Discarded without an answer. This is the outcome of a Malformed TLP, a
       TLP that ended bad, a TLP received while its port is down, a posted
       request, completion or message routed to a downstream port that is
       down, and every TLP
       routed to port 0 while the upstream link is not DL_Active.

The rules below name the bridges involved. A TLP from the upstream port passes
the upstream bridge from primary to secondary and then the bridge of its
egress port from primary to secondary. A TLP from downstream port i passes
bridge i from secondary to primary, and then either the upstream bridge from
secondary to primary (toward port 0) or bridge e from primary to secondary
(peer-to-peer toward port e).

Windows and enables
-------------------

A bridge claims a memory address when the address lies in its memory window or
its prefetchable window. The memory window covers Memory Base to Memory Limit +
0xFFFFF of 32-bit addresses only. The prefetchable window covers the 64-bit
Prefetchable Base to Prefetchable Limit + 0xFFFFF. A bridge claims an I/O
address when it lies in I/O Base to I/O Limit + 0xFFF. A window whose base is
above its limit is empty.

The legacy ranges are not decoded. ISA Enable, VGA Enable and VGA 16-bit Decode
in Bridge Control are hardwired to zero, so a bridge never claims the VGA
memory range (0xA0000 to 0xBFFFF) or the VGA I/O ranges by those bits, and
never excludes the ISA aliases from its I/O window. Software that needs a VGA
device behind a downstream port must cover it with that port's windows. A bridge claims a bus number
from its Secondary to its Subordinate Bus Number. A downstream bridge whose
Secondary Bus Number is 0 claims no bus number.

Memory and I/O requests that go downstream through a bridge need its Memory
Space Enable or I/O Space Enable. Memory and I/O requests that go upstream
through a bridge, including MSI writes, need its Bus Master Enable. Completions
and messages are not gated by the Command enables. A failed enable gives
``ROUTE_UNSUPPORTED``.

Requests by address
-------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Memory or I/O request
     - Outcome
   * - From port 0, claimed by the upstream bridge and by downstream bridge e
     - ``ROUTE_PORT`` e, if the enables of both bridges allow.
   * - From port 0, not claimed by the upstream bridge, or claimed by no
       downstream bridge
     - ``ROUTE_UNSUPPORTED``.
   * - From port i, claimed by bridge i
     - ``ROUTE_UNSUPPORTED`` (never back out).
   * - From port i, claimed by downstream bridge e (e not i)
     - ``ROUTE_PORT`` e, if ``P2P_MASK[i]`` bit e is set, Bus Master Enable
       of bridge i and the enable of bridge e allow.
   * - From port i, claimed by the upstream bridge but by no downstream bridge
     - ``ROUTE_UNSUPPORTED``.
   * - From port i, claimed by no bridge
     - ``ROUTE_PORT`` 0, if Bus Master Enable of bridge i and of the upstream
       bridge allow.

The rows are checked in order. Where several downstream bridges claim one
address or bus number (a software error), the lowest-numbered of them decides,
here and under Completions and messages by ID, and the TLP is
``ROUTE_UNSUPPORTED`` only when that port is its ingress. Messages routed
by address follow the same table without the enables and the peer-to-peer mask.
Memory Read Lock requests and AtomicOp requests (FetchAdd, Swap, CAS) are
``ROUTE_UNSUPPORTED``, because the switch supports neither locked transactions
nor AtomicOp routing. Locked completions are Unexpected Completions. Fmt and
Type values that PCI Express Base Specification, Revision 5.0, Table 2-3 does
not define, the deprecated TCfgRd and TCfgWr included, are Malformed.

Completions and messages by ID
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Completion or ID-routed message, target bus b
     - Outcome
   * - From port 0, b claimed by downstream bridge e and by the upstream
       bridge
     - ``ROUTE_PORT`` e.
   * - From port 0, b equal to the upstream Secondary Bus Number
     - Completion: Unexpected Completion, dropped. Message: ``ROUTE_MESSAGE``.
   * - From port 0, any other b
     - Completion: Unexpected Completion, dropped. Message:
       ``ROUTE_UNSUPPORTED``.
   * - From port i, b claimed by bridge i
     - Completion: Unexpected Completion, dropped. Message:
       ``ROUTE_UNSUPPORTED`` (never back out).
   * - From port i, b claimed by downstream bridge e (e not i)
     - ``ROUTE_PORT`` e. A message also needs ``P2P_MASK[i]`` bit e, else
       ``ROUTE_UNSUPPORTED``.
   * - From port i, b equal to the upstream Secondary Bus Number
     - Completion: Unexpected Completion, dropped. Message: ``ROUTE_MESSAGE``.
   * - From port i, b claimed by the upstream bridge but by no downstream
       bridge
     - Completion: Unexpected Completion, dropped. Message:
       ``ROUTE_UNSUPPORTED``.
   * - From port i, b claimed by no bridge
     - ``ROUTE_PORT`` 0.

The rows are checked in order. A completion never needs a tracker entry to be
routed. Completions are not subject to the peer-to-peer masks, so the answer to
a request that was allowed always gets through. A dropped completion is logged
as Unexpected Completion in the ingress port's bridge and has outcome
``ROUTE_UNSUPPORTED``.

Implicit routing
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Message
     - From port 0
     - From port i
   * - Routed to root (000)
     - ``ROUTE_UNSUPPORTED``
     - ``ROUTE_PORT`` 0, ERR messages as below
   * - Broadcast from root (011)
     - ``ROUTE_BROADCAST``
     - ``ROUTE_UNSUPPORTED``
   * - Local (100): Assert_INTx, Deassert_INTx
     - Malformed
     - ``ROUTE_PORT`` 0 as an INTx operation (see Interrupts)
   * - Local (100): Set_Slot_Power_Limit
     - ``ROUTE_MESSAGE``, captured in Device Capabilities. A poisoned one is
       ``ROUTE_UNSUPPORTED``, is not captured and logs Unsupported Request
       alone.
     - ``ROUTE_MESSAGE``, ignored
   * - Local (100): Vendor_Defined Type 0
     - ``ROUTE_UNSUPPORTED``
     - ``ROUTE_UNSUPPORTED``
   * - Local (100): any other
     - ``ROUTE_MESSAGE``, ignored
     - ``ROUTE_MESSAGE``, ignored
   * - Gathered to root (101), any message code
     - ``ROUTE_UNSUPPORTED``
     - ``ROUTE_MESSAGE``. PME_TO_Ack counts toward the gather (see
       PME_Turn_Off), and any other code is ignored.
   * - Reserved routing (110, 111)
     - ``ROUTE_MESSAGE``, ignored
     - ``ROUTE_MESSAGE``, ignored

ERR_COR, ERR_NONFATAL and ERR_FATAL from port i go to port 0 unchanged when
Bridge Control SERR# Enable is set in bridge i and in the upstream bridge, and
are dropped otherwise. Either way they are logged in bridge i (see Errors).
PME_Turn_Off from port 0 is broadcast and also starts a gather.

Configuration requests follow the table under Configuration space. A Type 1
request for the Secondary Bus Number of bridge p becomes a Type 0 request at
the egress of port p, and only its Type field changes. A TLP is never routed
back to its ingress port.

Port state
----------

A TLP received while its egress port is down is treated as routed to a down
port, even when the port is up again by the time its header is routed. The
ingress samples port-down when it stores the header and again when it routes
it, and the egress counts as down if either sample shows it down. A
non-posted request routed to a downstream port that is down is answered with
an Unsupported Request completion, and a posted request, completion or message
routed there is ``ROUTE_DROP``. Neither logs an error. A TLP
routed before its egress port goes down keeps its route and is drained as under
Port-down, which logs no error. A bridge that the strap leaves out claims
nothing.

Cut-through
-----------

A TLP is requested at the scheduler as soon as its header is routed when the
ingress bandwidth (trained lanes times rate) is at least the egress bandwidth.
Otherwise it is requested after its good end. If a cut-through TLP ends bad at
the ingress, or its ingress link drops before its end, the egress ends it with
a bad end and inverted LCRC. The nullified TLP consumes no sequence number, and
the partner credits it was given are returned. The egress starts to send a cut-
through TLP only when two crossbar rows or the whole packet are present. With
the receive gaps bounded as in Receive, that lead keeps the transmit stream fed
until the TLP's end.

Ordering
========

The switch keeps the ordering rules of PCI Express Base Specification,
Revision 5.0, Section 2.4.1 for TLPs that enter on one port and leave on one
port. TLPs from different ingress ports have no order between them at an
egress, and the arbitration decides. Each ingress keeps three queues for each
egress: posted (P), non-posted (NP) and completions (CPL).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Pair, same ingress and egress
     - Rule as implemented
   * - P after P
     - Never passes. The posted queue is a FIFO per egress, whatever RO says.
   * - NP after NP, CPL after CPL
     - Never passes (FIFO).
   * - P after NP or CPL
     - Always free to pass, so a posted write never waits behind a
       non-posted request or a completion.
   * - NP or CPL after NP or CPL of the other class
     - Free in both directions.
   * - NP or CPL after P
     - Waits until every posted TLP that entered before it has left, with the
       exceptions below.
   * - CPL with RO set, after P
     - May pass.
   * - CPL without data, after P
     - May pass. These are I/O and configuration write completions and
       completions with error status.
   * - NP with IDO set, after P
     - May pass when every posted TLP ahead of it in the queue pair has one and
       the same Requester ID, and that ID differs from its own Requester ID.
       Otherwise it waits.
   * - CPL with IDO set, after P
     - Waits unless one of the rows above lets it pass. IDO of a completion is
       not used, which the ordering rules allow.

The wait is kept with stamps. Each NP and CPL entry records the number of
posted TLPs enqueued before it for its egress, and it leaves only after that
many have left. The IDO test uses one record per posted queue that holds the
Requester ID of all queued posted TLPs when they share one, and marks the
queue mixed otherwise. The test is exact for one requester and conservative
for several.

Broadcast TLPs of the upstream port wait in a ring of eight entries, in which
every egress keeps its own place. Each copy keeps its place among the posted
TLPs of port 0 to that egress, in both directions, by enqueue stamps. It has no
order against the copies and TLPs of the other egresses, so a copy that waits
for the posted credits of one egress never delays another egress in order.
Credits are another matter, because the credits that an ingress advertises for
a class are shared by every egress it feeds. A TLP that waits for a stalled
egress keeps its header and data credits until it leaves, so enough of them
can hold every posted credit of the port, and then its partner can send no
posted TLP to any egress. A broadcast
leaves the ring once every active downstream egress has sent its copy or
skipped it while down. While eight broadcasts wait, the next broadcast of port
0 waits at the queue input, and the later TLPs of port 0 wait behind it. INTx
messages and INTx clear markers travel in the posted queue of their ingress, so
they stay behind every earlier posted write of their port.

TLPs that the switch makes (configuration completions, Unsupported Request
completions for the port's own requests, messages, MSI writes,
Set_Slot_Power_Limit) come from the egress's local queue, which is one more
requester of that egress and has no order against the other ingress ports.
Unsupported Request completions for requests that failed routing leave the
egress of their own port in the order their requests arrived. Requests drained
for a down port, and those that the reader releases or the crossbar discards
after they left the ordering queue, are answered from the same queue. The
answer queue takes requests that failed routing and requests handed back by
the reader in turn, and it holds back the reader until it has room, so no
answer is lost.

Flow control
============

Credits and buffers
-------------------

A data credit is 16 bytes and a header credit is one header. Each quad owns
24 KiB of receive payload (eight sub-banks of 192 rows of 16 bytes) and 224
header entries (eight banks of 28), and a port uses those of its quads. A TLP
of n payload bytes takes ceil(n/16) data credits. It takes as many granules,
or ceil((n+4)/16) with a TLP Digest, which is stored and forwarded but is not
payload. Of the 224
header entries of a quad, 192 are advertised and 32 (four per bank) are spare.

Each class has its own allocation and never lends credits to another class,
because credits advertised to the partner cannot be taken back. InitFC
advertises the whole allocation of every class, and each UpdateFC returns to a
class what its stored TLPs gave back. No class is advertised infinite. The
allocations depend on whether the link session negotiated Scaled Flow Control.

.. list-table:: Allocation per class with Scaled Flow Control
   :header-rows: 1
   :widths: 34 22 22 22

   * - Per port
     - x16
     - x8
     - x4
   * - P header, data
     - 320, 2,368
     - 160, 1,184
     - 80, 592
   * - NP header, data
     - 128, 64
     - 64, 32
     - 32, 16
   * - CPL header, data
     - 320, 2,368
     - 160, 1,184
     - 80, 592

.. list-table:: Allocation per class without Scaled Flow Control
   :header-rows: 1
   :widths: 34 22 22 22

   * - Per port
     - x16
     - x8
     - x4
   * - P header, data
     - 127, 2,047
     - 127, 1,184
     - 80, 592
   * - NP header, data
     - 127, 64
     - 64, 32
     - 32, 16
   * - CPL header, data
     - 127, 2,047
     - 127, 1,184
     - 80, 592

The upstream port is x16. The ingress takes the Scaled Flow Control state of
each link session from its link layer when the session starts, and the
allocation holds until the link leaves DL_Active. When the link returns, after
a link down or when a contained port is released, the new session starts from
its own InitFC and scale. TLPs still stored from the previous session return
their space before the class is advertised beyond its InitFC.

The credit round trip that each allocation covers at the full rate of its
port is given below. Data is counted at 63 bytes per nanosecond for x16 (Gen5
after 128b/130b coding, pro-rated for x8 and x4), and headers at one TLP per
cycle for x16, one per two cycles for x8 and one per four cycles for x4.

.. list-table:: Credit round trip covered at full rate
   :header-rows: 1
   :widths: 34 22 22 22

   * - P or CPL
     - x16
     - x8
     - x4
   * - Data, with Scaled Flow Control
     - 601 ns
     - 601 ns
     - 601 ns
   * - Data, without
     - 520 ns
     - 601 ns
     - 601 ns
   * - Headers, with Scaled Flow Control
     - 600 ns
     - 600 ns
     - 600 ns
   * - Headers, without
     - 238 ns
     - 476 ns
     - 600 ns

A partner with a 600 ns round trip can therefore keep posted writes and
completions each at full rate at the same time, with Scaled Flow Control. The
requirements first asked for 48 KiB of receive buffer per x16 port. That is
not enough, because credits cannot be lent between classes without stranding
them when a class stops, so posted and completion data each need 37.9 KB of
their own for the 600 ns round trip. Every header credit can also bring a
digest, and a TLP whose payload is a multiple of 16 bytes then takes one
granule beyond its data credits, so a quad must hold the data and header
credits of its allocations together (1,392 granules with Scaled Flow Control
at every width). The buffer is therefore 96 KiB of payload and 896 header
entries per x16 port, and the 144 granules per quad beyond the allocations
absorb the uneven use of sub-banks.

Scaled Flow Control
-------------------

The switch offers Scaled Flow Control in the Data Link Feature exchange (PCI
Express Base Specification, Revision 5.0, Section 3.4.2). When both sides
support it, every class uses HdrScale and DataScale of 4 (encoding 10b), and
an advertised limit is rounded down to a multiple of 4. That covers up to 508
headers and 8,188 data credits per class, above the 320 headers and 2,368 data
credits of an x16 port. The outcome is settled when the exchange ends, and the
port waits a further 8 cycles before its first InitFC1, so that the credits it
advertises already follow the outcome. Without it a class
never has more than 127 header credits or 2,047 data credits outstanding, so
the allocations are cut to those figures. Partner credits are accepted with
any scale and as infinite.

Advertisement bounds
--------------------

The advertisement of a class only grows. It is limited by these rules:

* The credits of a class advertised and not yet used never exceed its
  allocation. A class is advertised more only while those credits, plus the
  space its stored TLPs hold, stay within its allocation.
* The data credits advertised and not yet used, summed over the classes, never
  exceed eight times the free rows of the fullest payload sub-bank, less two
  rows, nor eight times the free group-table rows, less three. Both bounds are
  further lowered by H, the header credits of the session's allocations summed
  over the classes (768, 384 or 192 for x16, x8 or x4 with Scaled Flow Control,
  381, 318 or 192 without), which keeps one granule for the digest of every
  header. Header credits follow the same rule with the header banks, less one
  row, and are not lowered. Credits that these bounds hold back are advertised
  as rows become free.

Each header is written to a header bank with the most free entries among the
banks not yet written in its beat, as counted a cycle earlier. Headers held
by one class are therefore spread over all eight banks, so a class of held
requests does not stop the header credits of the others.

Payload granules follow the stream, granule n of a port going to sub-bank
n mod 8. A stored TLP of g granules holds at most ceil(g/8) rows of any one
sub-bank. When one class stops with R rows of the fullest sub-bank held by
its stored TLPs, the data credits advertised to all classes together are
therefore at least 8 x (192 x quads - 2 - R) - H. The bound that verification
checks is as follows:

* A stopped posted or completion class whose TLPs take at most eight
  granules (up to 128 bytes, or 124 bytes with a digest) holds at most one
  row of a sub-bank per header, at most 80 x quads rows. The other two
  classes then keep their whole allocations (608 x quads data credits, within
  the bound of at least 704 x quads - 16).
* The worst case is a stopped class of 128-byte TLPs with a digest, each
  holding two rows of one sub-bank, and header-only TLPs with a digest on its
  remaining headers, each holding one. With Scaled Flow Control the data
  credits advertised to all classes together can then fall to 432 (x16), 208
  (x8) or 96 (x4) until the stopped class drains, and without it to 2,691
  (x16), 538 (x8) or 96 (x4).

A TLP counts against the credits when it passes the data link checks. A TLP
that ends bad (LCRC mismatch, nullified) frees what it took without an
UpdateFC. A duplicate or out-of-sequence TLP takes nothing. A TLP that the
ingress drops, or answers with an Unsupported Request completion, returns its
credits when its storage is freed. A TLP that finds no room, which only
happens when the partner exceeds its credits, has its writes suppressed, is
dropped and is a Receiver Overflow error. A TLP whose header or data credits,
added to those its class has taken earlier in the session, exceed the class's
allocation (with Scaled Flow Control, up to three units above the last
advertisement) is dropped in the same way even when it finds room,
and a copy of it that has already started cut-through is nullified. After a
Receiver Overflow of either kind the credits of that session are not
advertised further until the link restarts. A Malformed TLP whose Fmt and Type
are not defined takes and returns
the credits of the class its Type field names: CPL for the completion types, P
for the message types and for the memory type with data, and NP for the rest.

Release of stored TLPs
----------------------

The storage and credits of a stored TLP return once. A transferred TLP returns
them with its last crossbar row. A broadcast TLP returns them once its port
mask is complete and every copy has been read. Every other TLP is released
without a transfer, and you can expect this
for a TLP routed to a down port, one from an old session of the upstream link,
one that ended bad, a message that the switch consumes and a descriptor that
the ordering queue drains for a down port. A release never delays the routing
of later TLPs of the same port, and it returns its credits only after the TLP
has ended.

The reader is budgeted one cycle for each crossbar row, each header-only TLP
and each release step of eight granules, and the cycles it takes today are
given under Ingress transaction layer in the architecture description. When
transfers and releases both wait, it takes them in turn. An ingress holds ``slot_bookings(SLOT)`` bookings at most, of
which up to ``handover_bookings(SLOT)`` (four at slots 0 to 2 and three
elsewhere) wait in the ordering queue and the rest are taken by the reader and
not yet crossed.

Partner credits
---------------

The egress keeps the partner's credits per class with the modular counters of
PCI Express Base Specification, Revision 5.0, Section 2.6.1. A TLP is booked to
an egress only when its class has the header and data credits it needs, and the
credits are taken when the booking is accepted. Every booking takes one header
credit and ceil(n/16) data credits for n payload bytes, a digest not counted.
If the TLP at the front of the arbitration does not fit, the egress holds that
class for it until returned credits cover it, so a large TLP is never starved
by small ones. A full non-posted tracker closes only the NP class (see
Tracker).

A booked TLP that is not sent returns its credits to its class. This covers a
TLP nullified at the egress, one discarded by the egress of a down port, a
take that the crossbar output discards because its egress is down (one header
credit and the data credits it was booked with), a consumed INTx message and
a clear marker that lowers no wire (Interrupts). A port whose link stays
DL_Active through containment therefore has all its partner credits back when
its down handling ends.

When the link leaves DL_Active the counters stop, and they restart from the
partner's next InitFC. Bookings still outstanding from the old session return
nothing, and every class of the port stays closed until the last of them has
been sent, discarded or returned.

UpdateFC is sent for a class when its limit has grown, and for every class at
least once every 30 microseconds while the link is DL_Active (PCI Express Base
Specification, Revision 5.0, Section 2.6.1.2).

Configuration space
===================

Bridges
-------

The switch is nine virtual PCI-to-PCI bridges, each a single-function device
with a Type 1 header. The upstream bridge is the function the root reaches on
the upstream link. Its secondary bus is the internal bus, on which the bridge of
each active downstream port sits. Bridges of ports that the strap leaves unused
do not exist.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Bridge
     - Requester and completer ID
     - Device/Port Type
   * - Upstream bridge (port 0)
     - Captured bus, device 0, function 0
     - 5, Upstream Port of a switch
   * - Downstream bridge of port p
     - Secondary Bus Number of the upstream bridge, device p - 1, function 0
     - 6, Downstream Port of a switch

The upstream bridge captures its bus number from the Bus Number field of every
Type 0 configuration write it receives (PCI Express Base Specification,
Revision 5.0, Section 2.2.6.2). It uses bus 0 until the first such write. The
IDs of the downstream bridges follow the Secondary Bus Number of the upstream
bridge from the commit of the write that changes it.

Configuration requests
----------------------

Only the upstream port accepts configuration requests. Each is served
completely, in arrival order, before the next one of the upstream port is
looked at. The outcome depends on the type and target ID, checked in the order
of the table. A request that a row sends to a bridge of the switch is answered
by that bridge.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Request
     - Outcome
   * - Type 0, function 0 (the device number is not checked)
     - Register access in the upstream bridge.
   * - Type 0, function other than 0
     - Unsupported Request.
   * - Type 1, bus outside Secondary to Subordinate Bus Number of the
       upstream bridge
     - Unsupported Request.
   * - Type 1, bus equal to the upstream Secondary Bus Number, device p - 1
       of an active downstream port p, function 0
     - Register access in the downstream bridge of port p.
   * - Type 1, bus equal to the upstream Secondary Bus Number, any other
       device or function
     - Unsupported Request.
   * - Type 1, bus equal to the Secondary Bus Number of downstream bridge p,
       device 0 or ARI Forwarding Enable of bridge p set
     - Forwarded to port p as Type 0 (the Type field changes, nothing else).
   * - Type 1, bus equal to the Secondary Bus Number of downstream bridge p,
       device other than 0 and ARI Forwarding Enable clear
     - Unsupported Request (device number rule).
   * - Type 1, bus above the Secondary and at most the Subordinate Bus Number
       of downstream bridge p
     - Forwarded to port p unchanged.
   * - Type 1, bus claimed by no downstream bridge
     - Unsupported Request.
   * - Any configuration request received on a downstream port
     - Unsupported Request.

Where the bus ranges of several downstream bridges overlap (a software error),
the lowest-numbered port claims the request. Unsupported Request means an
Unsupported Request completion from the upstream bridge and the Unsupported
Request error of the upstream port (see Errors). Command enables do not gate
configuration requests. A poisoned configuration write to a bridge of the
switch changes nothing, is answered with Unsupported Request and logs Poisoned
TLP Received at port 0.

A bridge completes a register access with Successful Completion status, its own
ID as completer ID, one DW of data for a read and none for a write, byte count
4 and lower address 0. Byte 0 of the data DW (bits 31:24 on the stream) is the
register byte at the DW's offset. The First DW Byte Enables select the bytes
that a write changes and that a read returns (bytes not enabled read zero). A
read has no side effect. Offsets that no field below occupies, up to 0xFFF,
read zero and ignore writes.

Commit of configuration writes
------------------------------

A configuration write changes its register only when it commits, after the
good end of its TLP. The upstream port holds its next TLP header until the
commit, so every TLP that follows the write on the upstream link is routed with
the new value. TLPs of other ports see the new value from the cycle after the
commit. A TLP whose header was routed before that keeps the routing it was
given, even while it is still queued. The completion of the write is queued
after the commit.

These fields drive routing and port state:

* Primary, Secondary and Subordinate Bus Number (ID routing, configuration
  requests, completions, the IDs of the downstream bridges).
* I/O Base and Limit, Memory Base and Limit, Prefetchable Memory Base and
  Limit with their upper halves (address routing).
* Command: I/O Space Enable and Memory Space Enable (requests that go
  downstream through the bridge), Bus Master Enable (requests that go upstream
  through the bridge, and MSI), SERR# Enable (error messages).
* Bridge Control: SERR# Enable (error messages from the secondary side),
  Secondary Bus Reset (reset and port-down).
* Device Control: Max_Payload_Size (Malformed check of the port's ingress,
  Ack latency limit of its link).
* Device Control 2: ARI Forwarding Enable (device number rule).
* Link Control: Link Disable (port-down).
* PMCSR: PowerState. While a bridge is in D3hot, routing treats its I/O Space,
  Memory Space and Bus Master Enable as clear. Configuration requests and
  completions still pass.

Register fields
---------------

Offsets are byte offsets in the function's configuration space and bits count
from the byte at that offset. ``up`` and ``down`` name the value on the upstream
and on the downstream bridges where they differ, and ``p`` is the port number.
Access types are those of PCI Express Base Specification, Revision 5.0,
Section 7.4. A sticky field (RWS, RW1CS, ROS) keeps its value through every
reset except ``rst_n``. Fields that the cocotbext-pcie function model sets for
endpoints only (the acceptable latencies of Device Capabilities) read zero
here, as Section 7.5.3.3 of the same specification requires for switch ports.

The capability list is PCI Power Management at 0x40, PCI Express at 0x48 and
MSI at 0x84, followed by the AER extended capability at 0x100.

Type 1 header
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 8 25 8 12 38

   * - Offset
     - Bits
     - Field
     - Access
     - Reset
     - Notes
   * - 0x00
     - 15:0
     - Vendor ID
     - RO
     - ``VENDOR_ID``
     - Parameter of ``pza_top``.
   * - 0x02
     - 15:0
     - Device ID
     - RO
     - ``DEVICE_ID``
     - Parameter of ``pza_top``, the same for all nine bridges.
   * - 0x04
     - 0
     - Command: I/O Space Enable
     - RW
     - 0
     - Routing, downstream direction.
   * - 0x04
     - 1
     - Command: Memory Space Enable
     - RW
     - 0
     - Routing, downstream direction.
   * - 0x04
     - 2
     - Command: Bus Master Enable
     - RW
     - 0
     - Routing, upstream direction, and MSI.
   * - 0x04
     - 6
     - Command: Parity Error Response
     - RW
     - 0
     - Master Data Parity Error.
   * - 0x04
     - 8
     - Command: SERR# Enable
     - RW
     - 0
     - Error messages of this bridge.
   * - 0x04
     - 10
     - Command: Interrupt Disable
     - RW
     - 0
     - INTx of this bridge.
   * - 0x04
     - other
     - Command
     - RO
     - 0
     -
   * - 0x06
     - 3
     - Status: Interrupt Status
     - RO
     - 0
     - INTx of this bridge pending.
   * - 0x06
     - 4
     - Status: Capabilities List
     - RO
     - 1
     -
   * - 0x06
     - 8
     - Status: Master Data Parity Error
     - RW1C
     - 0
     -
   * - 0x06
     - 11
     - Status: Signaled Target Abort
     - RW1C
     - 0
     -
   * - 0x06
     - 12
     - Status: Received Target Abort
     - RW1C
     - 0
     - Never set.
   * - 0x06
     - 13
     - Status: Received Master Abort
     - RW1C
     - 0
     - Never set.
   * - 0x06
     - 14
     - Status: Signaled System Error
     - RW1C
     - 0
     -
   * - 0x06
     - 15
     - Status: Detected Parity Error
     - RW1C
     - 0
     -
   * - 0x06
     - other
     - Status
     - RO
     - 0
     -
   * - 0x08
     - 7:0
     - Revision ID
     - RO
     - ``REVISION_ID``
     - Parameter of ``pza_top``.
   * - 0x09
     - 23:0
     - Class Code
     - RO
     - 0x060400
     - PCI-to-PCI bridge.
   * - 0x0C
     - 7:0
     - Cache Line Size
     - RW
     - 0
     - No effect.
   * - 0x0D
     - 7:0
     - Primary Latency Timer
     - RO
     - 0
     -
   * - 0x0E
     - 7:0
     - Header Type
     - RO
     - 0x01
     - Type 1, single function.
   * - 0x0F
     - 7:0
     - BIST
     - RO
     - 0
     -
   * - 0x10
     - 31:0
     - Base Address Register 0
     - RO
     - 0
     - Not implemented.
   * - 0x14
     - 31:0
     - Base Address Register 1
     - RO
     - 0
     - Not implemented.
   * - 0x18
     - 7:0
     - Primary Bus Number
     - RW
     - 0
     - Routing.
   * - 0x19
     - 7:0
     - Secondary Bus Number
     - RW
     - 0
     - Routing.
   * - 0x1A
     - 7:0
     - Subordinate Bus Number
     - RW
     - 0
     - Routing.
   * - 0x1B
     - 7:0
     - Secondary Latency Timer
     - RO
     - 0
     -
   * - 0x1C
     - 3:0
     - I/O Base: capability
     - RO
     - 0x1
     - 32-bit I/O addressing.
   * - 0x1C
     - 7:4
     - I/O Base: address 15:12
     - RW
     - 0
     - Routing.
   * - 0x1D
     - 3:0
     - I/O Limit: capability
     - RO
     - 0x1
     -
   * - 0x1D
     - 7:4
     - I/O Limit: address 15:12
     - RW
     - 0
     - Routing.
   * - 0x1E
     - 8
     - Secondary Status: Master Data Parity Error
     - RW1C
     - 0
     -
   * - 0x1E
     - 11
     - Secondary Status: Signaled Target Abort
     - RW1C
     - 0
     - Never set.
   * - 0x1E
     - 12
     - Secondary Status: Received Target Abort
     - RW1C
     - 0
     - Never set.
   * - 0x1E
     - 13
     - Secondary Status: Received Master Abort
     - RW1C
     - 0
     - Never set.
   * - 0x1E
     - 14
     - Secondary Status: Received System Error
     - RW1C
     - 0
     -
   * - 0x1E
     - 15
     - Secondary Status: Detected Parity Error
     - RW1C
     - 0
     -
   * - 0x1E
     - other
     - Secondary Status
     - RO
     - 0
     -
   * - 0x20
     - 3:0
     - Memory Base
     - RO
     - 0
     -
   * - 0x20
     - 15:4
     - Memory Base: address 31:20
     - RW
     - 0
     - Routing.
   * - 0x22
     - 3:0
     - Memory Limit
     - RO
     - 0
     -
   * - 0x22
     - 15:4
     - Memory Limit: address 31:20
     - RW
     - 0
     - Routing.
   * - 0x24
     - 3:0
     - Prefetchable Memory Base: capability
     - RO
     - 0x1
     - 64-bit addressing.
   * - 0x24
     - 15:4
     - Prefetchable Memory Base: address 31:20
     - RW
     - 0
     - Routing.
   * - 0x26
     - 3:0
     - Prefetchable Memory Limit: capability
     - RO
     - 0x1
     -
   * - 0x26
     - 15:4
     - Prefetchable Memory Limit: address 31:20
     - RW
     - 0
     - Routing.
   * - 0x28
     - 31:0
     - Prefetchable Base Upper 32 Bits
     - RW
     - 0
     - Routing, address 63:32.
   * - 0x2C
     - 31:0
     - Prefetchable Limit Upper 32 Bits
     - RW
     - 0
     - Routing, address 63:32.
   * - 0x30
     - 15:0
     - I/O Base Upper 16 Bits
     - RW
     - 0
     - Routing, address 31:16.
   * - 0x32
     - 15:0
     - I/O Limit Upper 16 Bits
     - RW
     - 0
     - Routing, address 31:16.
   * - 0x34
     - 7:0
     - Capabilities Pointer
     - RO
     - 0x40
     -
   * - 0x38
     - 31:0
     - Expansion ROM Base Address
     - RO
     - 0
     - Not implemented.
   * - 0x3C
     - 7:0
     - Interrupt Line
     - RW
     - 0
     - No effect.
   * - 0x3D
     - 7:0
     - Interrupt Pin
     - RO
     - 0x00 up, 0x01 down
     - Downstream bridges use INTA.
   * - 0x3E
     - 0
     - Bridge Control: Parity Error Response Enable
     - RW
     - 0
     - Secondary Master Data Parity Error.
   * - 0x3E
     - 1
     - Bridge Control: SERR# Enable
     - RW
     - 0
     - Forwarding of error messages from the secondary side.
   * - 0x3E
     - 2
     - Bridge Control: ISA Enable
     - RO
     - 0
     - Hardwired, not decoded.
   * - 0x3E
     - 3
     - Bridge Control: VGA Enable
     - RO
     - 0
     - Hardwired, not decoded.
   * - 0x3E
     - 4
     - Bridge Control: VGA 16-bit Decode
     - RO
     - 0
     - Hardwired, not decoded.
   * - 0x3E
     - 6
     - Bridge Control: Secondary Bus Reset
     - RW
     - 0
     - Reset and port-down.
   * - 0x3E
     - other
     - Bridge Control
     - RO
     - 0
     -

PCI Power Management capability
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only D0 and D3hot are supported. PowerState has the effect on routing given
above, and the link layer behavior in D3hot is given under Data link layer.

.. list-table::
   :header-rows: 1
   :widths: 9 8 25 8 12 38

   * - Offset
     - Bits
     - Field
     - Access
     - Reset
     - Notes
   * - 0x40
     - 7:0
     - Capability ID
     - RO
     - 0x01
     -
   * - 0x41
     - 7:0
     - Next Capability Pointer
     - RO
     - 0x48
     -
   * - 0x42
     - 2:0
     - PMC: Version
     - RO
     - 3
     -
   * - 0x42
     - 15:3
     - PMC: PME Clock, Immediate Readiness, DSI, Aux Current, D1, D2, PME
       Support
     - RO
     - 0
     - No D1, D2 or PME.
   * - 0x44
     - 1:0
     - PMCSR: PowerState
     - RW
     - 0
     - D0 (0) and D3hot (3). A write of 1 or 2 leaves the field unchanged
       and completes normally.
   * - 0x44
     - 3
     - PMCSR: No_Soft_Reset
     - RO
     - 1
     - D3hot to D0 keeps the registers.
   * - 0x44
     - 15:4
     - PMCSR: PME_En, Data_Select, Data_Scale, PME_Status
     - RO
     - 0
     -
   * - 0x46
     - 7:0
     - PMCSR_BSE
     - RO
     - 0
     -
   * - 0x47
     - 7:0
     - Data
     - RO
     - 0
     -

PCI Express capability
~~~~~~~~~~~~~~~~~~~~~~

The slot registers exist on the downstream bridges. On the upstream bridge the
Slot Capabilities, Slot Control and Slot Status registers read zero and ignore
writes. Slot Capabilities 2, Slot Control 2 and Slot Status 2 read zero on
every bridge.

.. list-table::
   :header-rows: 1
   :widths: 9 8 25 8 12 38

   * - Offset
     - Bits
     - Field
     - Access
     - Reset
     - Notes
   * - 0x48
     - 7:0
     - Capability ID
     - RO
     - 0x10
     -
   * - 0x49
     - 7:0
     - Next Capability Pointer
     - RO
     - 0x84
     -
   * - 0x4A
     - 3:0
     - PCIe Capabilities: Version
     - RO
     - 2
     -
   * - 0x4A
     - 7:4
     - PCIe Capabilities: Device/Port Type
     - RO
     - 5 up, 6 down
     - Upstream or Downstream Port of a switch.
   * - 0x4A
     - 8
     - PCIe Capabilities: Slot Implemented
     - RO
     - 0 up, 1 down
     -
   * - 0x4A
     - 13:9
     - PCIe Capabilities: Interrupt Message Number
     - RO
     - 0
     -
   * - 0x4C
     - 2:0
     - Device Capabilities: Max_Payload_Size Supported
     - RO
     - 2
     - 512 bytes.
   * - 0x4C
     - 5
     - Device Capabilities: Extended Tag Field Supported
     - RO
     - 1
     -
   * - 0x4C
     - 15
     - Device Capabilities: Role-Based Error Reporting
     - RO
     - 1
     -
   * - 0x4C
     - 25:18
     - Device Capabilities: Captured Slot Power Limit Value
     - RO
     - 0
     - Upstream bridge, from Set_Slot_Power_Limit. 0 down.
   * - 0x4C
     - 27:26
     - Device Capabilities: Captured Slot Power Limit Scale
     - RO
     - 0
     - As above.
   * - 0x4C
     - other
     - Device Capabilities
     - RO
     - 0
     - No phantom functions or FLR.
   * - 0x50
     - 0
     - Device Control: Correctable Error Reporting Enable
     - RW
     - 0
     -
   * - 0x50
     - 1
     - Device Control: Non-Fatal Error Reporting Enable
     - RW
     - 0
     -
   * - 0x50
     - 2
     - Device Control: Fatal Error Reporting Enable
     - RW
     - 0
     -
   * - 0x50
     - 3
     - Device Control: Unsupported Request Reporting Enable
     - RW
     - 0
     -
   * - 0x50
     - 4
     - Device Control: Enable Relaxed Ordering
     - RW
     - 1
     - No effect.
   * - 0x50
     - 7:5
     - Device Control: Max_Payload_Size
     - RW
     - 0
     - 128 bytes. Payload above it is Malformed at this port, and it selects
       the Ack latency limit of the port's link. Values above 2 act as 2.
   * - 0x50
     - 8
     - Device Control: Extended Tag Field Enable
     - RW
     - 0
     - No effect.
   * - 0x50
     - 11
     - Device Control: Enable No Snoop
     - RW
     - 1
     - No effect.
   * - 0x50
     - 14:12
     - Device Control: Max_Read_Request_Size
     - RW
     - 2
     - No effect.
   * - 0x50
     - other
     - Device Control
     - RO
     - 0
     -
   * - 0x52
     - 0
     - Device Status: Correctable Error Detected
     - RW1C
     - 0
     -
   * - 0x52
     - 1
     - Device Status: Non-Fatal Error Detected
     - RW1C
     - 0
     -
   * - 0x52
     - 2
     - Device Status: Fatal Error Detected
     - RW1C
     - 0
     -
   * - 0x52
     - 3
     - Device Status: Unsupported Request Detected
     - RW1C
     - 0
     -
   * - 0x52
     - other
     - Device Status
     - RO
     - 0
     -
   * - 0x54
     - 3:0
     - Link Capabilities: Max Link Speed
     - RO
     - 5
     - 32 GT/s.
   * - 0x54
     - 9:4
     - Link Capabilities: Maximum Link Width
     - RO
     - strap
     - 16 up. 16, 8 or 4 down.
   * - 0x54
     - 17:10
     - Link Capabilities: ASPM Support, L0s and L1 Exit Latency
     - RO
     - 0
     - No ASPM.
   * - 0x54
     - 19
     - Link Capabilities: Surprise Down Error Reporting Capable
     - RO
     - 0 up, 1 down
     -
   * - 0x54
     - 20
     - Link Capabilities: Data Link Layer Link Active Reporting Capable
     - RO
     - 0 up, 1 down
     -
   * - 0x54
     - 22
     - Link Capabilities: ASPM Optionality Compliance
     - RO
     - 1
     -
   * - 0x54
     - 31:24
     - Link Capabilities: Port Number
     - RO
     - p
     -
   * - 0x54
     - other
     - Link Capabilities
     - RO
     - 0
     -
   * - 0x58
     - 1:0
     - Link Control: ASPM Control
     - RW
     - 0
     - No effect.
   * - 0x58
     - 4
     - Link Control: Link Disable
     - RW down, RO up
     - 0
     - Port-down and ``phy_link_disable_req``.
   * - 0x58
     - 5
     - Link Control: Retrain Link
     - RW down, RO up
     - 0
     - Writing 1 pulses ``phy_retrain_req``. Reads 0.
   * - 0x58
     - 6
     - Link Control: Common Clock Configuration
     - RW
     - 0
     - No effect.
   * - 0x58
     - 7
     - Link Control: Extended Synch
     - RW
     - 0
     - No effect.
   * - 0x58
     - other
     - Link Control
     - RO
     - 0
     -
   * - 0x5A
     - 3:0
     - Link Status: Current Link Speed
     - RO
     - input
     - ``phy_link_rate`` of the port.
   * - 0x5A
     - 9:4
     - Link Status: Negotiated Link Width
     - RO
     - input
     - ``phy_link_width`` of the port.
   * - 0x5A
     - 13
     - Link Status: Data Link Layer Link Active
     - RO
     - 0
     - Downstream bridges, 1 while the link is DL_Active. 0 up.
   * - 0x5A
     - other
     - Link Status
     - RO
     - 0
     -
   * - 0x5C
     - 0
     - Slot Capabilities: Attention Button Present
     - RO
     - 0 up, 1 down
     -
   * - 0x5C
     - 1
     - Slot Capabilities: Power Controller Present
     - RO
     - 0 up, 1 down
     -
   * - 0x5C
     - 3
     - Slot Capabilities: Attention Indicator Present
     - RO
     - 0 up, 1 down
     -
   * - 0x5C
     - 4
     - Slot Capabilities: Power Indicator Present
     - RO
     - 0 up, 1 down
     -
   * - 0x5C
     - 6
     - Slot Capabilities: Hot-Plug Capable
     - RO
     - 0 up, 1 down
     -
   * - 0x5C
     - 14:7
     - Slot Capabilities: Slot Power Limit Value
     - RO
     - 0 up, 75 down
     - 75 W with scale 0.
   * - 0x5C
     - 16:15
     - Slot Capabilities: Slot Power Limit Scale
     - RO
     - 0
     -
   * - 0x5C
     - 18
     - Slot Capabilities: No Command Completed Support
     - RO
     - 0 up, 1 down
     -
   * - 0x5C
     - 31:19
     - Slot Capabilities: Physical Slot Number
     - RO
     - 0 up, p down
     -
   * - 0x5C
     - other
     - Slot Capabilities
     - RO
     - 0
     - No MRL sensor, interlock or surprise hot-plug.
   * - 0x60
     - 0
     - Slot Control: Attention Button Pressed Enable
     - RW down
     - 0
     -
   * - 0x60
     - 1
     - Slot Control: Power Fault Detected Enable
     - RW down
     - 0
     -
   * - 0x60
     - 3
     - Slot Control: Presence Detect Changed Enable
     - RW down
     - 0
     -
   * - 0x60
     - 5
     - Slot Control: Hot-Plug Interrupt Enable
     - RW down
     - 0
     -
   * - 0x60
     - 7:6
     - Slot Control: Attention Indicator Control
     - RW down
     - 3
     - Drives ``hp_attention_led``. 3 is off.
   * - 0x60
     - 9:8
     - Slot Control: Power Indicator Control
     - RW down
     - 3
     - Drives ``hp_power_led``. 3 is off.
   * - 0x60
     - 10
     - Slot Control: Power Controller Control
     - RW down
     - 0
     - 0 is on. ``hp_power_enable`` is its inverse.
   * - 0x60
     - 12
     - Slot Control: Data Link Layer State Changed Enable
     - RW down
     - 0
     -
   * - 0x60
     - other
     - Slot Control
     - RO
     - 0
     - All of Slot Control is RO 0 on the upstream bridge.
   * - 0x62
     - 0
     - Slot Status: Attention Button Pressed
     - RW1C down
     - 0
     - Rising edge of ``hp_attention_button``.
   * - 0x62
     - 1
     - Slot Status: Power Fault Detected
     - RW1C down
     - 0
     - Rising edge of ``hp_power_fault``.
   * - 0x62
     - 3
     - Slot Status: Presence Detect Changed
     - RW1C down
     - 0
     - Any change of ``hp_presence``.
   * - 0x62
     - 6
     - Slot Status: Presence Detect State
     - RO
     - input
     - ``hp_presence`` after synchronization. 0 up.
   * - 0x62
     - 8
     - Slot Status: Data Link Layer State Changed
     - RW1C down
     - 0
     - Link enters or leaves DL_Active.
   * - 0x62
     - other
     - Slot Status
     - RO
     - 0
     - All of Slot Status is RO 0 on the upstream bridge.
   * - 0x64
     - 31:0
     - Root Control, Root Capabilities
     - RO
     - 0
     - Not a root port.
   * - 0x68
     - 31:0
     - Root Status
     - RO
     - 0
     -
   * - 0x6C
     - 4:0
     - Device Capabilities 2: Completion Timeout Ranges and Disable
     - RO
     - 0
     -
   * - 0x6C
     - 5
     - Device Capabilities 2: ARI Forwarding Supported
     - RO
     - 0 up, 1 down
     -
   * - 0x6C
     - 6
     - Device Capabilities 2: AtomicOp Routing Supported
     - RO
     - 0
     - AtomicOps are Unsupported Requests.
   * - 0x6C
     - 16
     - Device Capabilities 2: 10-Bit Tag Completer Supported
     - RO
     - 1
     - 10-bit tags are routed.
   * - 0x6C
     - 20
     - Device Capabilities 2: Extended Fmt Field Supported
     - RO
     - 1
     -
   * - 0x6C
     - other
     - Device Capabilities 2
     - RO
     - 0
     - No LTR, OBFF, TLP prefixes or FRS.
   * - 0x70
     - 5
     - Device Control 2: ARI Forwarding Enable
     - RW down, RO up
     - 0
     - Device number rule.
   * - 0x70
     - other
     - Device Control 2
     - RO
     - 0
     -
   * - 0x72
     - 15:0
     - Device Status 2
     - RO
     - 0
     -
   * - 0x74
     - 7:1
     - Link Capabilities 2: Supported Link Speeds Vector
     - RO
     - 0x1F
     - 2.5 to 32 GT/s.
   * - 0x74
     - other
     - Link Capabilities 2
     - RO
     - 0
     -
   * - 0x78
     - 3:0
     - Link Control 2: Target Link Speed
     - RW
     - 5
     - No effect, the PHY trains by itself.
   * - 0x78
     - 4
     - Link Control 2: Enter Compliance
     - RW
     - 0
     - No effect.
   * - 0x78
     - 5
     - Link Control 2: Hardware Autonomous Speed Disable
     - RW
     - 0
     - No effect.
   * - 0x78
     - other
     - Link Control 2
     - RO
     - 0
     -
   * - 0x7A
     - 15:0
     - Link Status 2
     - RO
     - 0
     -
   * - 0x7C
     - 31:0
     - Slot Capabilities 2
     - RO
     - 0
     -
   * - 0x80
     - 15:0
     - Slot Control 2
     - RO
     - 0
     -
   * - 0x82
     - 15:0
     - Slot Status 2
     - RO
     - 0
     -

MSI capability
~~~~~~~~~~~~~~

MSI has one vector, a 64-bit address and no per-vector masking. A bridge sends
an MSI only while its MSI Enable and Bus Master Enable and the Bus Master
Enable of the upstream bridge are set, and drops it otherwise. The MSI is a
memory write of one DW toward the upstream port with the bridge's ID as
requester ID, traffic class 0, no attributes, First DW Byte Enables 0xF and the
Message Data as a little-endian value in the data DW (byte 0 holds Message Data
bits 7:0, byte 1 bits 15:8, bytes 2 and 3 zero). It uses a 3 DW header when the
Message Upper Address is zero and a 4 DW header otherwise.

.. list-table::
   :header-rows: 1
   :widths: 9 8 25 8 12 38

   * - Offset
     - Bits
     - Field
     - Access
     - Reset
     - Notes
   * - 0x84
     - 7:0
     - Capability ID
     - RO
     - 0x05
     -
   * - 0x85
     - 7:0
     - Next Capability Pointer
     - RO
     - 0x00
     - Last capability.
   * - 0x86
     - 0
     - Message Control: MSI Enable
     - RW
     - 0
     -
   * - 0x86
     - 3:1
     - Message Control: Multiple Message Capable
     - RO
     - 0
     - One vector.
   * - 0x86
     - 6:4
     - Message Control: Multiple Message Enable
     - RW
     - 0
     - No effect, the data is sent as written.
   * - 0x86
     - 7
     - Message Control: 64-bit Address Capable
     - RO
     - 1
     -
   * - 0x86
     - 8
     - Message Control: Per-Vector Masking Capable
     - RO
     - 0
     -
   * - 0x86
     - other
     - Message Control
     - RO
     - 0
     - No extended message data.
   * - 0x88
     - 1:0
     - Message Address
     - RO
     - 0
     -
   * - 0x88
     - 31:2
     - Message Address
     - RW
     - 0
     -
   * - 0x8C
     - 31:0
     - Message Upper Address
     - RW
     - 0
     -
   * - 0x90
     - 15:0
     - Message Data
     - RW
     - 0
     -
   * - 0x92
     - 15:0
     - Extended Message Data
     - RO
     - 0
     -

Advanced Error Reporting capability
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The AER capability has no root registers. How each error sets these fields is
given under Errors.

.. list-table::
   :header-rows: 1
   :widths: 9 8 25 8 12 38

   * - Offset
     - Bits
     - Field
     - Access
     - Reset
     - Notes
   * - 0x100
     - 15:0
     - Extended Capability ID
     - RO
     - 0x0001
     -
   * - 0x100
     - 19:16
     - Capability Version
     - RO
     - 2
     -
   * - 0x100
     - 31:20
     - Next Capability Offset
     - RO
     - 0x000
     - Last extended capability.
   * - 0x104
     - 4
     - Uncorrectable Error Status: Data Link Protocol Error
     - RW1CS
     - 0
     -
   * - 0x104
     - 5
     - Uncorrectable Error Status: Surprise Down Error
     - RW1CS down, RO up
     - 0
     -
   * - 0x104
     - 12
     - Uncorrectable Error Status: Poisoned TLP Received
     - RW1CS
     - 0
     -
   * - 0x104
     - 13
     - Uncorrectable Error Status: Flow Control Protocol Error
     - RW1CS
     - 0
     -
   * - 0x104
     - 15
     - Uncorrectable Error Status: Completer Abort
     - RW1CS
     - 0
     -
   * - 0x104
     - 16
     - Uncorrectable Error Status: Unexpected Completion
     - RW1CS
     - 0
     -
   * - 0x104
     - 17
     - Uncorrectable Error Status: Receiver Overflow
     - RW1CS
     - 0
     -
   * - 0x104
     - 18
     - Uncorrectable Error Status: Malformed TLP
     - RW1CS
     - 0
     -
   * - 0x104
     - 20
     - Uncorrectable Error Status: Unsupported Request Error
     - RW1CS
     - 0
     -
   * - 0x104
     - other
     - Uncorrectable Error Status
     - RO
     - 0
     - No Completion Timeout, ECRC, ACS or internal errors.
   * - 0x108
     - 4, 5, 12, 13, 15 to 18, 20, 22, 26
     - Uncorrectable Error Mask
     - RWS
     - 0x04400000
     - Bit 5 RO 0 up. Bits 22 and 26 are masked at reset.
   * - 0x108
     - other
     - Uncorrectable Error Mask
     - RO
     - 0
     -
   * - 0x10C
     - 4, 5, 12, 13, 15 to 18, 20, 22, 26
     - Uncorrectable Error Severity
     - RWS
     - 0x00462030
     - 1 is fatal. Bit 5 RO 0 up.
   * - 0x10C
     - other
     - Uncorrectable Error Severity
     - RO
     - 0
     -
   * - 0x110
     - 0
     - Correctable Error Status: Receiver Error
     - RW1CS
     - 0
     -
   * - 0x110
     - 6
     - Correctable Error Status: Bad TLP
     - RW1CS
     - 0
     -
   * - 0x110
     - 7
     - Correctable Error Status: Bad DLLP
     - RW1CS
     - 0
     -
   * - 0x110
     - 8
     - Correctable Error Status: REPLAY_NUM Rollover
     - RW1CS
     - 0
     -
   * - 0x110
     - 12
     - Correctable Error Status: Replay Timer Timeout
     - RW1CS
     - 0
     -
   * - 0x110
     - 13
     - Correctable Error Status: Advisory Non-Fatal Error
     - RW1CS
     - 0
     -
   * - 0x110
     - other
     - Correctable Error Status
     - RO
     - 0
     -
   * - 0x114
     - 0, 6, 7, 8, 12 to 15
     - Correctable Error Mask
     - RWS
     - 0x0000E000
     - Bits 13 to 15 are masked at reset.
   * - 0x114
     - other
     - Correctable Error Mask
     - RO
     - 0
     -
   * - 0x118
     - 4:0
     - Advanced Error Capabilities and Control: First Error Pointer
     - ROS
     - 0
     - Bit number of the first unmasked uncorrectable error logged.
   * - 0x118
     - other
     - Advanced Error Capabilities and Control
     - RO
     - 0
     - No ECRC, no multiple header recording.
   * - 0x11C
     - 127:0
     - Header Log
     - ROS
     - 0
     - Header of the first logged error, DW 0 at 0x11C, byte 0 of each DW in
       bits 7:0 as PCIe configuration space orders it.

Status bits set by traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~

For the upstream bridge the primary side is the upstream link and the
secondary side is the internal bus. For a downstream bridge the primary side is
the internal bus and the secondary side is its link. A TLP from port i to
port e enters bridge i on its receiving side and leaves bridge e on its
transmitting side. The bits below are set whatever the error masks.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Bit
     - Set when
   * - Status: Detected Parity Error
     - The bridge receives a poisoned TLP on its primary side.
   * - Secondary Status: Detected Parity Error
     - The bridge receives a poisoned TLP on its secondary side.
   * - Status: Master Data Parity Error
     - Command Parity Error Response is set and the bridge receives a poisoned
       completion on its primary side or sends a poisoned request on its
       primary side.
   * - Secondary Status: Master Data Parity Error
     - Bridge Control Parity Error Response Enable is set and the bridge
       receives a poisoned completion on its secondary side or sends a
       poisoned request on its secondary side.
   * - Status: Signaled Target Abort
     - A downstream bridge sends a completer-abort completion from its tracker.
   * - Status: Signaled System Error
     - The bridge sends ERR_NONFATAL or ERR_FATAL for an error it detected,
       with Command SERR# Enable set (PCI Express Base Specification,
       Revision 5.0, Section 7.5.1.1.4).
   * - Secondary Status: Received System Error
     - The bridge receives ERR_NONFATAL or ERR_FATAL on its secondary side.
   * - Status: Interrupt Status
     - The bridge's INTx is asserted (see Hot-plug), whatever Interrupt
       Disable says.

Resets of the configuration registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Registers returned to reset values
   * - ``rst_n``
     - Every field of every bridge, sticky fields included.
   * - Hot reset or DL_Down of the upstream port
     - Every field of every bridge except sticky fields. The captured bus
       number returns to 0.
   * - Secondary Bus Reset of the upstream bridge (while set)
     - Every field of every downstream bridge except sticky fields. While
       the reset is held, a downstream bridge takes writes to its sticky
       fields only. The upstream bridge keeps its registers.
   * - Secondary Bus Reset, Link Disable or DL_Down of downstream port p
     - None. Slot Status and Link Status report the events.

Errors
======

Every error is logged in the bridge of the port that detected it and counted
in the counter of its kind for that port (Management registers). When the
kind's bit is set in ``CONTAIN_MASK`` of a downstream port, the error also
triggers containment of that port.

.. list-table::
   :header-rows: 1
   :widths: 17 27 9 10 25 6 6

   * - Error
     - Detected
     - AER bit
     - Default severity
     - TLP
     - Kind
     - Contain
   * - Receiver Error
     - Link layer, framing of the receive stream broken
     - Cor 0
     - correctable
     - TLP in progress ends bad
     - 14
     - yes
   * - Bad TLP
     - Link layer, LCRC mismatch or sequence number ahead of the expected
       one
     - Cor 6
     - correctable
     - Dropped, Nak sent
     - 13
     - yes
   * - Bad DLLP
     - Link layer, CRC-16 mismatch
     - Cor 7
     - correctable
     - DLLP ignored
     - 12
     - yes
   * - REPLAY_NUM Rollover
     - Link layer, fourth replay of the same TLP
     - Cor 8
     - correctable
     - Retrain requested, replay goes on
     - 11
     - yes
   * - Replay Timer Timeout
     - Link layer, REPLAY_TIMER expires
     - Cor 12
     - correctable
     - Replay
     - 10
     - yes
   * - Data Link Protocol Error
     - Link layer, Ack or Nak for a sequence number that is neither
       unacknowledged nor ACKD_SEQ
     - Unc 4
     - fatal
     - DLLP ignored
     - 9
     - yes
   * - Surprise Down
     - Hot-plug unit, a downstream link leaves DL_Active while no Link
       Disable, Secondary Bus Reset, containment or upstream reset is
       requested and slot power is on
     - Unc 5
     - fatal
     - Port-down
     - 8
     - yes
   * - Flow Control Protocol Error
     - Link layer, InitFC or UpdateFC that breaks Section 2.6.1 (a limit more
       than half the counter range above the credits the egress has used, a
       non-zero update of an infinite class). The counters are 8 bits for
       headers and 12 bits for data, and 2 bits wider each with Scaled Flow
       Control.
     - Unc 13
     - fatal
     - DLLP ignored
     - 7
     - yes
   * - Receiver Overflow
     - Ingress, TLP beyond the credits of its class or finding no room
     - Unc 17
     - fatal
     - Dropped
     - 6
     - yes
   * - Malformed TLP
     - Ingress header checks (list below)
     - Unc 18
     - fatal
     - ``ROUTE_DROP``, never answered
     - 5
     - yes
   * - Poisoned TLP Received
     - Ingress, EP set
     - Unc 12
     - non-fatal
     - Forwarded with EP
     - 4
     - yes
   * - Unsupported Request
     - Ingress routing
     - Unc 20
     - non-fatal
     - ``ROUTE_UNSUPPORTED``
     - 3
     - yes
   * - Unexpected Completion
     - Ingress routing
     - Unc 16
     - non-fatal
     - Dropped
     - 2
     - yes
   * - Completer Abort
     - Tracker of port p, each completer-abort completion it sends
     - Unc 15
     - non-fatal
     - Completion sent
     - 1
     - yes
   * - ECRC Error
     - Never (ECRC Check Capable is 0)
     - Unc 19
     - non-fatal
     - Digest forwarded unchanged
     - 0
     - never fires

The ingress finds a TLP Malformed when:

* its Fmt and Type are not a combination of PCI Express Base Specification,
  Revision 5.0, Table 2-3, or it carries a TLP prefix,
* its Length disagrees with the payload received (a digest DW counted apart),
* its payload is larger than Max_Payload_Size of the ingress port's bridge,
* a memory request crosses a 4 KiB boundary,
* Length is 1 and Last DW BE is not zero, or Length is above 1 and First or
  Last DW BE is zero, for a request with byte enables,
* an I/O or configuration request has Length other than 1, a traffic class
  other than 0 or Attr other than 0,
* an INTx, power management, error, Set_Slot_Power_Limit or Unlock message
  has a traffic class other than 0,
* an INTx message arrives on port 0.

Other fields are not checked. Logging and signaling follow the flowchart of
PCI Express Base Specification, Revision 5.0, Section 6.2.5: Device Status
first, then the AER status, the mask, the First Error Pointer and Header Log,
and the ERR message. An uncorrectable error of non-fatal severity is handled
as Advisory Non-Fatal (ERR_COR and Advisory Non-Fatal Error status) in the
cases of Section 6.2.3.2.4: Unsupported Request of a non-posted request,
Completer Abort, Unexpected Completion and Poisoned TLP Received. An advisory
error sets Correctable Error Detected, not Non-Fatal Error Detected. Its bit in
the Uncorrectable Error Mask stops its First Error Pointer and Header Log but
not its ERR_COR, which only the Advisory Non-Fatal Error Mask stops. The header
of the TLP is logged for Malformed TLP, Poisoned TLP Received, Unsupported
Request and Unexpected Completion. Completer Abort logs
no header, because the request's header is not kept.

The switch sends ERR_COR, ERR_NONFATAL and ERR_FATAL upstream with the ID of
the bridge that logged the error as requester ID, from the local queue of the
upstream port. An error message takes the Command SERR# Enable or Device
Control enables of that bridge as the flowchart gives. For an Unsupported
Request, ERR_NONFATAL and ERR_FATAL need Unsupported Request Reporting Enable,
for which Command SERR# Enable does not stand in, and the advisory ERR_COR needs
only Correctable Error Reporting Enable. Errors of one port detected in the
same cycle send one ERR message per severity. ERR messages received on
downstream port i set Received System Error in bridge i (ERR_NONFATAL and
ERR_FATAL) and are forwarded as Routing gives. They are not counted.

Hot-plug
========

Each downstream port has a slot with an attention button, a power controller,
an attention indicator and a power indicator, and no MRL sensor or interlock.
Its sideband signals are at index p - 1. The inputs pass a two-flop
synchronizer and are then sampled every cycle, with no debounce.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Event after synchronization
     - Slot Status bit set
   * - ``hp_attention_button`` rises
     - Attention Button Pressed
   * - ``hp_power_fault`` rises
     - Power Fault Detected
   * - ``hp_presence`` changes
     - Presence Detect Changed (Presence Detect State follows the input)
   * - The link enters or leaves DL_Active
     - Data Link Layer State Changed

``hp_power_enable`` is high while Power Controller Control is 0.
``hp_attention_led`` and ``hp_power_led`` show the indicator control fields.
The switch never changes these controls by itself, and a power fault does not
turn power off. Outputs of unused ports are low.

A hot-plug interrupt is pending while Hot-Plug Interrupt Enable is set and
some Slot Status event bit is set together with its enable. With MSI Enable
set, the bridge sends one MSI each time the pending condition rises (PCI
Express Base Specification, Revision 5.0, Section 6.7.3.4), and setting MSI
Enable while the condition holds sends one MSI. With MSI Enable
clear, Interrupt Status follows the condition, and the bridge's INTA is
asserted while the condition holds and Interrupt Disable is clear.

When its link enters DL_Active a downstream port sends Set_Slot_Power_Limit
with the Slot Power Limit Value and Scale of its Slot Capabilities.

Port-down and containment
=========================

Downstream ports
----------------

Port-down of downstream port p is the OR of these causes: the link is not
DL_Active, Link Disable is set, Secondary Bus Reset (of bridge p or of the
upstream bridge) is set, and containment is in force. Containment also
requests Link Disable from the PHY, and Secondary Bus Reset requests hot reset,
so the partner's replay buffer is flushed with the session. When port-down
rises, whatever the causes and however many arrive together, the same
handling runs once:

1. The port accepts nothing more from its link. A TLP counts as accepted when
   its good end reaches the ingress while the ingress takes TLPs (Link
   states). TLPs accepted before that are forwarded normally. A cut-through TLP from the
   port that has not ended is ended bad at its egress.
2. The scheduler books nothing more to the port. A packet already booked is
   released by its reader, discarded at the crossbar output, or crosses and
   is discarded by the egress, and each returns its partner credits. A
   non-posted request released by the reader or discarded at the output is
   answered like one drained in step 3. A TLP that the egress is already
   sending is completed while the link stays DL_Active and is cut off without
   an end when the link drops. Neither case releases its tracker entry.
3. Every TLP queued for the port on any ingress is drained: a non-posted
   request is answered with an Unsupported Request completion from the bridge
   of the port it came in on, and a posted request or completion is dropped.
   Their storage and credits are returned.
4. A non-posted request whose header reaches the port's egress takes a tracker
   entry even while the port is down. The egress discards it and reports
   stopped when no booking is outstanding and its staging is empty.
5. When the egress has stopped and the frees of completions already accepted
   are done, every valid tracker entry is answered with a completer-abort
   completion (Tracker).
6. An INTx clear marker follows the port's posted path to the upstream egress,
   and the port leaves the PME_TO_Ack gather set.

Port-down stays asserted until the link has been DL_Inactive and steps 3 to 5
have finished, and then follows the remaining causes. A cause that rises while
the handling runs is absorbed by it.

A port is quiet once steps 3 to 5 have finished and no tracker entry of the
port is valid, whatever the state of its link, and it stays quiet until
port-down falls. ``CONTAIN_STATUS.QUIET`` shows this state. The PHY acts on the
Link Disable request of a contained port in its own time, so the port can be
quiet while its link is still DL_Active. A port released before the PHY acts
returns to service once its link has been DL_Inactive, because the request to
the PHY stays asserted until then (Requests to the PHY). A port contained under
full load is quiet, with every tracked request answered, within 4,000 cycles of
the trigger.

Upstream port
-------------

While the upstream link is not DL_Active (hot reset, DL_Down, or not yet
trained), every TLP bound for port 0 is discarded, whether queued, booked,
staged or local, and every tracker frees the entries of requests that came
from port 0 without answering them. The ingress of port 0 drops every TLP
that it received before the upstream link left DL_Active and has not yet passed
to an ordering queue or to the configuration unit, and returns its storage.
The discard lasts until every downstream port has finished its own down
handling and the ingress of port 0 has dropped those TLPs. A
hot reset or DL_Down of the upstream port also returns the bridges to their
reset values (Configuration space), requests hot reset on every downstream link
(PHY stream), clears every INTx source without sending a message, and ends a
PME_TO_Ack gather without an answer.

Non-posted tracker
==================

Each downstream port has a tracker of 256 entries for non-posted requests sent
on its link. An entry holds the request's Requester ID and 10-bit tag as its
key, the port it came from, and what a completion needs (traffic class,
attributes, byte count and lower address).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Effect
   * - Allocation
     - When the request's header reaches the egress transaction layer, whether
       or not the port is down. The request is booked only when a free entry
       is sure, so allocation never fails.
   * - Full tracker
     - The NP class of the egress closes while the free entries do not exceed
       the NP requests booked and not yet allocated. Posted TLPs and
       completions to the port go on.
   * - Release
     - The egress ends the request bad.
   * - Completion
     - A completion received on the port that matches the key frees the entry
       when it passes the data link checks (good end) and is the last one. A
       completion is the last when its status is not Successful Completion or
       its Byte Count is at most 4 x Length - Lower Address[1:0]. With two
       entries of one key, the lowest-numbered entry matches.
   * - Completer-abort sweep
     - After the port's egress has stopped (Port-down), one valid entry per
       cycle is answered with a completer-abort completion and freed. The
       completion has the bridge of port p as completer ID and enters the
       ordering queues of port p toward the requester's port.
   * - Age-out
     - An entry older than ``TRACKER_TIMEOUT`` is freed without an answer and
       raises ``IRQ_STATUS.AGE_OUT``.
   * - Upstream discard
     - Entries of requests from port 0 are freed without an answer.

An entry is freed exactly once. When several of these events reach one entry
in the same cycle, the first in this order frees it and the others find it
free: release, completion, completer-abort sweep, upstream discard, age-out. No
completion can meet the completer-abort sweep, because the port accepts no
TLP while it is down.

Interrupts and power management messages
========================================

INTx
----

Assert_INTx and Deassert_INTx from downstream port p, and the INTA of
downstream bridge p itself, are mapped to upstream wire (pin + p - 1) mod 4,
with INTA as 0 to INTD as 3 (PCI Express Base Specification, Revision 5.0,
Section 2.2.8.1). The upstream egress keeps one source bit for every port and
pin and sends Assert_INTx or Deassert_INTx for a wire, with the upstream
bridge's ID, only when the OR of its sources changes. The Interrupt Disable
bit of a bridge gates only the bridge's own INTA.

The source bits are updated in transmit order, when the upstream egress takes
a message for sending, whether it crossed from a downstream port or is one of
the bridges' own. Messages of one port arrive in the order the port sent them,
behind its earlier posted TLPs. The order between messages of different ports,
and between a port's messages and the bridges' own, is free. You will see each
upstream wire alternate between Assert_INTx and Deassert_INTx, and once no
message is in flight, a wire is asserted at the root exactly when the OR of its
sources is set. For example, port 3 has asserted a wire, and its
Deassert_INTx for that wire is staged at the upstream egress when a bridge's
own Assert_INTx for the same wire is taken first. Both messages are consumed,
and the wire stays asserted.

Every message is booked with one posted-header credit. A message that changes
no OR is consumed and not sent, and its credit is returned at once.

When a downstream port goes down, its clear marker is booked with one
posted-header credit. When the upstream egress takes it, it clears all four of
the port's source bits and sends Deassert_INTx for every wire whose OR falls,
one at a time and before any later TLP. The first message uses the marker's
credit. Each further one waits for a free posted-header credit of its own,
and the posted class of the upstream port takes no new booking meanwhile, so
a root that advertises a single posted header is enough. No INTx message makes
the egress exceed the partner's posted-header credits. A hot
reset or DL_Down of the upstream port clears every source without a message.

PME_Turn_Off and PME_TO_Ack
---------------------------

PME_Turn_Off from the root is broadcast to the active downstream ports. The
gather set is the ports whose copy was sent on their link. A PME_TO_Ack from a
port removes it from the set, and a port that goes down leaves the set. When
the set becomes empty the switch sends one PME_TO_Ack upstream with the
upstream bridge's ID, and at once when no port took a copy. A PME_TO_Ack from
a port outside the set is dropped. A PME_Turn_Off that arrives during a gather
adds the ports that take its copy, and one PME_TO_Ack answers both.

TLPs made by the switch
=======================

Every TLP the switch makes has traffic class 0, no attributes unless copied,
tag 0 unless copied, no digest and no poisoning. Messages use the 4 DW header
with bytes 8 to 15 zero.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - TLP
     - ID
     - Fields
   * - Unsupported Request completion
     - Completer: bridge of the port the request came in on
     - Cpl without data, or CplLk for a Memory Read Lock, status UR.
       Requester ID, tag, TC and Attr copied from the request.
   * - Completer-abort completion
     - Completer: bridge of the down port
     - Cpl without data, status CA. Requester ID, tag, TC and Attr copied
       from the request.
   * - Configuration completion
     - Completer: the target bridge
     - As under Configuration space.
   * - Assert_INTx, Deassert_INTx
     - Requester: upstream bridge
     - Local routing (100), no data.
   * - PME_TO_Ack
     - Requester: upstream bridge
     - Gathered routing (101), no data.
   * - ERR_COR, ERR_NONFATAL, ERR_FATAL
     - Requester: the bridge that logged the error
     - Routed to root (000), no data.
   * - Set_Slot_Power_Limit
     - Requester: the downstream bridge
     - Local routing (100), one data DW: byte 0 the Slot Power Limit Value,
       byte 1 bits 1:0 the Scale, bytes 2 and 3 zero.
   * - MSI write
     - Requester: the bridge
     - As under MSI capability.

A completion without data carries Byte Count 4 and Lower Address 0, except for
a memory read, where Byte Count is the number of bytes still owed and Lower
Address is bits 6:0 of the address of the first byte still owed (PCI Express
Base Specification, Revision 5.0, Sections 2.2.9 and 2.3.1.1). These are the
bytes the read asks for, less those of the completions for it that its port
received with a good end before the completer abort.

Management registers
====================

APB protocol
------------

The register block is an APB4 slave (AMBA APB Protocol Specification, Issue C)
on ``pclk`` and ``presetn``. ``pclk`` and ``clk`` are asynchronous. Every access
is carried across into ``clk``, performed there and answered back, so every
access has at least one wait state (``apb_pready`` is low in the first cycle of
the access phase). The number of wait states depends on the clock ratio and is
not fixed. An access completes within 16 cycles of the slower of the two clocks.

* The address is the 12-bit byte address ``apb_paddr``. Registers are 32 bits
  wide and ``apb_paddr[1:0]`` is ignored.
* ``apb_pstrb`` is honored on writes. A byte lane whose strobe is low keeps its
  value, and for write-1 fields (W1P and RW1C) a low strobe means no action in
  that byte. ``apb_pstrb`` is ignored on reads.
* ``apb_pslverr`` is asserted with ``apb_pready`` for an access to an address
  that no register occupies, and for every access while the core is in reset
  (``rst_n`` asserted, or its release not yet synchronized). Such an access
  changes nothing and reads zero. Write data for a read-only register or
  field is ignored without an error.
* Reserved bits read zero and ignore writes.
* Reads have no side effect except the counter snapshot described below.

A write is performed in one ``clk`` cycle and a read samples its register in one
``clk`` cycle, so a field that hardware also changes is seen either before or
after that cycle, never half of each.

Register map
------------

``p`` is a port number from 0 to 8. Registers of ports the strap leaves
unused can be read and written, their counters stay at zero, and their
controls have no effect. Containment applies to downstream ports
only, so the containment fields of port 0 are reserved. Addresses not listed
are unmapped.

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 56

   * - Offset
     - Register
     - Access
     - Content
   * - 0x000
     - ``ID``
     - RO
     - Block identification, reads 0x505A0100.
   * - 0x004
     - ``STRAP``
     - RO
     - Lane strap as sampled and the active ports.
   * - 0x008
     - ``CONTAIN_TRIGGER``
     - W1P
     - Software containment trigger, one bit per port.
   * - 0x00C
     - ``CONTAIN_RELEASE``
     - W1P
     - Containment release, one bit per port.
   * - 0x010
     - ``TRACKER_TIMEOUT``
     - RW
     - Age-out time of tracker entries.
   * - 0x014
     - ``IRQ_STATUS``
     - RW1C
     - Management interrupt causes.
   * - 0x018
     - ``IRQ_ENABLE``
     - RW
     - Management interrupt enables.
   * - 0x040 + 4p
     - ``CONTAIN_MASK[p]``
     - RW
     - Error kinds that trigger containment of port p.
   * - 0x080 + 4p
     - ``CONTAIN_STATUS[p]``
     - RO
     - Containment state of port p.
   * - 0x0C0 + 4p
     - ``P2P_MASK[p]``
     - RW
     - Egress ports that requests received on port p may reach.
   * - 0x400 + 0x80p
     - ``COUNT[p]``
     - RO, RW
     - Traffic and error counters of port p (table below).

Fields
------

.. list-table::
   :header-rows: 1
   :widths: 20 10 18 8 12 32

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - ``ID``
     - 31:16
     - ``BLOCK``
     - RO
     - 0x505A
     - Block code.
   * -
     - 15:8
     - ``MAJOR``
     - RO
     - 0x01
     - Register map version, major.
   * -
     - 7:0
     - ``MINOR``
     - RO
     - 0x00
     - Register map version, minor.
   * - ``STRAP``
     - 1:0
     - ``LANE_MODE``
     - RO
     - strap
     - ``strap_lane_mode`` as sampled when ``rst_n`` was released (0 two x16,
       1 four x8, 2 eight x4, 3 acts as 2 but reads 3).
   * -
     - 24:16
     - ``ACTIVE``
     - RO
     - strap
     - One bit per port, set for port 0 and every downstream port the strap
       gives lanes.
   * - ``CONTAIN_TRIGGER``
     - 8:1
     - ``PORT``
     - W1P
     - 0
     - Writing 1 to bit p triggers containment of port p with cause software.
       Reads zero.
   * - ``CONTAIN_RELEASE``
     - 8:1
     - ``PORT``
     - W1P
     - 0
     - Writing 1 to bit p releases containment of port p. Reads zero.
   * - ``TRACKER_TIMEOUT``
     - 15:0
     - ``TIME``
     - RW
     - 0xFFFF
     - Age-out time in units of 1,024 ``clk`` cycles (0xFFFF is about 126 ms).
       0 disables age-out.
   * - ``IRQ_STATUS``
     - 8:1
     - ``CONTAIN``
     - RW1C
     - 0
     - Bit p is set when port p enters containment.
   * -
     - 24:17
     - ``AGE_OUT``
     - RW1C
     - 0
     - Bit 16 + p is set when an entry of the tracker of port p ages out.
   * - ``IRQ_ENABLE``
     - 8:1, 24:17
     - as ``IRQ_STATUS``
     - RW
     - 0
     - ``mgmt_irq`` is high while any bit of ``IRQ_STATUS`` and the same bit of
       ``IRQ_ENABLE`` are both set.
   * - ``CONTAIN_MASK[p]``
     - 14:0
     - ``ERROR``
     - RW
     - 0
     - One bit per error kind (table below). An error of a set kind detected on
       port p triggers containment of port p. Reserved for port 0.
   * - ``CONTAIN_STATUS[p]``
     - 0
     - ``TRIGGERED``
     - RO
     - 0
     - Containment is in force.
   * -
     - 2:1
     - ``CAUSE``
     - RO
     - 0
     - Cause of the containment in force: 0 none, 1 error, 2 surprise down,
       3 software.
   * -
     - 3
     - ``QUIET``
     - RO
     - 0
     - The port is quiet (Port-down and containment). The register of an
       unused port reads 0x8.
   * - ``P2P_MASK[p]``
     - 8:0
     - ``EGRESS``
     - RW
     - 0x1FF
     - Bit e allows requests received on downstream port p to be routed to
       downstream port e. Bits 0 and p, and the whole register for p = 0, are
       stored but never used.

Error kinds
-----------

The bit of each error kind is the same in ``CONTAIN_MASK``, in the counter
layout and in ``error_event_t`` of ``pza_pkg``. The error table under
Errors gives where each kind is detected.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Bit
     - Kind
     - AER bit
   * - 0
     - ECRC
     - Uncorrectable 19 (never detected, see Errors)
   * - 1
     - Completer Abort
     - Uncorrectable 15
   * - 2
     - Unexpected Completion
     - Uncorrectable 16
   * - 3
     - Unsupported Request
     - Uncorrectable 20
   * - 4
     - Poisoned TLP
     - Uncorrectable 12
   * - 5
     - Malformed TLP
     - Uncorrectable 18
   * - 6
     - Receiver Overflow
     - Uncorrectable 17
   * - 7
     - Flow Control Protocol Error
     - Uncorrectable 13
   * - 8
     - Surprise Down
     - Uncorrectable 5
   * - 9
     - Data Link Protocol Error
     - Uncorrectable 4
   * - 10
     - Replay Timer Timeout
     - Correctable 12
   * - 11
     - REPLAY_NUM Rollover
     - Correctable 8
   * - 12
     - Bad DLLP
     - Correctable 7
   * - 13
     - Bad TLP
     - Correctable 6
   * - 14
     - Receiver Error
     - Correctable 0

Counters
--------

Each port has a block of counters at 0x400 + 0x80p. Traffic counters are 64 bits
wide and wrap. Error counters are 32 bits wide and saturate at 0xFFFFFFFF.

.. list-table::
   :header-rows: 1
   :widths: 16 22 12 50

   * - Offset in block
     - Register
     - Access
     - Counts
   * - 0x00, 0x04
     - ``TLP_IN`` low, high
     - RW
     - TLPs the ingress of the port received with a good end from its link
       layer.
   * - 0x08, 0x0C
     - ``TLP_OUT`` low, high
     - RW
     - TLPs the egress handed to its link layer with a good end. Replays are
       not counted again.
   * - 0x10, 0x14
     - ``DW_IN`` low, high
     - RW
     - DWs (header, payload and digest) of the TLPs counted by ``TLP_IN``.
   * - 0x18, 0x1C
     - ``DW_OUT`` low, high
     - RW
     - DWs (header, payload and digest) of the TLPs counted by ``TLP_OUT``.
   * - 0x20 + 4k
     - ``ERROR[k]``
     - RW
     - Errors of kind k (bit k of the error kinds, k from 0 to 14) detected on
       the port.

All counters reset to zero with ``rst_n``, and ``presetn`` does not touch them.
Reading is made consistent as follows.

* Reading the low word of a traffic counter returns its low 32 bits and copies
  its high 32 bits, taken in the same ``clk`` cycle, into one snapshot register
  shared by all counters. Reading the high word of any traffic counter returns
  the snapshot. To read a 64-bit value you read the low word and then the high
  word of the same counter.
* A write to either word of a traffic counter, or to an error counter, with at
  least one ``apb_pstrb`` bit set, clears the whole counter. The written data is
  ignored.
* When a clear and increments fall in the same ``clk`` cycle, the counter
  takes the increments of that cycle, so no event is lost and none is counted
  twice.
* Every error event counts once. A receive beat can hold several errors of
  one kind (each TLP with a bad LCRC or a sequence number ahead, each DLLP
  with a bad CRC, each break of the stream rules), and the counter increases
  by their number. When two units report the same kind for a port in one
  cycle, the counter takes both. AER logging sets its status bit once.

Controls and their races
------------------------

Containment of a downstream port is triggered by an error of a kind set in its
``CONTAIN_MASK`` or by ``CONTAIN_TRIGGER``, and stays in force until
``CONTAIN_RELEASE``. ``CAUSE`` is 2 (surprise down) when the triggering error is
Surprise Down and 1 for every other error kind. The following cases settle what
happens when events meet.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Error trigger and software trigger in the same cycle
     - ``CAUSE`` takes the highest code present (software over surprise down
       over error).
   * - A trigger while containment is already in force
     - Ignored, ``CAUSE`` keeps its value and no new ``IRQ_STATUS`` event is
       raised.
   * - Release and a trigger in the same cycle
     - The trigger wins and containment stays in force, with the new cause.
   * - Release while port-down handling is still running
     - ``TRIGGERED`` and ``CAUSE`` clear at once. Port-down stays asserted until
       the link has been DL_Inactive and the down handling has finished, then
       follows the remaining down causes.
   * - Trigger or release for port 0 or an unused port
     - No effect.
   * - ``IRQ_STATUS`` bit cleared in the cycle its event sets it
     - The bit stays set.
   * - ``P2P_MASK`` write against requests already routed
     - A request uses the mask as it stood when its header was routed. Requests
       routed from the cycle after the write use the new mask.
   * - ``CONTAIN_MASK`` write against an error of the same cycle
     - The error is checked against the mask before the write.

A tracker entry ages out no earlier than ``TIME`` times 1,024 cycles after it
was allocated and no later than (``TIME`` + 1) times 1,024 + 256 cycles after
it. It is then freed without an answer, and ``IRQ_STATUS.AGE_OUT`` of its port
is set.

Resets
======

Each reset below is described as it acts alone. No port accepts a transfer
while the logic behind it is in reset: receive beats are ignored, transmit
valid is low, configuration requests are not taken and APB accesses end with
PSLVERR.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Reset
     - Effect
   * - ``rst_n``
     - Asserting it clears the whole core at once: every link goes
       DL_Inactive, every queue, buffer and tracker empties, counters and all
       configuration registers (sticky ones included) return to their reset
       values. A beat is transferred only at a rising edge of ``clk`` at which
       ``rst_n`` is high. A beat presented at an edge at which ``rst_n`` is
       asserted is neither received nor sent, and a request that the switch
       received before that edge is lost without an answer. Every output
       other than ``phy_tx_data`` is low while ``rst_n`` is asserted.
       ``phy_tx_data`` is not reset and is not defined while ``phy_tx_valid``
       is low. The slot outputs of active ports take the Slot Control reset
       values (power on, indicators off) from the third cycle after reset,
       because the strap that makes a port active is sampled in the first.
       The core leaves reset on the second rising
       edge of ``clk`` after ``rst_n`` rises, samples the strap in that cycle
       and honors every input from the next cycle on. APB accesses end with
       PSLVERR until the release has crossed into ``pclk``.
   * - ``presetn``
     - Returns the APB side of the register block to idle. The core and every
       register keep their state. An access in flight is abandoned without a
       response. A write that had already crossed into ``clk`` is performed,
       and one that had not is dropped. The first access after release is
       served normally.
   * - DL_Down of a downstream port
     - The link layer of the port returns to DL_Inactive (sequence numbers,
       replay buffer and partner credits cleared) and the port-down handling
       runs. Configuration registers keep their values.
   * - DL_Down or hot reset of the upstream port
     - The upstream handling of Port-down: discard toward port 0, bridges to
       reset values except sticky fields, hot reset requested on every
       downstream link.
   * - Secondary Bus Reset of bridge p
     - While set, port p is down and hot reset is requested on its link until
       the link has been DL_Inactive. The bridge keeps its registers.
   * - Secondary Bus Reset of the upstream bridge
     - While set, every downstream bridge is held at its reset values (sticky
       fields kept), every downstream port is down and hot reset is requested
       on every downstream link until that link has been DL_Inactive.
   * - Link Disable of bridge p
     - While set, port p is down and link disable is requested until the link
       has been DL_Inactive. No Surprise Down is reported.

A configuration write that sets Secondary Bus Reset or Link Disable takes effect
at its commit. The TLPs of other ports that were routed to the port before
then are drained like any TLP queued for a port that goes down.

Latency
=======

The latency of a TLP is split three ways, measured in ``clk`` cycles:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Part
     - From and to
   * - Cut-through or store-and-forward delay
     - From the cycle the beat with the TLP's start marker is valid at the
       ingress PHY stream to the first cycle the ordering queue raises an
       eligible request for it to the scheduler.
   * - Queuing delay
     - From that request to the cycle its booking is valid.
   * - Fabric delay
     - From the booking to the first cycle ``phy_tx_valid`` of the egress is
       high with the TLP's start marker.

The idle latency target is for a 64-byte memory write from an x16 port to an
x16 port in an idle switch. From the cycle the beat holding its start marker is
valid at the ingress PHY stream to the first cycle ``phy_tx_valid`` is high
with its start marker at the egress, at most 40 cycles pass. Cycles in which
the PHY holds ``phy_rx_valid`` or ``phy_tx_ready`` low count.
