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
with assertions on, from a four-state start and from a random start state, and
the top-level testbench also runs in Verilator.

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

===================== ===========================================================================
Test                  Stimulus and check
===================== ===========================================================================
smoke                 Links up on all ports, minimal enumeration, one write from port 0
enum_config           Enumeration of the eight bridges by configuration requests, reads back
malformed             Malformed TLPs of every kind dropped, poisoned TLPs forwarded
mem_write             Writes of 1 to 128 DW in permutations, many to one and drive to drive
mem_read              Reads host to drives, drives to host and drive to drive, completions
unsupported           Unclaimed addresses, absent devices, broadcast after writes
credit_example        Worked example: the 102nd request goes out, the 103rd waits for UpdateFC
credit_backpressure   Partners withhold credits under load
lcrc_replay           Bad LCRC in both directions, Nak and replay
reset_traffic         Core reset in mid-traffic, an AXI access in the first cycle after it
axi_access            Register reads and writes, strobes, SLVERR, a write meeting a
                      configuration write on one register
throughput            256-byte writes from every port p to port p+1 mod 8, 20,000 cycles
latency               Zero-load latency from the first ingress beat to the first egress beat
lcrc_throughput       Throughput with one TLP in 1,000 given a bad LCRC on every port
hdr_partition         Reads from a drive to a host that withholds non-posted credits, with
                      posted writes from the same drive
upstream_linkdown     Port 0 link-down, ``link_disable_o`` on ports 1 to 7, links recover
vc1_cpl512            512-byte completions on VC1
ido_order             IDO completion from a drive behind its own posted write to the host
small_write_flood     One-beat writes at line rate on every port
replay_window         Throughput with the partner acknowledging 1 us late
vc1_enable_load       VC1 enabled by configuration writes under VC0 load
random_mix            Random reads, writes and completions on all ports, two seeds
===================== ===========================================================================

5.3 Unit Tests
==============

The data link layers and the shared buffer, the hardest units, have
testbenches of their own in ``dv/unit/dll`` and ``dv/unit/buf``, each with a
README that maps its tests to the cases it covers. The bus-functional models
are checked back to back by ``dv/bfm/tb_bfm_loop.sv``.

5.4 Planted Faults
==================

``dv/mutants/table.tsv`` lists one-line faults planted in the RTL on purpose,
as test bugs. Each is applied to a copy of the RTL, never to the product, and
run against the test named in its row. ``dv/mutants/draw.sh`` draws the lines
with shuf, half of them in control logic, and picks each fault from a fixed list
of operators. A unit's faults are drawn once its own tests pass, and a row
leaves the table only if it no longer builds or its line is gone. A fault that
survives gets a new test, or is waived with a reason in
``dv/mutants/waivers.tsv`` (two at most).

5.5 Not Yet Run
===============

Line and branch coverage, formal proofs, the cocotb test with a root complex
model, place and route, equivalence of the routed netlists and gate-level
simulation have not been run. They are listed in the known issues.
