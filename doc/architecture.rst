============================
Piacenza-PCIeSW architecture
============================

The switch is nine port slices around one fabric. Each slice contains a link
layer, an ingress transaction layer with its receive buffer, a set of ordering
queues and an egress transaction layer. The fabric is a distributed request and
grant scheduler and a 1,024-bit crossbar. Configuration, hot-plug and
containment, and management are shared units. Everything except the APB side of
the register block runs on ``clk`` at 533 MHz (1.876 ns).

::

   PHY quads -> link layer -> ingress TL -> ordering queues --+-- request, grant --> scheduler
                    ^          (receive buffer)                |                     (9 trees)
                    |              |                           |
   PHY quads <- link layer <- egress TL <- crossbar output <---+-- crossbar, 9 x 1,024 bits
                                  ^
                                  local TLPs: completions, messages, MSI
   shared: configuration (pza_cfg), hot-plug and containment (pza_hotplug), management (pza_mgmt)

You will find what the ports and registers show in the interface
specification. This document says how the logic is built.

Slots and quads
===============

The logic is built as nine slots, one per port. Slot 0 (upstream) and slots 1
and 2 are 1,024 bits wide because they can be x16, slots 3 and 4 are 512 bits
wide, and slots 5 to 8 are 256 bits wide. A slot strapped narrower than its
width uses the low DWs of its datapath, and a slot the strap leaves unused is
held in reset. The strap is static after reset, so every path from the strap
register is a false path.

Every memory bank belongs to a lane quad, and a port uses the banks of its
quads. Buffering is therefore pro-rated to the port width exactly: an x16 port
has four quads of replay buffer and receive buffer, an x4 port has one.

Rates
=====

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Core clock
     - 533 MHz, 1.876 ns
   * - Datapath of an x16 slot
     - 1,024 bits a cycle, 546 Gb/s
   * - Gen5 x16 after 128b/130b coding
     - 504 Gb/s, 8% below the datapath
   * - PHY beat slots at Gen5
     - 12 of 13 cycles
   * - Check and route stage
     - one header a cycle per slot
   * - Scheduler
     - one grant a cycle per egress, one accept a cycle per ingress
   * - Credit round trip covered
     - 600 ns at full rate, 37.8 KB

The check stage takes one header a cycle, so a stream of TLPs shorter than a
beat is limited to one TLP a cycle. For 64-byte writes that is about 75% of the
x16 wire rate. Longer TLPs and mixed traffic are not limited.

Units
=====

Link layer (``pza_link``, one per slot)
---------------------------------------

The receive side takes every beat whole. All DLLPs of a beat are checked in
parallel and the newest of each kind is kept. Bad TLPs, Bad DLLPs and breaks of
the stream rules are counted per beat, and the counts go to the error counters. The LCRC of every TLP fragment in
the beat is computed in CRC lanes per 256-bit segment, and the segments are
combined in a pipeline. The sequence number is compared when the TLP starts, so
a duplicate is discarded before the ingress sees it and takes no storage. The
TLP is passed on before its LCRC is known, and the good or bad result follows
on its end DW. The framing scan closes a TLP at a TLP or DLLP start as well as
at an end. A start inside a TLP then takes the place of the missing LCRC DW and
carries a bad end for the TLP it cuts, which the alignment stage moves onto the
last DW the ingress was given, in the beat before when the start is at DW 0.
Acks are coalesced by a timer that starts with the first TLP owed an Ack. Its
limit is reloaded in every cycle from a table of the AckNak
latency limits by trained rate, trained width and the Max_Payload_Size of the
port's bridge, which the route table carries. Three allowances are taken off
the limit: 8 cycles for the path from the TLP's end to the PHY, the longest
wait for a transmit slot of the trained link, and the time to send one TLP of
Max_Payload_Size, because an Ack never interrupts a TLP and can fall due just
after one has started. The slot wait is one cycle at the strap's width and
32 GT/s, and doubles for each step down in rate and for each halving of the
width. Beats already packed behind a TLP end take about 8 cycles to reach the
PHY, so the receive side warns the transmit side 8 cycles before an Ack falls
due, and no TLP is packed behind another from then until the Ack is sent. On
a link trained narrower or slower than its strap the warning comes ten
transmit slots ahead. Where that is longer than the coalescing time, no TLP is
packed at all, because an Ack owed for a TLP that ends after the packing would
wait for the packed TLP as well. The Ack then finds free DWs at the end of the
TLP in progress. When that TLP leaves
fewer than two DWs of its last beat free and the next TLP would start at DW 0,
the packer holds the next TLP for a beat and sends the Ack alone.

The transmit side assigns sequence numbers, computes the LCRC with an end on
any DW, packs TLPs and DLLPs into the stream, and writes the replay buffer. The
replay buffer has one port because a port sends either new TLPs or a replay,
never both. Purging on an Ack reads the end position of the acknowledged TLP
from a table indexed by sequence number, so it never walks the buffer. The
replay row write is registered before it reaches the banks and lands a cycle
after the beat leaves the LCRC stage. A replay reads only after the transmit
pipeline has drained, so it never meets that write. On a link trained narrower
than its strap or below 32 GT/s, the packer holds a TLP that would start at
DW 0 until three beats or its end are queued, because a cut-through TLP from
an ingress of the same rate can reach it a beat time late.
REPLAY_NUM rollover raises a retrain request. A replay bypasses the credit
checks because the replayed TLPs already hold their credits. The link layer
also runs InitFC, UpdateFC and the Data Link Feature exchange for Scaled Flow
Control.

