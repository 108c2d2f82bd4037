.. ============================================================================
.. verification.rst : testbench, test plan and planted faults
.. ============================================================================

==============
5 Verification
==============

The switch is verified by a module-based SystemVerilog testbench written from
this specification, not from the RTL. Expected values come
from a transaction-level reference model, from the link-partner models and
from the specification, never from the design. In CI every test runs with
assertions on in the simulator from a four-state start and again in Verilator,
where the top-level tests start from a random state. ``make regress`` also
runs every top-level test in the simulator from a random start state
(section 5.8).

5.1 Testbench
=============

The top-level testbench ``dv/tb/tb_top.sv`` holds the switch, a PHY model and a
link partner per port, an AXI4-Lite model and the reference model. Its parts
are listed below.

========================== ==================================================================
Part                       Function
========================== ==================================================================
PHY model                  Paces receive beats at the x4 Gen4 rate (0.547 beats a cycle),
                           offers transmit ready at the same rate, drives LinkUp, follows
                           ``link_disable_o`` and injects bad LCRC, bad DLLP CRC, nullified
                           TLPs, framing violations and link-down. Discards transmit beats
                           taken while LinkUp is low and fails a beat offered from the fourth
                           cycle of LinkUp low
Link partner               Own data link layer (sequence numbers, LCRC, replay, Ack and Nak),
                           FC init, finite, infinite or worked-example credits, a transmit
                           credit gate and UpdateFC back to the switch. A TLP is charged on
                           the header behind any prefix and on its Length field, whatever
                           payload it carries
AXI4-Lite model            Reads and writes with optional valid and ready delays
Reference model            Bridge registers as software programs them, routing, Type 1 to
                           Type 0 conversion, TC to VC, malformed and Unsupported Request
                           rules and the switch's own completions
Scoreboard                 Per egress port: contents, exactly-once delivery and the ordering
                           rules of :doc:`interface` 3.6.4
Link checker               LCRC, sequence numbers and the partner's credit limits on every
                           transmitted TLP, and the VC1 leave rule of :doc:`interface` 3.6.5
                           (a first send of a VC1 TLP starts within the first 16 TLP beats
                           taken after the leave and ends nullified past them)
Counter check              TLP_RX, BYTES_RX, TLP_TX and BYTES_TX of every port, read once the
                           links are quiet, against a prediction from the PHY streams. A
                           received TLP counts when accepted, and a transmitted one on its
                           first send ended good. Replays and nullified sends add nothing. A
                           send that a hold closes nullified or that a LinkUp fall or a
                           DL_Active exit cuts off may add one TLP with all its bytes, as
                           may a TLP ending within 128 cycles of ``COUNTER_CLEAR``. Called by
                           the tests that inject LCRC errors, nullified TLPs or replays
Watchdog                   Fails a test after a bound of cycles
========================== ==================================================================

The partners, the link checker and the root-complex adapter compute the LCRC
and DLLP CRC with testbench functions of their own, not the design's. These
are checked against the worked examples of :doc:`interface` 3.3 when a run
starts, and a mismatch ends the run at once.

The reference model takes the expiry of a port's replay timer from its
transmit stream, because the specification gives the timer's limit but leaves
the moment of expiry to the timing of the partner's Acks. A resent TLP that does
not follow the previous resent TLP in sequence starts a replay. A replay that
starts within 100 cycles after an accepted Nak is that Nak's replay. Any other
replay is a timer expiry, and the model logs Replay Timer Timeout at the bridge
of the port, with the usual masking and reporting. A timer replay must occur when
the partner already holds a Nak and its next expected TLP arrives bad again,
because no second Nak will come. If the port then does not replay, the TLP is
never delivered and the scoreboard fails the test. The model accepts a timer
replay in other cases as well (a lost Ack, for example), and then requires the
status bit. When the timer expires is checked only by ``dll_limits``.

At a port that is not in DL_Active the scoreboard follows :doc:`interface`
3.6.5. A TLP routed to the port before its last LinkUp fall or release request
and still held must be flushed. One routed after that point may be sent or
flushed, exactly once, and the TLPs that are sent keep the ordering rules, so a
posted request that a later TLP of its stream has passed must then be flushed.
A release is taken at the write handshake of its AXI write, which the link
monitor sees, or at the last beat of its configuration write, and every TLP
whose last beat came 48 or more cycles before it must be flushed
(:doc:`interface` 3.11.3).

The model predicts each TLP at its last beat on the link, on the route table of
:doc:`interface` 3.6.3.1, which holds the register values of cycle *F* + 2 for
a first beat in cycle *F*. The checks, the VC at both links, the routing, the
access control checks and redirects and Type 1 to Type 0 conversion all use
this table. A configuration write is written into the model's bridge registers
at its beat on port 0, and a management write when the test reports it after
the write response, so the hot-plug, MSI and INTx predictions follow every
write. Before each write the model keeps a copy of the registers of all bridges
with the cycle *W* in which the write takes effect. *W* is *L* + 18 for a
configuration write whose beat is in cycle *L*, and *H* + 2 for an AXI write
whose handshake is in cycle *H*. A TLP with *F* + 2 < *W* is handled on the
copy. The copy holds the register values alone, because building a bridge
afresh would also reset the interrupt state of its port.

The model departs from the rule in three cases, which are listed in
``dv/known_issues.txt``. A configuration write that meets other traffic can
take effect later than *L* + 18, and the model still takes *L* + 18. A TLP whose
last beat arrives between the handshake of a management write and its report to
the model is handled on the old values. The interrupt logic acts on a write from
cycle *W*, but the model from the write's beat, so a slot event or an INTx
message in the cycles between is predicted on the new values.

Tests of the read wait (:doc:`architecture` 1.3.2) may observe the signals
below inside the design, and no others. In the buffer unit testbench the first
three are ports of ``gsw_buf``. In the top-level testbench they are the nets
of the same names that connect ``gsw_buf`` inside ``gsw_core``.

================================= =========================================== ====================================================
Buffer unit testbench             Top-level testbench                         Meaning
================================= =========================================== ====================================================
``tb_buf.u_dut.write_wait_o[p]``  ``tb_top.u_dut.u_core.write_wait[p]``       The write of source *p* asked in the previous cycle
                                                                              and was not granted. A cycle with any bit set is a
                                                                              write-priority cycle
``tb_buf.u_dut.cell_rd_i[e]``     ``tb_top.u_dut.u_core.cell_rd_req[e]``      Cell read request of egress engine *e* (``valid``,
                                                                              ``addr.bank``, ``addr.row``), held until granted
``tb_buf.u_dut.cell_rd_gnt_o[e]`` ``tb_top.u_dut.u_core.cell_rd_gnt[e]``      The request of engine *e* is granted in this cycle
``tb_buf.u_dut.free_rows[b]``     ``tb_top.u_dut.u_core.u_buf.free_rows[b]``  Free rows of bank *b*, 0 to 512, prefetched rows
                                                                              included. Falls in the cycle of the bank write and
                                                                              rises when a returned row reaches the free map
``tb_buf.u_dut.row_valid[b]``     ``tb_top.u_dut.u_core.u_buf.row_valid[b]``  Bank *b* shows a free row to the matching in this
                                                                              cycle
``tb_buf.u_dut.tail_valid[p]``    ``tb_top.u_dut.u_core.u_buf.tail_valid[p]`` Source *p* holds a tail, as the matching sees it
``tb_buf.u_dut.tail_bank[p]``     ``tb_top.u_dut.u_core.u_buf.tail_bank[p]``  Bank of that tail
``tb_buf.u_dut.fill_high[p]``     ``tb_top.u_dut.u_core.u_buf.fill_high[p]``  The cell FIFO of source *p* holds three or more
                                                                              cells, which makes the next cycle a
                                                                              write-priority cycle
