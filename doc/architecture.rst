.. ============================================================================
.. architecture.rst : block structure, data path and budgets
.. ============================================================================

==============
1 Architecture
==============

Gamelan-PCIeSW is an eight-port PCI Express 4.0 switch with one x4 upstream
port and seven x4 downstream ports, two virtual channels, cut-through
forwarding through a 256 KiB shared buffer and a data link layer with replay on
every port. It runs on one 450 MHz clock and meets each PHY at a 32-byte beat
interface (see :doc:`interface`).

1.1 Slices
==========

The design is built from three slices, each of which synthesis and layout can
take alone. ``gsw_top`` contains the slices and the reset synchronizer.

=================== ============ ========= =====================================================
Slice               Module       Instances Contents
=================== ============ ========= =====================================================
Port                gsw_port     8         Receive and transmit data link layers, link control
                                           and receive credits, ingress and egress transaction
                                           layers, replay RAM
Buffer and queue    gsw_core     1         Shared buffer, header store, accounting and credit
                                           release, queue manager, egress schedulers with the
                                           transmit credit gates, egress read engines
Control             gsw_ctrl     1         Configuration space of the eight bridges, internal
                                           completer, internal TLP source, AXI4-Lite management
=================== ============ ========= =====================================================

The units of the design map onto modules as listed below.

===================================== ==============================================================
Unit                                  Modules
===================================== ==============================================================
Link control and credit engine        gsw_link_ctrl, gsw_fc_rx (port), gsw_fc_gate (core)
Receive data link layer               gsw_dl_rx, gsw_lcrc32, gsw_dllp_rx, gsw_ack_sched
Transmit data link layer              gsw_dl_tx, gsw_replay, gsw_dl_tx_arb
Ingress transaction layer             gsw_tl_rx, gsw_tl_route
Egress transaction layer              gsw_tl_tx
Shared buffer                         gsw_buf and its parts
Ordering and queue manager            gsw_qm, gsw_qm_order
Egress scheduler                      gsw_egr_sched, gsw_egr_read
Configuration                         gsw_cfg_space, gsw_cfg_engine
Management                            gsw_mgmt_axi
Internal TLP source                   gsw_tlp_gen
===================================== ==============================================================

The transmit credit gate sits in the core, beside the egress scheduler that
issues TLPs, so that the credit check and the update of Credits Consumed stay
local (section 1.6). The port sends its partner's Credit Limits to the core
through a register stage. A credit limit therefore reaches the gate one cycle
late, which only delays a send.

1.2 Main Path
=============

A TLP passes the stages below. The zero-load target from the first ingress beat
to the first egress beat is 48 cycles, and the split is the design allocation.

=============================================================== ======
Stage                                                           Cycles
=============================================================== ======
Sequence check and DLLP split, LCRC accumulation starts         3
Header parse, checks, TC to VC, route lookup, Type 1 conversion 4
Payload cells placed, header entry written, enqueue             6
VC and port arbitration, credit gate                            4
Header read, first cells read, realignment                      7
Sequence insert, LCRC pipeline, DLLP merge, PHY ready wait      5
Total                                                           29
=============================================================== ======

The header entry is written once the first four payload cells are placed or
the TLP ends. Cut-through then proceeds at link rate, because both links run at
the same rate. If the egress reaches a cell that has not been written, the TLP
is nullified and sent again. A TLP whose received copy fails its LCRC, or was
nullified, is nullified at the egress and discarded.

1.3 Shared Buffer
=================

Payload is held in 8,192 cells of 32 bytes, in 16 single-port banks of 512
rows. A cell address is ``{bank[3:0], row[8:0]}``. Payload DW *k* of a TLP is
placed in cell *k* / 8 at lane *k* mod 8, so the ingress realigns by the header length
and the egress realigns back. Headers never occupy cells.

The egress read engines register their read requests, and a requested bank is
claimed by exactly one of them. The set of claimed banks is therefore the OR of
the requests and is known at the start of the cycle. In that cycle each claimed
bank is granted round-robin and the writes of the cycle are matched to
unclaimed banks in three phases: tail-creating writes that cannot reuse their
own tail bank take tail-free banks, then tail-creating writes that can, then
all other writes. Within a phase a write prefers the bank with the most free
rows. With at most eight reads and eight tails this always finds a bank for
every write while no bank is full. A write that finds none waits in a
four-cell FIFO of its port and is granted ahead of reads next cycle. The wait
is counted.

The matching reads registers only, and its result is registered before it
reaches a bank. Reads and writes for one bank access are therefore decided
together, one cycle ahead, on one claim vector, so a bank never sees both.
The bank pipeline is given below for a request presented in cycle *n*.

======= =================================================================
Cycle   Work
======= =================================================================
*n*     Claims, read grants and write matching; grants, rows, write
        enables and write-data selects are registered
