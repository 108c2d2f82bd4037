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
                                           completer, internal TLP source, AER, containment,
                                           ACS, hot-plug, MSI and INTx, AXI4-Lite management
                                           and counters
=================== ============ ========= =====================================================

The units of the design map onto modules as listed below.

===================================== ==============================================================
Unit                                  Modules
===================================== ==============================================================
Link control and credit engine        gsw_link_ctrl, gsw_fc_rx (port), gsw_fc_gate (core)
Receive data link layer               gsw_dl_rx, gsw_lcrc32, gsw_dllp_rx, gsw_ack_sched
Transmit data link layer              gsw_dl_tx, gsw_replay, gsw_dl_tx_arb
Ingress transaction layer             gsw_tl_rx, gsw_tl_rx_out, gsw_tl_route
Egress transaction layer              gsw_tl_tx
Shared buffer                         gsw_buf and its parts
Ordering and queue manager            gsw_qm, gsw_qm_order, gsw_qm_queues, gsw_qm_link,
                                      gsw_qm_fin, gsw_qm_fin_part
Egress scheduler                      gsw_egr_sched, gsw_egr_read, gsw_egr_fetch, gsw_egr_rec,
                                      gsw_egr_end, gsw_egr_epoch, gsw_int_drain
Configuration                         gsw_cfg_space, gsw_cfg_engine
Errors and containment                gsw_aer, gsw_err_msg, gsw_dpc, gsw_acs
Hot-plug and interrupts               gsw_hotplug, gsw_msi, gsw_intx
Management                            gsw_mgmt_axi, gsw_counter_bank
Internal TLP source                   gsw_tlp_gen
===================================== ==============================================================

The transmit credit gate sits in the core, beside the egress scheduler that
issues TLPs, so that the credit check and the update of Credits Consumed stay
local (section 1.6). The port sends its partner's Credit Limits to the core
through a register stage. A credit limit therefore reaches the gate one cycle
late, which only delays a send.

1.2 Main Path
=============

A TLP passes the stages below from its first ingress beat to its first egress
beat, and the zero-load target is 48 cycles. Each row ends at the unit boundary
named in its first column. The cycles were measured in the latency test on a
posted write from port 0 to port 1 from a four-state start, by timing the TLP
at each boundary. The latency test measures 34 to 36 cycles with 4 bytes and
at most 45 cycles with 4, 64, 256 and 512 bytes, from a four-state and a random
start, so the changes made for timing closure and to the memories may add three
cycles in all. The last column is the ledger of those changes and gives the
cycles each stage has gained.

======================= ====================================================== === ===== =====
Boundary reached        Work                                                   4 B 256 B Added
======================= ====================================================== === ===== =====
Data link receive out   Input register, framing and sequence check, forwarded  2   2     0
                        beat register
TL receive out          Header decode and route lookup, credit charge and      4   6     0
                        length check, descriptor and realignment, order queue
                        and output register (first cell)
Cells written           Cell FIFO and bank matching, bank write (last cell of  2   7     0
                        group 0)
Enqueue                 Group 0 record and descriptor pop, header entry and    2   2     0
                        enqueue registers
Candidate               Queue slot written                                     1   1     0
Pick                    Registered eligibility, VC and port arbitration        2   2     0
Check                   Candidate select                                       1   1     0
Issue                   Check against the registered credits left              1   1     0
Header read             Record stored, header request granted, two-cycle read  4   4     0
First cell read         Context FIFO, group 0 loaded into the chase, address   6   6     0
                        FIFO, cell request granted, two-cycle read
TL transmit in          Data FIFO, header transfer accepted                    1   1     0
Data link transmit in   First cell realigned into a beat, beat FIFO and start  3   5     0
                        check, output register
Data link transmit out  Input register and sequence insert, two-cycle LCRC     5   5     0
                        pipeline, beat queue and DLLP merge, PHY register
PHY transmit            PHY ready wait                                         1   1     0
Total                                                                          35  44    0
======================= ====================================================== === ===== =====

The two-cycle free-row search, the registered drain record of the accounting
and the bank matching on the registered order add no cycle to the main path.
A take still reaches the free map a cycle after its grant with a prefetched
row behind it, so a cell is written in the cycle after it asks for a bank. A
drain record lies behind the egress, not on the path.

The 256-byte TLP takes nine cycles more than the 4-byte one, all of them spent
waiting for beats. Its first cell holds payload from the first two ingress
beats, so it leaves the ingress TL only once the second beat is in. The header
entry is written once the first four payload cells are placed or the TLP ends,
and the fourth cell needs the fifth ingress beat. At the link rate of
7.88/14.4 beats a cycle that beat arrives seven or eight cycles after the
first. In the measured run the cells of group 0 were written 10, 12, 13 and 15
cycles after the first ingress beat, against 8 for the single cell of the
4-byte TLP. The egress formatter starts a TLP once four beats are queued or its
end is, and the read engine hands over one cell a cycle, which holds the longer
TLP two cycles more.

A 512-byte TLP takes the same cycles as a 256-byte one. The read engine starts
a cut-through TLP only once its ingress is within four cells of the end, but at
zero load the twelfth cell of a 512-byte TLP is written two or three cycles
before the first cell read returns, so that wait does not show.

The spread of the measured totals comes from the pacing of the links. The PHY
ready wait is 0 or 1 cycle, depending on where the start meets the beats that
the transmit PHY offers. A DLLP beat still waiting in the PHY register holds
the start one cycle more (36 cycles with 4 bytes from a random start). The
fifth ingress beat arrives seven or eight cycles after the first, which gives
43 to 45 cycles with 256 bytes.

Cut-through proceeds at link rate once the header entry is written, because
both links run at the same rate. If the egress reaches a cell that has not been
written, the TLP is nullified and sent again. A TLP whose received copy fails
its LCRC, or was nullified, is nullified at the egress and discarded.