================================= =========================================== ====================================================

At these signals a lost read cycle of engine *e* shows as a cycle in which
its request is valid and no engine whose request names the same bank is
granted. The spread of free
rows in a cycle is the largest ``free_rows`` of the 16 banks less the
smallest. Lost read cycles and the spread can be counted from the first three
rows and ``free_rows`` alone. ``row_valid``, the tails and ``fill_high`` show
which case of :doc:`architecture` 1.3.2 applies.

A test ends with the line ``RESULT: PASS name`` or ``RESULT: FAIL name``, and a
target test also prints a ``FIGURE:`` line with its measured value.

5.2 Top-Level Tests
===================

The tests are listed in ``dv/tests/tests.list`` with their seeds, in groups
by the feature they check. Each group is placed in a file of its own with one
dispatch task, and tasks used by several groups are placed in
``dv/tests/gsw_tests_common.svh``. The groups and their files are listed below.

====================================== ==================================
Group                                  File
====================================== ==================================
Configuration, Routing and Management  ``dv/tests/gsw_tests_config.svh``
Credits and Flow Control               ``dv/tests/gsw_tests_credit.svh``
Data Link Layer and Replay             ``dv/tests/gsw_tests_dll.svh``
Shared Buffer and Banks                ``dv/tests/gsw_tests_buffer.svh``
Ordering and Queues                    ``dv/tests/gsw_tests_order.svh``
Egress and Cut-Through                 ``dv/tests/gsw_tests_egress.svh``
Errors and Containment                 ``dv/tests/gsw_tests_err.svh``
Interrupts, Hot-Plug and Messages      ``dv/tests/gsw_tests_irq.svh``
Resets and Link Events                 ``dv/tests/gsw_tests_reset.svh``
Traffic Figures                        ``dv/tests/gsw_tests_traffic.svh``
====================================== ==================================

5.2.1 Configuration, Routing and Management
-------------------------------------------

These tests check enumeration, routing by the bridge windows and bus ranges,
Type 1 to Type 0 conversion, TC to VC mapping, ACS, the management interface
and its counters. The basic transfers (``mem_write``, ``mem_read`` and
``unsupported``) are placed here because their outcome is decided by the
routing that configuration sets up. ``smoke`` is in ``dv/tb/gsw_smoke.svh``.
The tests of the group are listed below.

========================== ===========================================================================
Test                       Stimulus and check
========================== ===========================================================================
smoke                      Links up on all ports, minimal enumeration, one write from port 0
enum_config                Enumeration of the eight bridges by configuration requests, reads back
mem_write                  Writes of 1 to 128 DW in permutations, many to one and drive to drive
mem_read                   Reads host to drives, drives to host and drive to drive, completions
unsupported                Unclaimed addresses, absent devices, broadcast after writes
axi_access                 Register reads and writes, strobes, SLVERR, a write meeting a
                           configuration write on one register
vc1_cpl512                 512-byte completions on VC1
vc1_enable_load            VC1 enabled by configuration writes under VC0 load
acs_checks                 Source validation, translation blocking, request and completion
                           redirect and upstream forwarding
ecrc_digest                TD and digest kept for 3-DW and 4-DW headers with and without data,
                           also after Type 1 to Type 0 conversion
vc_negotiation             VC1 Negotiation Pending while VC1 initializes and after
vc_tc_map                  TC to VC mapping at the egress with VC1 enabled and disabled
acs_ctl_writes             ACS Control changes only on writes to its own register
route_corners              ID-routed TLPs to the internal bus, Upstream Forwarding, own-window
                           requests, requests from below with Bus Master Enable clear
counter_clear              Byte and stall counters cleared by management writes
completer_hold             Back-to-back configuration and locked reads while port 0 holds
                           completion credits
acs_redirect_both          P2P Request and Completion Redirect together on one bridge, then cleared
axi_stall                  BREADY and RREADY held back by the manager, reads after writes, SLVERR
config_write_beats         Configuration writes that grow the window of bridge 3 over ports 4 to 6,
                           take TC6 out of the VC0 map of bridge 2 and set Interrupt Disable of
                           bridge 3 with its hot-plug level held, each raced by two 52 to 64-DW
                           writes on other ports sent 26 cycles before to 22 cycles after it. Each
                           write is undone by the next race of its kind. Every TLP must be
                           delivered or dropped as malformed as the model predicts on the
                           table of its first beat, and the INTx messages must follow every write.
                           The sweep must reach first beats 0, 15 and 16 cycles and a last beat 0
                           cycles after the write's beat, and a TLP whose first beat comes less
                           than 16 and whose last beat 16 or more cycles after it
cfg_device_number          Type 1 reads for devices 1, 3 and 31 on the secondary bus of every
                           downstream bridge, and writes for devices 3 and 31, each completed with
                           UR by bridge 0 and logged there with its header, while device 0 is
                           converted and a request beyond the secondary bus leaves unchanged with
                           its device number
cfg_absent_ur_log          Devices 7, 9, 20 and 31 and functions 1, 3, 4 and 7 of present devices on
                           the internal bus, and functions 1 to 7 of bridge 0 by Type 0, reads and
                           writes. Each needs a UR completion, INT_UR_CPL, status bit 20, First
                           Error Pointer 20 and its header in the Header Log of bridge 0, Advisory
                           Non-Fatal Error, and ERR_COR without ERR_NONFATAL once every report
                           enable is set. The writes must leave offset 0x3C of every bridge unchanged
cfg_type0_bus              Type 0 reads and Interrupt Line writes with the internal bus, the buses of
                           ports 3 and 7, the bus behind port 7 and two foreign buses, devices 0 and
                           31, all answered by bridge 0 and changing no other bridge
cfg_bus_unclaimed          Type 1 requests for the buses of bridge 4 with its secondary bus number
                           equal to its primary bus number and of bridge 7 with it below, each
                           completed with UR and logged at bridge 0, then forwarded again once the
                           bus numbers are restored
cpl_vc1_credit             TC1 on VC1 at ports 0 and 3, whose partners advertise one VC1 completion
                           header credit and hold every credit they free. Reads that the switch
                           completes on both ports: UR for memory that no window or only the own
                           window claims, UR for TC0 configuration reads, CA for source validation
                           and CA for reads routed to a contained port. A TC1 completion beyond the
                           VC1 limit must wait for a returned credit, and the TC0 completions sent
                           between them must leave
counter_rx_rules           Malformed and prefixed writes, digests and 4-DW headers, a bad LCRC on port
                           5 under traffic, bad writes back to back with good ones on a full-rate
                           link, writes nullified by the PHY on their one beat, duplicates after a Nak
                           replay and a write beyond the advertised credits. Every TLP that the
                           receive DLL accepts counts once in TLP_RX and BYTES_RX, one Nak is counted
                           per error, and no other link counter of any port moves
counter_tx_rules           Writes, a read and a converted configuration read sent once, a Nak replay,
                           a timer replay, a cut-through copy nullified by its ingress LCRC, an
                           underrun with its resend, and the completions and broadcast copies of the
                           internal function. TLP_TX, BYTES_TX, NAK_RX and REPLAY of every port follow
                           :doc:`registers` 4.3 and :doc:`interface` 3.6.6. Every TLP sent without
                           nullification counts once in TLP_TX and BYTES_TX, and neither a nullified
                           send nor a data link replay adds to them
========================== ===========================================================================

