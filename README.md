# Gamelan-PCIeSW

Gamelan-PCIeSW is an eight-port, 32-lane PCI Express 4.0 switch with two
virtual channels: one x4 upstream port and seven x4 downstream ports,
cut-through forwarding through a 256 KiB shared buffer, and a data link layer
with replay on every port. It runs on one 450 MHz clock on ASAP7 and meets each
port's logical PHY at a 32-byte beat interface. Management is an AXI4-Lite
slave.

```
            PHY 0 (upstream)                 PHY 1 .. PHY 7 (downstream)
                  |                                    |
        +---------+---------+            +-------------+-------------+
        | gsw_port 0        |    ...     | gsw_port 1 .. 7           |
        |  DLL rx/tx, replay|            |  DLL rx/tx, replay        |
        |  link ctrl, FC rx |            |  link ctrl, FC rx         |
        |  TL rx/route, TL tx            |  TL rx/route, TL tx       |
        +---------+---------+            +-------------+-------------+
                  | cells, descriptors, egress TLPs, credits |
        +---------+------------------------------------------+------+
        | gsw_core: shared buffer (16 banks x 512 x 32 B), header    |
        | store, accounting, queue manager and ordering, egress      |
        | schedulers with credit gates, egress read engines          |
        +---------+--------------------------------------------------+
                  | internal function
        +---------+--------------------------------------------------+
        | gsw_ctrl: eight virtual bridges, AER, DPC, ACS, hot-plug,   |
        | MSI and INTx, internal completer, internal TLP source,      |
        | AXI4-Lite registers and counters                            |
        +-------------------------------------------------------------+
```

## Features

- Eight x4 Gen4 ports, port 0 upstream, with a 32-byte beat PHY interface.
- Data link layer on every port: the Base Specification's LCRC and DLLP CRC
  over 32 bytes a cycle, 12-bit sequence
  numbers, Ack coalescing, one Nak per error, 8 KiB replay RAM packed DW by DW,
  replay on Nak or timer, retrain request on REPLAY_NUM rollover.
- Flow control for two VCs and six credit types, with infinite credits,
  modulo counters, overflow checks and UpdateFC on threshold or timer.
- Shared buffer of 8,192 cells in 16 single-port banks with up to eight reads
  and eight writes a cycle, 16 KiB reserved per port and 128 KiB shared, early
  credit release from the shared pool.
- Queues per source, destination, VC and class with the PCI Express ordering
  rules, including relaxed and ID-based ordering.
- Weighted round-robin port arbitration and strict or weighted VC arbitration.
- Eight Type 1 virtual bridges with the PCI Express, MSI and VC capabilities,
  memory and prefetchable windows, bus ranges and Type 1 to Type 0 conversion.
- AER on every bridge with header log and first error pointer, ERR_COR,
  ERR_NONFATAL and ERR_FATAL sent and forwarded upstream under the reporting
  enables.
- Downstream Port Containment on an uncorrectable error, an ERR message from
  below or a surprise link-down, with queues flushed, non-posted requests
  completed with UR or CA and the release after the queues drain.
- ACS source validation, translation blocking, peer-to-peer request and
  completion redirect and upstream forwarding.
- Hot-plug slots with a power-controller handshake, MSI with per-vector
  masking or INTx per bridge, and INTx aggregation with swizzling.
- Broadcast messages copied to every downstream port with the posted barrier,
  PME_TO_Ack gathered, and ECRC digests forwarded unchanged.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | SystemVerilog RTL, one `.f` file list per build (`gsw_top.f`, `gsw_port.f`, `gsw_core.f`, `gsw_ctrl.f`) |
| dv/ | Testbench, bus-functional models, reference model, tests, the root-complex test under cocotb (`dv/cocotb`), protocol models, planted faults |
| doc/ | Specification in reStructuredText, starting at `doc/index.rst` |
| syn/ | Timing constraints and synthesis settings |
| sw/ | Register header `gsw_regs.h` |
| tools/ | Everything that names the simulator, synthesis, router and equivalence tools; see `tools/README.rst` |

## Building and testing

The test command is `.ci/run`, which runs `make lint`, `make elab`,
`make test`, `make coverage`, `make formal` and `make mutants` and ends with
a line `N passed, N failed`. It installs the packages it needs where they are
missing, and stops with one line naming any tool it cannot install. Every job
count follows the cores that the run may use (`nproc`, which follows
`taskset`). `make test` starts first, because the Verilator build of the
top-level testbench and its runs are the longest path. Lint, elaboration and
the proofs start beside it at full priority, and the simulator runs and
planted faults take the cores that the Verilator lanes leave. Each simulator
run takes one core. `make formal` proves the properties in `dv/formal` with
SymbiYosys, and the same properties are bound into the testbench as
assertions.