1.3 Shared Buffer
=================

Payload is held in 8,192 cells of 32 bytes, in 16 single-port banks of 512
rows. A cell address is ``{bank[3:0], row[8:0]}``. Payload DW *k* of a TLP is
placed in cell *k* / 8 at lane *k* mod 8, so the ingress realigns by the header length
and the egress realigns back. Headers never occupy cells.

Each egress read engine presents one registered cell read request. A bank
that one or more engines request is claimed, so the set of claimed banks is
the OR of the requests and is known at the start of the cycle. Each claimed
bank grants one of its requests round robin, and an engine that is not granted
presents the same request again in the next cycle. The writes of the cycle are
matched to unclaimed banks in three phases: tail-creating writes that cannot
reuse their own tail bank take tail-free banks, then tail-creating writes that
can, then all other writes. Within a phase the writes that waited in the
previous cycle are matched first and the rest follow in port order, and each
write prefers the bank with the most free rows. The head of the port order
moves on by one port every cycle. With a fixed order the first port would
always take the top-ranked bank, which would then keep its rows while the
other banks fill, and the last writes into a nearly full buffer would meet a
single bank. With at most eight reads and eight tails this always finds a bank
for every write while no bank is full. A write that finds none is refused. It
waits in the four-cell FIFO of its port, and each cycle that it waits is
counted in WRITE_WAIT of the port.

A cycle is a write-priority cycle when, in the cycle before, a write was
refused or the cell FIFO of any ingress held three or more cells. In it the
matching ignores the claims and offers every bank that shows a free row to the
writes, and a read is granted only on a bank that shows none, which no write
can take. A full buffer is therefore still read. The priority is a register of
the scheduler, set by the refusal or by the fill flag of an ingress. Each
ingress registers its fill flag from its own FIFO count, and the flags reach
only the priority register, so neither the read grants nor the matching wait
for them. What the priority costs the reads is given in 1.3.2.

A write that has waited is refused again only when every bank it may use is
taken by a write of an earlier phase or by an earlier waiting write, or when
an earlier waiting write is due to write a link entry to the same link RAM,
in which case it is granted no later than that write. A bank that a write may
use shows a free row and, for a tail-creating write, follows the tail rule
given below. A write therefore waits at most one cycle while a bank it may use
is left untaken. This bound is asserted in the scheduler (``wait_bound``). It
does not bound the rate at which a FIFO fills, which the fill flag does in the
read wait of 1.3.2. That a fill flag set in one cycle gives write priority in
the next is asserted in the scheduler (``fill_high_gives_priority``), and that
the flag matches the FIFO count in the ingress (``fill_high_matches_count``).

The bank order advances by one odd-even transposition step a cycle and is also
held as a matrix of bank pairs. The matching ranks each bank by counting the
banks above it in that matrix, so the order is never decoded or permuted on
the matching path. The matching starts from registers and from two-way selects
between registers: the registered read requests, the priority register, the
ranking matrix, the prefetched rows of the free maps, and the cells at the
heads of the ingress FIFOs with flags registered for both outcomes of the
grant in flight. Its result (grants, rows, write enables, write-data selects
and read selects) is registered before it reaches a bank. Reads and writes for
one bank access are therefore decided together, one cycle ahead, on one claim
vector, so a bank never sees both. The buffer and queue slice meets 450 MHz
with this matching in synthesis (``make synth``). The bank pipeline is given
below for a request presented in cycle *n*.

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
sees the tails of the grants not yet written. A take reaches the free map of
its bank a cycle after its grant, and in that cycle the scheduler is shown the
next prefetched row. A cell's progress is reported once it is written, so an
engine reads it at *n* + 4 at the earliest.

Cells of a packet are listed in groups of four. The descriptor names the cells
of group 0, and the last cell of each group owns a link entry naming the next
four. Link entries are held in a single-port link RAM beside each bank and are
written once the next group is complete or the packet ends, so each ingress has
at most one pending link entry, on its tail cell.

A tail-creating write normally takes a bank that holds no tail. In the cycle
after a tail-creating write was refused, it may also take a bank that holds
one tail and is not reused in that cycle, so a bank holds at most two tails
and a refused write is not held until another port's packet ends. Two ports
with tails in one bank can be due to write their link entries in the same
cycle. The ingress shows the scheduler whether a write will be followed by a
link write, and of two such writes to one link RAM the one later in the write
order is refused for that cycle. The link writes of one cycle therefore go to
different link RAMs, and a link entry is written in the cycle after its grant
as before, so the progress an engine sees never runs ahead of the link.

Free rows are tracked in a 512-bit map per bank, with a count of free rows per
bank for the ranking. A cell is freed only when its TLP has been sent without
nullification or discarded, and never before the ingress has finished writing
it.

The map is searched in two cycles. A registered summary holds one bit per
group of 32 rows, set while the group has a free row. In the first cycle the
lowest group of the summary moves from the map into a 32-bit window, and from
the next cycle the window gives its lowest row to the prefetch slots, one row
a cycle. The next group is moved in the cycle that the window gives its last
row, so a bank hands out a row every cycle for as long as it has one. Each
bank keeps three prefetched rows, which cover the cycle between a take and the
row that replaces it. Returns are registered before they reach the map, so a
row returned to a bank with no other free row is offered four cycles after its
return. Apart from rows returned in the last three cycles, a bank with a free
row always offers one, which is asserted and proved on the free map. A bank
leaves reset with rows 0 to 2 prefetched. The ingress also writes each TLP's cell list into a per-entry copy beside
the header store. Releasing a TLP only marks its entry, and each partition
then drains the marked entries from that copy, one cell a cycle, into the free
maps (section 1.3.1).

