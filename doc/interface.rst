.. ============================================================================
.. interface.rst : ports, wire formats and observable behaviour
.. ============================================================================

===========
3 Interface
===========

The switch has one clock, one reset, eight PHY interfaces, seven sets of slot
signals and one AXI4-Lite management slave. Port 0 is the upstream port and
ports 1 to 7 are downstream ports. Everything a testbench needs to predict the
traffic at these ports is given here. The register map is in
:doc:`registers`.

3.1 Ports
=========

The top level ``gsw_top`` has the ports below. Types come from ``gsw_pkg``.

================== ====== ========================== ==========================================
Port               Dir    Type                       Meaning
================== ====== ========================== ==========================================
clk_i              in     logic                      Core clock, 450 MHz
rst_ni             in     logic                      Asynchronous reset, active low
phy_rx_i[p]        in     phy_beat_t                 Beat received from the PHY of port p
link_up_i[p]       in     logic                      LinkUp of port p
phy_tx_o[p]        out    phy_beat_t                 Beat sent to the PHY of port p
phy_tx_ready_i[p]  in     logic                      PHY of port p takes a beat this cycle
retrain_req_o[p]   out    logic                      Retrain request to the PHY of port p
link_disable_o[p]  out    logic                      Link disable or hot reset of port p
slot_*_i[s]        in     logic                      Slot inputs of port s+1 (see 3.9)
slot_*_o[s]        out    logic, logic [1:0]         Slot outputs of port s+1 (see 3.9)
s_axi_*            both   AXI4-Lite, 16-bit address  Management slave (see 3.8)
================== ====== ========================== ==========================================

3.2 Clock and Reset
===================

All logic runs on ``clk_i``. ``rst_ni`` is asserted asynchronously and
released through a two-stage synchronizer. Edges below are rising edges of
``clk_i``. When ``rst_ni`` is first sampled high at edge *E*, the logic leaves
reset at edge *E* + 1. While reset is asserted, received beats are ignored. While
reset is asserted and in the cycle after *E* + 1, no ``phy_tx_o`` beat is valid,
``retrain_req_o`` and ``link_disable_o`` are low and the slot outputs are at
their reset values (power off, indicators off). A beat at ``phy_rx_i`` in the
cycle after *E* + 1 is received. The AXI slave asserts no ready before the cycle
after *E* + 3, so an access presented from the cycle after *E* + 1 on is
accepted in the cycle after *E* + 3.

A core reset is a fundamental reset of every link: the PHY takes LinkUp low
while ``rst_ni`` is asserted, and a port counts the reset as LinkUp having been
low. Every register, counter, queue and buffer is cleared. The per-port events
that behave like resets are specified in 3.7.

3.3 PHY Beat Format
===================

Each direction carries one 32-byte beat a cycle at most, as ``phy_beat_t``.

============== ===== ===========================================================
Field          Bits  Meaning
============== ===== ===========================================================
valid          1     Beat present
tlp_start      1     A TLP starts at lane 0 of this beat
tlp_end        1     A TLP ends in this beat, its LCRC in lane ``end_lane``
end_lane       3     Lane of the LCRC DW, valid with ``tlp_end``
nullify        1     The TLP ending here is nullified, valid with ``tlp_end``
dllp_valid     4     Slot s (lanes 2s and 2s+1) holds a DLLP
data           256   Eight DW lanes, lane 0 in bits 31:0
============== ===== ===========================================================