5.2.2 Credits and Flow Control
------------------------------

These tests check flow-control initialization, credit gating and the receiver's
overflow check. The tests of the group are listed below.

========================== ===========================================================================
Test                       Stimulus and check
========================== ===========================================================================
credit_example             Worked example: the 102nd request goes out, the 103rd waits for UpdateFC
credit_backpressure        Partners withhold credits under load
rx_overflow                A partner sends one TLP beyond the advertised credits
fc_init1_mismatch          Two InitFC1 with different values in FC_INIT1: the error is logged and
                           the first advertisement stays in force
fc_init_sets               Order of the InitFC1, InitFC2 and UpdateFC sets each port sends
credit_example_sources     One-DW reads from the seven drives to a host that advertises 0x66
                           non-posted header credits. Request 102 leaves and request 103 waits
                           for the UpdateFC
discard_credits            Port 0 receives malformed writes (Length 129 with 129 DWs, Length 0 with
                           8 DWs, Length 9 with 8 DWs on VC1), a read with a DW of payload and
                           prefixed writes, reads and completions on both VCs. Once idle, the port
                           offers exactly its initial advertisement of every type and VC, never
                           more at any cycle, and traffic of the type still flows
updatefc_limit_one         Three one-DW reads from port 3 to the host under UPDATEFC_LIMIT 2 and
                           then six times under 1. The non-posted header credits must be restored
                           at the partner within the limit plus 64 cycles of the host receiving
                           the last read. Random traffic on every port then runs under limit 1,
                           and every partner must see the full advertisement once it drains
========================== ===========================================================================

5.2.3 Data Link Layer and Replay
--------------------------------

These tests check LCRC and framing errors on receive, Nak and replay, and the
data link timers. The tests of the group are listed below.

========================== ===========================================================================
Test                       Stimulus and check
========================== ===========================================================================
lcrc_replay                Bad LCRC in both directions, Nak and replay; its seed 7 is the one on
                           which a TLP nullified on port 0 closed while the read engine held no
                           cell
replay_window              Throughput with the partner acknowledging 1 us late
replay_timeout_nak_held    One write from port 0 to port 5 with its first transmission and the copy
                           replayed after the Nak given a bad LCRC: one Nak, one delivery, a replay
                           on the timer, Replay Timer Timeout at bridge 5, NAK_RX up by 1 and REPLAY
                           by 2. With only the first transmission bad, REPLAY rises by 1 and no
                           timeout is logged
dll_limits                 Ack latency and replay timer limits at two settings each
rx_framing                 A DLLP slot marked on TLP lanes and a TLP started inside an open TLP,
                           each a Receiver Error, with the TLPs delivered
link_crc_standard          The worked examples of :doc:`interface` 3.3: the MWr with sequence
                           number 0 and LCRC DW 4CCFBC5C from port 0 is accepted without Nak or Bad
                           TLP and leaves port 1 with the same LCRC DW, and every InitFC1 for P on
                           VC0 of port 0 has the body 40100200 and the CRC lane 0000840D
hold_nullify_lcrc          Link Disable and then containment of bridge 5, 0 to 60 cycles after a
                           512-byte write from port 0 starts on the wire to a PHY that takes one
                           beat in five and keeps LinkUp high for 600 cycles after the hold. Each
                           hold must close the TLP with ``nullify`` set and the LCRC register over
                           the DWs the PHY took (:doc:`interface` 3.3), which the partner
                           discards silently
bytes_rx_accepted          Writes from port 3 to port 0, one round at a time: one with a bad LCRC
                           replayed after the Nak (68 and 36 bytes), one nullified and sent again
                           (20 and 136 bytes), and three replayed on the partner's timer as
                           duplicates (one with a 4-DW header, one with a digest). TLP_RX and
                           BYTES_RX of port 3 count only the accepted copy (:doc:`registers` 4.3),
                           NAK_TX rises by one per bad LCRC, the other counters of the port stay
                           unchanged, and each write leaves port 0 once
========================== ===========================================================================

5.2.4 Shared Buffer and Banks
-----------------------------

These tests check the header partitions, the cell reserves and the bank
matching under load. In the four bank tests every read that loses its bank
must do so in a write-priority cycle and on a bank that shows a free row
(:doc:`architecture` 1.3.2). The testbench takes a cycle as a write-priority
cycle when a bit of ``write_wait`` is set in it or a bit of ``fill_high`` was
set in the cycle before (5.1). The tests of the group are listed below.

========================== ===========================================================================
Test                       Stimulus and check
========================== ===========================================================================
hdr_partition              Reads from a drive to a host that withholds non-posted credits, with
                           posted writes from the same drive
linkdown_congestion        Link-down with queued writes holding reserve cells (R11), with credit
                           and cell conservation checks
bank_worst_rw              All eight ports write at link rate to rotating destinations, 512-byte
                           writes and then a 64 and 512-byte mix, so every ingress writes and every
                           egress reads each cycle. No port may count a write wait (WRITE_WAIT)
bank_near_full             Port 7's partner holds its credits while the other ports fill the shared
                           pool and part of their reserves (at least 4,096 cells), then the load of
                           bank_worst_rw runs on ports 0 to 6 and port 7 is released to drain.
                           Lost read cycles, the cycles after a fill flag and the largest spread
                           of free rows between banks are counted at the signals listed in 5.1 and
                           reported. No engine may lose more read cycles than the ports count in
                           WRITE_WAIT and the cycles after a fill flag together
                           (:doc:`interface` 3.6.6)
bank_tail_press            The fill of bank_near_full, then all eight ports start short and long
                           writes (1 to 128 DWs) in the same cycles for 4,000 cycles, so many
                           tail-creating writes meet in one matching. Lost read cycles and the
                           cycles after a fill flag are counted and reported
bank_held_fill             The host's and drive 2's partners stop their credits, every port fills
                           the shared pool, the host streams 512-byte completions to drive 6 at
                           link rate while the drives fill their reserves to the last cells, with
                           every PHY's beats on the same cycles; then all drains. Lost read cycles
                           and the spread of free rows are counted and checked as in bank_near_full
========================== ===========================================================================

The testbench saw no write-priority cycle in any run of bank_near_full,
bank_tail_press or bank_held_fill. The results of the simulator runs from the
four-state start (``make test``) and from a random start (``make regress``)
are given below as ranges over the two runs. Verilator was not run on this
version of the checks.

=============== ============= ========= ========== ============ ===============
Test            Read requests Lost read WRITE_WAIT Cycles after Largest spread
                              cycles    sum        a fill flag  of free rows
                                                                between banks
=============== ============= ========= ========== ============ ===============
bank_near_full  36,332 to     0         0          0            14 to 17
                38,109
bank_tail_press 15,507 to     0         0          0            Not reported
                15,676
bank_held_fill  17,874 to     0         0          0            20 to 25
                17,883
=============== ============= ========= ========== ============ ===============

The read wait itself is therefore exercised only by ``read_wait_bound`` and
``read_wait_rate`` of the buffer unit (5.3). In a copy of bank_near_full with
bit 3 of ``fill_high`` forced on for 120 cycles (seed 152, four-state start),
the reads lost 539 cycles, 77 of them on one engine, while no write waited,
and the checks passed. With every read grant forced low for two cycles
instead, the per-cycle check failed the run.

5.2.5 Ordering and Queues
-------------------------

These tests check the ordering rules, the queue manager and the posted barrier
of broadcast copies. The tests of the group are listed below.

========================== ===========================================================================
Test                       Stimulus and check
========================== ===========================================================================
order_retarget             64-byte writes with a read as every eighth TLP, from every port p to
                           port p+1 mod 8, so the ordering checks pick a new watched queue in
                           cycles with an enqueue to it