A framed beat holds one TLP start and up to two TLP ends, one on each side of
the start. The first end belongs to the TLP that ran in from the beat before.
It is either the LCRC slot that spilled from an end in the last two DWs, with
the next TLP at DW 1 or 2, or the end that the egress marks with the close
marker three DWs before the start. The second end belongs to the TLP that
starts in the beat, and its LCRC slot can spill into the next beat in turn. The
LCRC stage therefore computes two LCRCs a beat from the same DW terms, and each
has its own step back over the DWs after its slot in the same two pipeline
stages, so the second LCRC adds width but no logic depth. The packer queue
carries both ends to the PHY markers. The replay bookkeeping writes the end row
and DW of both TLPs in the same cycle, and a purge up to the first TLP keeps
the shared row because the second TLP starts in it. Every row still holds at
most one TLP start, so the number of stored TLPs never exceeds the rows and the
sequence-indexed tables keep their size. A packed beat that waits for
``link_egress_ready`` is taken even when ``link_egress_pack`` has fallen since
it was offered, because new starts need replay room for two of the largest TLPs
and the TLP open in that beat is already counted. For a start at DW 1 or 2 the
offer is the one sampled when the ending beat was accepted, also when that beat
first waited a cycle in the skid register behind an LCRC slot.

The PHY status inputs are registered where they enter the link layer.
``phy_link_up`` clears every pipeline stage, so it is registered four times,
once each for the receive path, the transmit path, the packer and the flow
control, and the link layer follows the PHY one cycle later. The link state is
likewise registered three times to keep the fan-out of each copy small enough
for 533 MHz. The transmit path and the packer each have a copy of DL_Active.
The receive path has a copy of DL_Up (FC_INIT2 or DL_Active), since it takes
TLPs in FC_INIT2. A TLP passed in FC_INIT2 reaches the ingress from a register,
and the same register raises DL_Active toward the ingress in that cycle, one
cycle ahead of the state register.

The ingress judges the link state of an arriving TLP from ``link_dl_state``
itself. Port-down is derived from the link state through the hot-plug unit's
registers and falls a few cycles after DL_Active, which is too late for the
first TLP of a session. The hot-plug unit therefore gives the ingress a second
signal per port that carries only Link Disable, Secondary Bus Reset and
containment (hot reset on port 0), held until the link has been DL_Inactive.
The ingress credit logic starts the session's allocation from the same two
signals.

Ingress transaction layer (``pza_ingress``, one per slot)
----------------------------------------------------------

Payload is written at wire rate into 16-byte granules. Granule n of the port's
stream goes to sub-bank n mod 8 at that sub-bank's next free address, and a
group table records the addresses of every eight consecutive granules, so a
reader gets eight granules (1,024 bits) of a TLP in one cycle. A beat completes
at most nine granules, and a one-granule skid keeps each sub-bank to one write
a cycle. The granules of a beat are put in stream order and rotated onto the
sub-banks. Headers go to eight interleaved header banks and wait there for the
check and route stage, which may stall without loss because the header store
holds every header the credits allow. The end status of each stored header
(ended, link good, length and overflow) is kept in flops by header bank. The
TLPs that end in one beat sit in different banks, so each bank takes at most
one end and one new header a cycle.

The check and route stage classifies each TLP (good, malformed, poisoned or
unsupported) and routes it with the table that the configuration unit
broadcasts, the peer-to-peer masks and the port states. Each in-order record
carries port-down as it stood when its header was stored, and the stage routes
an egress as down when that copy or the current port-down shows it down. A
write stored for a down port therefore stays refused however long it waits
behind other jobs of the stage. A configuration write is held at this stage
until its good end and committed, and the next header of the upstream port
waits for the commit. A head whose TLP has already ended good leaves the stage
in its first cycle. A cut-through head is queued at once and leaves when its
end is known. The descriptor (``desc_t``) then joins the ordering queue of its
egress and class. Configuration requests and messages that the switch consumes
take their first payload DW from a table per header bank. The table is written
a cycle after the granules are placed, to keep the bank select out of the
placement cycle, and the stage reads it two cycles after the end status
arrives.

Credits are dedicated per class with no lending, because advertised credits
cannot be taken back. Per x16, posted and completion data get 2,368 credits
each (600 ns at full rate), non-posted data 64, posted and completion headers
320 each and non-posted headers 128, pro-rated by quads. Without Scaled Flow
Control each class is capped at 127 headers and 2,047 data credits, and the
ingress takes the negotiated state from its link layer when each session
starts. The data credits advertised are also bounded by eight times the free
rows of the fullest sub-bank, less one granule for each header credit of the
session, because a TLP with a digest stores one granule beyond its data
credits. A sub-bank therefore never overflows while the partner holds valid
credits. Each header goes to the header bank with the most free entries
among those not yet written in its beat, ranked from counts registered a cycle
earlier, and each bank keeps four spare entries per quad. Headers are placed
and written a cycle before the granules of their beat, so the header free lists
stay off the granule placement path. A TLP that finds no room anyway has its
writes suppressed and is dropped as a Receiver Overflow. When port-down rises
in the middle of a TLP, the ingress ends that TLP bad.

Storage is freed in two ways. The reader frees the granules and group rows of
a transferred TLP as it reads them, and returns the header and the credits with
the last row. A broadcast TLP is read once for each copy without freeing
anything, and the ordering queue releases it after its port mask is complete
and every copy has been handed to the reader. The reader counts the copies it
was handed and has not finished reading, and it holds a broadcast release while
that count is not zero. Copies are taken out of order among the releases, so a
release taken earlier could free a header or granule that a later copy still
reads. Every other TLP is released without a transfer. The check stage drops
a TLP routed to a down port, one from an old link session, one that ended bad
and a message that the switch consumes, and the ordering queue drains the
descriptors of a down port. A drop goes into a release queue in the reader, a RAM FIFO with one entry
for every header index (1,024 at x16, 512 at x8 and 256 at x4), so the check
stage never waits for it. The queue's drains wait in the ordering queue, which
holds every header already. The reader walks a release like a transfer with no
crossbar row, one step for every eight granules and one for a TLP without
payload, and returns its credits after the TLP has ended. A release whose TLP
has already ended reads its final granule count in the cycle it is taken, so
the count arrives with its walk entry and releases walk at one step a cycle.
When a transfer and a release both wait, the reader takes them in turn, and it
alternates drains with drops in the same way.