*n* + 1 Bank access from those registers; the granted cell is written
        from the head of its ingress FIFO, which is popped in this cycle
*n* + 2 Read data reaches the engine from the RAM output, unregistered,
        so the read latency from grant stays two cycles
======= =================================================================

While a grant is in flight, the ingress shows the scheduler the cell behind
the granted one and its tail as it stands after that grant, so every matching
sees the tails of the grants not yet written. The free map of each bank keeps
two prefetched rows. A take reaches the map a cycle after its grant, and in
that cycle the scheduler is shown the second row. A cell's progress is
reported once it is written, so an engine reads it at *n* + 4 at the
earliest.

Cells of a packet are listed in groups of four. The descriptor names the cells
of group 0, and the last cell of each group owns a link entry naming the next
four. Link entries are held in a single-port link RAM beside each bank and are
written once the next group is complete or the packet ends, so each ingress has
at most one pending link entry, on its tail cell. A tail-creating write takes a
bank holding no other port's tail, so the link writes of one cycle go to
different link RAMs.

Free rows are tracked in a 512-bit map per bank. A cell is freed only when its
TLP has been sent without nullification or discarded, and never before the
ingress has finished writing it. The ingress also writes each TLP's cell list
into a per-entry copy beside the header store. Releasing a TLP only marks its
entry, because eight engines can each release one TLP a cycle. Each partition
then drains marked entries from that copy, four cells a cycle, into the free
maps, and returns the entry and any credits still owed once its cells are back.

The header store has a partition of 256 entries per ingress port. An entry
holds 20 bytes of header (the header with the digest, or with the single data
DW of a TLP bound for the internal function), the group 0 cells and the payload
length. Each partition also has a link store with, per entry, the next entry of
its queue and that entry's scheduling fields.

1.4 Buffer Accounting
=====================

Each ingress port owns 512 reserved cells and its header partition, and 4,096
cells are shared. A TLP with *d* data credits uses at most (*d* + 1) / 2 cells, so
the reserve backs the whole initial advertisement (exactly 512 cells with the
credits of :doc:`interface` 3.5.1).

The port's receive credit engine keeps, per VC and type, a count of pending
credits: credits whose buffer is free but which have not yet been advertised.
The count starts at the initial advertisement. The buffer adds to it whenever
it returns credits, FC init advertises what is pending, and UpdateFC advertises
what is returned later. When the link goes down, the part of the old
advertisement that the partner never used (Credits Allocated minus Credits
Received) goes back to pending. TLPs still buffered from the old link return
their credits to pending as they leave. A new link is therefore never offered
credits without buffer behind them, which the architecture first handled with a
link epoch in every descriptor.

A TLP that passes its LCRC is moved to the shared pool when the pool has room,
and its data credits are returned at once. Its header credit is returned at once
only when it has no data or its data went to the shared pool, and only while
the partition's free entries exceed the port's outstanding header credits (200
with the default advertisement, VC1 included from reset). Without that last
condition a drive could send reads to a host that withholds non-posted credits
until the partition overflowed behind advertised header credits. Other credits
return when the TLP leaves. A TLP that fails its LCRC, is nullified or is
squashed frees its cells and entry without returning credits, because the
partner sends it again.

1.5 Queues and Ordering
=======================

Queues are linked lists inside each source's partition, one per source,
destination, egress VC and class (posted, non-posted, completion). There are
eight sources and nine destinations (seven other ports and the internal
function). Each queue has a commit head, an issue pointer that runs ahead of
it, and a tail. The head retires when its TLP's last beat is handed to the
transmit DLL without nullification, or when it is discarded. A successor
register per queue holds the entry after the last issued one. It is loaded from
the link store, or from an enqueue that lands on that entry in the same or a
later cycle.

A non-posted request or a completion records at enqueue the number of posted
requests enqueued before it from the same source to the same destination and
VC, and becomes eligible once that many have been retired. Relaxed Ordering on
a completion, or ID-based Ordering with only posted requests of other IDs
ahead, lifts the barrier. The ID compared is the requester ID of a request and
the completer ID of a completion, because a completion's requester ID names the
host that asked for it. Every removal of a posted descriptor advances the
retired count.

The counts are 12 bits wide. For an entry with barrier *B*, let *R* be the
retired count and *E* the enqueue count of posted requests from its source to
its destination on its VC, both taken in the same cycle and never older than
the entry. A partition holds at most 256 entries, so *E* − *R* is at most 256
and exact modulo 4096. The barrier is unmet when (*B* − *R*) mod 4096 lies
between 1 and *E* − *R*, and met otherwise. A barrier that is really unmet lies
between *R* + 1 and *E*, so it is always judged unmet. Posted requests may pass
a waiting entry without limit, and once 3,840 or more of them have retired since
its barrier was recorded, a met barrier can fall inside the range again. The
entry is then held only until the posted requests outstanding at that moment
have retired, and those never wait for it, so it is delayed but never held for
good. A candidate whose barrier is met also takes the present retired count as
its barrier in every cycle in which it waits, so a met candidate stays met.