ido_order                  IDO completion from a drive behind its own posted write to the host
bcast_barrier              Broadcasts between posted writes from port 0 with slow downstream credits
bcast_fence                Writes from port 0 to every downstream port just before and after each
                           broadcast, one partner withholding posted credits, a link lost while
                           copies wait: copies follow the earlier writes and precede the later ones
order_wrap_read            A read from port 3 to port 5 waits for non-posted header credits while
                           10,000 one-DW writes from port 3 to port 5 pass it. Once the credits
                           return it leaves once, after every earlier write, and its completion
                           comes back. Port counters and the returned credits are checked
order_wrap_reads           As ``order_wrap_read``, with two more reads queued behind the held one
order_wrap_cpl             As ``order_wrap_reads``, with completions held by completion header
                           credits
order_wrap_stale           Reads queued behind a held read while 4,095, 3,968 and 3,840 writes
                           pass them, so that their barriers trail the retired count by 1, 128 and
                           256 modulo 4,096. No write is outstanding when the credits return, and
                           every read must leave
order_wrap_queued          As ``order_wrap_reads``, with the credits returned once 3,996 writes
                           have passed the reads behind the held one and about 400 are still to
                           come, so that those reads may be delayed until the writes outstanding
                           then have left. Every read must leave
order_pairs                Writes from port 3 to port 5, each with a read right behind it on the
                           link, while port 5's partner returns posted credits slowly
qm_enqueue_sweep           One more TLP sent from port 3 to port 5 0 to 23 cycles after a burst to
                           the same queue (one write, two writes, a 256-byte write or one read), so
                           that it is enqueued around the issue of the last TLP of the burst
qm_underrun_rewind         Long writes from port 3, paced at one beat in four, underrun at port 5
                           and are resent, each with a one-DW write behind it in its queue, while
                           ports 1 and 2 keep port 5 busy
qm_flush_sweep             Port 5's link falls 0 to 15 cycles after the first TLP of a stream of
                           writes and reads from port 3 reaches it, once for each delay. Writes
                           left behind are dropped and counted, reads are completed with UR
qm_contain_sweep           As ``qm_flush_sweep``, with containment of port 5 triggered by a
                           malformed write from its partner in place of the link-down, and
                           released once the flush is done
qm_all_ports_fetch         One-DW writes at line rate from every port to every other port in turn
bcast_then_read            Configuration reads and three broadcasts from port 0, then a read and a
                           completion to every downstream port, the copy arriving first at each
bcast_settle_full          Broadcasts behind a port short of posted credits, each first received
                           with a bad LCRC, so settle entries and copy queues fill. Copies leave
                           in fence order once credits return
========================== ===========================================================================

Every test from ``order_wrap_read`` to ``qm_contain_sweep`` ends with a probe
of the credit window of port 5's partner. While the partner holds back its
releases of one class, the switch must send exactly as many TLPs of that class
as the partner has header credits, so a credit lost or returned twice by the
credit gate is seen.

5.2.6 Egress and Cut-Through
----------------------------

These tests check the egress read engines, cut-through with early ends and
underruns, port arbitration and VC1 leaving and returning under traffic. The
tests of the group are listed below.

========================== ===========================================================================
Test                       Stimulus and check
========================== ===========================================================================
egress_linkdown_cut        Egress link-down while a TLP is cut through to it (R13)
lcrc_cut_through           LCRC failure of a TLP whose copy is already being sent on
ingress_linkdown_cut       Ingress link-down during cut-through
port_arb_weights           Port arbitration shares at equal and unequal weights
stream_1dw                 One-DW writes from port 0 to port 1 with the transmit queue never
                           empty, so the egress shows the issue rate of one queue
fanout_64b                 64-byte writes from port 0 to ports 1 to 7, each holding one posted
                           header credit until all seven raise their limits in one cycle. The
                           issue rate of every port is measured over a backlog that needs a fetch
                           for each issue
vc_leave_issue             VC1 of bridge 5 disabled and enabled again under traffic on both VCs
                           from ports 0 to 2. VC0 goes on, nothing leaves on VC1 meanwhile, held
                           entries leave once VC1 is initialized again, and exactly the two VC1
                           posted header credits of the partner are used
vc_leave_issue_s3008       vc_leave_issue on seed 3008, where a TC7 write to port 5 has its first
                           beat six cycles before the configuration write that clears VC1 Enable
                           and its last beat after it, so it is held on VC1 until VC1 returns
egress_short_list          512-byte writes from port 1 that end early, nullified or with a bad
                           LCRC, each with a write behind it, cut through to port 4. No DW past the
                           written count carries data, and each write is delivered once
vc_leave_walk              VC1 disabled on bridges 5 and 3, six times, while five sources keep
                           512-byte VC1 writes and VC0 writes queued for the port and its PHY runs at
                           half rate or holds ready low, so at least four VC1 writes are held in the
                           read engine. Nothing leaves on VC1 while it is disabled, VC0 goes on, and
                           after VC1 is initialized again exactly the credited VC1 writes are sent
queue_issue_rate           96 one-DW and then 96 64-byte writes from port 0 queued for port 1 under
                           held posted credits and released at once. The TLP starts at the partner are
                           spaced by at most the larger of five cycles and the TLP's link time, with
                           one cycle of margin
underrun_backlog           One-DW writes from port 1 queued for port 2 under held credits and streamed
                           after the release, while writes of 256 to 512 bytes from port 3 pause in
                           one of their last four beats and underrun, half the rounds with ports 1 and
                           4 draining backlogs to every port. Each TLP is delivered once and in order,
                           and a nullified copy carries a payload prefix and zeros
short_list_chase           512-byte writes from port 1 to port 4 ended, nullified or with a bad LCRC,
                           in cells 1, 3, 5, 7, 12 and 15, each with the next TLPs back to back,
                           while the source pauses, a write from port 2 goes ahead or the PHY of
                           port 4 holds ready low. No DW past the written count carries data
lcrc_cell_edge             A bad-LCRC write from port 1 to port 4 cut after 19 DWs and a nullified one
                           cut after 22 DWs behind two short writes from port 2, then writes cut one
                           DW before, at and after the end of every payload cell, with a bad LCRC and
                           nullified, each followed by writes to ports 4 and 6. Every write is
                           delivered once and intact, and the credits are restored
short_list_pair            Two to four writes from port 1 ended early in cells 1 to 15, back to back,
                           the first to port 4 behind twelve 512-byte writes from port 2 while the
                           PHY of port 4 holds ready low and then leaves gaps, so the first is
                           chased only after the later ones have closed. No DW past the written
                           count carries data, every whole write is delivered once, and at least
                           one round must hold the first short write that long
rewind_fetch               A backlog of one-DW writes from port 1 on both VCs drains to port 2 and
                           to a sweep of other ports, so port 2's queues wait for the link store,
                           while a 64-DW write from port 3 to port 2 pauses near its end and
                           underruns. The rewind reaches a queue whose candidate still waits for
                           its link store read, also in the cycle of the answer
========================== ===========================================================================

5.2.7 Errors and Containment
----------------------------

These tests check AER, error messages and Downstream Port Containment.
``malformed`` is placed here because a malformed TLP is an error of its ingress
port. The tests of the group are listed below.

========================== ===========================================================================
Test                       Stimulus and check
========================== ===========================================================================
malformed                  Malformed TLPs of every kind dropped, poisoned TLPs forwarded
aer_classes                Every AER error class injected once at its port, with status, severity,
                           first error pointer and header log