The reader holds up to ``slot_bookings(SLOT) - handover_bookings(SLOT)``
bookings that it has taken from the ordering queue and not yet crossed (8 at
slots 0 to 2 and 7 at slots 3 to 8), and the ordering queue holds the other
four at slots 0 to 2 and three elsewhere. The bookings wait in the reader in
accept order, and the reader takes them toward their crossbar outputs in the
order that keeps the crossbar busy. The crossing order is set by these takes,
not by the bookings.

A take (``ingress_xbar_take``) asks the output of one egress to append the
oldest booking of that egress to its crossing order. It carries the egress,
the rows, the hold, the class and the data credits as booked. The hold is the
number of output cycles the packet will hold the path. It equals the rows for
a stored packet or a source as fast as the crossbar row rate, and the rows
times the source's row period for a cut-through packet from a slower trained
source, saturating at 255. The row period is rounded up to a power of two. The
output answers with ``xbar_ingress_take_accept`` one cycle later and publishes,
registered, the cycles of accepted work it has not yet crossed
(``xbar_ingress_pending``).

The reader takes only for an output whose pending work is no larger than its
own accepted rows not yet crossed plus its lead of 7 cycles, oldest booking
first. The booking handed over in a cycle can be taken in that cycle. When
bookings have waited 16 cycles without a take, every output counts as near, so
that a reader with a short lead is not starved by readers that keep an output
full. The choice is worked out from flops both as if the take in flight was
accepted and as if it was refused, and the registered accept only selects
between the two. After an accept the next booking of the same egress can be
taken at once, so one egress can be taken every cycle. After a refusal the
refused booking is not offered in the next cycle, so that take goes to another
egress. A take enters the reader's walk as a job in the cycle it is raised, so
the header read overlaps the accept, and the job is dropped in the next cycle
if the take was refused. The reader presents the rows of its accepted takes in
accept order, one packet after another.

Its walk queue has two entries more than its bookings, so releases still enter
while transfers fill their share. ``ingress_queue_xfer_lead`` is high while the
newest transfer taken is stored and no transfer waits untaken. It counts no
bookings, because the queue and the reader each bound their own share.

The first group row of a stored transfer is fetched in the cycle after its
take, once the accept is known, ahead of its walk entry. This is allowed only
once every older job has all its rows fetched, because rows reach the read
stage in job order. A job that enters an empty fetch stage is fetched in the
cycle it is pushed. Back-to-back bookings therefore reach the crossbar with no
idle cycle between them.

A booking whose egress goes down is taken like any other. A down output accepts
takes at once, discards their rows and returns their staging rows and credits,
so no reader waits on a down egress and staging rows have one return path. The
reader does not release such bookings itself, because that would need a second
return path for staging rows. The crossbar raises ``xbar_ingress_discard`` with
``xbar_ingress_ready`` for the rows it discards. When the last row of a good
non-posted request is discarded, the reader passes the request's descriptor to
its own ordering queue (``ingress_queue_ur_valid`` and
``ingress_queue_ur_desc``), which answers it with UR through its UR path. The
discard is noted at the first row, and a request that ends bad is not answered.
The last row of a request waits while that two-entry FIFO is full.

The reader reports its activity in every cycle on ``ingress_reader_state`` for
the throughput tests.

.. list-table:: Reader activity
   :header-rows: 1
   :widths: 30 70

   * - State
     - Cycle
   * - ``READER_CROSSING``
     - A row moved into the crossbar.
   * - ``READER_RELEASING``
     - A release step freed storage.
   * - ``READER_WAIT_OUTPUT``
     - A row waits for ``xbar_ingress_ready``, or bookings wait and no accepted
       take is ahead of them.
   * - ``READER_WAIT_INSIDE``
     - Accepted takes or releases wait on the reader's own pipeline.
   * - ``READER_IDLE``
     - No booking, take or release waits.

A TLP whose payload starts inside a group row shares that row with the TLP
before it in the stream. The fetch remembers the last row it issued, and stage
A remembers the last row it popped. A job whose first row is that row skips the
fetch of it, and stage A uses its own copy, so the shared row is read once. This
holds only for a row that was complete when it was read (not taken from the
row being filled), and both sides forget the row as soon as it is returned to
the free list. The rule is applied in the fetch and in stage A from the same
state, because rows reach stage A in the order they are issued. A stored
transfer whose first row is skipped is fetched ahead from its second row, if
its payload is longer than 128 bytes.

The group table is not banked by row parity, and the reader reads one group row
a cycle. A TLP that starts inside a group row therefore costs one cycle more
when the TLP before it in the stream was not the last job the reader walked.
The table gives the reader cycles measured on held bursts with the crossbar
always ready (``make test.ingress_reader_rate``). The budget is one cycle per
crossbar row, per header-only TLP and per release step, and every slot meets
it. A one-row transfer holds its booking for seven cycles from the take until
its last row leaves for the crossbar, which is why the x8 and x4 slots hold ten
bookings.

.. list-table:: Reader cycles for held bursts
   :header-rows: 1
   :widths: 46 18 18 18

   * - Burst
     - x16
     - x8
     - x4
   * - Two 128-byte writes (2 rows)
     - 2
     - 2
     - 2
   * - Two 256-byte writes (4 rows)
     - 4
     - 4
     - 4
   * - A 4-byte write and 23 256-byte writes from granule 1 (47 rows)
     - 47
     - 47
     - 47
   * - 24 128-byte writes (24 rows)
     - 24
     - 24
     - 24
   * - 12 reads between 12 256-byte writes (36 rows)
     - 36
     - 36
     - 36
   * - 12 256-byte writes between 12 released ones (24 rows, 24 steps)
     - 46
     - 46
     - 46
   * - 16 writes of 128 or 256 bytes to two egresses in turn, and 8 released
       ones (20 rows, 10 steps)
     - 28
     - 28
     - 28

Each walk entry of the reader keeps its own copy of its header's end status.
The store shows the status row that it writes in each header bank, and the
reader updates the copies from it. A job's status is looked up in the whole
table one cycle before the job enters the walk queue, with that cycle's write
applied, because the lookup does not fit in the cycle that also issues the
job's first group row. The final granule count of each header is written to
its table a cycle after placement, which is still before the end status
appears, and the reader asks for a count only after it sees the end status.