`make test` runs every line of every `tests.list` in Verilator, and the first
line of each test in the simulator from a four-state start. Verilator builds the top-level
testbench with `GSW_RANDOM_INIT` and starts each of its runs from a random
state drawn from the run's seed (`+verilator+rand+reset+2`), so every
top-level test also runs from a random start in CI. The unit testbenches
start from zero in Verilator. Verilator builds each testbench once, with
line, branch and cover-point coverage and its per-cycle code optimized, while
the simulator runs, and the Verilator runs of a testbench start as soon as
its build is done. The simulator keeps the compile of a testbench for the
four-state runs that follow it. Planted-fault runs start with the longest
tests and stop at their first error. `make coverage` then merges the
coverage of every Verilator run and grades the RTL against its targets. The
root-complex test (`dv/cocotb`) runs in the simulator under cocotb 2.1 with
cocotbext-pcie 0.2.16, which `make test` installs from PyPI into a virtual
environment in the build folder. `make test BUILD=DIR` keeps its outputs in
DIR.

`make regress` runs outside CI. It runs everything that `make test` runs and
adds every top-level test in the simulator from a random start state, and
every further seed of a test (a line whose `+TEST` an earlier line already
runs) in the simulator from a four-state start. It uses the same run script,
lists, known issues and verdict lines, ends with the same closing line and
writes `build/results/regress.txt`. CI leaves these runs to `make regress`
because of its time on a two-core machine. Each random-start run compiles
the testbench anew, where the four-state runs share one compile, and the
further seeds still run in Verilator in CI. The runs of both targets are
listed in verification 5.8.

`make model` checks the protocol models and `make synth` synthesizes each slice
at full size and reports the cells of every unit (both outside CI). `make pnr`,
also outside CI, lays out the port slice and the buffer-and-queue slice unit by
unit, because both are past 40,000 cells and have no size parameter. The units
are listed in `syn/pnr.mk`, which also gives the reduced sizes at which the
free maps (128 rows a bank), the buffer accounting (three of its eight
partitions) and the data banks (128 bits of a cell) are laid out. The header
store (38,068 cells) is laid out at full size, and the end status of the queue
manager as one of its eight partition units (`gsw_qm_fin_part`). A repeated
unit is laid out once. Each unit is laid out, timed at both corners and proved
equal to its RTL, from one configuration (`syn/pnr/config.mk`) and one SDC
(`syn/gsw.sdc`), and the measured results below say which passed. A unit still
past 40,000 cells is synthesized and reported as a failure. The one-read
one-write RAMs over 4,096 bits are two copies of single-port fakeram macros
with a table of the copy that holds each newest word (architecture 1.9). The
tools each step uses, and their versions, are listed in `tools/README.rst`.

Until placement the reset net is one unbuffered net, so synthesis and
placement read `syn/gsw.sdc` with `GSW_RESET_UNBUFFERED` set, which leaves the
recovery and removal checks of `rst_ni` untimed. The layout takes that
exception off before clock tree synthesis, so every routed unit is timed for
recovery and removal at both corners. Any other reading of the SDC times them.

The ports of a unit are timed against the virtual clock `clk_io` of
`syn/gsw.sdc`, which the SDC creates with no latency, because a latency given
to a virtual clock without a source is dropped once the clock tree is built.
The floorplan hook keeps `clk_io` aligned with the tree instead: from clock
tree synthesis on, every step gives `clk_io` a source latency equal to the
arrival of `clk_i` at the unit's registers, so a port is timed as if the
neighbouring register sat behind the same tree. A timing mode gives a virtual
clock one latency for all its corners, so the layout times each corner in a
mode of its own, with the same constraints, and `clk_io` takes the arrival of
the tree at that corner alone. `syn/pnr/corner_modes.tcl` sets the modes up
before clock tree synthesis, global routing, detailed routing and the final
report. The timing report shows the latency as the clock network delay of
`clk_io`, with the mode of the path. In `gsw_hdr_store`
(`make pnr`, `pnr_port_paths.rpt`) it is 314.1 ps early and 392.0 ps late at
WC, and 181.7 ps and 257.9 ps at BC.