The header store has a partition of 256 entries per ingress port. An entry
holds 20 bytes of header (the header with the digest, or with the single data
DW of a TLP bound for the internal function), the group 0 cells and the payload
length. Each partition also has a link store with, per entry, the next entry of
its queue and that entry's scheduling fields.

1.3.1 Cell Returns
------------------

A release marks the TLP's entry in a pending map of its partition, one bit per
header entry. Up to ten releases arrive in a cycle, one from each of the eight
egress read engines, the internal drain and the discard walker, and any
number of them may name the same partition. An entry is marked once between its
end and its drain, so the 256 bits of a partition hold any burst of releases,
including the flush of every queue of a port, and no release is refused or
lost.

Each partition has a drain that takes one marked entry at a time. Entries that
still owe credits are taken first, and the rest in entry order. The drain reads
the entry's record and cell list and returns its cells to the free maps, one a
cycle. It looks up the next entry in the cycle its last cell is returned, so a
TLP of *c* cells occupies the drain for *c* cycles, and a TLP without cells for
one cycle. A lookup by the discard walker takes the record port for a cycle and
delays the drain by that cycle. Once the cells of an entry are back, its
record is registered, and in the next cycle the entry is returned to the
header store, the credits still owed are released and the shared pool and
reserve counts take the cells back. The free maps take eight returns a cycle,
one from each partition.

The drain of a partition keeps up with its ingress, because each holds only
cells that its own ingress wrote. The rates are compared below.

=========================================== =========================
Rate                                        Cells or entries a cycle
=========================================== =========================
Cells written by one ingress, at most       1
Cells written by one ingress, link average  0.55
TLPs started by one ingress, at most        1
Cells returned by one partition's drain     1
Entries drained by one partition, at most   1
Cells written by all ingresses, at most     8
Cells returned by all drains, at most       8
=========================================== =========================

A TLP of *c* cells arrives over at least *c* beats, and every TLP over at least
one, so the drain needs no more cycles for a TLP than its link needed beats. In
steady state the drain is busy at most 55% of cycles. After a burst of releases
the cells come back at one a cycle per partition, so a partition holding its
512 reserved cells and the whole shared pool is empty after about 4,600 cycles
(10 us).

A slow return never costs a cell or a stall. A TLP's cells count against its
port's reserve or the shared pool from the time they are written until its
drain ends (section 1.4), so the cells counted never exceed the 4,096 reserved
and 4,096 shared cells, which is the whole buffer, and the credits advertised
stay backed. The header entry returns with the cells, and the header credit
rules of section 1.4 keep an entry behind every advertised header credit. A
write waits only under the rules of section 1.3, and not because returns lag.

1.3.2 Read Wait
---------------

A read loses its bank only to the write priority of 1.3. In cycle *n* every
read request for bank *b* is refused when cycle *n* is a write-priority cycle
and bank *b* shows a free row in cycle *n*. This holds whether or not a write
takes bank *b*, and the round-robin pointer of the bank does not move.
Otherwise each requested bank grants one of its requests. A cycle in which the
request of an engine is refused in this way is a lost read cycle of that
engine. A read of a bank that shows no free row is never refused, so the reads
of full banks go on.

A write is refused in a write-priority cycle exactly when one of the cases
below holds in that cycle.

* More writes ask than banks show a free row.
* More tail-creating writes that cannot reuse their own tail bank ask than
  banks show a free row and may take a new tail under the tail rule of 1.3.
* Two writes are due to write link entries into the link RAM of one bank.

The first two cases cannot hold in a cycle in which at least eight banks show
a free row, because at most eight writes ask and a port whose tail sits in one
of those banks reuses it. The third needs two ports whose tails share a bank
to be due to write link entries in the same cycle, at the end of a group after
the first or at the last cell of a TLP of more than four cells. Tails share a
bank only after a tail-creating write has taken a bank with one tail, in the
cycle after a refused tail-creating write (1.3).

While none of these cases holds in any write-priority cycle, no write is
refused in a write-priority cycle, so two write-priority cycles in a row arise
only from a fill flag. The read-wait bound is then as follows.

* A read loses its bank in cycles *n* − 1 and *n* only when the cell FIFO of
  an ingress held three or more cells in cycle *n* − 1.
* In any *N* consecutive cycles an engine has at most ⌊(*N* + 1 + *H*)/2⌋ lost
  read cycles, where *H* is the number of those cycles that follow a
  write-priority cycle in which the cell FIFO of an ingress held three or
  more cells.
* With no FIFO at three or more cells, *H* is zero, a read never loses its bank
  in two cycles in a row and an engine has at most ⌈*N*/2⌉ lost read cycles in
  any *N* consecutive cycles.

The bound is reached when banks 8 to 15 are full and the eight engines read
banks 0 to 7, which hold the free rows (design review U3). Every fresh write
is then refused in the cycles without priority, the writes that waited take
banks 0 to 7 in the next cycle, and the reads of those banks lose every other
cycle for as long as fresh writes arrive. A port is then written one cell
every other cycle (0.5 cells a cycle), while an x4 Gen4 link delivers up to
one cell a beat, which is 0.547 cells a cycle (a payload 4 bytes past a
multiple of 32 behind a 3-DW header, with a DLLP in the free slot of its last
beat), or 0.515 with 512-byte payloads. The FIFO of such a port gains a cell
about every 21 cycles (66 with 512-byte payloads) until it holds three cells.
Its fill flag then makes every following cycle a write-priority cycle for as
long as the FIFO holds three or more cells. The port is written in each of
them, one cell a cycle against at most 0.547 from its link, so its FIFO falls
by 0.453 cells a cycle on average until it holds two, and the alternation
resumes.