When the upstream link leaves DL_Active, or port-down of port 0 rises on a hot
reset, the check and route stage drops every header of the old link session
that it still holds and frees its storage, so nothing from that session leaves
the ingress once the bridges are reset. The stage counts the old records in
arrival order, and the headers of the next session pass untouched behind them.
A header reaches the stage five cycles after its beat, so the old session is
taken to end five cycles after the link state falls. A descriptor that was
already presented to the ordering queue is not taken back, and the queue
drains it with the downstream ports that the upstream reset takes down. Until
the last old header has left, the ingress raises ``ingress_hotplug_held``
toward the hot-plug unit. Downstream ports keep forwarding what they accepted
before port-down.

Ordering queues (``pza_queue``, one per slot)
---------------------------------------------

Descriptors are linked queues per egress and class, with each head's next
pointer fetched ahead so that one queue can dequeue every cycle. Posted TLPs
are a FIFO per egress. NP and CPL entries carry the posted enqueue count of
their queue pair and leave after the posted TLPs that came before them, except
where relaxed ordering, ID-based ordering or a completion without data allows
them to pass. The IDO check uses one record per posted queue of the single
Requester ID of its TLPs. Broadcast TLPs of the upstream slot sit in a ring
of eight entries in flops, outside the linked lists, with a cursor per egress.
Each egress shows the broadcast at its cursor, ordered against its own posted
queue by enqueue stamps, and moves the cursor on when the copy is accepted or
skipped for a down port. The oldest broadcast is released once every active
egress cursor has passed it and the reader has been handed every copy. A full
ring holds the next broadcast at the queue input. A header belongs to one list
only.
Requests that fail routing or are drained from a down port wait in a local
completion queue until their Unsupported Request completion is sent.

Each egress shows the scheduler one class at a time and keeps it until it is
granted. The queue does not see partner credits, so a head that has waited 31
cycles without a grant gives way when another class is ready, and its class is
then passed over for 63 cycles while another class is ready. Posted writes
therefore leave while requests or completions lack credit, and a completion
with RO or a request with IDO leaves while the posted writes ahead of it lack
credit.

A descriptor is registered once between the enqueue decode and the lists, so it
joins its list a cycle after the ingress hands it over. The register is kept
once for the RAMs and once for the lists of each egress and the broadcast ring,
because a single copy cannot drive the head registers of every list within a
cycle. The posted stamp of an NP or CPL entry is taken after that register, so
it counts a posted entry that is still in it. Port-down is registered at the
queue input, so a drain starts a cycle after port-down rises. The broadcast
retire and the drained list are picked a cycle before the read and checked
again in the read cycle. The descriptor RAM address is the head that the
accepting egress showed, or else the picked head, so only flops and the accept
decode reach the address and read enable of its macros. The RAM is also read
for a pick whose check then fails, and that read is ignored.

Fabric scheduler (``pza_sched``)
--------------------------------

The scheduler follows the request, clear-to-send and not-clear-to-send
exchange of the dissertation on a low-power Clos-network PCIe switch fabric
(Chapter 3.3 and Chapter 5.1). Each cycle an ingress raises a request to each
egress for which it has an eligible head. An ingress requests only when its
current transfer ends within the booking lead. Each egress has one tree arbiter
over nine requesters, the eight other ports and its own local queue. The
grant goes to one ingress and the others see not-clear-to-send in the same
cycle. Each ingress accepts one grant with its own tree and
releases the rest in that cycle, so an egress never waits on a grant it cannot
use. An accepted grant is a booking. It debits the partner credits and
reserves the packet's staging rows at the crossbar output, but it does not set
the packet's place in the output's crossing order. That place is set later,
when the ingress reader takes the booking and the output accepts the take (see
Crossbar). If bookings also set the crossing order, a reader that reached a
booking whose output still served earlier bookings of other ports would stop,
and every output booked behind that reader would go idle. An ingress holds up
to ``slot_bookings(slot)`` bookings: twelve at slots 0 to 2 and ten at slots 3
to 8. A one-row transfer holds its reader booking for seven cycles from the take
until its row leaves for the crossbar, so the x8 and x4 readers, which keep
what the queue's three do not, need seven of their own to pass one-row packets
at one a cycle. The function is defined once in ``pza_pkg``, and the
crossbar checker asserts the bound for every source.

The ordering queue holds up to ``handover_bookings(slot)`` of these bookings
(four at slots 0 to 2, three elsewhere, in ``pza_queue_pkg``), from the cycle it
sees the accept until the reader takes the transfer. It also counts the
requests it is showing, because the trees can accept one of them in the next
cycle. The reader holds the rest, from its take until the packet's last row
crosses. Both halves are bounded on their own, so ``ingress_queue_xfer_lead``
only says when the current transfer ends within the booking lead.

An accept reaches the queue a cycle after the trees made it, so the request the
queue shows in that cycle was built before the queue knew of it. Each queue
egress therefore shows two requests: ``queue_sched_req`` for its head as it
stands, and ``queue_sched_req_taken`` for the head that follows if the
request shown in the last cycle was accepted. In the cycle after an accept of
an ingress at an egress, that egress's tree takes the second one. An ingress
can then be booked every cycle, also to one egress. The local queue of an
egress shows no second request and waits a cycle after each accept.

The queue works out its next state from flops for every outcome of the late
accept, and the accept only selects among them. Four views of each egress are
built: nothing taken, the accepted head taken, and each of those with the
shown head taken as well for the second request. A list keeps its first three
entries in flops so that the entry after two removals is known a cycle ahead.
A drain that starts in a cycle is not seen in that cycle's views, because a
drained egress shows no request. A broadcast retire changes no view, because
every egress has passed the retired entry. A view that takes a broadcast copy
hides the next broadcast, so an egress shows it a cycle later.

