.. ============================================================================
.. verification.rst : testbench, test plan and planted faults
.. ============================================================================

==============
5 Verification
==============

The switch is verified by a module-based SystemVerilog testbench written from
this specification by engineers who did not read the RTL. Expected values come
from a transaction-level reference model, from the link-partner models and
from the specification, never from the design. Every test runs in the simulator
with assertions on, top-level tests from a four-state start and from a random
start state, and every unit and top-level test also runs in Verilator.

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
                           TLPs and link-down
Link partner               Own data link layer (sequence numbers, LCRC, replay, Ack and Nak),
                           FC init, finite, infinite or worked-example credits, a transmit
                           credit gate and UpdateFC back to the switch
AXI4-Lite model            Reads and writes with optional valid and ready delays
Reference model            Bridge registers as software programs them, routing, Type 1 to
                           Type 0 conversion, TC to VC, malformed and Unsupported Request
                           rules and the switch's own completions
Scoreboard                 Per egress port: contents, exactly-once delivery and the ordering
                           rules of :doc:`interface` 3.6.4
Link checker               LCRC, sequence numbers and the partner's credit limits on every
                           transmitted TLP
Watchdog                   Fails a test after a bound of cycles
========================== ==================================================================

A test ends with the line ``RESULT: PASS name`` or ``RESULT: FAIL name``, and a
target test also prints a ``FIGURE:`` line with its measured value.

5.2 Top-Level Tests
===================

The tests are listed in ``dv/tests/tests.list`` with their seeds. They are
described below.

========================== ===========================================================================
Test                       Stimulus and check
========================== ===========================================================================
smoke                      Links up on all ports, minimal enumeration, one write from port 0
enum_config                Enumeration of the eight bridges by configuration requests, reads back
malformed                  Malformed TLPs of every kind dropped, poisoned TLPs forwarded
mem_write                  Writes of 1 to 128 DW in permutations, many to one and drive to drive
mem_read                   Reads host to drives, drives to host and drive to drive, completions
unsupported                Unclaimed addresses, absent devices, broadcast after writes
credit_example             Worked example: the 102nd request goes out, the 103rd waits for UpdateFC
credit_backpressure        Partners withhold credits under load
lcrc_replay                Bad LCRC in both directions, Nak and replay
reset_traffic              Core reset in mid-traffic, an AXI access in the first cycle after it
axi_access                 Register reads and writes, strobes, SLVERR, a write meeting a
                           configuration write on one register
throughput                 256-byte writes from every port p to port p+1 mod 8, 20,000 cycles
latency                    Zero-load latency from the first ingress beat to the first egress beat,
                           for payloads of 4, 64, 256 and 512 bytes
throughput_64b             64-byte writes from every port p to port p+1 mod 8, figure only
lcrc_throughput            Throughput with one TLP in 1,000 given a bad LCRC on every port
hdr_partition              Reads from a drive to a host that withholds non-posted credits, with
                           posted writes from the same drive
upstream_linkdown          Port 0 link-down, ``link_disable_o`` on ports 1 to 7, links recover
vc1_cpl512                 512-byte completions on VC1
ido_order                  IDO completion from a drive behind its own posted write to the host
small_write_flood          One-beat writes at line rate on every port
replay_window              Throughput with the partner acknowledging 1 us late
vc1_enable_load            VC1 enabled by configuration writes under VC0 load
random_mix                 Random reads, writes and completions on all ports, two seeds
aer_classes                Every AER error class injected once at its port, with status, severity,
                           first error pointer and header log
aer_back_to_back           Two errors of a class while the first is unread
err_messages               ERR messages under every combination of the reporting enables, and
                           messages from below with Bridge Control SERR# Enable clear and set
dpc_contain                DPC by each cause with traffic in flight to and from the port, UR and
                           CA completions of flushed requests, release and relink
acs_checks                 Source validation, translation blocking, request and completion
                           redirect and upstream forwarding
ecrc_digest                TD and digest kept for 3-DW and 4-DW headers with and without data,
                           also after Type 1 to Type 0 conversion
rx_overflow                A partner sends one TLP beyond the advertised credits
linkdown_congestion        Link-down with queued writes holding reserve cells (R11), with credit
                           and cell conservation checks
egress_linkdown_cut        Egress link-down while a TLP is cut through to it (R13)
lcrc_cut_through           LCRC failure of a TLP whose copy is already being sent on
upstream_linkdown_flight   Port 0 link-down with completions in flight (R14)
ingress_linkdown_cut       Ingress link-down during cut-through
random_mix_err             Random traffic with error injection and DPC events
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
bcast_barrier              Broadcasts between posted writes from port 0 with slow downstream credits
random_mix_irq             Random traffic with slot events, INTx and status clears
fc_init1_mismatch          Two InitFC1 with different values in FC_INIT1: the error is logged and
                           the first advertisement stays in force