A cell FIFO therefore never overflows from its link in this state. A FIFO that
holds three cells in cycle *n* is granted in every cycle from *n* + 1 while it
holds three or more, and it holds four only after a grant in the cycle before,
so a cell never arrives at a full FIFO without a pop, even at one cell a cycle.
A cycle model of the priority rule (not a test of the RTL), with every
ingress receiving at most ⌈0.547 *k*⌉ cells in any *k* consecutive cycles and
engines requesting in every cycle, gave at most three cells in a FIFO and at
most four lost read cycles in a row, the one after a refusal and three from
fill flags. Neither figure is proved. The underrun path of the egress absorbs
these extra lost cycles, as below.

Outside this bound a read loses its bank in consecutive cycles for as long as
a write is refused in every cycle, and the specification gives no bound on
the length of such a run. It ends in the cycle after the first cycle with no
refused write and no fill flag, or once the bank shows no free row. With the
free rows in a single bank and two or more ports writing, the first case holds
in every write-priority cycle, so the reads of that bank lose every cycle until
the writes stop waiting or the bank shows no free row. The fill flag does not
help there, because fewer banks than writing ports can be written in a cycle,
and the FIFOs can still overflow (design review U2). A fill flag can also
give priority outside the read wait, when a FIFO holds three cells after
ordinary waits, and its reads then lose a cycle under the same rule.

An engine whose request is refused presents it again in the next cycle, so a
lost read cycle delays the cells of its TLP by a cycle and loses nothing. The
engine reads at most one cell a cycle against the 0.547 beats a cycle that the
link takes. Lost cycles leave the port without a beat only once the data FIFO
of the engine and the beat FIFO of the port are both empty in an open TLP,
which a run of lost cycles, or a loss in every other cycle over a long TLP,
can bring about. The TLP is then nullified and sent again in full, as after
any underrun (1.6). The engine drops the later TLPs that it has issued but not
started and returns their credits, every queue of the egress rewinds, and the
cells stay held until a send without nullification. No TLP is therefore lost,
duplicated or taken out of the order of its queue. Every engine whose bank
shows a free row loses the same write-priority cycle, so several egress ports
can underrun together. A refused write waits in its FIFO within the wait bound
of 1.3.

What is seen at the egress port and in the counters is given in
:doc:`interface` 3.6.6, and the signals that a testbench may observe to count
lost read cycles and the spread of free rows between banks are given in
:doc:`verification` 5.1. The fill flags are the net ``fill_high`` of
``gsw_buf``, one bit a source, set in a cycle in which the cell FIFO of that
source holds three or more cells. Cycle *n* is a write-priority cycle exactly
when a bit of ``write_wait_o`` is set in cycle *n* or a bit of ``fill_high``
was set in cycle *n* − 1.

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
credits without buffer behind them.

At each expiry of the UpdateFC timer every initialized type is marked for a
refresh, so that a lost UpdateFC is repaired. The routine pick takes the lowest
VC and type first. A new round of refreshes is therefore marked only once every
type of the last round has been sent, and a limit shorter than a round still
reaches every type.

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

A TLP that fails a header check of :doc:`interface` 3.6.1 writes no cells. Its
Length field can ask for up to 256 data credits, more than the descriptor's
credit field holds, so its descriptor carries none and the port returns them
itself. They are added to the buffer's returns in the port's edge register, and
the buffer returns the header credit as for a TLP without data. A TLP that
fails only the length check has its cells written and returns its credits
through the buffer.

1.5 Queues and Ordering
=======================

Queues are linked lists inside each source's partition, one per source,
destination, egress VC and class (posted, non-posted, completion). There are
eight sources and nine destinations (seven other ports and the internal
function). Each queue has a commit head, an issue pointer that runs ahead of
it, and a tail. The head retires when its TLP's last beat is handed to the
transmit DLL without nullification, or when it is discarded. Two registers per
queue hold the entry at the issue pointer (the candidate) and the entry after
it (the successor). Each is loaded from the link store, from the other
register at an issue or a rewind, or directly from an enqueue whose entry
lands in its position in the same cycle, so an entry enqueued behind an
in-flight TLP is never lost (1.6.1).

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
The successor is not refreshed and is judged by the same rule once it becomes
the candidate. The rule is applied in the eligibility of the egress scheduler
and of the internal drain, in the refresh of the candidate and in the check at
issue, each time with *R* and *E* read from the registered counts of the same
cycle.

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

Each copy also counts as a posted request of port 0 to its port on VC0. The
enqueue count of port 0 towards every downstream port on VC0 is raised when the
broadcast is enqueued, after the counts for the store are taken, and the
retired count is raised when the broadcast settles for the port. A
non-posted request or a completion from port 0 to port *p* on VC0 that is
enqueued after the broadcast therefore waits for its copy through its ordering
barrier. A settle is counted only once the retired count has reached the
copy's barrier, so that a copy that was discarded or skipped is never counted
ahead of the posted requests queued before the broadcast. With the 256
entries of a partition and the eight entries of the settle table, the enqueue
count is at most 264 ahead of the retired count.

A posted request from port 0 records at enqueue, in the barrier field that a
posted request does not otherwise use, the number of copied broadcasts that
port 0 enqueued before it. Each port counts the broadcasts settled for it. The
candidate of port 0's VC0 posted queue to port *p* is shown to the scheduler
only while its tag is met, judged as a barrier (1.5) with the settled count in
place of the retired count and the number of copied broadcasts enqueued in
place of the enqueue count. The compare therefore holds across the wrap of the
12-bit counts.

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

The internal TLP source discards its entries, copies and completions, at the
same edge at which the flush register of the port is set. The check stage of
the scheduler therefore drops an entry of the internal TLP source when the
port state that sets the flush register at the next edge is not DL_Active, or
the port is contained, and such an entry is never issued in the cycle in which
it is discarded. It is counted once, by the internal TLP source, and its queue
is popped once.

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
it. The chase of a closed list lists no cell and reads no link entry past the
written count of the list, and a listed cell is read only once the source's
progress shows it written. The beat that closes a nullified TLP carries no
cell, because the engine's data FIFO may be empty at that point.