aer_back_to_back           Two errors of a class while the first is unread
err_messages               ERR messages under every combination of the reporting enables, and
                           messages from below with Bridge Control SERR# Enable clear, then set in
                           their bridge and bridge 0
dpc_contain                DPC by each cause with traffic in flight to and from the port, UR and
                           CA completions of flushed requests, release and relink
random_mix_err             Random traffic with error injection and DPC events
aer_axi_writes             AER status bits through the management window
dpc_own_error_msg          The errors that trigger containment send no ERR_FATAL or ERR_NONFATAL,
                           for each Trigger Enable, with two errors back to back and LinkUp falling
                           one cycle after a TLP ends
err_fwd_full               ERR_COR messages from port 3 while port 0 has no posted credits. The
                           forwarding queue fills, later messages are dropped and counted, and the
                           kept ones leave in arrival order once credits return
dpc_release_wait           DPC release while 512-byte writes from four ports still reach the
                           contained port. Trigger Status reads 0, and containment ends while the
                           writes go on, within the wait bound of :doc:`interface` 3.7 for the old
                           writes held at the release. The port then relinks and carries traffic
empty_port_stream          One-DW writes stream to ports 5 and 4 while each is contained and
                           released, and later loses LinkUp. The release and the end of the wait
                           after the fall are held to the bound of :doc:`interface` 3.7 for the
                           old writes still held
err_serr_both              ERR_COR, ERR_NONFATAL and ERR_FATAL from ports 2 and 6 with DPC off, under
                           the four settings of Bridge Control SERR# Enable of their bridge and
                           bridge 0. Forwarded only with both set, otherwise counted in
                           INT_ERR_FWD_DROP
err_cor_upstream_down      60 ERR_COR from port 4, each with its own requester ID, forwarded with
                           Bridge Control SERR# Enable set on bridges 4 and 0, then LinkUp of port
                           0 falls 20 to 200 cycles after the last is sent, in seven rounds with
                           free posted credits at port 0 and seven with four slowly returned
                           ones. No assertion may fire, no message may leave twice, and the
                           messages forwarded and counted in INT_UP_DROP and INT_ERR_FWD_DROP
                           must make up the 60, less at most 16 lost in the transmit path of
                           port 0 (:doc:`interface` 3.6.5)
hdr_log_prefix             Prefixed TLPs at ports 0 and 4: a write with a 3-DW and a 4-DW header, a
                           read, a message, a completion, two prefixes, a digest behind the prefix,
                           a wrong Length and a TC on VC1. Each logs one Malformed TLP with the
                           first four DWs received in the Header Log, counts in TLP_RX and
                           BYTES_RX, and returns the credits of the TLP behind the prefix
========================== ===========================================================================

5.2.8 Interrupts, Hot-Plug and Messages
---------------------------------------

These tests check the hot-plug slots, MSI, INTx aggregation and the internal
function's messages. The tests of the group are listed below.

========================== ===========================================================================
Test                       Stimulus and check
========================== ===========================================================================
hp_slot_events             Every slot event with its status bit, MSI or INTx and clearing
hp_power                   Power good late, never and lost, power fault while powering, a card
                           pulled while powering, a second command while powering
hp_surprise_removal        Card pulled under traffic, with and without DPC
msi_mask                   Slot and MSI registers, masking, pending bits and the no-second-message
                           rule
intx_swizzle               Every wire of every port, three ports on one upstream wire in every order,
                           link-down in between
pme_turn_off               PME_Turn_Off with all links up, one down, and one going down before its
                           PME_TO_Ack
random_mix_irq             Random traffic with slot events, INTx and status clears
random_mix_irq_s*          ``random_mix_irq`` on further seeds, each of which once found a fault
msg_table                  Every row of the internal function's message table, with its counter
msg_unsupported_log        Messages of the last row of the message table from ports 0 and 7, and
                           messages that routing refuses, each logged once as an Unsupported
                           Request with its header and never advisory, then reported by severity
                           and containing port 7. The first two rows log nothing
msg_table_ur               About 125 messages from ports 0, 2 and 5 over every row and routing of
                           the message table, codes of no row and TCs other than 0, with every
                           internal counter and the AER registers of the arrival bridge, then
                           under the reporting enables, a fatal severity, a mask and each DPC
                           Trigger Enable
msg_id_bus_write           A message routed by ID from port 0 to the internal bus 2, and one to bus
                           0x30, against a management write that moves the internal bus to 0x30
                           2 to 16 cycles after the message's first beat. Each is logged exactly
                           once, with one ERR_NONFATAL
intx_busy                  Four upstream INTx wires rise and fall while port 0 has no posted
                           credits. Changes meet held messages, and every change leaves in order
msi_busy                   MSIs of four bridges fill the message queue, and a fifth bridge's level
                           falls and rises while its MSI is held. The Pending Bit is set and both
                           MSIs leave in order
========================== ===========================================================================

5.2.9 Resets and Link Events
----------------------------

These tests check core and Secondary Bus Resets, Link Disable and link-down and
link-up in mid-traffic. The tests of the group are listed below.

========================== ===========================================================================
Test                       Stimulus and check
========================== ===========================================================================
reset_traffic              Core reset in mid-traffic, an AXI access in the first cycle after it
upstream_linkdown          Port 0 link-down, ``link_disable_o`` on ports 1 to 7, links recover
upstream_linkdown_flight   Port 0 link-down with completions in flight (R14)
reset_first_access         Core reset four times in mid-traffic, AXI accesses 0 to 3 cycles after
                           reset ends beside the first configuration request
sbr_downstream             Secondary Bus Reset of bridge 4 in mid-traffic, the first write after it
sbr_upstream               Secondary Bus Reset of bridge 0 in mid-traffic, the first write after it
link_disable_traffic       Link Disable of bridge 5 in mid-traffic, no Surprise Down logged
relink_queued              Link lost and regained quickly on a congested port 3, then on port 0:
                           queued TLPs dropped and counted or completed with UR, none sent after
                           the relink
switch_tlp_drops           Switch-generated messages and completions waiting when port 0 and port 5
                           lose their links (INT_UP_DROP, INT_CPL_DROP)
linkup_traffic             Writes, reads and completions from port 0 streamed to port 4 across four
                           link-downs and link-ups, each sent in order or counted, reads answered
tx_start_held              The PHY of port 3 holds ready low from an offered TLP start and drops
                           LinkUp, four times with different down and hold times. The start is
                           withdrawn without a take, no TLP of the old link is offered on the new
                           one, and traffic flows again
========================== ===========================================================================

5.2.10 Traffic Figures
----------------------

These tests measure throughput and latency and run the random mixes. The tests
of the group are listed below.

========================== ===========================================================================
Test                       Stimulus and check
========================== ===========================================================================
throughput                 256-byte writes from every port p to port p+1 mod 8, 20,000 cycles
latency                    Zero-load latency from the first ingress beat to the first egress beat,
                           for payloads of 4, 64, 256 and 512 bytes
latency_digest             The same measurement for writes with a digest, which are stored and
                           forwarded
throughput_64b             64-byte writes from every port p to port p+1 mod 8, figure only
lcrc_throughput            Throughput with one TLP in 1,000 given a bad LCRC on every port
small_write_flood          One-beat writes at line rate on every port
random_mix                 Random reads, writes and completions on all ports, two seeds
fanin_512                  512-byte writes from seven sources to port 3, then to port 0, each
                           delivered once and in source order, egress beat use printed
========================== ===========================================================================

5.3 Unit Tests
==============