vc_negotiation             VC1 Negotiation Pending while VC1 initializes and after
fc_init_sets               Order of the InitFC1, InitFC2 and UpdateFC sets each port sends
vc_tc_map                  TC to VC mapping at the egress with VC1 enabled and disabled
acs_ctl_writes             ACS Control changes only on writes to its own register
aer_axi_writes             AER status bits through the management window
random_mix_irq_s*          ``random_mix_irq`` on further seeds, each of which once found a fault
bcast_fence                Writes from port 0 to every downstream port just before and after each
                           broadcast, one partner withholding posted credits, a link lost while
                           copies wait: copies follow the earlier writes and precede the later ones
reset_first_access         Core reset four times in mid-traffic, AXI accesses 0 to 3 cycles after
                           reset ends beside the first configuration request
sbr_downstream             Secondary Bus Reset of bridge 4 in mid-traffic, the first write after it
sbr_upstream               Secondary Bus Reset of bridge 0 in mid-traffic, the first write after it
link_disable_traffic       Link Disable of bridge 5 in mid-traffic, no Surprise Down logged
relink_queued              Link lost and regained quickly on a congested port 3, then on port 0:
                           queued TLPs dropped and counted or completed with UR, none sent after
                           the relink
dpc_own_error_msg          The errors that trigger containment send no ERR_FATAL or ERR_NONFATAL,
                           for each Trigger Enable, with two errors back to back and LinkUp falling
                           one cycle after a TLP ends
msg_table                  Every row of the internal function's message table, with its counter
switch_tlp_drops           Switch-generated messages and completions waiting when port 0 and port 5
                           lose their links (INT_UP_DROP, INT_CPL_DROP)
route_corners              ID-routed TLPs to the internal bus, Upstream Forwarding, own-window
                           requests, requests from below with Bus Master Enable clear
counter_clear              Byte and stall counters cleared by management writes
dll_limits                 Ack latency and replay timer limits at two settings each
completer_hold             Back-to-back configuration and locked reads while port 0 holds
                           completion credits
port_arb_weights           Port arbitration shares at equal and unequal weights
========================== ===========================================================================

5.3 Unit Tests
==============

The data link layers and the shared buffer, the hardest units, have
testbenches of their own in ``dv/unit/dll`` and ``dv/unit/buf``, each with a
README that maps its tests to the cases it covers. The bus-functional models
are checked back to back by ``dv/bfm/tb_bfm_loop.sv``.

5.4 Root-Complex Test
=====================

One test puts the root complex model of cocotbext-pcie 0.2.16 on port 0 and two
of its memory endpoints on ports 2 and 5. It runs in the simulator through
cocotb 2.1 and is listed in ``dv/cocotb/tests.list``. The root complex and the
endpoints keep their own data link layers (sequence numbers, Ack and flow
control). A thin adapter in ``dv/cocotb/gsw_phy_link.py`` frames their packets
onto the beat interface of :doc:`interface` 3.3 with this design's LCRC and
DLLP CRC, and parses the beats the switch sends back, so the switch's own data
link layer is never bypassed. The harness ``dv/cocotb/tb_cocotb.sv`` paces
transmit ready at about the x4 Gen4 rate and takes LinkUp low while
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

A fault that survives gets a directed test of its own in
``dv/tests/gsw_tests_mut.svh``, a proof that it changes no output, or a waiver
with a reason in ``dv/mutants/waivers.tsv`` (two at most). The proof,
``dv/mutants/prove.sh``, reads the module as written and with the fault, matches
the nets of the same name except those listed for the row in
``dv/mutants/proofs.tsv``, and proves every match and output equal by induction
over four cycles. Such a row names ``proof`` as its test.

The faults and their outcome are listed below (``make mutants``).
One buffer row left the table because its line is gone, and one more buffer
row was drawn in its place. That fault (row 31) survives, as the table and the
known issues state, because it only shifts the bank ranking's sorting phase by
a cycle, and no waiver is left for it.

============ ======= ================= ================ ======== ======== ========
Unit         Drawn   Killed, own test  Killed, new test Proved   Waived   Survived
============ ======= ================= ================ ======== ======== ========
dl_rx        3       2                 0                0        1        0
dl_tx        3       2                 0                0        1        0
buffer       3       2                 0                0        0        1
interrupts   4       3                 0                1        0        0
config       3       2                 1                0        0        0
link         2       1                 1                0        0        0
transaction  3       2                 1                0        0        0
errors       4       2                 2                0        0        0
queues       2       2                 0                0        0        0
egress       3       3                 0                0        0        0
Total        30      21                5                1        2        1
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
VC1 negotiation pending forced   vc_negotiation    The scoreboard leaves the bit
                                                   unchecked because it follows the
                                                   link
InitFC set counted too early     fc_init_sets      The partner takes InitFC2 values in
                                                   its own FC_INIT1, so a short InitFC1
                                                   set goes unnoticed
TC sent on VC1 while VC1 is off  vc_tc_map         With VC1 disabled and its TC map
                                                   clear the fault changes nothing, and
                                                   the unit's test never enables VC1
ACS Control set by other writes  acs_ctl_writes    The last enumeration write of each
                                                   bridge leaves the ACS enables clear
AER status cleared through AXI   aer_axi_writes    The unit's test writes no
                                                   configuration register through AXI