While the source's progress names the TLP, the count is taken from there. The
end unit (gsw_egr_end) holds a table for each source with the count of the
last close of every header entry, 2,048 counts in all. The entry that the
progress names takes the progress count every cycle, so an entry holds the
count of its last close from the cycle in which the progress moves on to the
next TLP. A count is kept in four bits, because a closed list has at least one
cell, and a list of 16 cells is kept as zero. The table needs neither a valid
bit nor a clear, because an entry is reused only once its TLP has left every
engine, and it is looked up only after its TLP is enqueued, when its first cell
is written.

A partition grants one header read a cycle, so each table has one read port,
addressed by the entry of the granted read. The count reaches the engine a
cycle after the grant, a cycle before the header. A TLP that the progress no
longer names at the grant was closed before it, and the count looked up is
final. For a TLP that the progress names at the grant, the engine follows the
progress in each stage of its header read and in each of its four contexts for
as long as the progress names the entry. Every count used after a close is
therefore the count of that close, however many lists the source closes
afterwards and however late the engine reads. The lookup adds no cycle to the
main path.

A record per source cannot give this, because a source may close any number of
short lists before an engine reads the first. Counts kept per engine context
alone miss the closes made before the header read, and a count carried in the
list itself would widen the link and header stores.

While the list is open, the chase lists only cells of complete groups: group 0,
whose header entry is written once four cells are placed, and each later group
once all four of its cells are written. Every listed cell therefore lies below
the count at which the list will close, and the read of a listed cell waits
only for the progress. The read engine checks every cell that it reads and
sends against counts kept from the source's progress alone, apart from the
table and the counts that the engine follows.