1.5.1 Broadcast Fence
---------------------

A broadcast from port 0 is queued to the internal function, which queues its
copies in the internal TLP source. Its copy to port *p* must follow every
posted request that port 0 queued to *p* on VC0 before the broadcast, and
precede every one queued after it.

When the broadcast is enqueued, port 0's posted counts on VC0 towards ports 1
to 7 are written into a count store beside partition 0 (256 entries of 84
bits), at the broadcast's own header entry. The drain reads them with the
header and hands them to the internal function, and each copy carries its
port's count as its barrier. The store cannot overflow, because a broadcast
holds its header entry until the drain has read it.

A posted request from port 0 records at enqueue, in the barrier field that a
posted request does not otherwise use, the number of copied broadcasts that
port 0 enqueued before it. Each port counts the broadcasts settled for it. The
candidate of port 0's VC0 posted queue to port *p* is shown to the scheduler
only while that count has reached its tag.

A broadcast that leaves the drain, handed on or discarded, takes one of eight
entries of a settle table. The entry is settled for port *p* when the
broadcast was discarded, when its copies were queued without one for *p*,
when the copy for *p* retires in the read engine, or when *p* leaves
DL_Active while the copy is still queued. The control slice marks the cycle
in which the copies of a broadcast are queued, and for each port whether it
received one. Entries settle out of order across ports, so each port walks the
table with its own pointer and a stalled partner holds back only its own port.
With all eight entries in use the drain holds the next broadcast in its
end-status stage. Nothing that settles an entry waits for the drain.

The events are timed as below.

======================================= ==========================================================
Event in cycle *n*                      Effect
======================================= ==========================================================
Broadcast enqueued                      Counts written, tag counter raised. A write enqueued in
                                        *n* + 1 or later carries the new tag
Copies queued by the internal function  Entry marked in *n*. A port without a copy is settled
                                        when its pointer reaches the entry
Copy retires in the read engine         Entry settled for the port in *n* + 1, count raised in
                                        *n* + 2, candidate shown from *n* + 3
Port leaves DL_Active                   Seen at the same edge as in the internal TLP source, which
                                        discards the queued copies then
======================================= ==========================================================

The fence result is registered beside the candidate and computed from the
candidate of the next cycle and the present count. The count never decreases,
so a count that is a cycle old can only hold a candidate a cycle longer, and an
open fence never closes on a candidate that the scheduler may already have
picked. No path runs from the fence through the candidate select. The fence
opens when the copy retires rather than when it is issued, so a rewind that
issues the copy again cannot let a later write pass it. The copy waits only for
the writes before it, and the writes that the fence holds wait only for the
copy, so the two never wait on each other for credits. A port that leaves
DL_Active flushes both.

Assertions check that a fenced candidate is issued only while its fence is
open, that an open fence stays open, that the control slice queues copies only
for a broadcast waiting in the table and only to ports in DL_Active, and that
every retired copy finds its entry.

1.6 Egress Scheduling
=====================

Each egress port arbitrates between VCs (strict priority to VC1, or weighted
round robin) and then between the eight source slots by weighted round robin.
The internal TLP source takes the slot of the port's own number, because a port
never sends to itself. Within a source and VC the eligible classes take turns. A
candidate is eligible when its ordering barrier is met and the partner's
credits cover its header and its whole payload. The scheduler issues up to one
TLP a cycle and keeps at least four TLPs in flight between issue and
retirement.

The egress read engine works on issued TLPs in order. When a TLP must be
nullified because its own data did not arrive in time, the engine drops every
later TLP it has issued but not started, returns their credits, and every queue
of that egress rewinds its issue pointer to its head.

The engine reads a cell only once the ingress has written it. An ingress that
ends early closes the list with one filler cell and writes no link entry after
it, so while the source still names that TLP the chase and the reads stop at
its written count. The beat that closes a nullified TLP carries no cell,
because the engine's data FIFO may be empty at that point.

1.6.1 Issue Pipeline
--------------------

A TLP passes four registered stages from arbitration to issue, listed below,
so that no path runs from the candidate select to the credit counters or from
the credit check to the queue manager.

======== ====================================================================
Stage    Work
======== ====================================================================
Pick     VC, source and class arbitration on the registered eligibility
Select   Candidate of the picked queue read from the queue manager
Check    Partner credits checked against Credits Consumed
Issue    Issue to the queue manager, record to the read engine and the
         update of Credits Consumed
======== ====================================================================