With one mode over both corners, output hold at BC was judged against the WC
tree, and the hold repair of `gsw_hdr_store` added about eight times the
buffers it adds with a mode for each corner. Hold buffers are the cells that
the hold repair adds (`hold_buffers` of the summary), and the results below
give them for every unit. `make pnr` laid out the 22 units three at a time,
with two cores each, and then ran `make gate`, in 47 minutes in all, on a
machine shared with other runs. The layouts took 5,533 s added over the units,
884 s the longest (`gsw_buf_banks`).

The logic of the slices outside the units is not laid out. `make pnr-glue`
synthesizes each module that holds units with those units left as empty
boxes, and counts the cells that remain. The counts of this tree are given
below.

| Module | Instances | Cells outside its units, each | Units inside |
|---|---|---|---|
| `gsw_port` | 8 | 2,891 | `gsw_dl_rx`, `gsw_link_ctrl`, `gsw_tl_rx`, `gsw_tl_tx`, `gsw_dl_tx` |
| `gsw_core` | 1 | 58 | `gsw_buf`, `gsw_qm`, `gsw_egr_sched` (8), `gsw_egr_read` (8), `gsw_egr_end`, `gsw_egr_epoch`, `gsw_int_drain` |
| `gsw_buf` | 1 | 0 | `gsw_buf_ing` (8) and the other seven buffer units |
| `gsw_qm` | 1 | 164 | `gsw_qm_order`, `gsw_qm_queues` (9), `gsw_qm_link`, `gsw_qm_fin_part` (8) |

`make gate` runs the top-level test mem_write with one slice at a time as its
synthesized netlist and the other two at RTL. The run starts from X, and a
checker bound to the top level fails it if a control output of that slice is
unknown in any cycle after reset (valids, readies, markers, credit limits and
releases, status, error flags and counter events). The port slice runs as
eight netlists, one for each `PORT_ID`. The RAM macros run on the models in
`dv/gate`. `make pnr` runs `make gate` after the units.

## Measured results

The figures below were measured on this tree, each by the make target named
in its row. Targets are the statement of work's, except where a row names the
section of the specification that sets it. The traffic figures and the worked
example come from the runs of `make test` in the `.ci/run` given below, where
each test ran in the simulator from a four-state start and in Verilator from a
random start, and the worse of the two is given. `make regress`, which adds the
random-start runs in the simulator, was not run on this tree.