================================ ================= ===================================

``fc_init_sets`` watches the DLLPs that each port transmits, through three
link-downs of every downstream port. Each VC must send InitFC1 of all three
types before its first InitFC2, and InitFC2 of all three types before its first
UpdateFC.

5.6 Formal Proofs
=================

Ordering, cell ownership, credit limits and arbitration progress are proved
with SymbiYosys. A harness in ``dv/formal`` holds one unit, drives its inputs
freely within the rules of its interface and checks the properties in every
cycle after reset. Each property is written once as an expression. The prover
takes it as an immediate assertion, and ``dv/formal/gsw_fv_bind.sv`` binds the
same properties into every instance of the unit in the top-level testbench as
concurrent assertions, where the interface rules are asserted too.
``make formal`` runs every proof, two at a time, and writes
``build/results/formal.txt``. A proof passes only when it is complete, so an
undecided proof fails.

The proofs are listed below. Every proof is full (it holds in every reachable
state) and none is bounded. The figure after k-induction is the depth that the
induction is run to.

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
formal.fc_gate        ``gsw_fc_gate``,         No consume passes the Credit Limit, taken    smtbmc yices,    Full
                      full size                modulo the field. A check passes exactly     k-induction 4
                                               when the credits are there, counted in wide
                                               arithmetic, also with exactly half the field
                                               outstanding and with the forwarded consume.
                                               Infinite credits never block, and returns of
                                               an earlier link are ignored
formal.buf_free,      ``gsw_buf_free``, banks  A taken row is never held already. Every     smtbmc bitwuzla, Full
formal.buf_free_b13   0 and 13 of 512 rows,    cell is in exactly one of the free map, the  k-induction 1
                      2 return ports           prefetched row, the spare row and the held
                                               cells, so free plus held is the whole bank
formal.qm_order,      ``gsw_qm_order``, full   While a posted request is outstanding, a     smtbmc yices,    Full
formal.qm_order_ds,   size, queues (0, 8, VC1) later request or completion of the same      k-induction 1
formal.qm_order_copy  (5, 2, VC0) and          source, destination and VC never finds its
                      (0, 3, VC0)              barrier met, and ID-based Ordering never
                                               lets it pass a request with its own ID. On
                                               (0, 3, VC0) broadcast copies count as
                                               posted requests
===================== ======================== ============================================ ================ ==========

The banks of the free list and the queues of the ordering counts are copies of
one generate body, so two of each are proved, and a third queue of the counts
is proved because port 0's queues on VC0 also count broadcast copies. The
counts alone do not keep a met barrier met, because the queue manager
refreshes the barrier of a waiting candidate, which no proof covers yet. The
replay store has no proof yet either.

The proofs assume the interface rules below, which the bound properties assert
in simulation.

================ ================================================================================
Unit             Rule
================ ================================================================================
``gsw_fc_gate``  A consume follows a passed check of the same VC, type and size by one cycle, on a
                 ready VC, and a consume of the checked VC and type is forwarded to the check. The
                 Credit Limit stays within half the field ahead of Credits Consumed and only moves
                 forward while the VC is up. Infinite credits hold for the life of the link. A
                 return names a TLP consumed on the same link, before the VC's second link-down.
``gsw_buf_free`` Only the row offered in the cycle before is taken. Only a held cell is returned,
                 and at most once a cycle.
``gsw_qm_order`` A posted removal follows its enqueue and removals of a queue keep its order. A
                 source has at most 256 posted requests outstanding to one destination and VC,
                 and port 0 at most 264 with the copies of broadcasts to a downstream port. A
                 copy settles only with a posted request of port 0 to its port outstanding.
================ ================================================================================

5.7 Coverage
============

Line and branch coverage of the RTL is measured in Verilator over the unit and
top-level tests of ``make test``. The Verilator build of every testbench is
instrumented for lines, branches and cover points, and every Verilator run
writes a coverage file of its own. ``make coverage`` merges these files with
verilator_coverage and grades each file under ``rtl/`` from the merged data.
The simulator counts no coverage, so the runs from a random start state and
the root-complex test add none.

A line is covered when a statement block that spans it has run. A branch is
one outcome of an ``if``, an ``else``, a ``case`` item or a conditional
operator. Points are summed over instances and testbenches. The cover points
of the test plan are the ``GSW_COVER`` points of the RTL, and a point that no
build holds counts as missed. The testbench declares no cover points.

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
Lines          at least 90%     97.4% of 4,753
Branches       at least 90%     93.7% of 1,665
Cover points   every one hit    57 of 68
============== ================ =====================

A run without its coverage file, a merge that fails or a line of the merged
file that cannot be read fails the check as well. The table per file and the
list of missed lines and branches are written to ``build/coverage``.

5.8 Not Yet Run
===============

Place and route and the equivalence of the routed netlists were run unit by
unit (``make pnr-<unit>``). The four units past 40,000 cells and the logic of
the slices outside the listed units are not laid out. The gate-level test runs
only the control slice as a netlist, because the RAM macros of the other slices
have no simulation model. Each of these is listed in the known issues.