When a VC leaves the ready state while the port stays in DL_Active (software
clears VC1's enable), the engine removes the records of that VC and keeps the
others. No TLP starts on a VC that is not ready, and a TLP of the leaving VC
that has started is ended nullified at once. With the head idle, the engine
then walks every record it holds, newest first, as for an underrun, but takes
only the records of the leaving VC that have not started or were cut short for
the leave. Their queues are rewound and their credits given back, and the gate
ignores these returns because the VC is not ready. A record that has not
started is marked removed and is passed over without a read when it reaches
the head, and a record cut short waits for its nullified completion. Records
of the other VCs keep their places and are sent in order after the walk, from
which the read pipeline restarts at the first record not started. The
scheduler is frozen for the walk as for an underrun, and a TLP issued in the
cycle in which its VC leaves the ready state is among the records walked. A
record that waits at the head on a VC that is not ready starts the same walk,
so no record can hold the engine on such a VC. A VC that leaves the ready
state while the port's flush register is set, or in the cycle in which the
port state sets it, is handled by the flush rule (1.6.2) instead. A leave that
has been taken is walked to its end even if the port is flushed meanwhile,
because only the walk rewinds the queue of a TLP cut short for it.

1.6.1 Issue Pipeline
--------------------

Every queue keeps the entry at its issue pointer and the entry after it in
registers, so that an issue reads only registers and never waits for the link
store. The first is the candidate, which the scheduler sees, and the second is
the successor. When a queue issues, its successor becomes its candidate, and the
link store read that refills the successor is made in the next cycle. An
enqueue whose entry lands in one of the two positions is written into that
register directly.

The registers of one queue in the queue manager are listed below.

=================== ===========================================================
Register            Contents
=================== ===========================================================
``count``           Entries between the commit head and the tail
``issued``          Entries issued and not retired, 0 to 8
``tail``            Header index of the last entry
``cand``            Entry at the issue pointer: header index, class, data
                    credits, barrier, RO, IDO and order ID
``cand_state``      EMPTY (no such entry), FETCH (read from the link store in
                    progress) or FULL
``succ``            Entry after the candidate, with the same fields
``succ_state``      EMPTY, FETCH or FULL
``last``            Header index of the last issued entry, whose link a
                    candidate in FETCH reads
``follow``          At least one entry follows the candidate
``more``            At least one entry follows the successor, and its link is
                    written
=================== ===========================================================

``follow`` and ``more`` are registered from the next values of ``count`` and
``issued``, so an entry enqueued in cycle *n* counts from *n* + 1. A link
written in cycle *n* can be read from *n* + 1, so a fetch never reads a link
that is not yet written.
Each engine has one fetch request register and reads the link store of the
entry before the position it fills. A fetch is granted by the partition's read
port, shared by the eight egress engines and the internal drain, and its answer
is written into the queue in the cycle after the grant.

A TLP passes the stages below. Each stage is a register, and every stage but
the last can drop its TLP.

============= ======= ===============================================================
Stage         Cycle   Work
============= ======= ===============================================================
Eligibility   *n* − 1 Eligibility of every queue registered from its candidate, the
                      ordering counts and the credits available
Pick          *n*     VC, source and class arbitration on the registered eligibility
Select        *n* + 1 Candidate of the picked queue read from the queue manager.
                      Dropped on a freeze or a change of flush
Check         *n* + 2 Credits of the TLP compared with the registered credits left
                      for its VC and type. Dropped on a freeze, including one
                      decided in this cycle, a change of flush, a VC that is not
                      ready, or an entry of the internal TLP source whose port is
                      being flushed (1.6.2). The result is the registered valid of
                      the issue stage, and a TLP that enters it is charged to the
                      credits left
Issue         *n* + 3 Issue to the queue manager, push to the read engine and update
                      of Credits Consumed. Never dropped
============= ======= ===============================================================

The credit gate keeps, for each VC and credit type, a register of the header
and data credits left for the TLP in the check stage: the Credit Limit minus
Credits Consumed minus the TLP in the issue stage. It is loaded every cycle
from the limit, the next value of Credits Consumed and the TLP that enters the
issue stage, so a limit set at FC init or raised by UpdateFC, an entry to the
issue stage and credits given back by an underrun walk, a flush or the
removal of a VC's records all reach it, and the check compares registers only.
A raised limit and returned credits are seen one cycle later, which only
delays a send. An infinite credit type is a flag and passes every check. The register
is asserted equal to the value recomputed from the counters in every cycle.

A queue leaves the arbitration while it has a TLP in the pick, select, check
or issue stage. A pick is made only while the records of the read engine in use, plus the TLPs
in the pick, select, check and issue stages, are fewer than eight, so the final
issue stage always finds a free record.
Because the issue stage is never dropped, its valid is a register with no
logic after it, and a TLP that reaches it is issued even in the cycle in which
the read engine decides an underrun or its VC leaves the ready state. Such a
TLP is removed by the walk or under the flush rule, or, when its VC left the
ready state, by the read engine together with the unstarted records of that
VC, whose queues it rewinds. That TLP consumes no credits. While a VC is not ready,
its Credits Consumed stay zero, credits given back for it are ignored and its
credits left follow the limit, so the VC starts again from the limit of its
FC init and no credit is charged twice.

The effect of an issue in cycle *n* on the queue is given below. The candidate
is always FULL when the queue issues.

========================== ======================= ======================= ===================================
Successor in *n*           Candidate from *n* + 1  Successor from *n* + 1  Link store
========================== ======================= ======================= ===================================
FULL, ``more`` set         old successor           FETCH                   Request registered in *n*, read in
                                                                           *n* + 1, successor FULL from *n* + 3
FULL, ``more`` clear       old successor           EMPTY, or the entry     None
                                                   enqueued in *n*
FETCH                      FETCH                   EMPTY                   The read in progress fills the
                                                                           candidate. The successor is fetched
                                                                           once the candidate is FULL
FETCH, answer in *n*       FULL with the answer    FETCH, or EMPTY when    Requested by a retry from *n* + 1
                                                   nothing follows
EMPTY                      EMPTY, or the entry     EMPTY                   None
                           enqueued in *n*
========================== ======================= ======================= ===================================

An enqueue into a queue in cycle *n* writes the link of the previous tail
whenever ``count`` is not zero, including when the previous tail is in flight,
because the link is read again after a rewind. The new entry is placed as
below, taking the positions after any issue or rewind of the same cycle.

=================================================== ===============================
Queue when the entry arrives                        Entry goes to
=================================================== ===============================
Empty                                               Candidate, FULL from *n* + 1
Every entry issued (one or more in flight)          Candidate, FULL from *n* + 1
Candidate FULL or FETCH, nothing after it           Successor, FULL from *n* + 1
Candidate and successor present                     Link store only
=================================================== ===============================

The bypasses make the successor follow the queue in every case. An enqueue
onto a queue whose only entry is in flight fills the candidate and also links
the in-flight entry to it. An enqueue in the cycle in which the queue's last
unissued entry issues fills the new candidate. An enqueue in the cycle in
which the candidate issues and the successor is the last entry fills the new
successor. An answer from the link store is written into the slot that waits
for the entry it names (the one after the entry whose link was read) and is
dropped when no slot waits for that entry, which can be the case after a
rewind. The answer is matched against the slots as the issue and rewind of
the same cycle leave them. An answer for the successor in the cycle in which
the queue issues therefore fills the new candidate, and an answer for the
candidate in the cycle of a rewind fills the successor, into which the rewind
moved the waiting slot.
An answer that arrives after a rewind and names the entry that a slot now
waits for is taken, because a link never changes while its entry is queued.

Retires and rewinds reach the queue manager one cycle after the read engine
decides them, in order. Their effect is given below.

========================================== ====================================================
Event in cycle *n*                         Effect
========================================== ====================================================
Retire                                     ``count`` and ``issued`` fall by one. The
                                           candidate and successor are unchanged. A retire
                                           and an issue of one queue in one cycle are
                                           independent
Rewind of one issued entry                 Candidate FULL with the entry named from *n* + 1.
                                           The old candidate moves to the successor with its
                                           state, and the old successor is dropped. ``issued``
                                           falls by one, and by two with a retire of *n*. An
                                           enqueue in *n* onto a queue with no unissued entry
                                           fills the successor
Underrun decided by the read engine        Freeze from *n*. The pick, select and check stages
                                           are emptied. The TLP in the issue stage is issued
                                           and pushed, and belongs to the walk, which drops it
                                           and returns its credits
========================================== ====================================================

The read engine walks its records from the newest, one a cycle, and sends a
rewind for every record whose TLP is still queued, naming its entry. The
rewinds of one queue therefore arrive newest first, and each names the entry
just before the queue's candidate. A rewind is the reverse of an issue and
reads no link. The rewind carries the entry's fields (class, data credits,
barrier, RO, IDO and order ID) from the record that the read engine keeps for
it, as they were at its issue, because the link store entry that held them
may already have been reused. A refreshed barrier moves down with its
candidate into the successor and stays met. A retire and a rewind of one
queue can meet in one cycle, since the engine decides the retire of one TLP
and the underrun of the next together. The retire removes the oldest entry
and the rewind names the newest issued one, so they never name the same
entry. The freeze holds from the decision through the cycle in which the last
rewind reaches the queue manager, and picks resume in the cycle after, so a
rewind never meets an issue and every select reads a rewound candidate. The first pick after the freeze may use an eligibility registered before
the rewind. That is harmless, because a rewound candidate is FULL and its
barrier is never later than that of the entry it replaces.