| Figure | Measured | Target | Make target (test) |
|---|---|---|---|
| Egress beats carrying TLP bytes, 256-byte permutation writes on all ports | 99.80% (worst port, worst of both runs) | at least 97% | `make test` (throughput) |
| Egress beats carrying TLP bytes, 64-byte permutation writes on all ports | 99.98% (worst port) | none | `make test` (throughput_64b) |
| Egress beats carrying TLP bytes, 512-byte writes from seven ports to port 3, then to port 0 | 99.55% to each (worst egress, worst of both runs) | none | `make test` (fanin_512) |
| Egress beats carrying TLP bytes, one source streaming one-DW posted writes to one destination | 36.57%, one TLP every 5.00 cycles | none | `make test` (stream_1dw) |
| Spacing of TLP starts from one queue draining a backlog of one-DW and of 64-byte writes | 5.01 and 5.48 cycles (worst of both runs) | at most the larger of five cycles and the link time of the TLP (5.00 and 5.48), architecture 1.6.1 | `make test` (queue_issue_rate) |
| Egress beats carrying TLP bytes, port 0 sending 64-byte writes to all seven downstream ports at once | 78.46% over a backlog of 17 writes a port (worst port) | none | `make test` (fanout_64b) |
| Zero-load latency, first ingress beat to first egress beat, payloads of 4, 64, 256 and 512 bytes | 35, 40, 45 and 44 cycles; 45 worst (worst of both runs) | at most 48 | `make test` (latency) |
| Zero-load latency, first ingress beat to first egress beat, writes with a digest of 4, 64, 256 and 512 bytes | 35, 40, 50 and 65 cycles; 65 worst (worst of both runs), **missed** for 256 and 512 bytes | at most 48 | `make test` (latency_digest), known issue `latency_digest` |
| Delivered bytes with 1 TLP in 1,000 given a bad LCRC, against error-free | 99.08%, with no TLP lost, duplicated or reordered (worst of both runs) | at least 90% | `make test` (lcrc_throughput) |
| Egress beats carrying TLP bytes with Acks 1 us late | 99.38% (worst of both runs) | at least 97%, the throughput target, for a replay buffer sized for a 1 us Ack round trip at full rate | `make test` (replay_window) |
| Worked example, 0x66 non-posted header credits | 102nd request sent, 103rd waits for UpdateFC, also with reads from all seven drives | the same | `make test` (credit_example, credit_example_sources) |
| Root complex enumerating the switch and two endpoints, memory traffic checked | passes | passes | `make test` (root_complex) |
| Worst setup slack at 450 MHz, slow corner, before layout: control slice | +382.4 ps, and +17 ps in the layout estimate (85,224 cells) | at least 0 | `make synth` and the synthesis step of `make gate` (gsw_ctrl) |
| Worst setup slack at 450 MHz, slow corner, before layout: port slice | +175.3 ps with PORT_ID 0 (73,924 cells); +114.5 ps or more with each of the other seven (PORT_ID 1 worst); layout estimate +2 ps or more (PORT_ID 1 worst) | at least 0 | `make synth` (PORT_ID 0) and the synthesis step of `make gate` (gsw_port), for every port number |
| Worst setup slack at 450 MHz, slow corner, before layout: buffer and queue slice | +120.6 ps, and +35 ps in the layout estimate (1,087,526 cells) | at least 0 | `make synth` and the synthesis step of `make gate` (gsw_core) |
| Layout of the port and buffer-and-queue slices, unit by unit, at both corners, one timing mode for each corner, hold checked and repaired again on the routed wires | all 22 units pass in one call: every net routed, no router violation, setup and hold met at WC and BC (worst setup +171.2 ps in `gsw_buf_sched`, worst hold +11.2 ps in `gsw_buf_link` at WC and +12.1 ps in `gsw_dl_tx` at BC, `gsw_hdr_store` +21.7 ps at BC), each routed netlist proved equal to its RTL. `gsw_tl_tx`, changed after that call, laid out again alone: passes, setup +966.3 ps, hold +45.1 ps at WC and +24.1 ps at BC, 11,104 cells after synthesis, proved equal. Most cells after synthesis 38,068 (`gsw_hdr_store`), after layout 57,105 (`gsw_hdr_store`, 4,036 hold buffers) | every unit in one call, none past 40,000 cells after synthesis | `make pnr`, `make pnr-gsw_tl_tx` |
| Top-level test mem_write from X with one slice as its netlist, control outputs known after reset | passes for the port slice (eight netlists, 588,202 cells), the core slice (1,087,526 cells) and the control slice (85,224 cells) | passes | `make gate` |
| Replay protocol model | 97,279 states, no error | no error | `make model` |
| Issue pipeline model, 12-bit counts that wrap, rewinds walked over several cycles | 153,136 states, no error | no error | `make model` |
| Planted faults | 38 rows: 34 killed, 2 proved equivalent (faults 5 and 10), faults 1 and 31 waived | every one killed, proved or waived (two waivers at most) | `make mutants` |
| Formal proofs of the FIFO, arbiters, credit gate, free list, ordering counts with broadcast copies, queue candidates' barriers and replay store | 12 of 12 proved, all full (none bounded) | every proof complete | `make formal` |
| Line, branch and cover-point coverage of the RTL over the Verilator runs | 97.8% of 5,271 lines, 95.1% of 1,819 branches, 84 of 84 cover points (194 of 195 runs, `latency_digest` failing as listed) | 90%, 90%, every cover point | `make coverage` |
| `.ci/run` on a clean clone with an empty HOME | 435 passed, 0 failed in 41 minutes on eight cores with nothing else running, so the eight-core bound was missed on this run; two cores not measured on this tree (`ci-time`) | under 30 minutes on eight cores, under 110 on two | `.ci/run` |

`make pnr` was run once on this tree before the change to the transmit byte
count. It laid out all 22 units in one call, all of which passed, and then ran
`make gate`, which passed for all three slices. The transmit byte count then
changed `gsw_tl_tx` and the slice ports of the port and control slices, so
`gsw_tl_tx` was laid out again alone and `make gate` was run again for the port
and control slices, with the figures given above. `make synth` was run on this
RTL and gave the same slice figures as the synthesis step of `make gate`, which
builds the port slice with every `PORT_ID`. `make pnr-glue` was not run on this
tree. The protocol models are unchanged, and `make model` was not run again.
`make regress` was not run on this tree. The logic of the slices outside the
units is not laid out.