A booking holds its place from the lead that allowed it until its last row
crosses, about 11 cycles plus one a row, so twelve bookings at one a cycle
cover one-row packets at the 0.74 a cycle that 128-byte writes bring at 95% of
an x16 link.

The trees are built from two-input cells. A cell's preference flag moves only
when the level above grants it, and only when the side it granted has finished
its own round, so the tree serves its inputs in cyclic order and a requester
that holds its request is granted within nine grants. Credit eligibility is
computed a cycle ahead from registered counts less the bookings not yet
debited, so each stage holds one carry chain. The egress debits a booking in
the cycle it arrives and the crossbar output counts its rows then, so both
counts show a booking two cycles after the scheduler registers it, and the
scheduler subtracts the bookings of the last two cycles (``BOOK_TO_CREDIT`` and
``BOOK_TO_ROWS`` of 1 in ``pza_top``). A longer window would subtract a booking
twice and hold back a class that still has credit. If the winner's TLP does not
fit the credits, the egress holds that class for it until it does.

Crossbar (``pza_xbar``)
-----------------------

Nine inputs by nine outputs of 1,024 data bits, with the header on a sideband
in a packet's first cycle and registers at input and output. A packet takes
max(1, ceil(payload/128 bytes)) cycles. Each output stages
``slot_staging_rows(slot)`` rows of 1,024 bits in a two-port RAM with one write
and one read per cycle, sized below from the measured row hold. Rows booked but
not yet arrived count against the space (``xbar_sched_rows_free``), and a
packet is booked only when its rows fit. The width converter after the RAM read
gives 512 or 256 bits for x8 and x4 ports, and a row is freed when the
converter takes it.

The converter moves the last beat of a row into a hold register once it is the
only beat left, and reads the next row meanwhile. At x16 a row is one beat, so
every row that the egress does not take at once moves to the hold register. A
packet's last beat is then offered from the hold register, and the first beat
of the next packet is offered beside it. The egress takes the two together by
raising ``egress_xbar_next_ready`` with ``egress_xbar_ready``, so the short
last beat and the next packet's first beat cost one cycle. The first beat is
offered whether its packet runs past it or ends in it. The egress finds that
end from the payload length, so a first beat that ends its packet bad is never
offered beside a last beat and comes as an ordinary beat instead. A packet of
one beat is held like any other last beat, and its sideband is kept in a
register beside the hold register, because the RAM output moves on to the next
row. Two packets of one beat can therefore be taken in one cycle.

A packet still starts only when two of its rows or all of it are staged. When
its first beat is taken beside a last beat, the rest of its first row is
already in the converter at x8 and x4, and at x16 its second row is staged and
read in the same cycle. A started packet whose source does not stall therefore
never waits for a row. The RAM gives one row a cycle, so a join at x16 empties
the hold register, and it is filled again in the next cycle in which the egress
takes no row. A row that the egress takes at once never passes through the hold
register, so an idle packet gains no cycle, and ``make test.tb_latency``
measures 36 cycles for a 64-byte write from x16 to x16 against the target of
40.

