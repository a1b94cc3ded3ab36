=============
Design review
=============

The architecture was reviewed twice before design work by working concrete
cases through it: operations that meet on the same state, full queues, and
errors and resets in mid-operation, with its budgets recomputed. Every fault
below was shown with a failing case and holds for the plan as it stood before
the fix. R1 to R14 come from the first review, R15 to R19 from the second, and
R20 to R23 from a review of the changed receive buffer credits, crossbar
staging and transmit packing. R27 comes from the review of the change that
takes the first TLP of a session in FC_INIT2, and R29 to R31 from the review
of the change that sets the crossing order when a reader takes a booking. R32 to R37 were found
later by tests of the built switch, in rules that the plan itself had stated, and R38 by a
sweep of every payload size. Each was fixed in the
architecture as the table says, and the interface specification describes the
RTL as built. The tests
of R19, R20, R37 and R38 still fail on some of their rates and are listed as known issues.

.. list-table::
   :header-rows: 1
   :widths: 5 38 10 39 8

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R1
     - The root broadcasts PME_Turn_Off and the upstream slot links its one
       header into eight posted queues. The next write to port 1 links
       behind it, and the next write to port 2 overwrites that link, so
       writes are lost, duplicated or misrouted.
     - serious, data loss
     - Broadcast TLPs sit in a ring of eight entries with a cursor per
       egress, ordered against each downstream posted queue by enqueue
       stamps in both directions, so a copy held at one port never holds the
       others. A header belongs to one list only.
     - ``tb_broadcast``, ``tb_broadcast_data_x4``, ``pza_queue_tb``
   * - R2
     - In x4 mode ports 1 and 5 share an upstream INTx wire. Port 5's Assert
       is booked and takes a posted credit, but the wire does not change and
       nothing is sent. Each such message leaks a credit until the upstream
       posted path hangs.
     - serious, hang
     - The INTx aggregation decides in transmit order, where crossed and
       local TLPs merge (see R30). A message that changes no wire is
       consumed there, is not sent, and returns the credit it was booked
       with.
     - ``egress_unit``, ``tb_intx``
   * - R3
     - A configuration write reaches route lookup while the configuration
       unit is busy and stalls a receive stream that cannot stall, so the
       completions behind it are lost. The write also commits before its
       LCRC is checked, so a bit error can set Secondary Bus Reset or move a
       window.
     - serious, data loss
     - Headers wait in a header store sized to the credits, so the check
       stage can stall. A configuration write commits after its good end,
       and later TLPs of the upstream port wait for the commit.
     - ``ingress_unit``, ``pza_cfg_tb``, ``tb_main_x16``
   * - R4
     - The root returns posted data credits a few at a time. A 512-byte
       write of ingress 1 never fits while smaller writes of other ports
       keep taking the credits, so ingress 1 starves and its completions
       behind it stall.
     - serious, starvation
     - The arbiter runs over requesters whose class has credit. If the
       winner does not fit, the egress holds the class for it until returned
       credits cover it.
     - ``pza_sched_tb`` (a large write against small ones on trickling credits)
   * - R5
     - With four staging rows and booking only when a whole packet fits, the
       upstream egress idles about 3.5 cycles every two 256-byte packets,
       and a booking to an ingress still busy with a long x4 transfer idles
       the egress too. The throughput target of 90% cannot be met.
     - serious, target missed
     - Output staging of 12, 6 and 4 rows by slot width in a two-port RAM,
       with booked rows counted. An ingress requests only when its current
       transfer ends within the booking lead.
     - ``xbar_unit``, ``pza_queue_tb``; ``tb_throughput`` (known issue: 51.8% to 78.9%
       of egress beats against 90%)
   * - R6
     - Port 6's tracker frees an entry when the completion's header is
       routed. The completion then fails its LCRC and the port goes down
       before the replay, so the request is never answered. Freeing after
       acceptance can instead answer it twice.
     - serious, lost or doubled answer
     - Completions free their entry only when they pass the data link
       checks. The completer-abort sweep starts after the egress has stopped
       and the accepted frees are done.
     - ``hotplug_unit_x16``
   * - R7
     - The upstream port takes a hot reset while switch-made completions and
       downstream writes are queued for it. They are sent after retraining,
       and a stale completer abort answers the root's new configuration read
       with the same tag.
     - serious, wrong answer
     - While the upstream port is not DL_Active everything bound for it is
       discarded, trackers free its entries without answering, and the
       discard lasts until every downstream port has finished its own down
       handling.
     - ``hotplug_unit_x16``, ``egress_unit`` (upstream discard)
   * - R8
     - Secondary Bus Reset on port 6 sweeps the tracker, but a read booked
       behind a long write still starts after the sweep, takes an entry and
       is never answered.
     - serious, lost answer
     - One port-down signal, the OR of every cause, drives drain, booking
       stop and the sweep. The sweep starts only after the egress reports
       stopped, and entries taken before then are answered.
     - ``hotplug_unit_x16``, ``egress_unit`` (port-down)
   * - R9
     - A device behind port 2 asserts INTA and port 2 goes down. Its
       Deassert never comes, so the upstream wire stays asserted and the
       host masks the shared line.
     - serious, interrupt stuck
     - A clear marker follows the down port's posted path to the upstream
       egress, clears its sources and sends Deassert_INTx for every wire
       whose OR falls. An upstream reset clears every source without
       messages.
     - ``egress_unit`` (clear marker)
   * - R10
     - Slot 7 is empty when the root broadcasts PME_Turn_Off. Its copy is
       dropped and the switch waits for its PME_TO_Ack for ever.
     - serious, hang
     - The gather set is the ports that took a copy. A port that goes down
       leaves it, and the switch answers when it is empty, at once if it
       started empty.
     - ``pza_cfg_tb`` (PME_TO_Ack gathering)
   * - R11
     - With 128-byte buffer rows, 132-byte writes waste 48% of each row.
       Covering 600 ns at full rate then needs 64 KB against 48 KiB, so the
       port accepts at most 81.5% of the link rate.
     - serious, target missed
     - Payload in 16-byte granules over eight sub-banks with free lists per
       sub-bank and a group table. A TLP wastes at most 15 bytes.
     - ``ingress_unit``
   * - R12
     - One cycle holding an exact credit compare, the debit, two arbiter
       trees and two slice crossings needs two carry chains in 1.876 ns.
       Moving the debit later without care lets two grants overspend by 16
       credits.
     - serious, timing or credit overrun
     - Eligibility is computed a cycle ahead from registered counts less the
       bookings not yet debited, the debit follows the accept, and each
       stage holds one carry chain.
     - ``pza_sched_tb``; proof ``formal/sched/pza_sched_credit.sby``
   * - R13
     - An x16 beat on the wire can carry 7 minimum TLPs or 16 DLLPs, but the
       stream allowed one TLP start per beat on segment boundaries. A
       partner sending 64-byte writes back to back overruns a stream that
       cannot stall.
     - serious, data loss
     - The stream is packed as on the wire. The link layer handles every
       fragment of a beat, payload is written at wire rate, and headers wait
       in the header store for the one-per-cycle check stage.
     - ``link_x16_small`` and the link tests with 7 TLP starts and 16 DLLPs a beat, ``ingress_unit``
   * - R14
     - A contained port has 256 tracked reads while the upstream egress is
       oversubscribed two to one. Completer-abort completions through the
       local queue alone take 4,755 cycles against the 4,000 allowed.
     - serious, target missed
     - The completer-abort completions enter the down port's own ordering
       queues toward each requester's port, so they use that port's leaf in
       every egress tree.
     - ``hotplug_unit_x16``, ``pza_queue_tb``, ``tb_containment``
   * - R15
     - An x16 port has 320 granules per sub-bank. The partner alternates a
       16-byte write to a stalled port with a 112-byte write to a draining
       port, so every stalled write lands in the same sub-bank. After 320
       pairs that sub-bank is full while only 320 data credits are in use,
       and the next legal write to the stalled port has no address and is
       lost or overwrites another.
     - serious, data loss
     - The data credits advertised and not yet used never exceed eight times
       the free rows of the fullest sub-bank, and the header banks follow
       the same rule. Returns wait for rows to free.
     - ``ingress_unit`` (alternating one-granule and seven-granule writes to a stopped and a draining port)
   * - R16
     - The partner has used all its credits and the receive buffer is full
       behind a stalled egress. The switch's last Ack is corrupted, the
       partner's replay timer expires and it resends TLPs already accepted.
       The sequence check ran at the TLP's end, so the duplicates are
       written into storage that does not exist and overwrite accepted TLPs.
     - serious, data loss
     - The sequence number is compared at the TLP's start and a duplicate
       takes no storage and never reaches the ingress. Any other TLP that
       finds no room has its writes suppressed and is dropped as a Receiver
       Overflow.
     - ``link_x16_duplicate``
   * - R17
     - A read with tag 5 is outstanding at an endpoint when software
       contains the port. The link stays up, the endpoint's completion is
       not acknowledged, and the switch answers tag 5 with a completer
       abort. After release the requester reuses tag 5, the endpoint replays
       the old completion with the expected sequence number, and the
       requester takes the wrong data. Secondary Bus Reset has the same
       hole.
     - serious, wrong data
     - Containment requests Link Disable and Secondary Bus Reset requests a
       hot reset from the PHY. Port-down is held until the link has been
       DL_Inactive and the down handling has finished.
     - ``hotplug_unit_x16``, ``tb_containment``
   * - R18
     - Three reads to an x4 port wait in its output staging when the port
       goes down. They are no longer queued, so they get no Unsupported
       Request, and their tracker entries were to be taken only when the
       egress ended them good, so they get no completer abort either. A read
       cut off by surprise down in mid-transmission is lost the same way.
     - serious, lost answer
     - The tracker entry is taken when the request's header reaches the
       egress transaction layer, whether or not the port is down, and
       released only if the egress ends it bad. Booked packets still cross
       and are discarded at the egress, which reports stopped when nothing
       is booked or staged. Every remaining entry is then answered with a
       completer abort.
     - ``hotplug_unit_x16``, ``egress_unit``
   * - R19
     - An x16 port receives only posted writes and lends posted most of the
       pool. The writes stop, and the partner keeps those credits, which PCI
       Express cannot withdraw. Completions that follow have only what is
       left.
     - moderate, throughput
     - Replaced by the dedicated class credits of R20: no class lends, so
       none strands another's credits.
     - ``tb_credit_rate_scaled`` (known issue: posted writes reach 35.0% of
       the link against 95%)
   * - R20
     - Credits lent from a shared pool to a class that then stops are
       stranded. After posted writes at full x16 rate stop, completions get
       about 6.4 KB of credit, 18% of full rate, until posted traffic returns.
     - serious, throughput
     - Credits are dedicated per class with no lending. Posted and completion
       data each cover 600 ns at full rate (2,368 credits per x16), the
       payload memory grows to 20 KiB per quad, and Scaled Flow Control is
       taken from the link layer.
     - ``ingress_unit`` (allocations, unscaled session),
       ``tb_credit_rate_unscaled``; ``tb_credit_rate_scaled`` (known issue)
   * - R21
     - With the path held for the whole packet, an ingress that books only the
       packet after the one crossing leaves the upstream ingress idle one to
       two cycles per 2-row packet, so each x4 egress gets about 87% against
       90%.
     - serious, target missed
     - Each ingress keeps up to three bookings and reads each as soon as it is
       booked. Bookings join the ingress's and the egress's lists in the same
       accept cycle.
     - ``xbar_unit`` (two and three sources booked back to back to one
       output); ``tb_throughput`` (known issue)
   * - R22
     - Headers placed in rotation: an x4 partner repeats one held read and
       seven draining writes, every read lands in one header bank, and the
       fullest-bank rule stops posted header credits while 181 of 192 entries
       are empty.
     - serious, throughput
     - Each header goes to a bank with the most free entries among those not
       written in its beat, and each bank has four spare entries per quad.
     - ``ingress_unit`` (held read), ``tb_header_banks``
   * - R23
     - Software contains port 5 while its 512-byte write crosses cut-through to
       port 6. Port 5 takes nothing more from its link, the write never ends,
       and the held path blocks port 6 and every ingress booked to it.
     - serious, hang
     - When port-down rises in the middle of a TLP, the ingress ends that TLP
       bad, so the crossing is nullified and the path freed.
     - ``ingress_unit`` (port-down inside a TLP), ``tb_containment``,
       ``tb_contain_cut_through``
   * - R24
     - Eight bookings at x16, each held about 12 cycles for a one-row packet,
       pass 0.67 TLPs a cycle. 128-byte writes at 95% of the x16 link arrive
       at 0.74 a cycle, so they get 86% of the link, and x8 and x4 slots fall
       short in the same way.
     - serious, target missed
     - The booking lists are sized for one-row packets at the peak TLP rate:
       twelve bookings at slots 0 to 2 and ten at slots 3 to 8 (the plan's
       eight and five left the x8 and x4 readers two to five transfers short
       of the seven cycles a one-row transfer holds its booking), split between the ordering queue and the reader. An
       ingress can be booked every cycle, because the queue also shows the
       request that follows an accept. Output staging is sized from the row
       hold measured under the throughput test's load.
     - ``xbar_unit`` (one ingress of each slot width holds all its
       bookings), ``pza_queue_tb`` (a stopped reader leaves the queue's share
       and no more, two-row writes booked every cycle), ``pza_sched_tb``
       (one ingress streaming to one egress is booked every cycle),
       ``tb_rate_128``
   * - R25
     - One 4-byte write puts every later 256-byte write at granule 1, so each
       spans three group rows. Reading one group row a cycle, the reader frees
       one write every 3 cycles while the link brings one every 2.37, and a
       drain into a down port runs at 79% of link rate.
     - serious, throughput
     - The group table is to be banked by row parity, with two adjacent rows
       read in one cycle. This is not built yet. The reader instead keeps the
       last group row it read, so a row shared by two TLPs walked in stream
       order is read once, and a TLP walked out of stream order that starts
       inside a row still costs a cycle. Releases no longer wait behind the
       check stage, and the first group row of the next stored transfer is
       fetched ahead of its walk entry, so the reader takes its next booking in
       the cycle after the last row of the previous one.
     - ``ingress_reader_rate``, ``tb_port_down_drain``
   * - R26
     - The root broadcasts a Vendor_Defined message with 32 bytes of data to
       eight ports. Freeing rows as they are read returns its granules on each
       of the eight reads, so the free lists hold eight copies and later TLPs
       share granules.
     - serious, data loss
     - A broadcast TLP is read for each copy without freeing anything. The
       ordering queue releases it once, after its port mask is complete and
       the reader has taken every copy.
     - ``ingress_unit`` (broadcast messages, credits returned once),
       ``tb_broadcast``
   * - R27
     - In FC_INIT2 the link layer hands the first fragment of a partner's TLP
       to the ingress before its LCRC is known, so DL_Active must be reported
       by then. If a bad LCRC then withdrew DL_Active, the hot-plug unit would
       see a surprise down.
     - minor
     - The start of a TLP with the expected sequence number ends FC_INIT2
       whatever its LCRC, and a bad LCRC draws a Nak as in DL_Active. The
       ingress takes the link state from the link layer, not from port-down,
       which falls a few cycles after DL_Active and dropped the acknowledged
       TLP.
     - ``link_x16_first_tlp``, ``link_x16_first_tlp_bad_lcrc``,
       ``link_slot5_x4_first_tlp_bad_lcrc``, ``tb_resets``
   * - R28
     - Port budgets taken only from the latest arrivals give no minimum
       delays for the hold check at the fast corner, and a 30,000-cell layout
       limit reduces blocks that are to be laid out whole up to 40,000 cells.
     - minor
     - Every unit port gets a minimum and a maximum delay at WC and BC from
       the port timing of the unit runs, joined through the connections of
       the whole switch, because the linked switch does not fit the build
       machine's memory in one timing run. A minimum delay is never below the
       fastest register launch of any unit, the core reset is budgeted from
       its synchronizer register, and every port delay carries the 150 ps
       clock insertion delay of a laid-out unit. Layout takes blocks up to
       40,000 cells whole.
     - ``make budget`` (``syn/budget.txt``), ``make synth``; ``make pnr``
       for the layout limit
   * - R29
     - The root's read to port 5 is booked and taken, then port 5 goes down
       by surprise. The read is thrown away at the crossbar output after it
       left the ordering queue and before the tracker saw it, so no
       completion is ever sent and the root times out.
     - serious, lost request
     - A take accepted by an output whose egress is down is discarded there,
       its staging rows and partner credits are returned, and a non-posted
       request discarded this way goes back from its reader to its own
       ordering queue, which answers it with UR.
     - ``tb_lost_request_x16``, ``tb_lost_request_x4``, ``ingress_unit``,
       ``xbar_unit``, ``pza_queue_tb``
   * - R30
     - INTx decided when a packet crosses: port 3's clear marker, booked with
       one posted-header credit, lowers four wires and needs four
       Deassert_INTx messages, and a bridge's own Assert_INTA merged ahead of
       a staged Deassert_INTA from port 3 leaves the root's wire low while the
       bridge still holds it.
     - serious, wrong wire and credit overrun
     - The upstream egress decides in transmit order, where crossed and local
       TLPs merge. A clear marker is booked with one posted-header credit,
       and each further Deassert_INTx it sends waits for a credit of its own
       while the posted class takes no new booking.
     - ``egress_unit``, ``pza_sched_tb``, ``tb_intx``, ``tb_intx_order``,
       ``tb_intx_short_credits``
   * - R31
     - With reads and completions in equal numbers the reader is 98% busy.
       At the x16 strap two readers take for output 0 in the same cycle in
       about 9% of cycles, and an output that picks among presenting readers
       without regard to take order can leave a reader behind eight packets
       taken after it.
     - serious, throughput
     - A take is a request that its output accepts, one a cycle, with a tree
       of two-input round-robin cells. Each output serves accepted takes in
       order and publishes an exact registered count of the cycles of work
       accepted and not yet crossed. A reader whose take is refused asks for
       another egress in the next cycle. Each reader's cycles are reported
       split into crossing, releasing, waiting for an output, waiting inside
       the reader and idle.
     - ``xbar_unit``, ``ingress_unit``, ``ingress_reader_rate``,
       ``tb_throughput``, ``tb_throughput_x16``, ``tb_throughput_x8``
       (the throughput tests are listed as known issues)
   * - R32
     - The root sends a broadcast message with data and then eight messages
       that the switch consumes. The queue retires the broadcast once the
       reader has taken every copy's booking, but the reader serves takes out
       of order among releases, so the last copy reads a granule that the
       retire has already freed and given to a later message.
     - serious, data corruption
     - The reader counts the broadcast copies handed to it and not yet read,
       and holds a broadcast's release until the count is zero. Transfers and
       drops keep flowing past the held release.
     - ``tb_broadcast_release``
   * - R33
     - A TLP with a digest was booked against the partner with the digest DW
       counted as payload. The partner returns credits for the payload alone,
       so every such TLP leaks a data credit, and a class stops for good once
       the leaks reach its advertisement.
     - serious, hang
     - Every partner credit (booking, eligibility, discard and return) is
       counted from the payload alone. The digest is still stored and
       forwarded, and takes one receive-buffer granule beyond its credits.
     - ``tb_digest_credits``
   * - R34
     - A downstream port sends a peer write to a downstream window that lies
       outside the upstream bridge's memory window. The route tested the
       upstream window first and sent the write to the root, where it landed
       in host memory.
     - serious, misrouted write
     - The downstream claims are checked first, the lowest-numbered claiming
       port deciding, and only a TLP that no downstream bridge claims goes
       to port 0.
     - ``tb_route_claims``, ``ingress_unit``
   * - R35
     - A partner fills every class to its credits with TLPs that carry a
       digest and payloads of multiples of 16 bytes. Each takes one granule
       beyond its data credits, so a quad needs 1,392 granules against its
       1,280, and the partner gets Receiver Overflows within its credits.
     - serious, lost TLPs
     - Each payload sub-bank holds 192 rows (24 KiB per quad), at the macro
       cost of the old depth, and the data advertisement bound keeps one
       granule back for every header credit of the session.
     - ``tb_digest_overflow_x4``, ``_x8``, ``_x16``, ``_x8_unscaled``,
       ``ingress_unit``
   * - R36
     - A DLLP start inside a TLP did not close it, and a TLP start at DW 0 of
       a beat lost the bad end of the TLP it cut. The port acknowledged the
       TLP sent again and never forwarded it, and counted a Receiver Error at
       every later DLLP.
     - serious, lost TLPs
     - The framing scan closes a TLP at every start, and the start carries
       the bad end of the TLP it cuts, which the alignment stage places on
       the last DW the ingress was given. A cut TLP draws a Nak when its
       sequence number was the next one expected.
     - ``tb_receive_cut_x16``, ``_x8``, ``_x4``, the ``link_*_start_cut``
       tests
   * - R37
     - 48 stored writes of 33 payload DWs leave an x8 or x4 egress one beat
       per crossbar beat, because a short last beat and the next packet's
       first beat arrive in separate cycles, and at x16 one beat per
       crossbar row.
     - moderate, link share
     - At x8 and x4 the crossbar output holds a row's last beat and offers the
       next packet's first beat beside it, and the egress packs both in one
       cycle. At x16 no fix was made, because a crossbar output moves one
       row a cycle and a write whose last row holds 1 to 25 DWs needs two
       rows.
     - ``tb_transmit_packing_sizes_x8``, ``_x4_stored``, ``_x4_streamed``;
       ``tb_transmit_packing_sizes_x16`` (known issue)
   * - R38
     - At x8, 48 stored 44-byte writes each start at DW 0 and end at DW 14,
       and the next write waits for DW 0 of the beat after the LCRC, so the
       batch takes 96 beats against 51. A packed TLP had to run past its
       beat, and the link layer dropped the end of a TLP joined to a spilled
       LCRC slot. At slots 3 to 8 the staging held too few rows for the next
       packet's first beat to be offered beside a last beat.
     - moderate, link share
     - A beat may hold an end, the next start and that TLP's end. The egress
       marks the first end with the close marker, and the link layer gives a
       wire beat two LCRCs. Local TLPs pack behind an end like crossed ones.
       The crossbar output also offers a next packet that ends in its first
       beat, holds packets of one beat, and at x16 holds a last row and
       offers the next packet's first row beside it. Staging is 16 rows at
       slots 3 and 4 and 12 at slots 5 to 8.
     - ``tb_transmit_packing_every_*``, ``tb_transmit_mixed_*``,
       ``tb_transmit_local``, the ``link_*_pack_close`` tests,
       ``xbar_unit``, ``egress_unit``