The scheduler issues one TLP a cycle from different queues. One queue issues at
most once in five cycles (issue in *n*, new candidate from *n* + 1, registered
eligibility in *n* + 2, pick, select and check, issue in *n* + 5). The successor
fetch lies outside this loop and is FULL by *n* + 3 when its grant is
immediate, two cycles before the queue can issue again. At 0.547 beats a cycle
a single queue therefore keeps its egress busy with TLPs of three or more beats
(a 64-byte write takes 5.5 cycles of link time). Two-beat TLPs from one queue
fill 73% of the link, and TLPs from several queues fill it completely.

Under permutation writes of 256 bytes every egress is fed by one queue. A TLP
takes 9 beats, 16.5 cycles of link time, against one issue every five cycles
that the queue can give. The first beat of an issued TLP leaves about 12 cycles
after its issue (header and cell reads, realignment and the transmit DLL), and
the read engine holds four to eight issued TLPs, so the next TLP is ready
before the current one ends and only underruns cost beats. Each issue takes one
link store read. In steady traffic the reads of a partition follow the rate at
which its ingress enqueues (at most one TLP a beat, 0.547 a cycle), so one read
port serves the eight engines and the drain when all eight ports write and
read at once, and the 97% target is limited by underruns. A backlog can
exceed this while it drains. When seven egress ports each issue from their own
queue of one partition once in five cycles, the
partition's read port needs 1.4 reads a cycle, so each of these queues issues
about once in seven cycles and 64-byte writes then keep each link about 79%
busy until the backlog is gone. The read port arbiter is round robin, so every
answer returns within nine cycles, well before the entry it names can retire
and be reused. Each engine has one fetch request register, so a grant delayed
by contention also delays the fetches of the engine's other queues.

The cycles of two issues from one queue that holds entries A, B, C and D,
all enqueued earlier, are given below for an immediate grant.

======== ============================================= ============ ============
Cycle    Event                                         Candidate    Successor
======== ============================================= ============ ============
*n*      A issued, fetch request for C registered      A            B
*n* + 1  Link of B read. Eligibility of B registered   B            FETCH
*n* + 2  Answer C written. B picked                    B            FETCH
*n* + 3  B selected                                    B            C
*n* + 4  B checked                                     B            C
*n* + 5  B issued, fetch request for D registered      B            C
*n* + 6                                                C            FETCH
======== ============================================= ============ ============

An enqueue onto an empty queue in cycle *e* gives a FULL candidate in *e* + 1
and an issue in *e* + 5 at the earliest. The successor prefetch therefore
leaves the zero-load latency budget of 1.2 unchanged, with 45 cycles measured
against 48.

The issue-pipeline model (7.2) checks these rules. It found that the
successor must be filled by an enqueue in the cycle of an issue as well as
after it, that the walk must include the TLP issued in the cycle of the
underrun, and that the posted enqueue count used for the barrier may be one
cycle old but no older, because the entry itself may have been enqueued in the
cycle before its first judgement. The choices below were made for it and hold for the RTL.

* The issue stage is final, so the freeze and the flush change act on the
  select and check stages only, and the walk takes the TLP issued in the cycle
  of the underrun.
* A fetch answer is matched by the entry it names, not by the request that
  asked for it, so a rewind need not cancel a fetch in progress.
* A queue waits for at most one link store answer at a time. The candidate is
  filled before the successor, and a retry is made only for a queue that no
  request or answer of its own covers.
* A retry is chosen by round robin a cycle before it is requested and held in a
  register of its own, so the choice never meets the issue in one cycle. An
  issue that needs a fetch goes first. A retry that went stale meanwhile,
  because its queue was rewound, is still requested and its answer matches no
  waiting slot.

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

The flush state of each port is one register in the buffer-and-queue slice,
set from the port's DL state and its containment flag, and every egress unit
reads that register and nothing else. It changes one cycle after the port state.
Each TLP in the scheduler carries the flush state of its pick, and no pick is
made while the registered eligibility was formed under the other state. The
select and
check stages drop a TLP whose state differs from the register, and the issue
stage, which is never dropped, issues in the state that the check saw in the
cycle before. The read engine removes a record when its own state is flushed
or when the register is set. The cases of a flush change against an issue are
given below.

=================== =================== ==================================================
Register at check   Register at issue   TLP issued in that cycle
=================== =================== ==================================================
Clear               Clear               Credits consumed, sent
Clear               Set                 Credits consumed, removed by the read engine under
                                        the flush rule
Set                 Set                 No credit check or consume, removed
Set                 Clear               No credit check or consume, removed by its own
                                        state although the port is in DL_Active
=================== =================== ==================================================

The lag has the consequences below for containment.

* A TLP issued in the cycle in which the port state changes, or in the cycle
  after, consumes credits of a link that is no longer used. The port holds its DL inactive from the trigger, so
  the TLP is never transmitted, and the credit gate is initialized again with
  the link.
* A TLP in the scheduler stages is still an entry of its queue, so
  ``port_empty_o`` cannot be asserted while one is there.
* Whether a TLP is flushed is decided by the state seen at its check. A TLP
  routed to the port while it is in DL_Init is flushed if it reaches the issue
  stage by the cycle in which the register clears, and is otherwise sent on the
  new link. The ordering rules hold among the TLPs that are sent.
* An entry of the internal TLP source is dropped at the check when the port
  state of that cycle would set the register, because the internal TLP source
  discards it at the same edge (1.5.1). This is the only use of the port state
  before the register.

``port_empty_o[p]`` is asserted when nothing routed to egress port *p* before
its last mark is still held in the slice. A mark is taken when LinkUp of the
port falls and when software requests release from containment, so entries
routed later never hold the port and a stream that goes on cannot keep it
contained or down. The flag also requires that the internal TLP source present
no entry for the port, which it never does while the port is flushed.