The first beat offered beside is as wide as the egress beat (``NEXT_DW`` is 32
DWs, ``next_beat_dw`` gives the slot's width). The hold register of slots 0 to
2 therefore holds a whole row of 1,024 bits, 1,536 flops more over the three
slots than an x8 beat would need. The sideband register of a held first beat
adds 148 flops to every output, and the bad-end flag of each staged row one
flop per row.

.. list-table:: Beat ports of ``pza_xbar``, one set per egress
   :header-rows: 1
   :widths: 30 12 58

   * - Port
     - Direction
     - Meaning
   * - ``xbar_egress_valid``, ``xbar_egress_data``
     - output
     - A beat in the low DWs of the bus, taken when ``egress_xbar_ready`` is
       high.
   * - ``xbar_egress_first``, ``xbar_egress_last``, ``xbar_egress_bad_end``
     - output
     - Markers of the beat. A bad end is given only with the last beat.
   * - ``xbar_egress_side``
     - output
     - Sideband of the beat's packet while ``xbar_egress_first`` is high. With
       any other beat it equals ``xbar_egress_next_side``.
   * - ``xbar_egress_next_valid``
     - output
     - The first beat of the next packet is offered beside a beat with
       ``xbar_egress_last``.
   * - ``xbar_egress_next_data``, ``xbar_egress_next_side``
     - output
     - The offered first beat in the low DWs and its packet's sideband. The beat ends its packet, with a good end, exactly when the
       payload fits in one beat of the egress.
   * - ``egress_xbar_next_ready``
     - input
     - Takes the offered first beat. It counts only in a cycle in which
       ``egress_xbar_ready`` is high.

Takes and the crossing order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The order in which packets cross is set by takes. An ingress reader raises a
take for one of its bookings toward that booking's output for one cycle. Each
output accepts at most one take a cycle and raises the accept for its winner in
the next cycle. The winner is picked by a round-robin tree of the same
two-input cells as the scheduler trees (``pza_rr_arb``), so a reader that keeps
taking for one output is accepted within nine accepts. A refused reader can
take a booking of another output in the next cycle, and it can raise a second
take before it sees the accept of the first, as long as the two are for
different outputs. An accepted take joins the tail of its output's crossing
order and the tail of its ingress's route FIFO in the same cycle. Both ends
therefore follow one order of accept cycles, and no cycle of waits can form
between outputs and readers.

.. list-table:: Take ports of ``pza_xbar``
   :header-rows: 1
   :widths: 30 12 58

   * - Port
     - Direction
     - Meaning
   * - ``ingress_xbar_take``
     - input
     - One ``xbar_take_t`` per ingress: valid for one cycle, the egress, the
       booked rows, the hold, the class and the data credits.
   * - ``xbar_ingress_take_accept``
     - output
     - One bit per ingress, registered. Set in cycle t+1 when the take of
       cycle t was accepted.
   * - ``xbar_ingress_pending``
     - output
     - One ``xbar_pending_t`` per output, registered: cycles of accepted work
       not yet crossed.
   * - ``xbar_ingress_discard``
     - output
     - One bit per ingress. Qualifies ``xbar_ingress_ready``: the current
       packet of the ingress is being discarded.
   * - ``hotplug_xbar_down``
     - input
     - Registered port-down of each egress, the same signal that drains the
       ordering queues.
   * - ``xbar_egress_discard_valid``, ``xbar_egress_discard_class``,
       ``xbar_egress_discard_credits``
     - output
     - Per egress, for one cycle: a take accepted while the egress was down,
       with its class and data credits.
   * - ``xbar_output_wait``
     - output
     - Per output: accepted takes are pending and no row moved in this
       cycle. It is read only by the testbench.

The hold of a take is the number of output cycles the packet will hold the
path. The reader scales it for a cut-through packet from a source slower than
the crossbar row rate, and it saturates at 255. The pending count of an output
in cycle t is the sum of the holds of the takes whose accept was raised before
t, less the cycles crossed before t. A cycle
is crossed when the packet at the head of the crossing order moves a row, or
has moved its first row and not yet its last. A packet is charged at most its
hold, and what is left of its hold is removed with its last row, so the count
is exact whether a packet crosses faster or slower than its hold. The count is
kept wide enough for every staging row at the largest hold and is published
saturated at 1,023. A reader can use it to prefer outputs that free within its
lead.

Crossing
~~~~~~~~

Each output serves its accepted takes in order through one nine-to-one select,
held from a packet's first row to its last. A stall of a cut-through source
holds the path, and the next accepted packet crosses in the cycle after the
last row. The crossbar raises ``xbar_ingress_ready`` for a source when the
packet at the head of its route FIFO holds its output's path, and the reader
keeps a presented row until then. An accepted packet can move its first row in
the second cycle after its take, which is the cycle after the accept.

Down outputs
~~~~~~~~~~~~

While ``hotplug_xbar_down`` of an egress is asserted, its output accepts every
take for it, one a cycle, and does not add the take to its crossing order. The
route FIFO entry of the take is marked as a discard. When it reaches the head,
``xbar_ingress_discard`` and ``xbar_ingress_ready`` are asserted together, the
crossbar takes one row a cycle without holding a path, and the rows are dropped.
The output returns the booked staging rows in the cycle of the accept and
raises ``xbar_egress_discard_valid`` with the class and data credits, and the
egress returns one header credit and the data credits to its partner count. No
reader waits on a down egress. A take accepted before the egress went down
crosses normally, and the egress handles it like any other TLP to a down port.

The reader never releases a booking itself when its egress goes down. It takes
the booking as usual and the output discards it, because a release in the
reader would need a second return path for staging rows. A non-posted request
discarded this way is answered with UR by the local-completion queue of its
ingress (see Ingress transaction layer).

Row hold and staging depth
~~~~~~~~~~~~~~~~~~~~~~~~~~

A row is held from the booking until the converter takes it. In an idle
switch that is 11 cycles for the first row of a packet. Under load the hold
also covers the wait for the reader's take and for the takes accepted ahead of
it at the output. The crossbar output checker counts the rows each output
holds in every cycle, and ``make test.tb_throughput`` with the plusarg
``+row_hold`` prints the result over the whole run. The run below is at the x4
strap with every port offered 95% of its link, 69,868 cycles, with the
crossing order set by takes.

.. list-table:: Row hold under the throughput test's load
   :header-rows: 1
   :widths: 22 14 14 14 18 18

   * - Output
     - Staging rows
     - Most rows held
     - Mean rows held
     - Cycles at full
     - Mean hold per row (cycles)
   * - 0 (x16)
     - 24
     - 24
     - 14.0
     - 20
     - 31.8
   * - 1 and 2 (x4)
     - 24
     - 24
     - 5.0 and 6.3
     - 85 and 170
     - 41.7 and 49.7
   * - 3 and 4 (x4)
     - 12
     - 12
     - 4.0 and 4.2
     - 315 and 414
     - 33.3 and 34.6
   * - 5 to 8 (x4)
     - 8
     - 8
     - 3.4 to 3.5
     - 1,687 to 1,826
     - 28.8 to 29.1

At 95% of its link an egress takes 0.88 rows a cycle at x16, 0.44 at x8 and
0.22 at x4, and its staging must hold that rate times the mean hold of a row.
An earlier run with 20, 10 and 6 rows, while bookings still set the
crossing order, filled the outputs of slots 3 to 8 and brought output 0 within
one row of its 20. The depths were therefore set to 24 rows at slots 0 to 2,
12 at slots 3 and 4 and 8 at slots 5 to 8, which the table shows.

Packing needs more. The next packet's first beat is offered beside a last
beat only once two of its rows, or all of it, are staged, and a row read out
is replaced about 14 cycles later (release, free count, scheduler copy,
booking, and 9 cycles from booking to the first row written). At x8 an
egress reads 0.76 rows a cycle for 132-byte writes, so about 11 of 12 rows
were always booked and in flight, and every second write started at DW 0 of
the beat after the end. At x4 the 8 rows held two 388-byte packets, so the
next one could be booked only as the current one was read. The depths are now
24 rows at slots 0 to 2, 16 at slots 3 and 4 and 12 at slots 5 to 8
(``slot_staging_rows`` in ``pza_pkg``). Each depth fits in one 32-row macro
column, so the deeper staging costs counter bits only, and every depth still
holds a 512-byte packet, the largest payload.
The x16 and x8 figures are taken at the x4 strap only, because the throughput
test runs there. The outputs of slots 5 to 8 still run full in about 2.5% of
cycles.

The fabric delay of an idle 64-byte write is 17 cycles (``make
test.tb_latency``). The take and its accept overlap the reader's header and
group row reads, so they add no cycle in an idle switch. The table splits the
delay by unit as the RTL pipelines it.

.. list-table:: Booking to first egress beat, idle 64-byte write
   :header-rows: 1
   :widths: 70 30

   * - Step
     - Cycles
   * - Queue: descriptor read and transfer FIFO, to the reader's take
     - 2
   * - Reader: group row read from the take, payload read, output FIFO
     - 6
   * - Crossbar: input register, staging write, read, converter
     - 3
   * - Egress transaction layer and link transmit
     - 6

The staging RAM of slots 0 to 2 is 26 macros wide, and its address and read
enable reach every macro without buffers before placement. The address flops
therefore drive only the macros, and the logic that looks up the row to read
uses a one-hot copy of the address. The number of egress beats of each row is
worked out when the row is written and kept in flops beside the RAM, so the
RAM output never reaches the read enable. The free row count takes back read
rows and the unsent rows of a bad-ended packet a cycle late, which only delays
a booking.

Egress transaction layer (``pza_egress``, one per slot)
-------------------------------------------------------

The egress keeps the partner's credits per class with modular counters
(infinite and scaled credits included) and publishes per-class eligibility to
the scheduler. It owns the local queue of its port: Unsupported Request
completions for its own ingress, configuration completions, switch messages,
MSI writes and Set_Slot_Power_Limit. On the upstream slot it aggregates INTx
wires and decides at booking whether an INTx message changes the OR of its
wire. A message that does not is consumed there without a credit. The egress
starts a cut-through TLP only when two rows or the whole packet are staged, and
ends it bad with inverted LCRC when its source ends bad.

On a downstream slot the egress allocates the tracker entry of a non-posted
request when its header arrives, whether or not the port is down, and releases
it if it ends the request bad. The non-posted class is open to the scheduler
only while the tracker can take every request already committed to it. The
egress counts a request as pending from its booking until the cycle after its
header arrives, and then as an allocation in flight until the tracker's free
count shows it two cycles later. Because the scheduler books on the
eligibility of the last cycle, one more request is counted whenever the class
was open in that cycle. The count is exact, so a request waits only when all
256 entries are taken, and with one entry left the class opens every other
cycle.

While the port is down the egress discards what arrives and reports stopped
once nothing is booked and its staging is empty. While the link is also down,
the output stage drops the beat it holds, because the link layer takes nothing
outside DL_Active and the stop must not wait for the link to return. A dropped
beat is not counted in ``TLP_OUT``.

The egress builds each beat from the DWs carried past the last crossbar beat
and the payload of the next one, rotated behind the header. A waiting TLP,
crossed or local, is packed three DWs behind the end of the one before it,
with its header running on into the next beat where it does not fit, or starts
at DW 1 or 2 of the beat after an end in the last two DWs. The ending beat is
the tail beat, or the beat built from the last crossbar beat. In that beat a
crossed TLP comes from the first beat that the crossbar offers beside the last
one, which the egress rotates behind the new header with a second rotator, and
a local TLP is placed by a third, five DWs wide. A packed TLP that ends in the
same beat is sent with the close marker for the first end, and a local TLP
that runs on is carried to a tail beat of its own. Local and crossed TLPs still
take turns when both wait. The egress does not join a tracked request behind a
bad end that frees a tracker entry, and it takes a next packet only beside a
last beat that is not a first beat, because a beat holds one start.

The start at DW 1 or 2 is read from the output register and the link layer's
registered packing offer, so the payload rotation depends only on flops and
the crossbar output. The window stays shut behind a beat that started at DW 0
right after such an end, because the link layer holds that beat a cycle in its
skid register and samples its packing offer then. The local placement and the
close marker add a 5:1 multiplexer per DW and one compare of the end offset
against the beat width to the path from the state and end registers into the
output register. The two crossbar rotators are unchanged.

Where two TLPs resolve in one cycle (a joined next packet of one beat, or a
local TLP behind a crossed end), the booked count falls by two, both ends are
counted, and one poisoned-request report covers both. The DWs of a TLP are
added to ``DW_OUT`` at its good end and paid out at most 63 a cycle.

The egress also reports each poisoned request it sends on its link with a good
end, so that the configuration unit can set Master Data Parity Error.

Configuration (``pza_cfg``)
---------------------------

Nine virtual PCI-to-PCI bridges with Type 1 headers, PCI Power Management,
MSI, PCI Express (with Slot registers on downstream ports) and AER. Requests
are served one at a time in order, because no throughput is asked of them. The
unit broadcasts the routing table of all bridges (``route_table_t``), logs the
errors of every port, sends error messages, MSI and the bridges' own INTx, and
gathers PME_TO_Ack. Its set of active ports is a register loaded once the strap
has been sampled. It gates the slot outputs and every downstream port control,
so they stay low through the core reset even though the Slot Control reset
values turn power on.

Hot-plug and containment (``pza_hotplug``)
------------------------------------------

One port-down signal per downstream port is the OR of every cause: link not
DL_Active, Link Disable, Secondary Bus Reset and containment. Containment also
requests Link Disable from the PHY and Secondary Bus Reset requests a hot
reset, so a partner cannot replay an old TLP into a new session. Port-down
drives the queue drain, stops booking to the port and, once the egress has
stopped, the completer-abort sweep of the tracker. It is held until the link
has been DL_Inactive and the handling has finished. ``CONTAIN_STATUS.QUIET`` is
taken from the finished handling and an empty tracker, not from the link, so a
contained port whose PHY has not yet dropped the link can already be quiet.

While the upstream link is down, everything bound for port 0 is discarded. The
discard ends when every downstream port has finished its handling, no tracker
holds a request from port 0 and the ingress of port 0 no longer reports held
headers (``ingress_hotplug_held``). A TLP of the old session therefore cannot
reach the root after the link returns.

Each downstream slot has a 256-entry tracker keyed by Requester ID and 10-bit
tag. The key match is in flops and the rest of the entry in a two-port RAM.
Completions free their entry only when they pass the data link checks. The
completer-abort completions enter the down port's own ordering queues toward
each requester's port, so they use that port's leaf in every egress tree. Age
is kept as a coarse time stamp per entry, read by a scan of one entry a cycle.

Management (``pza_mgmt``)
-------------------------

An APB slave on ``pclk`` with a request and acknowledge handshake crossing into
``clk``. It holds the strap, the containment controls and status, the
peer-to-peer masks, the tracker timeout, the interrupt status and the per-port
counters.

Packet flow and latency
=======================

A TLP is requested at the scheduler as soon as its header is routed when the
ingress bandwidth (trained lanes times rate) is at least the egress bandwidth
(cut-through), and after its good end otherwise (store and forward). The
budget below is for a 64-byte write from x16 to x16 in an idle switch, from the
first header beat at the ingress PHY stream to the first beat at the egress PHY
stream. The target is 40 cycles.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Stage
     - Cycles
   * - Link layer receive (fragment extraction, sequence check)
     - 4
   * - Header store, check, route lookup, descriptor
     - 6
   * - Eligibility, grant and accept, booking
     - 4
   * - Transfer to the reader and receive buffer read (group table, granules)
     - 8
   * - Crossbar and output staging
     - 3
   * - Egress transaction layer
     - 2
   * - Link layer transmit (sequence, pack, output register)
     - 3
   * - Total
     - 30

The latency of every TLP is reported split three ways, as the dissertation
does: cut-through or store-and-forward delay (first beat to eligible request),
queuing delay (eligible request to booking) and fabric delay (booking to first
egress beat).

Memories
========

Every memory sits behind the wrappers ``pza_ram_1p`` and ``pza_ram_2p``, and
each quad owns one bank of each per-quad kind.

.. list-table::
   :header-rows: 1
   :widths: 22 22 18 38

   * - Memory
     - Size
     - Ports
     - Organization
   * - Replay buffer
     - 8 KiB per quad
     - one read or write
     - 256 bits by 256 rows, striped across the port's quads
   * - Receive payload
     - 24 KiB per quad
     - one read, one write each
     - eight sub-banks of 192 rows of 128 bits, the quads adding depth
   * - Receive group table
     - 256 rows per quad
     - one read, one write
     - addresses of eight granules per row, 80 bits
   * - Receive headers
     - 224 entries per quad
     - one read, one write each
     - eight banks of 28 rows of 128 bits
   * - Output staging
     - 12, 6 or 4 rows per slot
     - one read, one write
     - 1,024-bit rows
   * - Tracker
     - 256 entries per downstream slot
     - flops and two two-port RAMs
     - key match in flops, completion fields and bytes still owed in RAM

Clocks and resets
=================

``clk`` and ``pclk`` are asynchronous. ``rst_n`` and ``presetn`` are active low
and asynchronous, with release synchronized by ``pza_reset_sync``. A core reset
alone clears the switch and drops the links, and APB accesses during it end
with PSLVERR. An APB reset alone returns the APB side to idle and leaves the
core untouched. Each port also has the soft resets DL_Down, hot reset,
Secondary Bus Reset and Link Disable, which act through port-down.

Timing
======

Each unit is synthesized on its own, once for every slot width it is built at,
and timed at the slow (WC) and fast (BC) corners. The linked switch is not
timed in one run. At about 7.4 million cells it would need some 40 GB in
OpenSTA, and a synthesis job on the build machine is given 8 GB. Instead, the
paths between units are timed through port budgets that every unit run shares.

A unit run also times its own ports with no delay outside the unit. It reports
the setup and hold slack of each input bus into its registers, the latest and
earliest arrival of each output bus, and the delay of every path that runs
straight from an input to an output. The earliest arrival is taken from
registers only, so it always contains a clock-to-output time. A path straight
from an input reaches the neighbor through the straight-path delays instead. ``make budget`` reads the
connections of ``pza_top`` with the units as blackboxes and traces each unit
input back through the logic of the top level to the unit outputs that drive
it. Arrivals are carried forward and needs backward through the straight
paths until they settle, and the result is written to ``syn/budget.txt``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Delay on a unit port
     - Taken from
   * - Input, maximum
     - Latest arrival of the driving unit outputs
   * - Input, minimum
     - Earliest register launch of the driving unit outputs
   * - Output, maximum
     - Largest setup need (period minus setup slack) of the receiving inputs
   * - Output, minimum
     - Smallest hold slack of the receiving inputs

The table holds all four delays at WC and BC. Because one constraint set
serves both corners, ``syn/pza.sdc`` applies the WC maximum and the BC
minimum. With these delays, a path between two units shows the same slack in
the run of either unit, and ``make budget`` prints the worst of them.

The inputs from the PHY are given half the cycle as their maximum delay. Their
minimum, like that of every port without a row of its own, is the fastest
register launch measured in any unit, which ``syn/budget.txt`` gives on its
``launch`` line. The core reset ``rst_n`` of every unit comes from a
``pza_reset_sync`` register of the top level, so it is budgeted like any other
port driven by a top-level register and is timed for recovery and removal
from placement on. The APB ports keep half the cycle for setup, and a port of a
module taken out of a unit for layout keeps half the cycle as well.

Every delay in the table is measured from the ideal clock edge. The layouts
build a clock tree of about 150 ps in every unit, and the flow adds no latency
at a port once clocks are propagated, so ``syn/pza.sdc`` adds this insertion
delay to every input delay and takes it from every output delay, marking them
as including network latency. Before the clock tree the same 150 ps is set as
ideal latency on ``clk`` and ``pclk``, so the figures before placement do not
change. Without the shift, an input with the minimum delay of a register
launch would still reach the registers of a laid-out unit ahead of their clock,
and hold repair would have to buffer the whole insertion delay.

Note the limits of the method:

- The logic of ``pza_top`` between units (the lane map, a few gates and the
  route state register) is counted as zero delay. Its registers launch and
  capture like the fastest register-to-port and port-to-register paths
  measured in any unit.
- Wires between units are not modeled before placement, and neither is the
  reset distribution of the top level.
- Every unit is assumed to have the same clock insertion delay, so skew
  between the trees of two units is not covered.
- Slots 2, 4 and 6 to 8 take the runs of slots 1, 3 and 5, which have the
  same widths. A slot without a run of its own takes the run of slot 0, and
  the first lines of ``syn/budget.txt`` name the runs it was built from.