The data link layers and the shared buffer, the hardest units, have
testbenches of their own in ``dv/unit/dll`` and ``dv/unit/buf``, each with a
README that maps its tests to the cases it covers. Among them,
``rw_every_cycle`` of the buffer writes a cell from each of eight sources every
cycle while the eight read engines re-read held cells on eight distinct banks,
and no write may wait and no read be refused. ``match_worst``,
``banks_nine_full`` and ``fill_and_drain`` put the write matching under its
worst cases: eight reads and eight tail-creating writes a cycle, nine banks
full with the open banks holding other ports' tails, and a buffer filled to
the last row of every bank. ``read_wait_bound`` fills every bank except one,
two, three or eight of them, which the engines read in every cycle while the
sources write, and its assertions check when a read loses its bank and the
bound of :doc:`architecture` 1.3.2. With eight such banks each read lost 79 of
160 cycles and never two in a row. With one such bank and eight writes refused
together a read lost 8 cycles in a row, a case outside the bound (seed 1 in
the simulator and in Verilator, ``make test``). ``read_wait_rate`` holds the
state with eight such banks for 1,200 cycles while every source writes 16-cell
TLPs at the cell rate of an x4 Gen4 link (788 of 1,440 cycles, or 741 for
512-byte payloads), and the engines read them through and free them. Before
the fill flag of :doc:`architecture` 1.3 it failed, with ``cell_fifo_room``
firing on all eight ingresses 64 cycles into the state at the higher rate and
206 at the lower. With the fill flag its four runs pass in the simulator and
in Verilator. A read then lost at most 4 cycles in a row and at most 10 of any
16, and no write was more than one cell overdue (seed 1, ``make test``). The
one-read one-write RAM wrapper is checked against a behavioural array in
``dv/unit/ram``, and the bus-functional models are checked back to back by
``dv/bfm/tb_bfm_loop.sv``.

5.4 Root-Complex Test
=====================

One test puts the root complex model of cocotbext-pcie 0.2.16 on port 0 and two
of its memory endpoints on ports 2 and 5. It runs in the simulator through
cocotb 2.1 and is listed in ``dv/cocotb/tests.list``. The root complex and the
endpoints keep their own data link layers (sequence numbers, Ack and flow
control). A thin adapter in ``dv/cocotb/gsw_phy_link.py`` frames their packets
onto the beat interface of :doc:`interface` 3.3 with the Base Specification's
LCRC and DLLP CRC, and parses the beats the switch sends back, so the switch's
own data link layer is never bypassed. The harness ``dv/cocotb/tb_cocotb.sv``
paces transmit ready at about the x4 Gen4 rate and takes LinkUp low while
``link_disable_o`` is asserted.

The root complex enumerates the switch and both endpoints, assigns bus numbers
and windows, and enables the endpoints and the bridges above them. The test
then checks the data of the transfers below.

=============================== ====================================================
Transfer                        Check
=============================== ====================================================
Root complex to each endpoint   Writes and reads of 4 to 1,024 bytes in the 32-bit
                                window and the 64-bit prefetchable window, read back
                                and compared with the endpoint's memory
Endpoint to host memory         512-byte write and read by each endpoint
Endpoint to endpoint            256-byte write and read in each direction
=============================== ====================================================

The models' own checks (sequence numbers, duplicates, flow control) stay on,
and the adapter fails the test on any TLP with a bad LCRC or DLLP with a bad
CRC.

5.5 Planted Faults
==================

``dv/mutants/table.tsv`` lists one-line faults planted in the RTL on purpose,
as test bugs. Each is applied to a copy of the RTL, never to the product, and
run against the test named in its row. ``dv/mutants/draw.sh`` draws the lines
with shuf, half of them in control logic, and picks each fault from a fixed list
of operators. A unit's faults are drawn once its own tests pass and its lines
are final, with one fixed seed per unit, and a row leaves the table only if it
no longer builds or its line is gone. ``make mutants`` runs the rows of the
units listed in ``dv/mutants/units.txt``. A fault is killed when its test fails
on a check, an assertion or the cycle watchdog. A build error or a time-out is
no kill.

All rows run from one shared copy of the RTL. ``dv/mutants/share.py`` rewrites
the line of each row as a selection between its old and its new text under
``gsw_mutant_pkg::fault`` (``dv/mutants/gsw_mutant_pkg.sv``), which a run sets
with ``+MUTANT=<id>``. Each testbench is therefore compiled once into the
simulator's cache and serves every row that runs on it, and without the
plusarg the copy behaves as the RTL. The selection is placed around the whole
right-hand side of an assignment, around the whole condition of an ``if``, or
around one comparison or one operand of a longer statement. A line that fits
none of these forms, or a second row on one line, gets a copy of its own. Rows
start with the longest test, ``MUTANT_JOBS`` at a time (the cores that make may
use divided by twice ``SIM_CORES``, because CI runs them beside ``make test``),
and each run stops at its first error. The CPU seconds of every run, including
its compile where it made one, are written to ``cpu.tsv`` in the output folder.

A fault that survives gets a directed test of its own in the file of its
feature group (5.2), a proof that it changes no output, or a waiver
with a reason in ``dv/mutants/waivers.tsv`` (two at most). The proof,
``dv/mutants/prove.sh``, reads the module as written and with the fault, matches
the nets of the same name except those listed for the row in
``dv/mutants/proofs.tsv``, and proves every match and output equal by induction
over four cycles. Such a row names ``proof`` as its test. A fault whose effect
is masked by the logic around its module is proved in the enclosing module
that its row names, with the submodules that the row lists kept closed. A
closed submodule is matched as a whole instance, so its logic is the same on
both sides and only its inputs are proved.

The faults and their outcome are listed below (``make mutants``).
One buffer row left the table because its line is gone, and one more buffer
row was drawn in its place. That fault (row 31) is waived, because it only
shifts the bank ranking's sorting phase by a cycle, and the waiver it needed was
freed by proving the reset value of the DLLP enable (row 5) equivalent in the
port. Three error rows (22 to 24) left the table when the configuration write
merge moved into the control package, because their lines were in the removed
copies, and rows 32 to 34 were drawn for the error unit in their place. Row 25
follows its line. Rows 35 to 45 were drawn later, each on the new logic of a
fix, and the rows whose lines moved with later changes follow their lines with
the same fault.

============ ======= ================= ================ ======== ======== ========
Unit         Drawn   Killed, own test  Killed, other    Proved   Waived   Survived
============ ======= ================= ================ ======== ======== ========
dl_rx        3       2                 0                0        1        0
dl_tx        3       2                 0                1        0        0
buffer       4       2                 1                0        1        0
interrupts   4       2                 1                1        0        0
config       3       1                 2                0        0        0
link         4       1                 3                0        0        0
transaction  3       2                 1                0        0        0
errors       4       0                 4                0        0        0
queues       3       2                 1                0        0        0
egress       7       1                 6                0        0        0
Total        38      15                19               2        2        0
============ ======= ================= ================ ======== ======== ========

The units run against these tests of their own: ``random_mix_irq``
(interrupts), ``axi_access`` (config), ``random_mix_err`` (link, transaction
and errors) and ``random_mix`` (queues and egress). The faults that survived
them are covered as listed below.

================================ ================= ===================================
Fault                            Covered by        Reason it survived
================================ ================= ===================================
Slot DL_Active decode inverted   proof             The decode and its registered copy
                                                   are inverted together, so the Data
                                                   Link Layer State Changed event is
                                                   unchanged
DLLP enable set in reset         proof             The Ack scheduler and the link
                                                   control offer no DLLP in reset or in
                                                   the cycle after it, and the enable is
                                                   loaded from the link state after that
