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
released through a two-stage synchronizer, so the logic leaves reset on the
second rising edge after ``rst_ni`` rises. While reset is asserted and in the
first cycle after it ends, no ``phy_tx_o`` beat is valid, received beats are
ignored, no AXI ready is asserted, ``retrain_req_o`` and ``link_disable_o`` are
low and the slot outputs are at their reset values (power off, indicators off).
A transfer offered in the first cycle in which the logic is out of reset is
accepted normally.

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

The LCRC is a CRC-32 with polynomial ``04C11DB7`` and seed ``FFFFFFFF``. The
sequence DW and every TLP DW are fed in order, each from bit 31 down to bit 0,
by shifting the register left and XORing the polynomial when the bit leaving
it differs from the input bit. The LCRC DW is the complement of the final
register. A nullified TLP carries the final register itself and has ``nullify``
set.

A DLLP slot holds the four-byte DLLP body in lane 2s (type byte in bits 31:24)
and ``{16'h0000, crc16}`` in lane 2s+1. The CRC-16 uses polynomial ``100B`` and
seed ``FFFF`` over the 32 body bits, fed the same way, and is sent complemented.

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

No TLP is transmitted before DL_Active. TLPs are received in DL_Init and
DL_Active.

3.4.2 Receive
-------------

A received TLP is checked on its first beat against NEXT_RCV_SEQ. A TLP with
an earlier sequence number (a duplicate, within the last 2,048) is discarded and
an Ack is scheduled. A TLP with a later number is discarded and causes a Nak. A
TLP whose LCRC fails causes a Nak, is discarded, and is reported as a Bad TLP.
Exactly one Nak is sent per error: NAK_SCHEDULED stays set until the next good
TLP, and no further Nak is sent meanwhile. A nullified TLP is discarded
silently. Good TLPs are acknowledged by an Ack naming the last good sequence
number, coalesced under the AckNak latency timer (default 100 cycles). A DLLP
whose CRC-16 fails is discarded and reported as a Bad DLLP.

3.4.3 Transmit and replay
-------------------------

Sequence numbers start at 0 after DL_Inactive. Every transmitted TLP is kept
for replay until acknowledged. An Ack or Nak naming *s* is accepted when
``((NTS-1) - s) mod 4096 <= ((NTS-1) - ACKD_SEQ) mod 4096``. Any other *s* is
discarded and reported as a Data Link Protocol Error. An accepted Ack purges
every TLP up to *s*. An accepted Nak purges up to *s* and then replays every
remaining TLP in order, so a Nak naming ACKD_SEQ replays everything. The replay
timer (default 300 cycles) replays all unacknowledged TLPs when it expires. A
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
timer (default 200 cycles) expires with credits to report.

A TLP that would exceed the credits the switch has advertised is discarded and
reported as a receiver overflow.

3.5.2 Credits of the link partner
---------------------------------

The switch keeps a Credit Limit and Credits Consumed per VC and type, on 8-bit
header and 12-bit data counters compared modulo the field width, so a TLP
needing *n* credits may be sent when ``(CL - (CC + n)) mod 2^w <= 2^(w-1)``. An
advertisement of zero is infinite. A TLP is sent only when the header credit
and the credits of its whole payload are available. Posted TLPs never wait
behind a non-posted TLP that lacks credits. The worked example of the reference
notes applies: with 0x66 non-posted header credits the 102nd request is sent
and the 103rd waits for an UpdateFC.

3.6 Transaction Layer
=====================

3.6.1 Checks
------------

A received TLP that passes its LCRC is checked in this order. A TLP failing a
check is discarded, its credits are returned, and the error is logged with its
header at the bridge of the port.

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
at the ingress bridge. The switch does not check ECRC. A TLP with data is
forwarded without its digest and with TD cleared, because the buffer holds
payload only. A TLP without data keeps its digest.

3.6.2 TC to VC
--------------

Each bridge's VC capability maps TCs to VC0 and VC1. TC0 is always on VC0. A
TLP uses the VC of its TC at each link, so the egress VC may differ from the
ingress VC.

3.6.3 Routing
-------------

The routing rules use the bridges' configuration registers. The upstream
bridge's secondary bus is the internal bus, on which the bridge of port p
(p = 1 to 7) is device p-1, function 0. A downstream bridge's window covers
a memory address when the memory space enable of that bridge is set and the
address lies within its memory window or its prefetchable window. Rules are
applied in the order given, and the first that matches decides.

=================================== ======================================== =====================================
TLP                                 Condition                                Destination
=================================== ======================================== =====================================
Memory request from port 0          Memory enable of the upstream bridge     Port p
                                    set, in its window and in the window of
                                    downstream bridge p
Memory request from port 0          Otherwise                                Unsupported Request
Memory request from port p > 0      Bus master enable of bridge p clear      Unsupported Request
Memory request from port p > 0      In the window of another bridge q        Port q
Memory request from port p > 0      In its own window, or in the upstream    Unsupported Request
                                    bridge's windows
Memory request from port p > 0      Bus master enable of the upstream bridge Unsupported Request
                                    clear
Memory request from port p > 0      Otherwise                                Port 0
Configuration Type 0, port 0        Any                                      Upstream bridge
Configuration Type 1, port 0        Bus = internal bus                       Bridge of device, Unsupported Request
                                                                             for an absent device or function
Configuration Type 1, port 0        Bus = secondary bus of bridge p          Port p, converted to Type 0
Configuration Type 1, port 0        Bus within (secondary, subordinate] of p Port p, unchanged
Configuration Type 1, port 0        Otherwise                                Unsupported Request
Configuration request, port p > 0   Any                                      Unsupported Request
I/O request, AtomicOp               Any                                      Unsupported Request
Completion                          Bus within secondary..subordinate of p   Port p
Completion from port p > 0          Otherwise                                Port 0
Completion from port 0              Otherwise                                Discarded, counted
Message routed to the RC or         From port p > 0                          Port 0 (ERR and INTx messages go to
gathered                                                                     the internal function)
Message broadcast                   From port 0                              Internal function, which copies it
                                                                             to every downstream port in DL_Active
Message local, INTx, PM             Any                                      Internal function
Message by address or ID            As memory requests and completions       As memory requests and completions
=================================== ======================================== =====================================

Messages are not gated by bus master enable. With ACS source validation set
on bridge p, a request from port p whose requester bus lies outside the
bridge's secondary to subordinate range is an Unsupported Request. With ACS
request redirect or completion redirect set (the latter only for completions
without Relaxed Ordering), peer-to-peer traffic from port p goes to port 0
instead.

A TLP never goes back out of the port it came in on. A request that would
is an Unsupported Request. A non-posted Unsupported Request is completed by
the switch with status UR, and a posted one is discarded and counted.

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
  came in on port 0 before the message.

Completions from the switch itself have no ordering relation to switched
traffic.

3.6.5 Forwarding and loss
-------------------------

Every TLP accepted by the receive DLL leaves the switch exactly once, or is
discarded under one of the rules below and counted in the management counters.

================================ ==============================================
Rule                             Counter
================================ ==============================================
Malformed TLP                    Malformed, at the ingress port
Posted Unsupported Request       Posted drops, at the ingress port
Posted TLP or completion to a    Posted drops or completion drops, at the
port that is not in DL_Active    egress port
Completion with no destination   Completion drops, at the ingress port
================================ ==============================================

A TLP may be sent while it is still being received (cut-through). If its
received copy then fails, the copy sent on is nullified and not sent again. A
TLP that was nullified at the egress for any other reason is sent again.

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
``link_disable_o[p]`` high      The PHY takes LinkUp low and the partner resets its DLL. The port
                                leaves DL_Inactive only after LinkUp has been low and is high again
=============================== ===============================================================

3.8 Management Interface
========================

The management slave is AXI4-Lite with 32-bit data and a 16-bit byte address.
Accesses are 32 bits wide and aligned. A read or write of a mapped address
returns OKAY, of an unmapped address SLVERR (reads return 0). Write strobes
select bytes. One read and one write may be outstanding at a time, and the
slave accepts address and data of a write in any order. The register map is in
:doc:`registers`.

3.9 Slot Signals
================

Each downstream port p has slot signals at index p-1.

==================== ===== =====================================================
Signal               Dir   Meaning
==================== ===== =====================================================
slot_presence_i      in    Card present (Presence Detect State)
slot_attn_button_i   in    Attention button pressed, one pulse per press
slot_power_fault_i   in    Power fault detected
slot_power_good_i    in    Power controller reports power good
slot_power_en_o      out   Power controller on (Power Controller Control = 0)
slot_attn_ind_o      out   Attention indicator: 01 on, 10 blink, 11 off
slot_power_ind_o     out   Power indicator: 01 on, 10 blink, 11 off
==================== ===== =====================================================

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
Config write and a TLP routed by the same        The TLP is routed by the registers as they were when its
window                                           header was parsed
Counter increment and AXI read in the same cycle The read returns the value before the increment
Two bridges' windows overlap                     The lowest port number wins
================================================ ===========================================================