The epoch counter (``gsw_egr_epoch``) keeps two counts beside every queue of
the port: a copy of the queue manager's entry count, and the number of entries
that were in the queue at the mark and have not yet retired. A queue retires in
order, so the first retirements after a mark are the entries counted at it.
Entries of different queues retire in any order, which is why the counts are
kept per queue and not per port. Descriptors between their arrival and their
enqueue are counted per ingress in the same way, and a descriptor held at the
mark adds to the count of its queue when it is enqueued. An assertion checks
the copied entry counts against the queue manager's empty flags in every cycle.

A mark request is registered before it loads the counts, because it reaches
every queue of the port. The flag is registered, and it is held low from the
cycle of the request until the counts loaded by it are seen, so a reader that
looks from the cycle after its own request never takes a flag from before its
mark. The DPC unit sends its release request from a register and ignores the
flag while that register is set. Containment is released once the flag is
asserted.

The same flag is registered again at the edge of each port slice and gates the
link control. After LinkUp has fallen, the port stays in DL_Inactive and sends
no InitFC until LinkUp is high and ``port_empty_o[p]`` is asserted, so a TLP
queued for the old link is flushed and never sent on the new one. The link
control stays in DL_Inactive for at least 8 cycles, which covers the latency
from the fall to the flag at the port. A TLP routed while the port is down is
flushed if it is removed before the port is in DL_Active again, and is otherwise
sent on the new link. This holds for port 0 as well. An assertion in the port
checks that no TLP starts while the port waits.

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

The LCRC pipeline takes a whole beat in a cycle through fixed matrices built
from the one-DW step, which feeds each byte from bit 0. At a TLP start the
register is loaded with ``09B93859`` and bits 31:16 of the sequence DW enter as
zero. That seed becomes ``FFFFFFFF`` after those 16 bits, so the sequence DW
passes through the same matrices as every other DW. The pipeline gives the
complemented register with the bits of each byte reversed, which is the LCRC
DW as it is placed on its lane.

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

LinkUp falling gives no such warning. The register loads nothing while the
registered LinkUp is low, and in the second cycle in which it is low, a beat
that the PHY has not taken is withdrawn. The beat, whether a TLP start, a later
beat of a TLP or DLLPs alone, belongs to the old link, and a PHY that kept ready
low until LinkUp rose again would otherwise take it on the new one. A PHY that
never holds ready low for two cycles running takes every beat before it could
be withdrawn. The open TLP is not closed by a nullified end, because the PHY
drops what it takes while LinkUp is low. An assertion in the register checks
that nothing is offered after a withdrawal, and one in the port checks that
nothing is offered when LinkUp rises again in DL_Inactive.

The beat queue in front of that register carries, beside each beat, the LCRC
register over the beat and all beats of the TLP before it. When a hold closes an
open TLP, the closing beat holds the complement of the LCRC of the last beat
loaded, which is the LCRC over the DWs the PHY has taken.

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

1.8.1 Configuration Path
------------------------

The registers of the eight bridges sit in the control slice, which drives the
route table from them without a register stage. Each port slice registers the
table once at its edge, so a port sees a change one cycle after the bridge
registers hold it. A configuration write from port 0 passes the receive path
and the buffer slice like any TLP bound for the internal function. At zero
load the internal completer takes it 16 cycles after its beat at ``phy_rx_i``
and writes the bridge register in the next cycle. An AXI write reaches the
register in the cycle after its handshake. In either case the register holds
the value from the cycle after the write.

The ingress transaction layer decides on a TLP over three cycles, all on the
table that the bridge registers hold two cycles after the first beat reaches
``phy_rx_i`` (cycle *F* + 2). The stages read it as listed below.

=================== ======= ========================================= ==============================
Stage               Cycle   Decision                                  Table read
=================== ======= ========================================= ==============================
Header decode       *F* + 2 Ingress VC and TC check, credit charge    Control slice output, ahead of
                                                                      the port's register
Route compares      *F* + 3 Windows, bus ranges, egress VC and TC     Port register
                            check, source bus range
Destination         *F* + 4 Memory Space and Bus Master Enables,      Enables and ACS controls taken
                            ACS checks and redirects, conversion      with the compares in *F* + 3
=================== ======= ========================================= ==============================

Header decode reads the control slice output because the credit charge of
the next cycle needs the ingress VC. Only the TC/VC Maps and VC1 Enable of
its own bridge take this path, and the rest of the table stays behind the
port register. An assertion in the ingress transaction layer checks that
the ingress VC agrees with the table of the route compares.

The hot-plug, MSI and INTx logic in the control slice read the bridge
registers directly, so they act on a write from the cycle after it.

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

A read of either wrapper returns its word in the cycle after the read enable.
The word of ``gsw_ram_1r1w`` is valid in that cycle only, and a read of the
address written in the same cycle returns the old word. The word of
``gsw_ram_sp`` is held until its next read.

A ``gsw_ram_1r1w`` over 4,096 bits is built from two copies of single-port
macros. A write goes to the copy that the read of the same cycle leaves idle,
and a table of one register an address records which copy holds the newest
word. The table is read in the cycle of the read, so the read latency stays one
cycle. The reset of the wrapper (``rst_ni``) points every address of the table
at the first copy. The macro is the one that stores the fewest spare bits, and
a tie goes to the wider macro. The table below gives the macros of each such
RAM at full size.

========================= ================ ================== ====== ==========
RAM                       Organisation     Macro              Macros Area (um2)
========================= ================ ================== ====== ==========
Header RAMs               8 x 256 x 256    fakeram7_256x256   16     44,030
Accounting records        8 x 256 x 18     fakeram7_256x32    16     5,504
Cell lists                32 x 256 x 52    fakeram_256x64     64     44,030
Partition link stores     8 x 256 x 44     fakeram_256x64     16     11,008
Broadcast counts          1 x 256 x 96     fakeram7_256x32    6      2,064
Replay end index          8 x 512 x 12     fakeram_512x8      32     5,504
========================= ================ ================== ====== ==========