VC1 negotiation pending forced   vc_negotiation    The scoreboard leaves the bit
                                                   unchecked because it follows the
                                                   link
InitFC set counted too early     fc_init_sets      The partner takes InitFC2 values in
                                                   its own FC_INIT1, so a short InitFC1
                                                   set goes unnoticed
TC sent on VC1 while VC1 is off  vc_tc_map         With VC1 disabled and its TC map
                                                   clear the fault changes nothing, and
                                                   the unit's test never enables VC1
Unexpected Completion not        aer_classes       The unit's test injects no
advisory                                           Unexpected Completion
ERR messages from below dropped  err_fwd_full      The unit's test sends no ERR
                                                   message from a downstream port
================================ ================= ===================================

``acs_ctl_writes`` and ``aer_axi_writes`` were written for two error faults
that have since left the table (ACS Control set by other writes, and AER
status cleared through AXI). Both tests stay in the suite, and so does
``err_messages``, which was written for row 34 and kills it too.

``fc_init_sets`` watches the DLLPs that each port transmits, through three
link-downs of every downstream port. Each VC must send InitFC1 of all three
types before its first InitFC2, and InitFC2 of all three types before its first
UpdateFC.

Seven rows whose test killed them only late in a long run were moved to a
shorter test, each shown to kill its fault in the shared copy. They are listed
below with the CPU seconds of the killing run and the simulated time of the
kill in microseconds, each as the earlier and the present figure. The earlier figures were
measured on a copy of the row's own, run from a cached compile outside make,
and the present ones are those of ``make mutants`` (``cpu.tsv`` and the run's
log). The CPU figures were taken on an eight-core machine loaded by other runs
and vary with that load, as row 37 shows. The simulated time does not.

===== ============================= ================ ================ ============ ============
Row   Fault                         Earlier test     Present test     CPU s        Killed at
===== ============================= ================ ================ ============ ============
13    Slot Control bit 11 read as   random_mix_irq   hp_power         44.3, 35.9   17.5, 16.3
      one
14    Command bit 0 read as one     axi_access       enum_config      32.8, 7.5    24.0, 5.1
25    Containment never released    random_mix_err   smoke            106.9, 14.3  612.5, 8.9
28    Internal TLPs never sent      random_mix       smoke            132.4, 35.0  749.7, 27.0
29    Cell beat sent from an empty  random_mix       smoke            83.9, 11.7   496.6, 7.4
      data FIFO
34    ERR messages from below       err_messages     err_fwd_full     63.5, 29.6   168.6, 17.0
      dropped
37    DPC writes taken only in      random_mix_err   dpc_contain      54.6, 56.6   115.0, 53.9
      hot reset
===== ============================= ================ ================ ============ ============

Every row that kept its test was killed at the same simulated time in the
shared copy as in a copy of its own, and faults 1 and 31 survived as before.
The cost of the whole set is given below. The earlier form made a copy and a
compile for every row and ran the earlier tests. Its figure is the sum of the
same per-row measurements over all 36 rows, with each compile measured alone
(27 compiles of ``tb_top`` took 230.5 of its seconds). The present figure is
the sum of ``cpu.tsv`` from one ``make mutants`` with three jobs on six cores.

================================== ================ ================
Rows run in the simulator (36)     Earlier form     Present form
================================== ================ ================
Compiles                           233.5 CPU s      in the runs
Runs                               950.4 CPU s      599.9 CPU s
Total                              1,183.9 CPU s    599.9 CPU s
================================== ================ ================

The two proofs took 36.2 CPU seconds more, and the whole ``make mutants``
took 636.8 CPU seconds and 12.0 minutes on six cores of the loaded machine. A
run restricted to two cores was not made.

5.6 Formal Proofs
=================

Ordering, cell ownership, credit limits and arbitration progress are proved
with SymbiYosys. A harness in ``dv/formal`` holds one unit, drives its inputs
freely within the rules of its interface and checks the properties in every
cycle after reset. Each property is written once as an expression. The prover
takes it as an immediate assertion, and ``dv/formal/gsw_fv_bind.sv`` binds the
same properties into every instance of the unit in the top-level testbench as
concurrent assertions, where the interface rules are asserted too.
``make formal`` runs every proof, with a quarter as many at once as there are
cores (at least one), and writes ``build/results/formal.txt``. A proof passes only when it is complete, so an
undecided proof fails.

The proofs are listed below. Every proof that passes is full (it holds in
every reachable state) and none is bounded. The figure after k-induction is
the depth that the induction is run to. An undecided proof fails and is listed
in the known issues, and it runs with the shorter limit of
``FORMAL_KNOWN_TIMEOUT`` (600 s) instead of ``FORMAL_TIMEOUT`` (2,400 s).

===================== ======================== ============================================ ================ ==========
Proof                 Unit and size            Property                                     Engine           Result
===================== ======================== ============================================ ================ ==========
formal.fifo           ``gsw_fifo``, depth 3,   Count and flags follow pushes and pops, and  abc pdr          Full
                      3-bit data               a tracked entry leaves in order with its
                                               data, so nothing is lost or duplicated
formal.rr_arb         ``gsw_rr_arb``,          One grant, to a requester, whenever one      abc pdr          Full
                      5 inputs                 requests. A held request is granted by its
                                               fifth round
formal.wrr_arb        ``gsw_wrr_arb``,         As for ``gsw_rr_arb``, with a held request   abc pdr          Full
                      3 inputs, 2-bit weights  granted by its ninth round
formal.fc_gate        ``gsw_fc_gate``, full    The credits left equal the limit of the      smtbmc yices,    Full
                      size                     cycle before minus Credits Consumed minus    k-induction 4
                                               the TLP in the issue stage. A check passes
                                               exactly under the modular rule, infinite
                                               credits never block, and returns of an
                                               earlier link are ignored
formal.fc_gate_limit  ``gsw_fc_gate``, full    No consume passes the Credit Limit, taken    smtbmc yices,    Full
                      size                     modulo the field, and a check passes exactly k-induction 4
                                               when the credits are there, counted in wide
                                               arithmetic, also with exactly half the field
                                               outstanding
formal.buf_free,      ``gsw_buf_free``, banks  A taken row is never held already. Every     smtbmc bitwuzla, Full
formal.buf_free_b13   0 and 13 of 512 rows, 2  cell is in exactly one of the return stage,  k-induction 1
                      return ports             the free map, the window, the prefetch slots
                                               and the held cells, a returned row is found
                                               again, and a bank with a free row shows one.
                                               The row map is checked at one row that the
                                               prover chooses freely and holds, so the
                                               proof covers every row
formal.qm_order,      ``gsw_qm_order``, full   While a posted request is outstanding, a     smtbmc yices,    Full
formal.qm_order_ds,   size, queues (0, 8, VC1) later request or completion of the same      k-induction 1
formal.qm_order_copy  (5, 2, VC0) and          source, destination and VC never finds its
                      (0, 3, VC0)              barrier met, and ID-based Ordering never
                                               lets it pass a request with its own ID. On
                                               (0, 3, VC0) broadcast copies count as
                                               posted requests
formal.qm_barrier     ``gsw_qm``, full size,   A waiting request or completion candidate    smtbmc yices,    Full
                      queues (3, 6, VC0)       whose barrier is met is still met in the     k-induction 2
                                               next cycle. A request that becomes its
                                               queue's candidate at its enqueue behind an
                                               outstanding posted request keeps its barrier
                                               and is judged unmet
