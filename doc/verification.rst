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

5.6 Not Yet Run
===============

Line and branch coverage, formal proofs, place and route, equivalence of the
routed netlists and gate-level simulation have not been run. They are listed in
the known issues.