The check adds the credits of the TLP in the issue stage when it has the same
VC and type, because that TLP updates the counters only at the end of the
cycle. A credit return in the check cycle is seen a cycle later, which only
delays a send. A TLP leaves the pipeline unsent when the read engine freezes
for a rewind, when the flush state of the port changes, or, in the issue stage,
when its VC is no longer ready. Nothing is consumed or issued before the issue
stage, so such a TLP owes no credits and its queue never saw it.

A queue leaves the arbitration while it has a TLP in one of the stages, because
its candidate changes only after the issue. The issue pipeline therefore
issues one TLP a cycle from different queues, and one queue issues at most
once in seven cycles, including the successor fetch from the link store. At
0.547 beats a cycle a single queue keeps its egress busy with TLPs of four or
more beats. Retires and rewinds reach the queue manager one cycle after the
read engine decides them, in order, and the freeze after a rewind covers that
cycle. Credit returns reach the credit gate one cycle after the read engine
decides them, which only delays a send. The internal completer's drain issues
to the queue manager one cycle after its pick and keeps that queue out of its
own arbitration until then.

1.6.2 Flush and Empty Ports
---------------------------

A port that is contained or not in DL_Active is flushed. Its scheduler issues
every candidate without a credit check, and its read engine removes each one
at the head once its ingress has ended, so a TLP is discarded only by walking
its complete list. A good non-posted request goes to the internal completer
(reason INT_FLUSHED when contained, INT_DOWN otherwise), posted requests and
completions are dropped and counted, and TLPs whose ingress failed are
discarded. TLPs routed to the port later, from any ingress or the internal TLP
source, are handled the same way until the port is in DL_Active again.

``port_empty_o[p]`` is asserted when nothing is held for egress port *p*: no
descriptor between its arrival and its enqueue at any ingress, no entry in any
queue of the port, no record in its read engine, no removal in progress, and no
entry from the internal TLP source. Containment is released only once it is
asserted. The output is registered.

The same flag is registered again at the edge of each port slice and gates the
link control. After LinkUp has fallen, the port stays in DL_Inactive and sends
no InitFC until LinkUp is high and ``port_empty_o[p]`` is asserted, so a TLP
queued for the old link is flushed and never sent on the new one. This holds
for port 0 as well. An assertion in the port checks that no TLP starts while
the port waits.

1.7 Data Link Layer
===================

The receive DLL checks the LCRC over 32 bytes a cycle. The sequence number is
checked on the first beat, so duplicates and out-of-order TLPs are never
written to the buffer. While the previous TLP's verdict is still pending, the
next TLP is checked against the number a pass would give, and it is squashed if
that verdict turns out bad.

A TLP whose end was received before the link left DL_Init or DL_Active still gets
its verdict, and it is forwarded if it passes. Such a TLP moves no sequence
state and schedules no Ack or Nak. The port stays in DL_Inactive for at least 8
cycles, so these verdicts reach the credit counters before the next FC init. A
TLP still being received when the link leaves is cut off and discarded.

The transmit DLL stores each TLP in an 8 KiB replay RAM (256 words of 32
bytes), packed DW by DW so that the RAM holds 1 us of traffic at full rate. A
partial word waits in a staging register, and replay realigns each TLP to lane
0. A new TLP starts only when the RAM has room for that TLP.

The register towards the PHY takes a TLP start only while the link control is
in DL_Active and sees neither a hold nor LinkUp low. A hold from containment or
a link disable is seen a cycle before the PHY takes LinkUp low, so the link
control keeps DL_Active until the PHY has taken a start already offered.
Otherwise that start would stay on ``phy_tx_o`` in DL_Inactive while LinkUp is
still seen high. A Surprise Down is not logged while the port is held.

1.8 Internal Function
=====================

The internal completer drains the queues destined to the internal function. It
completes configuration requests to the bridges, completes non-posted
Unsupported Requests with status UR, and drops and counts posted ones. The
internal TLP source queues the completions it generates per destination port and
presents them to each egress scheduler.

An error of a downstream bridge that triggers its containment is judged in the
cycle of its trigger by the containment unit, which tells the AER unit of the
bridge which severities trigger in that cycle. The AER unit then requests no
ERR_FATAL or ERR_NONFATAL for those errors. A Surprise Down triggers two cycles
before the AER unit requests its message, so its request is kept apart and
dropped when that earlier trigger fired.

1.9 RAMs
========

The RAMs below sit behind the wrappers ``gsw_ram_sp`` and ``gsw_ram_1r1w``.

======================= ============================== =====================================
RAM                     Organisation                   Ports
======================= ============================== =====================================
Data banks              16 x 512 x 256                 One access per cycle
Link RAMs               16 x 512 x 52                  One access per cycle, writes first
Header RAMs             8 x 256 x entry                One write and one read per cycle
Partition link stores   8 x 256 x (next + successor)   One write and one read per cycle
Replay RAMs             8 x 256 x 256                  One access per cycle
======================= ============================== =====================================