formal.replay         ``gsw_replay``, full     A purge moves the head to the end of exactly smtbmc bitwuzla, Full
                      size, at most three TLPs the acknowledged TLP. The write, start, tail k-induction 1
                      unacknowledged           and head pointers and the room follow a
                                               reference store, and the end index holds
                                               the end of every stored TLP
===================== ======================== ============================================ ================ ==========

The banks of the free list and the queues of the ordering counts are copies of
one generate body, so two of each are proved, and a third queue of the counts
is proved because port 0's queues on VC0 also count broadcast copies.

In formal.qm_barrier a barrier is judged against the retired and the enqueue
counts, as :doc:`architecture` 1.5 specifies. The proof watches one engine of
the whole queue manager and follows a request only while it stays the
candidate it became at its enqueue. The link store's read data and grants are
left free, so the other engines drop out and a fetched entry may hold any
value. Nothing bounds the number of posted requests that pass a waiting
candidate. In simulation the first property is
checked for every request and completion queue of every engine, and the second
for a queue picked at random each time the tracked requests are gone.

formal.replay compares the store with a reference that keeps the end of each
stored TLP by sequence number. Its window of three unacknowledged TLPs is what
keeps the proof small. The pointers never read the replay RAM or the
realigner, so the RAM's read data and the replay busy flag are left free. In
simulation the same properties run with the window open to 4,095 TLPs on the
store of every port, and the index is checked for the two oldest stored TLPs.

The proofs assume the interface rules below, which the bound properties assert
in simulation.

================ ================================================================================
Unit             Rule
================ ================================================================================
``gsw_fc_gate``  A consume follows a passed check of the same VC, type and size by one cycle, on a
                 ready VC, unless the scheduler drops the check (``advance_i`` low). The
                 Credit Limit stays within half the field ahead of Credits Consumed and only moves
                 forward while the VC is up. Infinite credits hold for the life of the link. A
                 return names a TLP consumed on the same link, before the VC's second link-down.
``gsw_buf_free`` Only the row offered in the cycle before is taken. Only a held cell is returned,
                 and at most once a cycle.
``gsw_qm_order`` A posted removal follows its enqueue and removals of a queue keep its order. A
                 source has at most 256 posted requests outstanding to one destination and VC,
                 and port 0 at most 264 with the copies of broadcasts to a downstream port. A
                 copy settles only with a posted request of port 0 to its port outstanding.
``gsw_qm``       As for ``gsw_qm_order``.
``gsw_replay``   Beats come as whole TLPs of the stored length given at the start (4 to 134 DWs),
                 numbered in order from 0 after a flush. A TLP starts only with room for it and
                 outside a replay. An acknowledgement names a stored TLP later than the last
                 one acknowledged. A replay starts only between TLPs, with no purge in progress.
================ ================================================================================

5.7 Coverage
============

Line and branch coverage of the RTL is measured in Verilator over the unit and
top-level tests of ``make test``. The Verilator build of every testbench is
instrumented for lines, branches and cover points, and every Verilator run
writes a coverage file of its own. ``make coverage`` merges these files with
verilator_coverage and grades each file under ``rtl/`` from the merged data.
The simulator counts no coverage, so its runs and the root-complex test add
none. The top-level runs in Verilator start from a random state.

A line is covered when a statement block that spans it has run. A branch is
one outcome of an ``if``, an ``else``, a ``case`` item or a conditional
operator. Points are summed over instances and testbenches. The cover points
of the test plan are the ``GSW_COVER`` points of the RTL, and a point that no
build holds counts as missed. The testbench declares no cover points.

The cover points that the regular traffic leaves unhit are reached by the
directed tests below, each of which also checks the outcome of its case.

============================== ============== ==================================
Cover point                    Module         Test
============================== ============== ==================================
settle_full_hold               gsw_int_drain  bcast_settle_full
acs_redirect_on                gsw_acs        acs_redirect_both
dpc_release_waits              gsw_dpc        dpc_release_wait
err_msg_fwd_full_drop          gsw_err_msg    err_fwd_full
cover_busy                     gsw_intx       intx_busy
cover_send_while_busy          gsw_msi        msi_busy
cover_b_stall, cover_r_stall   gsw_mgmt_axi   axi_stall
c_nak_over_ack                 gsw_ack_sched  rx_nak_over_ack
c_nested_start                 gsw_dl_rx      rx_nested_start, rx_framing
c_dllp_clash                   gsw_dl_rx      rx_dllp_clash, rx_framing
answer_at_rewind               gsw_qm_queues  rewind_fetch
rewind_of_waiting              gsw_qm_queues  rewind_fetch
============================== ============== ==================================

Code is excluded only where it never runs in operation, such as a constant
function evaluated at elaboration. The exclusions are listed in
``dv/coverage/exclusions.txt``, each with the text of its first and last line
and its reason. An exclusion that matches no line fails the check. Note that
Verilator places the counter of a ``case`` item or branch after its
``return``, so a function that returns from inside a branch shows that branch
as missed. Such branches stay in the count.

The targets and the results are given below (``make coverage``).

============== ================ =====================
Check          Target           Measured
============== ================ =====================
Lines          at least 90%     97.6% of 5,146
Branches       at least 90%     94.8% of 1,757
Cover points   every one hit    77 of 77
============== ================ =====================

These figures are from the last ``.ci/run`` on this tree, which merged all 176
Verilator runs.

A run without its coverage file, a merge that fails or a line of the merged
file that cannot be read fails the check as well. The table per file and the
list of missed lines and branches are written to ``build/coverage``.

5.8 Runs Outside CI
===================

``make test`` in CI and ``make regress`` outside it use the same run script,
test lists and known issues, print the same verdict lines and end with the
same closing line. The runs of each are given below. A further seed is a line
whose ``+TEST`` an earlier line of the same testbench already runs (for
example ``random_mix_irq_s1002``).

=============================== ======================== ======================
Runs                            ``make test`` (CI)       ``make regress``
=============================== ======================== ======================
Simulator, four-state start     every line but further   every line
                                seeds
Simulator, random start state   none                     every top-level line
Verilator                       every line               every line
Root-complex test               yes                      yes
=============================== ======================== ======================

In Verilator the top-level testbench is built with ``GSW_RANDOM_INIT`` and
every variable without an initial value starts from a value drawn from the
run's seed, so each
top-level test runs from a random start state in CI as well. The unit
testbenches start from zero there. CI leaves the simulator's random-start
runs and further seeds to ``make regress`` because of its time on a two-core
machine. A random-start run compiles the testbench anew, where the four-state
runs of a testbench share one compile, and the further seeds still run in
Verilator in CI.

``.ci/run`` on a clean clone of this tree with an empty HOME, on eight cores,
took 19.4 minutes and ended with 421 passed and 0 failed, with
``latency_digest`` failing in both runs as a listed known issue. The Verilator
build of the top-level testbench took 4.6 minutes of it. On two cores
(``taskset -c 0,1``) ``.ci/run`` last ran on an earlier tree, where it took
92 minutes and 12 runs stopped at once while the build disk was full (known
issue ``ci-time``). The two-core time of this tree has not been measured.

``make pnr`` laid out every unit of the port and buffer-and-queue slices in
one call on the RTL of this tree, timed each at both corners, proved each
routed netlist equal to its RTL, and then ran ``make gate``, which passed for
all three slices. ``make synth`` was not run on this tree. Its figures come
from the synthesis step of ``make gate``, which builds every slice as ``make
synth`` does. The logic of the slices outside the listed units is not laid out
(``make pnr-glue`` counts it, and was run on this tree). ``make regress`` was
not run on this tree. None of these runs is part of ``.ci/run``.