The cells of every unit after synthesis are listed below, from `make synth`,
the port slice with PORT_ID 0.

| Slice | Unit | Instances | Cells each |
|---|---|---|---|
| gsw_port (PORT_ID 0) | `gsw_dl_tx` | 1 | 29,159 |
| gsw_port (PORT_ID 0) | `gsw_tl_rx` | 1 | 20,665 |
| gsw_port (PORT_ID 0) | `gsw_tl_tx` | 1 | 9,912 |
| gsw_port (PORT_ID 0) | `gsw_dl_rx` | 1 | 5,946 |
| gsw_port (PORT_ID 0) | `gsw_link_ctrl` | 1 | 5,434 |
| gsw_core | `gsw_buf_acct` | 1 | 102,265 |
| gsw_core | `gsw_buf_free` | 1 | 79,005 |
| gsw_core | `gsw_qm_fin` | 1 | 51,796 |
| gsw_core | `gsw_hdr_store` | 1 | 35,756 |
| gsw_core | `gsw_egr_end` | 1 | 35,261 |
| gsw_core | `gsw_qm_queues` | 9 | 21,275 to 31,766 |
| gsw_core | `gsw_buf_banks` | 1 | 29,238 |
| gsw_core | `gsw_egr_epoch` | 1 | 26,009 |
| gsw_core | `gsw_buf_sched` | 1 | 21,260 |
| gsw_core | `gsw_qm_order` | 1 | 19,438 |
| gsw_core | `gsw_egr_read` | 8 | 15,894 to 16,755 |
| gsw_core | `gsw_buf_link` | 1 | 15,797 |
| gsw_core | `gsw_qm_link` | 1 | 15,444 |
| gsw_core | `gsw_buf_ing` | 8 | 14,107 to 14,663 |
| gsw_core | `gsw_int_drain` | 1 | 7,260 |
| gsw_core | `gsw_egr_sched` | 8 | 5,468 to 5,594 |
| gsw_core | `gsw_buf_discard` | 1 | 611 |
| gsw_ctrl | `gsw_mgmt_axi` | 1 | 29,474 |
| gsw_ctrl | `gsw_tlp_gen` | 1 | 20,745 |
| gsw_ctrl | `gsw_cfg_engine` | 1 | 4,538 |
| gsw_ctrl | `gsw_err_msg` | 1 | 865 |
| gsw_ctrl | `gsw_aer` | 8 | 832 to 871 |
| gsw_ctrl | `gsw_msi` | 8 | 360 to 761 |
| gsw_ctrl | `gsw_cfg_space` | 8 | 585 to 723 |
| gsw_ctrl | `gsw_intx` | 1 | 252 |
| gsw_ctrl | `gsw_hotplug` | 7 | 176 to 190 |
| gsw_ctrl | `gsw_dpc` | 7 | 100 to 106 |
| gsw_ctrl | `gsw_sync` | 1 | 84 |
| gsw_ctrl | `gsw_acs` | 7 | 14 to 20 |

This tree is not release 1.0. These conditions of the release hold on it: the
throughput, error and credit targets, 450 MHz in synthesis on all three slices
with every `PORT_ID`, all 22 units laid out in one `make pnr` call (every net
routed, no router violation, setup and hold met at WC and BC, recovery and
removal timed, each routed netlist proved equal to its RTL, no unit past 40,000
cells after synthesis), with `gsw_tl_tx` laid out again on this RTL, `make
gate` for all three slices, every proof complete, every cover point hit, no
surviving planted fault beyond the two waivers, and line and branch coverage
above 90%. These do not. The latency target is missed for writes of 256 and 512
bytes with a digest, which are stored and forwarded (`latency_digest`). `make
regress` was not run on this tree, and the bounds of `.ci/run` are not shown on
it: it took 41 minutes on eight cores, against 30, and two cores were not
measured (`ci-time`). The known issues still list a possible overflow of the
buffer's write FIFOs when the free rows lie in fewer banks than writing ports
(`write-fifo-rate`), which is not a limit that the specification states, a
configuration request that meets a change of bridge 0's bus numbers (`cfg-bus-
hazard`), the one completion queue of both VCs (`cpl-queue-vc`), the Poisoned
TLP Received logged in place of the Unsupported Request of a poisoned last-row
message (`poisoned-message`), the counting of replays in REPLAY (`replay-
count`) and gaps of the checks.

## Known issues

Known issues, features not yet built and missed targets are listed, one line
each with its reason, in `dv/known_issues.txt`.