A DW is big-endian on its lane: byte 0 sits in bits 31:24. Lane 0 of the first
beat of a TLP holds the sequence DW ``{20'h0, seq[11:0]}``. The TLP header
follows from lane 1, then the payload, the digest if TD is set, and the LCRC DW.
A TLP starts only at lane 0 and may end in any lane. A DLLP slot may carry a
DLLP only where no TLP DW lies, so the last beat of a TLP can hold DLLPs in the
slots wholly after ``end_lane``. At most one TLP starts in a beat.

The received stream has no backpressure and may have idle cycles inside a TLP.
On transmit, a beat moves when ``valid`` and ``phy_tx_ready_i`` are both high.
Once a transmitted TLP has started, ``valid`` stays high on every cycle until
its last beat has moved, so the TLP is contiguous over the beats the PHY takes.
The testbench PHY offers ready on 7.88/14.4 of cycles on average, which is the
x4 Gen4 rate.

A fall of LinkUp is the one exception to these rules. If LinkUp is first low in
cycle *n*, a new beat can still be offered in cycle *n* + 1, no beat is loaded
after that, and ``valid`` is low from cycle *n* + 3 until LinkUp is high again.
A beat that the PHY has not taken by cycle *n* + 2 is therefore withdrawn
without having moved, and a TLP cut off by the fall is not closed by a
nullified end. The PHY discards every beat that it takes while LinkUp is low,
and LinkUp stays low for at least three cycles. A PHY that holds
``phy_tx_ready_i`` low across the fall sees ``valid`` fall without a take, must
not count that beat as sent, and is never offered a beat of the old link once
LinkUp is high again.

The LCRC is the CRC-32 of the PCI Express Base Specification, with polynomial
``04C11DB7`` and seed ``FFFFFFFF``. It covers the 16 bits ``{4'b0000,
seq[11:0]}`` (bits 15:0 of the sequence DW, bits 15:8 first) and then every
TLP byte in order, and each byte is fed from bit 0. The final register is
complemented and bit-reversed, so the four LCRC bytes are the Ethernet CRC-32
of those bytes, least significant byte first. They fill the LCRC DW in byte
order, with LCRC byte 0 in bits 31:24. A nullified TLP carries the complement
of its LCRC DW, computed over the DWs sent, and has ``nullify`` set. For
example, a memory write with sequence number 0, header ``40000001 0000000F
10000000`` and data ``12345678`` ends with the LCRC DW ``4CCFBC5C``. Bits 31:16
of the sequence DW are covered by no CRC, and a receiver ignores them.

A DLLP slot holds the four-byte DLLP body in lane 2s (type byte in bits 31:24)
and the two CRC bytes in lane 2s+1, byte 4 in bits 15:8, byte 5 in bits 7:0 and
zero in bits 31:16. The DLLP CRC is that of the Base Specification, with
polynomial ``100B`` and seed ``FFFF`` over the four body bytes in order, each
fed from bit 0. The final register is complemented and bit-reversed, and its
least significant byte is byte 4. For example, InitFC1 for P on VC0 with 64
header and 512 data credits has the body ``40100200`` and carries ``0000840D``
in lane 2s+1. A receiver ignores bits 31:16 of lane 2s+1.

The DLLP types used are below. The credit fields of flow control DLLPs are
HdrFC in bits 21:14 and DataFC in bits 11:0. The VC ID is in bits 26:24. Ack
and Nak carry the sequence number in bits 11:0. Other DLLP types are accepted
and ignored.

=========== ============== ==========================================
DLLP        Type byte      Use
=========== ============== ==========================================
Ack         00             Acknowledges TLPs up to the sequence number
Nak         10             Negative acknowledgement
InitFC1     40, 50, 60     P, NP, Cpl (plus VC ID)
InitFC2     C0, D0, E0     P, NP, Cpl (plus VC ID)
UpdateFC    80, 90, A0     P, NP, Cpl (plus VC ID)
=========== ============== ==========================================

3.4 Data Link Layer
===================

3.4.1 Link state
----------------

Each port runs DL_Inactive, DL_Init and DL_Active. A port leaves DL_Inactive
when LinkUp is high after having been low (a core reset counts as low), and
while ``link_disable_o`` is low. In DL_Init it sends InitFC1 for P, NP and Cpl
of VC0, in that order, repeatedly at full rate, until it has received InitFC1
or InitFC2 of all three types. It then sends InitFC2 for P, NP and Cpl until it
receives an InitFC2 or a TLP, and enters DL_Active. VC1 initializes the same way
once it is enabled in the bridge's VC capability, sending its InitFC DLLPs when
nothing else is waiting for a slot. LinkUp falling ends DL_Active at once.

No TLP is transmitted before DL_Active. A port held by containment or
``link_disable_o`` leaves DL_Active only after the PHY has taken any TLP start
already offered to it, and it offers no new TLP start from the cycle in which
the hold is seen. A TLP that has started when the hold is seen is closed as
nullified, unless its last beat is among the first 16 beats that the PHY takes
after ``link_disable_o`` rises, in which case it may also end normally. No TLP
starts while the port waits in DL_Inactive. TLPs are received in DL_Init and
DL_Active.

3.4.2 Receive
-------------

A received TLP is checked on its first beat against NEXT_RCV_SEQ. A TLP with
an earlier sequence number (a duplicate, within the last 2,048) is discarded and
an Ack is scheduled. A TLP with a later number is discarded, causes a Nak and
is reported as a Bad TLP. A TLP whose LCRC fails causes a Nak, is discarded, and
is reported as a Bad TLP. Exactly one Nak is sent per error: NAK_SCHEDULED
stays set until the next good TLP, and no further Nak is sent meanwhile. An Ack
or Nak names NEXT_RCV_SEQ − 1 as it stands when the DLLP is sent, so a Nak that
is still waiting when good TLPs arrive names the last of them and stands for
their Ack. A nullified TLP is discarded
silently. Good TLPs are acknowledged by an Ack naming the last good sequence
number, coalesced under the AckNak latency timer (default 100 cycles). A DLLP
whose CRC-16 fails is discarded and reported as a Bad DLLP.

A TLP is open from the beat with ``tlp_start`` up to and including the next
beat with ``tlp_end``. Its lanes are every lane of the beats in between, and
lanes 0 to ``end_lane`` of the end beat. In DL_Init and DL_Active a received
beat that breaks this framing is reported as one Receiver Error, however many
of the violations below it contains, and is handled as the table shows.

================================== ===============================================
Framing violation                  Handling
================================== ===============================================
``tlp_start`` while a TLP is open  The open TLP is discarded as nullified. The new
                                   TLP stays open and is ignored up to its end, so
                                   the partner replays it after a Nak or a timeout
``tlp_end`` while no TLP is open   The lanes up to ``end_lane`` are ignored
and without ``tlp_start``
A DLLP slot marked valid on a      The DLLP is ignored, and the TLP is received as
lane of a TLP                      if the slot were not marked
================================== ===============================================

3.4.3 Transmit and replay
-------------------------

Sequence numbers start at 0 after DL_Inactive. Every transmitted TLP is kept
for replay until acknowledged. An Ack or Nak naming *s* is accepted when
``((NTS-1) - s) mod 4096 <= ((NTS-1) - ACKD_SEQ) mod 4096``. Any other *s* is
discarded and reported as a Data Link Protocol Error. An accepted Ack purges
every TLP up to *s*. An accepted Nak purges up to *s* and then replays every
remaining TLP in order, so a Nak naming ACKD_SEQ replays everything. The replay
timer (default 300 cycles) replays all unacknowledged TLPs when it expires. It
starts when the PHY takes the last beat of a TLP while the timer is stopped,
restarts from zero when an Ack or Nak purges TLPs and some remain, and stops
when no TLP is unacknowledged or a replay starts. A
Nak received during a replay purges and restarts the replay after the TLP being
sent. An Ack received during a replay that purges every TLP ends the replay after
the TLP being sent. One that leaves TLPs unacknowledged lets the replay go on,
so TLPs it acknowledged can still be resent and are then discarded as
duplicates. REPLAY_NUM counts replays and is cleared by an Ack or Nak that
purges. When it rolls over from 3 to 0, ``retrain_req_o`` is asserted for one
cycle, a replay rollover error is logged and the replay goes ahead. A new TLP waits while 2,048
TLPs are unacknowledged or the 8 KiB replay store lacks room for it.

DLLPs are placed in free slots with this priority: Nak, Ack, urgent UpdateFC,
then TLP data (replayed before new), then routine UpdateFC and InitFC.

3.5 Flow Control
================

3.5.1 Credits advertised by the switch
--------------------------------------

The switch advertises, on every port, the credits below once FC init runs
with the buffer empty. A header credit is one header with digest, a data
credit is 16 bytes, and 0 means infinite.

======== ===== ===== ===== ===== ====== ======
VC       PH    PD    NPH   NPD   CplH   CplD
======== ===== ===== ===== ===== ====== ======
0        64    512   32    32    64     224
1        16    32    8     0     16     32
======== ===== ===== ===== ===== ====== ======

The buffer holds 16 KiB per port behind these credits. A port advertises in FC
init only the credits whose buffer is free. If a link comes back while TLPs it
delivered earlier are still buffered, its initial advertisement is smaller by
their credits (never less than one of each finite type, waiting in DL_Init if
needed), and the rest follows by UpdateFC as they leave. Data credits are
returned as soon as a good TLP can be moved to the 128 KiB shared pool. A
header credit is returned early only for a TLP without data or with its data in
the shared pool, and only while the port's free header entries exceed its
outstanding header credits. Other credits return when the TLP leaves. A TLP
that fails its LCRC, is nullified or is squashed returns no credit. UpdateFC is
sent when the returned credits of a type pass a threshold, or when the UpdateFC
timer (default 200 cycles) expires. At an expiry every initialized type is
sent one UpdateFC in turn, and an expiry that comes before the last of them has
been sent starts no new round.

A TLP that would exceed the credits the switch has advertised is discarded and
reported as a receiver overflow. It returns no credit.

3.5.2 Credits of the link partner
---------------------------------

The switch keeps a Credit Limit and Credits Consumed per VC and type, on 8-bit
header and 12-bit data counters compared modulo the field width, so a TLP
needing *n* credits may be sent when ``(CL - (CC + n)) mod 2^w <= 2^(w-1)``. An
advertisement of zero is infinite. A TLP is sent only when the header credit
and the credits of its whole payload are available. Posted TLPs never wait
behind a non-posted TLP that lacks credits. The worked example of PCIe Notes 8,
Transaction Layer Flow Control (section Flow Control Example) applies. With
0x66 non-posted header credits the 102nd request is sent and the 103rd waits
for an UpdateFC.

The port reports a Flow Control Protocol Error for a received flow control DLLP
in two cases, and ignores the values it carries.

* During FC_INIT1 (and before it), an InitFC1 or InitFC2 for a VC and type
  whose initial advertisement has already been received carries a header or
  data field that differs from that advertisement. The first advertisement
  stays in force. Two such DLLPs in one beat count in slot order, so the one
  in the lower slot is the advertisement.
* In FC_INIT2 or once initialization is done, an UpdateFC for a finite header
  or data field would move the Credit Limit *CL* to *CL'* with
  ``(CL' - CL) mod 2^w > 2^(w-1)``. A partner that never advertises more than
  half the field beyond the Credits Consumed cannot do this, so the check
  catches a limit that moves backwards or runs too far ahead. The field of an
  infinite type is not checked.

Both fields of the DLLP are ignored if either fails the check. One error is
reported for each cycle in which any received DLLP fails.

3.6 Transaction Layer
=====================

3.6.1 Checks
------------

A received TLP that passes its LCRC is checked in this order. A TLP failing a
check is discarded, its credits are returned, and the error is logged with its
header at the bridge of the port. The credits returned are those that the
partner consumed: one header credit of the TLP's type and the data credits of
its Length field (a Length of 0 is 1,024 DWs, or 256 credits), whatever payload
arrived. A TLP whose Fmt carries no data consumes and returns no data credit,
whatever its Length field or payload. A TLP behind a prefix consumes and
returns the credits of the TLP behind the prefix, of its type and on the VC of
its TC.

=========================== ==================================================
Check                       Rule
=========================== ==================================================
Prefix                      A TLP prefix (Fmt 100) is malformed
Length                      The payload received must equal the Length field
                            (plus one DW with TD), and a TLP without data must
                            have no payload
Maximum payload             A payload over 512 bytes is malformed
TC mapping                  The TC must be mapped to an enabled VC at the
                            ingress port and at the egress port
Configuration and I/O TC    A configuration or I/O request with a TC other than
                            0 is malformed
=========================== ==================================================

A poisoned TLP (EP set) is forwarded unchanged and logged as a poisoned TLP
at the ingress bridge.

The switch forwards the ECRC digest but does not check it. A TLP with TD set
leaves with TD set and with its digest unchanged, whatever its type and length,
and also after Type 1 to Type 0 conversion, because the digest does not cover
the Type bit that changes. The header store entry holds the header and the
digest in the DW after it. A TLP with data and a digest is stored and
forwarded: its digest arrives after the payload, so its header is passed to the
buffer only once its last beat has been received, and it cannot start on the
egress link before then. Compared with cut-through this adds the time to
receive the rest of the TLP, about 1.8 cycles for every 32 bytes after the
first beat at the x4 Gen4 rate (about 30 cycles for a 512-byte payload). A TLP
taken by the
internal function is consumed there, and a single data DW it carries is kept in
the place of the digest.

Each TLP that passes its LCRC reports at most one of the errors below, the
first in the table that applies, at the bridge of the ingress port. Each
carries its 4-DW header in the AER Header Log (a 3-DW header is padded with a
zero DW). For a TLP with a prefix the Header Log holds the first four DWs
received, starting with the prefix. A TLP that ends within its first four DWs
is logged with zero in place of the DWs it lacks. A TLP that fails its LCRC, is
nullified or is squashed reports none of them.

====================== ===================================================== ==============================
Error                  Condition                                             Outcome
====================== ===================================================== ==============================
Receiver Overflow      The TLP exceeds the credits advertised (3.5.1)        Discarded
Malformed TLP          A check of the table above fails                      Discarded
ACS Violation          An access control check of 3.6.3 fails                Completer Abort or dropped
Unsupported Request    The routing of 3.6.3 gives Unsupported Request        Completed with UR or dropped
Unexpected Completion  A completion has no destination (3.6.3)               Discarded, counted
Poisoned TLP Received  EP is set                                             Forwarded
====================== ===================================================== ==============================

3.6.2 TC to VC
--------------

Each bridge's VC capability maps TCs to VC0 and VC1. TC0 is always on VC0. At
the link of bridge p a TC is on VC1 while VC1 Enable of bridge p is set and the
TC's bit is set in its VC1 TC/VC Map. It is on VC0 otherwise, provided that its
bit is set in the VC0 TC/VC Map, and it is unmapped when neither holds. A TLP
uses the VC of its TC at each link, so the egress VC may differ from the
ingress VC. Both VCs of a TLP are taken from the same register values as its
routing (3.6.3.1).

3.6.3 Routing
-------------

The routing rules use the bridges' configuration registers. The upstream
bridge's secondary bus is the internal bus, on which the bridge of port p
(p = 1 to 7) is device p-1, function 0. A downstream bridge's window covers
a memory address when the memory space enable of that bridge is set and the
address lies within its memory window or its prefetchable window. A bridge's
secondary to subordinate range, and its secondary bus, are used for routing by
ID and for configuration requests only while its secondary bus number is
greater than its primary bus number, so a bridge still at its reset values
claims no bus. Rules are applied in the order given, and the first that
matches decides.

=================================== ======================================== =====================================
TLP                                 Condition                                Destination
=================================== ======================================== =====================================
Memory request from port 0          Memory enable of the upstream bridge     Port p
                                    set, in its window and in the window of
                                    downstream bridge p
Memory request from port 0          Otherwise                                Unsupported Request
Memory request from port p > 0      Bus master enable of bridge p clear      Unsupported Request
Memory request from port p > 0      In the window of another bridge q        Port q
Memory request from port p > 0      In its own window                        Port 0 with ACS Upstream Forwarding
                                                                             of bridge p and bus master enable of
                                                                             the upstream bridge set, else
                                                                             Unsupported Request
Memory request from port p > 0      In the upstream bridge's windows         Unsupported Request
Memory request from port p > 0      Bus master enable of the upstream bridge Unsupported Request
                                    clear
Memory request from port p > 0      Otherwise                                Port 0
Configuration Type 0, port 0        Any bus and device number                Upstream bridge, Unsupported Request
                                                                             for a function other than 0
Configuration Type 1, port 0        Bus = internal bus                       Bridge of device, Unsupported Request
                                                                             for device 7 to 31 or a function
                                                                             other than 0
Configuration Type 1, port 0        Bus = secondary bus of bridge p,         Port p, converted to Type 0
                                    device 0
Configuration Type 1, port 0        Bus = secondary bus of bridge p,         Unsupported Request
                                    device 1 to 31
Configuration Type 1, port 0        Bus within (secondary, subordinate] of p Port p, unchanged
Configuration Type 1, port 0        Otherwise                                Unsupported Request
Configuration request, port p > 0   Any                                      Unsupported Request
I/O request, AtomicOp               Any                                      Unsupported Request
Completion                          Bus within secondary..subordinate of     Port q
                                    another bridge q
Completion from port p > 0          Bus outside the upstream bridge's        Port 0
                                    secondary..subordinate range
Completion                          Otherwise                                Unexpected Completion
Message routed to the RC            From port p > 0                          Port 0 (ERR messages go to the
                                                                             internal function)
Message gathered (PME_TO_Ack)       From port p > 0                          Internal function
Message broadcast                   From port 0                              Internal function, which copies it
                                                                             to every downstream port in DL_Active
Message local, INTx, PM             Any                                      Internal function
Message by address or ID            As memory requests and completions       As memory requests and completions
=================================== ======================================== =====================================

Messages are not gated by bus master enable. An ERR message routed to the RC
goes to the internal function from any port, so routing does not refuse one from
port 0, and the message table of 3.13.1 decides it. Where the windows of several
downstream bridges hold the address, the lowest port number is taken, and a
request from port p takes the own-window row when that port is p.

A message routed by ID follows the completion rows, with three differences. A
message for the internal bus goes to the internal function. A message from
port p > 0 for a bus of bridge p goes to port 0 when ACS Upstream Forwarding of
bridge p is set. Any other message to which these rows give no port is an
Unsupported Request, not an Unexpected Completion.

The downstream bridges do not forward ARI, so a Type 1 request for the
secondary bus of a bridge reaches only device 0 below it. Every Unsupported
Request of this table, the configuration requests among them, is logged at the
bridge of the ingress port with its header (3.6.1).

A TLP never goes back out of the port it came in on. A request that would, and
is not sent to port 0 by ACS Upstream Forwarding, is an Unsupported Request. A
non-posted Unsupported Request is completed by the switch with status UR, and a
posted one is discarded by the internal function and counted in
INT_POSTED_DROP. A completion with no destination is an Unexpected Completion.
It is discarded by the internal function and counted in INT_CPL_DROP.

Access control applies to TLPs received on a downstream port p, under the ACS
control bits of bridge p. The two checks below are made before routing. A
request that fails either is an ACS Violation, whatever its routing would have
been. A non-posted request is then sent to the internal function, which
completes it with status Completer Abort. A posted request is discarded by the
internal function and counted in INT_POSTED_DROP, as a posted Unsupported
Request is, and the ingress port's own POSTED_DROP counter is not changed.

==================== ==========================================================
Check                Violation
==================== ==========================================================
Source Validation    A request (memory, I/O, configuration, AtomicOp or
                     message) whose requester bus lies outside the secondary
                     to subordinate range of bridge p
Translation Blocking A memory read, memory write or AtomicOp request with a
                     non-zero AT field
==================== ==========================================================

The redirect controls below change the destination that routing gave. A
memory request sent to port 0 by a redirect is an Unsupported Request when the
bus master enable of the upstream bridge is clear.

===================== ====================================== ==================
Control               TLP                                    New destination
===================== ====================================== ==================
P2P Request Redirect  Request routed to a downstream port    Port 0
P2P Completion        Completion without Relaxed Ordering    Port 0
Redirect              routed to a downstream port
Upstream Forwarding   Request addressed to its own port      Port 0
                      (own memory window, or own bus range
                      for a request routed by ID)
===================== ====================================== ==================

3.6.3.1 Register Changes
~~~~~~~~~~~~~~~~~~~~~~~~

The route table of a TLP is the set of register values on which the switch
handles it. It holds the bus numbers, the memory and prefetchable windows,
Memory Space Enable, Bus Master Enable, both TC/VC Maps, VC1 Enable and the
ACS controls of every bridge, as the bridges hold them in cycle *F* + 2, where
*F* is the cycle in which the first beat of the TLP is at ``phy_rx_i``. Every
decision on the TLP uses this one table: the checks of 3.6.1, the VC at the
ingress and at the egress link, the routing, the access control checks and
redirects, and Type 1 to Type 0 conversion. The later beats of the TLP play no
part, so a register that changes while the TLP is still being received does
not change how it is handled.

A written value is held from the cycle *W* in which the write takes effect.
A TLP is handled on the new value when *F* ≥ *W* − 2, and on the old value
otherwise. The table below gives *W* from events at the top-level ports. A
change by a configuration reset of a bridge (4.4.7 of :doc:`registers`)
follows the same rule, from the first cycle in which the reset values are
held.

==================== ============================================== ===================================
Write                Event at the ports                             Takes effect in cycle *W*
==================== ============================================== ===================================
AXI4-Lite write      Write handshake in cycle *H*, with AWVALID,    *H* + 2, in which BVALID rises
                     AWREADY, WVALID and WREADY high
Configuration write  Its beat at ``phy_rx_i`` of port 0 in cycle    *L* + 18 in an idle switch, and
                     *L*                                            never earlier
==================== ============================================== ===================================

A TLP whose first beat arrives in the cycle of the AXI write handshake or later
is therefore handled on the value written, and one whose first beat arrived
earlier is handled on the old value.

A configuration write always fits in one beat. It takes effect once the
internal completer has taken it from the buffer slice, so other traffic can
delay it. The switch is idle for this purpose when every other TLP that it
received or generated before cycle *L* has been sent or discarded by then, and
no other TLP has its first beat at ``phy_rx_i`` of any port from cycle *L* to
cycle *L* + 11. In every case the write takes effect no later than cycle
*C* − 17, where *C* is the cycle in which the PHY of port 0 takes the first
beat of the write's completion. Configuration writes take effect in the order
in which their beats arrive, and a TLP is never handled on an older table than
a TLP whose first beat arrived before it.

A TLP whose first beat arrives after BVALID of an AXI write has risen, or after
the PHY of port 0 has taken the completion of a configuration write, therefore
always sees the values written.

The hot-plug controllers, the MSI logic and the INTx wires of 3.12 act in each
cycle on the values that the registers hold in that cycle, so a write acts on
them from cycle *W*. Cycle *W* − 1 is the cycle of the write, after which the
slot outputs change (3.9, 3.12.2) and a command takes effect (3.12.3). An
interrupt event in the same cycle as a write is handled on the values held in
that cycle, which are the old ones in cycle *W* − 1 and the new ones from
cycle *W*. One exception applies. A write that clears MSI Enable already
blocks, in its own cycle *W* − 1, a message that would otherwise be offered in
cycle *W*, and the Pending Bit reads 0 from cycle *W*.

3.6.4 Ordering
--------------

The switch keeps the rules below between TLPs from the same ingress port on the
same VC going to the same egress port. Order between TLPs from different
ingress ports, or on different VCs, is free.

* Posted requests stay in order and pass non-posted requests and completions.
* A non-posted request or a completion never passes an earlier posted request,
  except that a completion with Relaxed Ordering may pass, and a request or
  completion with ID-based Ordering may pass posted requests whose requester
  ID differs from its own ID. Its own ID is the requester ID of a request and
  the completer ID of a completion.
* A posted request never waits behind a non-posted request that lacks credits.
* Copies of a broadcast message from port 0 do not pass posted requests that
  came in on port 0 on VC0 before the message, and posted requests that came in
  on port 0 on VC0 after the message do not pass its copies.

Completions from the switch itself have no ordering relation to switched
traffic.

3.6.5 Forwarding and loss
-------------------------

Every TLP accepted by the receive DLL leaves the switch exactly once, or is
discarded under one of the rules below. The table names the counter that counts
each discard, or says that the discard is only logged in AER (3.6.1).

================================ ==============================================
Rule                             Counter
================================ ==============================================
Malformed TLP                    None, logged in AER only
Receiver Overflow                None, logged in AER only
Posted Unsupported Request       INT_POSTED_DROP
Posted TLP or completion to a    Posted drops or completion drops, at the
port that is not in DL_Active    egress port
Completion with no destination   INT_CPL_DROP
Message terminated by the        INT_MSG_ERR, INT_MSG_INTX or INT_MSG_OTHER
internal function
Broadcast message from port 0    INT_MSG_BCAST (its copies leave as in 3.13.2)
Message that is unsupported or   INT_MSG_DROP
malformed at the internal
function, or a broadcast
message with data
Broadcast copy for a port not    INT_BCAST_DROP, once per port
in DL_Active
ERR message from a downstream    INT_ERR_FWD_DROP
port not forwarded upstream
Switch-generated message while   INT_UP_DROP
port 0 is not in DL_Active
Switch-generated completion      INT_CPL_DROP
whose port is not in DL_Active
================================ ==============================================

A TLP that is held in the buffer slice for a port when the port enters or
leaves DL_Active, or that is routed to the port in that cycle, may be sent or
flushed. A flushed posted request or completion is dropped and counted as in
the table, a flushed non-posted request is completed by the internal completer
(3.11.3), and a flushed broadcast copy or switch-generated completion is
counted once as in the table. Every such TLP has exactly one of the two
outcomes, and the ordering rules of 3.6.4 hold among those that are sent. A
TLP routed to the port after it has been in DL_Active for two cycles is sent.
One routed after it has been out of DL_Active for two cycles is flushed if it
is removed before the port is in DL_Active again, and is otherwise sent on the
returning link. A TLP routed to the port before its LinkUp fell, or before a
release from containment was requested, is never sent on the returning link
(3.7).

When VC1 of a port leaves the ready state while the port stays in DL_Active
(its enable is cleared in the bridge's VC capability), no TLP starts on VC1
from that cycle, and a TLP on VC1 that has started is ended nullified. VC0
traffic of the port goes on. The TLPs held for the port on VC1, including one
cut short, stay queued in their order and are sent once VC1 is enabled and
initialized again, on credits counted from that initialization. If the port
is contained or leaves DL_Active while they are held, they are flushed under
the rules above.

VC1 leaves the ready state at most 8 cycles after the write handshake of an AXI
write that clears its enable. For a configuration write it has left by the
cycle in which the PHY of port 0 takes the first beat of the write's
completion. From that cycle on, a VC1 TLP that is not a replay may start only
within the first 16 counted beats that the PHY of the port takes, which the
transmit path may still hold, and one that has a counted beat after them ends
nullified. A beat is counted when it carries a DW of a TLP other than its LCRC
and the TLP is not a replay. The beat that the data link layer adds for the
LCRC alone, when the last DW of a TLP is in lane 7, is not counted. Neither is
any beat of a TLP replayed after a Nak or a replay timer expiry.

A TLP may be sent while it is still being received (cut-through). If its
received copy then fails, the copy sent on is nullified and not sent again. A
TLP that was nullified at the egress for any other reason is sent again.

A TLP nullified at the egress may end before its full length. Its payload DWs
after the last cell sent are zero, and a digest is sent as received. It ends
with ``nullify`` set and the complement of the LCRC (3.3) computed over the DWs
sent, whatever the cells held. No byte of a
cell that the ingress has not written is sent, in a nullified TLP or any other.

A TLP leaves the switch when the transmit path of its egress port takes it from
the buffer slice. That path holds at most 16 beats (512 bytes) that the PHY has
not yet taken. When LinkUp of the port falls, the TLPs in the path are discarded
with the replay store and are not counted, as a TLP that was sent and not
acknowledged is. A non-posted request discarded there gets no completion from
the switch, and its requester's completion timeout covers it, as for a request
lost on the link. Everything still in the buffer slice for the port is handled
by the rules above.

3.6.6 Underrun and Resend
-------------------------

A TLP that is sent cut-through can run out of beats at the egress before its
end. This happens when the ingress has not yet written a cell of the TLP, and
when the cell reads of the egress port were refused because buffer writes
waited for a bank. The second needs a nearly full buffer, and when and how
often it can happen is given in :doc:`architecture` 1.3.2. In either case the
following is seen at the egress port.

* The TLP ends early with ``nullify`` set, as given in 3.6.5, and the link
  partner discards it.
* The same TLP is sent again later in full, from its first beat, with the
  same header and payload, unless its received copy failed (3.6.5) or the
  port is flushed first.
* The TLPs that the port had selected behind it and not started are not sent
  then. They are selected again and each is sent once.
* The TLPs from one ingress port on one VC and of one class (posted,
  non-posted or completion) keep their order, and the ordering rules of 3.6.4
  hold among all TLPs sent. No TLP is lost, and none is sent twice without
  nullification.

The counters of the ports change as below for a nullified send and its resend.

============ ==================================================================
Counter      Effect
============ ==================================================================
TLP_TX       Counts the TLP once, at the send without nullification
BYTES_TX     Adds the bytes of the TLP once, with its TLP_TX count
REPLAY       Unchanged, because neither send is a replay of the data link layer
WRITE_WAIT   Counts, at the ingress port of each waiting write, every cycle in
             which a buffer write of that port waited
============ ==================================================================

No counter counts refused reads, and neither TLP_TX nor BYTES_TX counts a
nullified send. A read is refused for the
writes in a cycle in which WRITE_WAIT of at least one port counts, and also in
the cycle after the cell FIFO of an ingress held three or more cells, which no
counter shows. The increases of WRITE_WAIT therefore do not bound the cycles
in which reads are refused, and reads can be refused while no WRITE_WAIT
counter changes.

3.7 Per-Port Events
===================

=============================== ===============================================================
Event                           Effect
=============================== ===============================================================
LinkUp falls on port p          DL_Inactive, TLP being received is discarded, replay store
                                discarded, everything queued for or routed to port p is handled
                                as in 3.6.5 until DL_Active again, surprise link-down logged on
                                a downstream port
LinkUp falls on port 0          As above, and ``link_disable_o`` is asserted on ports 1 to 7
                                until port 0 is in DL_Active again
Secondary bus reset of bridge p ``link_disable_o[p]`` asserted while the bit is set, the DL of
                                port p goes to DL_Inactive
``link_disable_o[p]`` high      The PHY takes LinkUp low for any assertion, however short, and the
                                partner resets its DLL. LinkUp may stay high for some cycles
                                first, and the beats that the PHY takes then reach the partner.
                                The port leaves DL_Inactive only after LinkUp has been low and is
                                high again
=============================== ===============================================================

A port whose LinkUp fell leaves DL_Inactive only when LinkUp is high again and
every TLP routed to the port before the fall has left the buffer slice, so a TLP
that was queued for the old link is flushed as in 3.6.5 and never sent on the
returning link. TLPs routed to the port after the fall do not hold it, so a
stream that goes on towards the port does not delay its return. On a downstream
port ``link_disable_o`` is not raised for this wait. The port simply sends no
InitFC until the wait ends.

The wait ends at most *T* cycles after the later of the fall and the end of
ingress of the last TLP routed to the port before it, where

    *T* = 8 + (*N* + *M*) · *W*

*N* is the number of TLPs routed to the port before the fall and still held in
the buffer slice. *M* counts the newer TLPs for the port that the egress
scheduler takes between them. It is at most (*S* − 1) · ω per old TLP, where
*S* is the number of ingress ports with TLPs queued for the port and ω the
largest port arbitration weight among them (1 without weights). *W* is the
time for which one removal holds the discard walker of the buffer slice. For a
posted request or a completion of *c* cells it is at most 16 + 6 · ⌈(*c* − 4)/4⌉
cycles while one port is flushed, and *k* times that while *k* ports are
flushed at once, because the walker serves their read engines in turn. A
non-posted request instead takes as long as the internal completer takes to
accept it. The same rule and bound hold from a release request (3.11.3).

At the ports, which TLPs count as routed before the fall follows from their
beats at ``phy_rx_i``, as listed below. A release has the same three rows in
3.11.3.

==================================================  =========================================
TLP for the port                                    Routed
==================================================  =========================================
Last beat 48 or more cycles before the cycle of     Before the fall. It holds the port and is
the fall                                            never sent on the returning link
First beat after the cycle of the fall              After the fall. It never holds the port
Any other                                           Before or after
==================================================  =========================================

*N* counts every TLP for the port outside the second row of this table, or of
the table of 3.11.3 for a release. The end of ingress is the last beat at
``phy_rx_i`` of the latest of these TLPs. A TLP does not count in *N* if it was
sent, counted in POSTED_DROP or CPL_DROP, or lost in the transmit path at a
LinkUp fall (3.6.5) before the cycle of the fall or the cycle in which the
release is taken. An AXI read of a counter whose address handshake falls in
that cycle returns the count of the cycles before it (3.10).

3.8 Management Interface
========================

The management slave is AXI4-Lite with 32-bit data and a 16-bit byte address.
Accesses are 32 bits wide and aligned. A read or write of a mapped address
returns OKAY, of an unmapped address SLVERR (reads return 0). Write strobes
select bytes. One read and one write may be outstanding at a time, and the
slave accepts address and data of a write in any order. The register map is in
:doc:`registers`.

3.8.1 Counter Events
--------------------

Each port slice flags its counter events to the control slice on ``count_o``
(``port_count_t`` of ``gsw_cfg_pkg``), which is registered at the slice edge.
The table below lists the fields of this port only. The credit stall, drop and
write-wait events of the buffer slice reach the control slice by another port
and are not part of it.

========= ======= ========== ===============================================================
Field     Width   Counter    Flagged when
========= ======= ========== ===============================================================
tlp_rx    1       TLP_RX     A TLP accepted by the receive data link layer reaches its end
                             status
bytes_rx  13      BYTES_RX   Bytes of the TLP flagged in ``tlp_rx`` in the same cycle, and
                             zero in every other cycle
tlp_tx    1       TLP_TX     The transmit data link layer commits the last beat of a new
                             TLP that is not nullified to the replay store
bytes_tx  13      BYTES_TX   Bytes of the TLP flagged in ``tlp_tx`` in the same cycle, and
                             zero in every other cycle
nak_rx    1       NAK_RX     In DL_Active, a beat carries one or more Naks inside the window
                             of 3.4.3, flagged once for the beat
nak_tx    1       NAK_TX     A Nak is loaded into the register towards the PHY
replay    1       REPLAY     A replay is initiated, by an accepted Nak that leaves TLPs
                             unacknowledged or by a replay timer expiry (3.4.3)
========= ======= ========== ===============================================================

3.9 Slot Signals
================

Each downstream port p has the slot signals below at index p-1. They connect
to the slot's power controller, indicators and presence switch, and are
controlled by the slot registers of bridge p (see :doc:`registers`).

==================== ===== =====================================================
Signal               Dir   Meaning
==================== ===== =====================================================
slot_presence_i      in    Card present (Presence Detect State)
slot_attn_button_i   in    Attention button, high while pressed
slot_power_fault_i   in    Power controller reports a fault
slot_power_good_i    in    Power controller reports slot power within limits
slot_power_en_o      out   Request to the power controller to power the slot
slot_attn_ind_o      out   Attention indicator: 01 on, 10 blink, 11 off
slot_power_ind_o     out   Power indicator: 01 on, 10 blink, 11 off
==================== ===== =====================================================

The inputs have no timing relation to ``clk_i``. They pass a two-stage
synchronizer, and each level must be held for at least two cycles to be
seen. The outputs are registered. While reset is asserted and in the first
cycle after it ends, ``slot_power_en_o`` is low and both indicator outputs
are 11 (off).

The indicator outputs carry the Attention Indicator Control and Power
Indicator Control fields of bridge p and change in the cycle after the write
that sets them. The value 00 is passed to the output unchanged.
``slot_power_en_o`` is driven by the power controller handshake of 3.12.2.

3.10 Where Requests Meet
========================

The outcome is fixed wherever two requests meet on one register or resource.

================================================ ===========================================================
Case                                             Outcome
================================================ ===========================================================
AXI write and configuration write to one         Both take effect in the order they complete; in the same
register                                         cycle the configuration write is applied first and the
                                                 AXI write last
TLPs from several ports to one egress port       Order is free, subject to 3.6.4; arbitration is weighted
                                                 round robin over source ports
TLPs on VC0 and VC1 to one egress port           Strict priority to VC1 by default, or weighted round robin
Configuration or AXI write and a TLP on any port The TLP is handled on the registers of cycle *F* + 2, for
                                                 every field at once (3.6.3.1)
Counter increment and AXI read in the same cycle The read returns the value before the increment
Two bridges' windows overlap                     The lowest port number wins
================================================ ===========================================================

3.11 Errors and Containment
===========================

3.11.1 Error Logging
--------------------

Every error that a port detects is logged in the AER capability of the bridge of
that port, so an error on port *p* is logged at bridge *p*. The events, their bits
and their default severities are listed below. The register layout is given in
section 4.4.6.1 of :doc:`registers`.

==================  =============================================  =============  =========  ======
Event (port_err_t)  Status bit                                     Class          Severity   Header
==================  =============================================  =============  =========  ======
receiver_error      Correctable 0, Receiver Error                  correctable    none       no
bad_tlp             Correctable 6, Bad TLP                         correctable    none       no
bad_dllp            Correctable 7, Bad DLLP                        correctable    none       no
replay_rollover     Correctable 8, REPLAY_NUM Rollover             correctable    none       no
replay_timeout      Correctable 12, Replay Timer Timeout           correctable    none       no
dl_protocol         Uncorrectable 4, Data Link Protocol Error      uncorrectable  fatal      no
surprise_down       Uncorrectable 5, Surprise Down                 uncorrectable  fatal      no
poisoned            Uncorrectable 12, Poisoned TLP Received        uncorrectable  non-fatal  yes
fc_protocol         Uncorrectable 13, Flow Control Protocol Error  uncorrectable  fatal      no
unexpected_cpl      Uncorrectable 16, Unexpected Completion        uncorrectable  non-fatal  yes
rx_overflow         Uncorrectable 17, Receiver Overflow            uncorrectable  fatal      yes
malformed           Uncorrectable 18, Malformed TLP                uncorrectable  fatal      yes
unsupported         Uncorrectable 20, Unsupported Request          uncorrectable  non-fatal  yes
acs_violation       Uncorrectable 21, ACS Violation                uncorrectable  non-fatal  yes
==================  =============================================  =============  =========  ======

Surprise Down is logged on bridges 1 to 7 only. The port flags it when LinkUp falls
in DL_Active while the link is not held disabled, so a link brought down by Link
Disable, a reset or containment logs nothing.

An event always sets its status bit, masked or not. A masked error does nothing
else. An unmasked correctable error requests ERR_COR (section 3.11.2). An unmasked
uncorrectable error requests ERR_FATAL or ERR_NONFATAL by its severity bit, and
it is recorded in the First Error Pointer and the Header Log when the pointer is
free. The pointer is free while the Uncorrectable Error Status bit that it names
is clear, which includes the state after a core reset. The Header Log is written
only for an error marked with a header in the table, and only when the port
supplies the header with the event. DW *k* of the Header Log then holds header DW
*k* of the TLP with its byte 0 in bits 31:24, and DW 3 is zero for a 3-DW header.

While the pointer is held, a further unmasked uncorrectable error, of the same
class or another, sets its status bit and requests its message, but leaves the
pointer and the Header Log as they are. Software frees the pointer by clearing the
status bit that it names. When several errors are recorded in one cycle, every
status bit is set and the pointer goes to the error with a header if there is one,
and otherwise to the lowest bit number. Errors of one TLP are logged once. If the
port flags several TLP errors in one cycle, only the first of Receiver Overflow,
Malformed TLP, ACS Violation, Unsupported Request, Unexpected Completion and
Poisoned TLP Received is logged.

An uncorrectable error whose severity bit is clear (non-fatal) is handled as an
Advisory Non-Fatal Error in the cases below, because the switch either forwards
the TLP or answers it with a completion.

* Poisoned TLP Received, always.
* Unexpected Completion, always.
* Unsupported Request and ACS Violation of a non-posted request, as given by the
  Fmt and Type of the logged header. The same errors on a posted request are
  not advisory.

An unmasked advisory error sets its uncorrectable status bit and takes the
pointer and Header Log as above. It also sets Advisory Non-Fatal Error in the
Correctable Error Status register, and requests ERR_COR when that bit is unmasked
in the Correctable Error Mask (it is masked at reset). It requests no
ERR_NONFATAL and does not trigger containment. A masked advisory error sets only
its uncorrectable status bit.

The status, mask and severity registers, the First Error Pointer and the Header
Log are sticky. They keep their values through the configuration resets of section
4.4.7 of :doc:`registers` and return to their reset values only on a core reset.
An error shows in the registers two cycles after the port flags it. A status bit
that is cleared by software in the cycle in which an error sets it stays set.

3.11.2 Error Messages
---------------------

Each bridge requests messages for its own errors under the enables of its Device
Control and Command registers, sampled when the error is recorded. The rules are
listed below.

=============  =====================================================================
Message        Requested for
=============  =====================================================================
ERR_COR        An unmasked correctable error, an unmasked advisory error with
               Advisory Non-Fatal Error unmasked, or a containment trigger with
               DPC ERR_COR Enable set, while Correctable Error Reporting Enable is
               set
ERR_NONFATAL   An unmasked uncorrectable error with its severity bit clear that is
               not advisory, while Non-Fatal Error Reporting Enable or SERR#
               Enable is set
ERR_FATAL      An unmasked uncorrectable error with its severity bit set, while
               Fatal Error Reporting Enable or SERR# Enable is set
=============  =====================================================================

An Unsupported Request also needs Unsupported Request Reporting Enable before it
requests ERR_NONFATAL or ERR_FATAL. A bridge's own error that triggers containment
(section 3.11.3), a Surprise Down among them, is logged as usual but requests no
ERR_NONFATAL or ERR_FATAL, because the trigger reports it. The trigger requests
ERR_COR instead when DPC ERR_COR Enable is set. Each error is judged alone, so an
error that meets DPC Trigger Enable is not reported by message while another error
of the same cycle that does not is reported as usual. An error at a port that is
already contained triggers nothing and is reported as usual.

Each bridge holds one pending flag per message type. A request sets the flag, and
a request that arrives while the flag is set merges into it. The flag clears when
the internal TLP source accepts the message, so every request leads to exactly one
message, either its own or the one that it merged into. A request made after the
acceptance leads to a new message.

Every error message is sent on port 0 as the TLP below, on VC0 as a posted request.

=======  =========================================================================
Header   Value
=======  =========================================================================
DW 0     0x30000000 (Fmt 001, Type 10000 routed to the root complex, TC0, no
         attributes, Length 0)
DW 1     Requester ID in bits 31:16, tag 0x00, message code in bits 7:0: 0x30
         ERR_COR, 0x31 ERR_NONFATAL, 0x33 ERR_FATAL
DW 2     0x00000000
DW 3     0x00000000
=======  =========================================================================

A bridge's own message carries the bridge's requester ID: the primary bus number
with device 0 and function 0 for bridge 0, and the internal bus number with device
*p* - 1 and function 0 for bridge *p*.

An ERR_COR, ERR_NONFATAL or ERR_FATAL received on port *p* (1 to 7) crosses
bridge *p* and then bridge 0. It is forwarded upstream with its own message code
and requester ID when Bridge Control SERR# Enable is set in both bridges.
Otherwise it is dropped and counted in INT_ERR_FWD_DROP. An ERR_FATAL or ERR_NONFATAL that triggers containment of port
*p* (section 3.11.3) is discarded instead, neither forwarded nor counted in
INT_ERR_FWD_DROP, and its requester ID is kept in the DPC Error Source ID. It is
counted in INT_MSG_ERR, like every ERR message that the internal function
accepts. Forwarded messages wait in a
queue of eight entries, and a message that arrives while the queue is full is
dropped and counted in INT_ERR_FWD_DROP as well.

The bridges' own messages and the forwarded ones alternate while both are waiting.
Among the bridges' own requests, ERR_FATAL goes first, then ERR_NONFATAL, then
ERR_COR, and a lower bridge number goes first within one type. Forwarded messages
leave in the order in which they arrived.

3.11.3 Downstream Port Containment
----------------------------------

Each downstream bridge has a DPC capability. DPC Trigger Enable selects the
errors that contain the port: 00 and the reserved 11 never trigger, 01 triggers
on fatal errors and 10 on fatal and non-fatal errors. The triggers and the values
that they record are listed below.

===================================  ==============  =========  ==================
Trigger at port *p*                  Trigger Enable  Reason     Error Source ID
===================================  ==============  =========  ==================
Unmasked uncorrectable error, fatal  01, 10          00         0x0000
Unmasked uncorrectable error,        10              00         0x0000
non-fatal and not advisory
Surprise Down, masked or not         01, 10          00         0x0000
ERR_FATAL received on port *p*       01, 10          10         Requester ID of
                                                                the message
ERR_NONFATAL received on port *p*    10              01         Requester ID of
                                                                the message
===================================  ==============  =========  ==================

A received message that triggers is discarded, neither forwarded nor counted,
while a message that triggers nothing is forwarded under the rules of section
3.11.2. A trigger sets DPC Trigger Status, records the reason and the source ID,
sets DPC Interrupt Status if DPC Interrupt Enable is set, and requests ERR_COR if
DPC ERR_COR Enable is set. The port is contained one cycle after a Surprise Down
or a received message reaches the error units, and three cycles after the port
flags another error. Its link is then held disabled (``link_disable_o`` high,
DL_Inactive, received TLPs discarded) and PORT_STATUS shows CONTAINED. Everything
queued for the port, in flight to it or routed to it later is flushed. A
non-posted request is completed by the internal completer with status UR, or with
CA while DPC Completion Control is set, and posted requests and completions are
dropped and counted as for a port that is down. The DPC interrupt of the bridge is
the level of DPC Trigger Status and DPC Interrupt Enable together.

Software releases the port by writing 1 to DPC Trigger Status. The bit reads 0
at once, but the port stays contained until every TLP routed to it before the
write has been flushed, within the bound of 3.7 counted from the write. TLPs
routed to the port after the write do not hold it. Then containment ends,
``link_disable_o`` falls unless another cause holds it, and the port leaves
DL_Inactive after LinkUp has been low and is high again. Triggers are ignored
while the port is contained, including this final flush.

The release is taken in the cycle of the write handshake of the AXI write
(AWREADY and WREADY high), or in the cycle in which the last beat of the
configuration write request reaches ``phy_rx_i[0]``. Which TLPs count as routed
before it follows from their beats at ``phy_rx_i``, as listed below. Broadcast
copies are not in the table. They are decided when they are queued (3.13.2),
and a message can wait in the internal function while the copy queue of another
port is full, so its copy can reach the port after the release.

==================================================  =========================================
TLP for the port                                    Routed
==================================================  =========================================
Last beat 48 or more cycles before the release is   Before the release. It holds the port and
taken                                               is never sent on the returning link
First beat after the write response of the AXI      After the release. It never holds the
write (BVALID and BREADY high), or after the first  port
beat of the completion of the configuration write
on ``phy_tx_o[0]``
Any other                                           Before or after
==================================================  =========================================

The DPC status register and the Error Source ID are sticky. DPC Control is reset
with the other registers of the bridge (section 4.4.7 of :doc:`registers`), which
leaves a contained port contained until software clears DPC Trigger Status.

3.11.4 Access Control Services
------------------------------

Each downstream bridge has an ACS capability with Source Validation, Translation
Blocking, P2P Request Redirect, P2P Completion Redirect and Upstream Forwarding.
The five enables of ACS Control go to the route table of the bridge, and the
routing effect is given in section 3.6.3. ACS Control is not sticky.

3.11.5 Where Errors Meet
------------------------

The outcome is fixed wherever two error or containment events meet on one port
or register.

==================================================  ==================================================
Case                                                Outcome
==================================================  ==================================================
Error at a port that is contained                   Logged and reported as usual, no new trigger,
                                                    reason and source ID unchanged
ERR_FATAL or ERR_NONFATAL received on a port        Forwarded under the SERR# Enables of its bridge
that is already contained                           and bridge 0 as usual, because it triggers
                                                    nothing
Release while the flush is in progress              Trigger Status reads 0, the port stays contained
                                                    until the TLPs routed before the release are
                                                    flushed
Trigger during the flush after a release            Ignored
Two triggers in one cycle                           One trigger. The reason is 00 for an error at the
                                                    port or a Surprise Down, else 10 for ERR_FATAL,
                                                    else 01
LinkUp falls while the port is contained            No Surprise Down and no trigger, because the DL
                                                    is already inactive
Surprise Down together with an error trigger        One trigger with reason 00
Upstream link-down or Secondary Bus Reset of        DPC and ACS Control return to reset, Trigger
bridge 0 while contained                            Status stays set and the port stays contained
Software clears a status bit as an error sets it    The bit stays set
Software clears the pointed bit as a new            The new error takes the First Error Pointer and
unmasked error arrives                              the Header Log
Error that the port flags with a header and the     The status bits of both are set. The port's
Unsupported Request of a message (3.13.1), at one   error takes the First Error Pointer and the
bridge in one cycle                                 Header Log, and each is classed alone, so only
                                                    the port's error can be advisory
Request for a message that is still pending         Merged, one message
Forwarded message while the queue is full           Dropped and counted
==================================================  ==================================================

3.12 Hot-Plug and Interrupts
============================

Each downstream bridge has a hot-plug controller for its slot, and every
bridge has an MSI capability. The interrupt sources of a bridge are levels:
the hot-plug interrupt of 3.12.4 and the DPC interrupt of 3.11 on bridges 1
to 7, and none on bridge 0. Their OR is the interrupt level of the bridge. It
is signalled by an MSI while MSI is enabled and by the bridge's INTA virtual
wire otherwise. The switch gathers these wires and the INTx messages received
on ports 1 to 7 into four wires, which it reports on port 0 by Assert_INTx and
Deassert_INTx messages.

The registers named here are specified in sections 4.4.3.1 and 4.4.4 of
:doc:`registers`.

3.12.1 Slot Events
------------------

The slot events below set their bits in the Slot Status register of the
bridge.

============================== =====================================================
Status bit                     Set by
============================== =====================================================
Attention Button Pressed       A rising edge of ``slot_attn_button_i``
Power Fault Detected           A power fault of 3.12.2
Presence Detect Changed        Either edge of ``slot_presence_i``
Command Completed              The end of a command (3.12.3)
Data Link Layer State Changed  The port entering or leaving DL_Active
============================== =====================================================

An input edge sets its bit at the third rising edge of ``clk_i`` after the
input changes, two for the synchronizer and one to detect the edge. Data Link
Layer State Changed is set at the rising edge that ends the first cycle in
the new state. Presence Detect State reads the synchronized presence input.

Edges in the first three cycles after reset are ignored, so a slot that is
occupied at reset reports no change. Events are also lost while the bridge is
held in configuration reset (4.4.7 of :doc:`registers`), because the status
bits are held clear then. A status bit that is set by an event in the same
cycle as a write of 1 to it stays set.

3.12.2 Power Controller
-----------------------

The power controller of a slot has the three states below.

=========== ==================== ========== ====================================
State       ``slot_power_en_o``  Link held  Left when
=========== ==================== ========== ====================================
Off         low                  yes        PCC is 0 (to Powering)
Powering    high                 yes        Power good is seen (to On), power
                                            is turned off, a power fault occurs
                                            or the card is removed (to Off)
On          high                 no         Power is turned off or a power fault
                                            occurs (to Off)
=========== ==================== ========== ====================================

Power Controller Control (PCC) requests power when 0. Hardware sets it to 1
whenever the slot turns Off, so it reads 1 in Off except at reset. A write of
PCC to 0 while the slot is Off starts a power-on, and ``slot_power_en_o``
rises in the cycle after the write. Powering ends in On at the third rising
edge after ``slot_power_good_i`` rises. A write of PCC to 1 turns the slot Off
at once, and ``slot_power_en_o`` falls in the cycle after the write.

The slot is Off while reset is asserted. PCC resets to 0, so every slot starts
a power-on after reset, as if PCC had been written, and ``slot_power_en_o``
rises at the fourth rising edge after reset ends. This power-on is not a
command and sets no Command Completed.

The following are power faults. Each sets Power Fault Detected.

* A rising edge of ``slot_power_fault_i``, in any state.
* ``slot_power_good_i`` seen low while the slot is On.
* Power good not seen within POWER_ON_TIMEOUT = 16,384 cycles of Powering,
  counted from the cycle in which ``slot_power_en_o`` rises.

A power fault while the slot is Powering or On turns it Off at once and sets
PCC to 1, so software must write PCC to 0 again to restore power. A fault
while the slot is Off changes only the status bit. A rising edge of
``slot_power_fault_i`` sets Power Fault Detected at the third rising edge of
``clk_i`` after the input changes, and turns the slot Off with PCC set to 1 at
the fifth.

The link of port p is held disabled while its slot is not On. This condition
joins those of 4.4.7 in :doc:`registers` and reaches ``link_disable_o`` one
cycle later, so with no other condition holding, ``link_disable_o[p]`` falls at
the fourth rising edge after ``slot_power_good_i`` rises. This holds for the
power-on after reset as well. Presence plays no part in this rule, because a
slot without a card has no LinkUp anyway.

PCC, the two indicator fields and the power state are not changed by a
configuration reset of the bridge (4.4.7 of :doc:`registers`), so neither a hot
reset nor a Secondary Bus Reset removes power from a slot. The power
controller keeps running while the bridge is in that reset.

3.12.3 Commands
---------------

A write to the Slot Control register, that is a configuration or management
write to offset 0x58 with byte enable 0 or 1 set, is a command. A write that
enables only bytes 2 and 3 (Slot Status) is not. A configuration write and a
management write in the same cycle are one command, merged as in 4.4.8 of
:doc:`registers`. Every field of a command takes effect in the cycle after the
write, and Command Completed is set as follows.

=========================================== ======================================
Slot state after the command                Command Completed set
=========================================== ======================================
Off or On                                   At the rising edge that stores the write,
                                            so it reads as 1 with the new fields
Powering                                    When Powering ends, in On or in Off
=========================================== ======================================

A write of PCC to 0 while the slot is Off therefore completes when the
power-on ends. Software is expected to wait for Command Completed before it
writes the next command. A command written while the slot is Powering takes
effect at once as well. If it writes PCC to 1, the slot turns Off and Command
Completed is set at once. Otherwise Powering goes on, and Command Completed is
set once when it ends, which completes every command written meanwhile. This
applies to a command written during the power-on after reset too.

3.12.4 Hot-Plug Interrupt
-------------------------

The hot-plug interrupt of bridge p is a level. It is high while Hot-Plug
Interrupt Enable is set and at least one of these status bits is set together
with its enable bit: Attention Button Pressed, Power Fault Detected, Presence
Detect Changed, Command Completed and Data Link Layer State Changed. An event
whose status bit is already set therefore raises no new interrupt.

3.12.5 MSI
----------

While MSI Enable is set, a rising edge of the bridge's interrupt level
requests a message. The message is offered to the internal TLP source in the
cycle after the edge when Bus Master Enable is set and the vector's Mask Bit
is clear. Otherwise the Pending Bit is set, and the message is offered in the
cycle after both conditions hold. The Pending Bit is cleared when the message
is offered, and also when the interrupt level falls or MSI Enable is cleared,
in which case no message is sent. A rising edge while MSI Enable is clear
requests nothing, and setting MSI Enable while the level is high sends
nothing until the level falls and rises again.

The message is a memory write sent on port 0 and VC0, with the fields below.
Fields that are not listed are zero.

=============== ===============================================================
Field           Value
=============== ===============================================================
Fmt             010 (3-DW header) when Message Upper Address is 0, else 011
Type            00000
Length          1
Requester ID    ID of the bridge (4.5.2 of :doc:`registers`)
First DW BE     1111
Address         Message Upper Address, then Message Address with bits 1:0 zero
Data            Byte 0 Message Data 7:0, byte 1 Message Data 15:8, bytes 2 and
                3 zero
=============== ===============================================================

On the PHY lane, where byte 0 is in bits 31:24 (3.3), the data DW is
therefore {Message Data 7:0, Message Data 15:8, 16'h0000}. The address and
data are taken when the message is offered. A message once offered is held
until the internal TLP source takes it, and is sent or discarded as 3.13.5
specifies, even if MSI is disabled or the vector masked meanwhile. A rising
edge while a message is still held sets the Pending Bit, and the second
message follows the first.

While MSI Enable is clear, the INTA wire of the bridge is its interrupt level,
held low while Interrupt Disable is set. While MSI Enable is set the wire is
low.

3.12.6 INTx Aggregation
-----------------------

The switch keeps four virtual wires (INTA to INTD) for every downstream port.
An Assert_INTx message passed on from port p by the internal function (3.13.1)
sets wire w of port p, and a Deassert_INTx clears it. Repeated messages of the
same level change nothing. INTx messages that arrive on port 0, or with a TC
other than TC0 (so every one on VC1), are not passed on and change no wire.
The wires of port p are cleared, and messages from
port p are ignored, while the port is not in DL_Active, is contained, or its
bridge is held in configuration reset or has Secondary Bus Reset set.

Each wire is swizzled by the device number of its bridge on the internal bus,
which is p-1 for port p. Wire w of port p and the INTA wire of bridge p drive
upstream wire (w + p - 1) mod 4. The INTA wire of bridge 0 drives upstream
INTA without swizzling. An upstream wire is asserted while any wire that
drives it is asserted. The wires of the ports map as below.

====== ========== ========== ========== ==========
Port   INTA       INTB       INTC       INTD
====== ========== ========== ========== ==========
1, 5   INTA       INTB       INTC       INTD
2, 6   INTB       INTC       INTD       INTA
3, 7   INTC       INTD       INTA       INTB
4      INTD       INTA       INTB       INTC
====== ========== ========== ========== ==========

The switch keeps the last level sent for each upstream wire. While an upstream
wire differs from its sent level, a message is offered on port 0 that sets it:
Assert_INTx when the wire is asserted, Deassert_INTx otherwise. Messages are
offered one at a time, lowest wire first, and the sent level is updated when
the message is offered. A wire that returns to its sent level before its
message is offered sends nothing. A message once offered is held until the
internal TLP source takes it, as in 3.12.5.

The message has the header below. Fields that are not listed are zero.

================ ===========================================================
Field            Value
================ ===========================================================
Fmt              001 (4-DW header, no data)
Type             10100 (local)
TC, Attr, Length 0
Requester ID     ID of bridge 0 (primary bus number, device 0, function 0)
Message Code     20 to 23 for Assert_INTA to Assert_INTD, 24 to 27 for
                 Deassert_INTA to Deassert_INTD
================ ===========================================================

While port 0 is not in DL_Active, no new message is offered and every sent
level is cleared, because the upstream partner deasserts its wires from the
switch when the link goes down. When port 0 returns to DL_Active, every
upstream wire that is still asserted is sent again by Assert_INTx.

3.12.7 Where Events Meet
------------------------

The table gives the outcome where hot-plug and interrupt events meet.

================================================= ====================================================
Case                                              Outcome
================================================= ====================================================
Command written before the previous power-on      Takes effect at once, see 3.12.3
command completed
Card removed while Powering                       Slot Off, PCC set to 1, Presence Detect Changed set,
                                                  Command Completed set if a command is waiting
                                                  (3.12.3), Power Fault Detected not set
Card removed while On                             Presence Detect Changed set, power stays on until
                                                  software turns it off
Power fault while Powering                        Slot Off, PCC set to 1, Power Fault Detected set,
                                                  Command Completed set if a command is waiting
Write of PCC stored at or before the fifth        The fault wins, so the slot is Off and PCC is 1
rising edge after ``slot_power_fault_i`` rises
Power good and a power fault in the same cycle    The fault wins
of Powering
Status event and write of 1 to its bit in the     The bit stays set
same cycle
Assert_INTx from a contained port, or one not in  Ignored, the port's wires stay deasserted and
DL_Active                                         nothing is sent
Port contained or down while its wire is          Its wires are cleared, and Deassert_INTx is sent for
asserted                                          each upstream wire that falls
Several upstream wires change in one cycle        One message each, lowest wire first
Interrupt level rises and falls while the vector  Pending Bit set then cleared, no message
is masked
================================================= ====================================================

3.13 Messages
=============

The internal function terminates, copies or answers the messages that the
routing of 3.6.3 delivers to it. These are the messages from port 0 that are
broadcast, local or routed to the internal bus, the ERR, INTx and PME_TO_Ack
messages from ports 1 to 7, and every message that the routing finds
unsupported. Note that PME_TO_Ack from ports 1 to 7 is delivered to the
internal function and not to port 0, because the switch gathers it. Messages
are accepted one a cycle at most, in turn with the requests of 4.5 in
:doc:`registers`, and each accepted message is counted once in one of the
message counters.

Routing does not look at the state of a port. A message routed to a port that
is not in DL_Active is dropped at that port and counted in its POSTED_DROP
(3.6.5).

3.13.1 Received Messages
------------------------

The action on a message depends on its code, the port it arrived on and its
routing. The rows below are tried from the top, and the first that matches
decides. Codes are in hexadecimal.

=================================== =========== ================================ ==============
Message (code)                      Arrives on  Action                           Counter
=================================== =========== ================================ ==============
Any message with a TC other than 0, Any port    Discarded                        INT_MSG_DROP
except a vendor-defined message
(7E, 7F) that is not broadcast
Broadcast message with data         Port 0      Discarded                        INT_MSG_DROP
PME_Turn_Off (19), Unlock (00),     Port 0      Copied to the downstream ports   INT_MSG_BCAST
broadcast vendor-defined (7E, 7F)               (3.13.2)
ERR_COR (30), ERR_NONFATAL (31),    Ports 1 to  Passed to the error units        INT_MSG_ERR
ERR_FATAL (33)                      7
Assert_INTx (20 to 23),             Ports 1 to  Passed to INTx aggregation       INT_MSG_INTX
Deassert_INTx (24 to 27)            7
PME_TO_Ack (1B)                     Ports 1 to  Gathered (3.13.3)                INT_MSG_OTHER
                                    7
Set_Slot_Power_Limit (50)           Port 0      Consumed without effect          INT_MSG_OTHER
Vendor-defined type 1 (7F)          Any port    Discarded silently               INT_MSG_OTHER
Any other message                   Any port    Unsupported Request, discarded   INT_MSG_DROP
=================================== =========== ================================ ==============

A row that names a code matches only a message with the routing that the PCI
Express Base Specification, Revision 4.0, gives that code in section 2.2.8
(Message Request Rules), except the vendor-defined rows, which take the
routing they name (broadcast) or any routing (type 1).

The rows decide the action on a message that routing delivers to the internal
function. A message that the routing of 3.6.3 refuses is logged as an
Unsupported Request at its ingress (3.6.1), whatever its code and TC, and is
then discarded and counted in the counter of the first row that matches. A
vendor-defined type 1 message broadcast from ports 1 to 7, or routed to the RC
or gathered from port 0, is therefore logged and counted in INT_MSG_OTHER, and
a message with a TC other than 0 that routing refuses is logged and counted in
INT_MSG_DROP.

The same section requires TC0 for every message it defines other than
vendor-defined messages, and a receiver treats another TC as a Malformed TLP.
The internal function discards such a message without effect. It does not log
a Malformed TLP error, which is left to the ingress checks of 3.6.1. A
vendor-defined broadcast with a TC other than 0 is discarded as well, because
the ordering barrier of a copy is kept on VC0 only. Since TC0 always maps to
VC0, an INTx message that arrives on VC1 is always discarded. An ERR or INTx
message arriving on port 0, and a PME_TO_Ack, Set_Slot_Power_Limit or
broadcast other than vendor-defined type 1 arriving on ports 1 to 7, are
unsupported and fall to the last row. A message of the last row is logged as
an Unsupported Request at the bridge of the port it arrived on, with its
header, and because it is posted the error is not advisory. The error shows
in the AER registers in the cycle in which INT_MSG_DROP shows the message, and
it is reported and can trigger containment like an error that the port flagged
two cycles before (3.11). A message that the routing of 3.6.3 found
unsupported has been logged at its ingress already, and so has a poisoned
message, as Poisoned TLP Received. Neither is logged again. Whether routing
found a message unsupported is decided once, on the register table of 3.6.3.1,
and travels with the message to the internal function.

An ERR message is passed on with its arrival port, its severity (from the
code) and its requester ID (header bytes 4 and 5). The error units decide
whether it is forwarded upstream (3.11). An INTx message is passed on with its
arrival port, its wire (code bits 1:0, INTA to INTD) and its level (asserted
for codes 20 to 23). Aggregation is specified in 3.12.

3.13.2 Broadcast Copies
-----------------------

A broadcast message accepted from port 0 is copied to every downstream port in
DL_Active. The copies of one message are queued together, in one cycle, in the
per-port queues of the internal TLP source that also hold the completions of
4.5.2 in :doc:`registers` (four entries a port). If one of these queues is
full, the internal function holds the message and accepts nothing else until
every one of them has room, so a copy is never lost to a full queue. The
queues see the DL state of a port one cycle late, and a port counts as in
DL_Active here when it was in DL_Active in the previous cycle.

A copy carries the header of the message unchanged, with its digest if it has
one, and is sent on VC0. It is sent only after every posted request that port
0 queued for the same port on VC0 before the message, so it never passes them
(3.6.4), and a posted request that port 0 queues for that port on VC0 after the
message is sent only after the copy, or after the copy is discarded. A
non-posted request or a completion that port 0 queues for that port on VC0
after the message likewise never passes the copy, because a copy counts as a
posted request of port 0 (3.6.4). Copies and completions for one port leave in
the order in which they were queued.

A downstream port that is not in DL_Active when the copies are queued gets no
copy and counts one in INT_BCAST_DROP. A copy that is still queued when its
port leaves DL_Active is discarded and counted in INT_BCAST_DROP as well.

3.13.3 PME_Turn_Off and PME_TO_Ack
----------------------------------

When the copies of PME_Turn_Off are queued, the internal function records the
set of ports that received one. A port leaves the set when a PME_TO_Ack
arrives from it or when it leaves DL_Active. Once the set is empty, one
PME_TO_Ack is requested for port 0 (3.13.5). If no downstream port received a
copy, the PME_TO_Ack is requested at once.

The PME_TO_Ack sent on port 0 has the header below. Fields that are not listed
are zero.

================ ===========================================================
Field            Value
================ ===========================================================
Fmt              001 (4-DW header, no data)
Type             10101 (gathered and routed to the Root Complex)
TC, Attr, Length 0
Requester ID     ID of bridge 0 (primary bus number, device 0, function 0)
Message Code     1B
================ ===========================================================

A PME_TO_Ack from a port outside the set, or while no PME_Turn_Off is
outstanding, is consumed without effect. A second PME_Turn_Off that arrives
before the PME_TO_Ack has been requested replaces the set with the ports that
receive its own copies. The acknowledgements gathered for the first are then
forgotten, and one PME_TO_Ack answers both. If the PME_TO_Ack of the first has
already been requested, it is sent, and the second is gathered and answered on
its own. The set is cleared without a PME_TO_Ack when port 0 leaves DL_Active.

3.13.4 Completion Status
------------------------

The internal function completes every non-posted request it receives, with the
fields of 4.5.2 in :doc:`registers`. The status is given by the first row below
that matches.

================================================ ======
Request                                          Status
================================================ ======
Marked by its ingress port as an ACS violation   CA
(``abort``)
Configuration request with a target (4.5.1 in    SC
:doc:`registers`)
Flushed because its destination port *p* is      CA
contained, while DPC Completion Control of
bridge *p* is set (3.11.3)
Any other request                                UR
================================================ ======

When a Surprise Down contains a port, a request flushed at the fall that the
internal completer takes before the containment is completed with UR, even
with DPC Completion Control set. A CA completion has the fields of the UR
completion for the same request, other than its status. INT_CA_CPL counts CA
completions and INT_UR_CPL counts UR completions.

3.13.5 Switch-Generated TLPs on Port 0
--------------------------------------

Port 0 has two queues of switch-generated TLPs, each of four entries: the
completion queue of 4.5.2 in :doc:`registers`, and a message queue fed by the
requesters below.

=============== ==============================================================
Requester       TLPs
=============== ==============================================================
ERR             ERR_COR, ERR_NONFATAL and ERR_FATAL of the error units (3.11)
PME             PME_TO_Ack (3.13.3)
INTX            Assert_INTx and Deassert_INTx of INTx aggregation (3.12)
MSI0 to MSI7    MSI writes of bridges 0 to 7 (3.12)
=============== ==============================================================

A requester holds its TLP until the message queue takes it. The queue takes
one TLP a cycle while it has room, choosing among the waiting requesters in
round-robin order from the one after the requester taken last, so a requester
waits for at most ten others. When both queues hold TLPs, port 0 takes them
from the two queues in turn. A TLP presented to the egress scheduler stays
presented until it is sent. TLPs of one requester leave in the order taken,
and the order between requesters, and between messages and completions, is
free.

While port 0 is not in DL_Active (seen one cycle late, as in 3.13.2), every
waiting requester is taken in the same cycle and its TLP is discarded and
counted in INT_UP_DROP. The bridges are held in reset then, and a message kept
until the link returns would report state that no longer exists. Messages
still queued when port 0 leaves DL_Active are discarded and counted in
INT_UP_DROP, and completions in INT_CPL_DROP.
