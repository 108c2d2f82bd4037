.. ============================================================================
.. design_review.rst : review findings, fixes and coverage
.. ============================================================================

===============
6 Design Review
===============

The plan was reviewed before design work by reviewers who had no part in it
and saw only the requirements and the plan. They worked concrete cases through
it and reported faults they could show. A second review of the plan added the
cases S1 to S4, and a review of the pipelining of the core slice for 450 MHz
added P1 and P2. A review of the ordering barrier judged against the posted
enqueue count and of the prefetched issue pipeline added Q1 to Q10, and a
review of the registered bank choice added B1 and B2. The changes planned to
close 450 MHz and to build the memories from single-port macros were reviewed
before design work, which added C1 to C5. The changed pipelines were then
worked through against the specification alone (registered bank choice,
two-cycle free-row search, successor register, credit check), which added T1
to T3. A review of the bank pipeline as built, with a cycle model of it, added
U1 to U4, a second attempt at the registered bank choice added B3, and a
check of three rules at the ports against the RTL added E1 to E3. Cases that
showed no fault are not listed. Each finding below gives
the failing case, its severity, the fix in the design or asked of it and the
test or run that covers it. Test names are those of
``dv/tests/tests.list`` and of the unit testbenches, and their results are in
the README and the known issues.

+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| ID   | Failing case                                 | Severity  | Fix                                          | Covered by                         |
+======+==============================================+===========+==============================================+====================================+
| R1   | A queue's head stayed busy until its TLP's   | high      | An issue pointer runs ahead of the commit    | throughput; issue-pipeline model;  |
|      | last beat, so one queue sent a TLP every 16  |           | head with up to eight TLPs in flight per     | qm_underrun_rewind                 |
|      | cycles and permutation traffic of 256-byte   |           | egress. An underrun nullifies, drops later   |                                    |
|      | writes reached about 70% of offered beats.   |           | issued TLPs, returns their credits and       |                                    |
|      |                                              |           | rewinds.                                     |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| R2   | The successor of an in-flight head was read  | high      | A successor register per queue, loaded from  | mem_write; qm_enqueue_sweep;       |
|      | at issue, so a TLP enqueued later behind it  |           | the link store or from a later enqueue onto  | issue-pipeline model (planted      |
|      | was lost with its cells and credits.         |           | the last issued entry.                       | fault caught as deadlock)          |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| R3   | An enqueue wrote the new entry and the old   | high      | A separate link store per partition, so the  | small_write_flood; flood and       |
|      | tail's link into one RAM, 1.09 writes a      |           | header RAM and the link store each see one   | desc_burst (buffer unit)           |
|      | cycle for one-beat TLPs at line rate.        |           | write and one read per TLP.                  |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| R4   | The write bank choice waited for the read    | high      | Claimed banks are the OR of registered read  | bank_contention and full_buffer    |
|      | grants of the same cycle, a pair-linked list |           | requests, writes take banks by a three-phase | (buffer unit); make synth          |
|      | gave 0.5 cells a cycle against 0.486 needed, |           | matching on current tails, and cell lists    |                                    |
|      | and a greedy choice could strand a tail-     |           | are in groups of four with a decoupled link  |                                    |
|      | creating write.                              |           | chase.                                       |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| R5   | The replay RAM stored whole beats and        | medium    | DW packing and admission against the TLP's   | replay_window; tx_window_fill (DLL |
|      | admitted a TLP only with room for a maximum  |           | own length.                                  | unit)                              |
|      | TLP, about 95% of full rate at a 1 us Ack    |           |                                              |                                    |
|      | round trip.                                  |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| R6   | A header credit was released early while its | high      | Early header release only for TLPs without   | credit_early and credit_pool_full  |
|      | data stayed in the reserve, leaving 20       |           | data or with data in the shared pool.        | (buffer unit)                      |
|      | advertised cells unbacked after 56 small     |           |                                              |                                    |
|      | writes with the shared pool full.            |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| R7   | Broadcast copies could pass earlier posted   | medium    | Copies carry the posted barrier of the       | bcast_barrier, bcast_fence         |
|      | writes from the upstream port to the same    |           | upstream port's queue to their port, taken   |                                    |
|      | port.                                        |           | when the broadcast is enqueued, and later    |                                    |
|      |                                              |           | writes are fenced behind the copies.         |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| R8   | An Ack or Nak naming ACKD_SEQ was rejected,  | high      | The window includes ACKD_SEQ.                | tx_ackd_seq and tx_window (DLL     |
|      | so Nak 99 with 100 to 102 outstanding        |           |                                              | unit); replay model                |
|      | replayed nothing and raised a fatal protocol |           |                                              |                                    |
|      | error.                                       |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| R9   | A copy failing its LCRC after cut-through    | high      | Credits Received and releases count only     | lcrc_replay; lcrc_throughput;      |
|      | returned its credits and so did its replay,  |           | TLPs that passed. Failed, nullified and      | rx_squash (DLL unit); bad_discard  |
|      | so after 32 errors the posted data credits   |           | squashed copies free their cells without     | and credit_conservation (buffer    |
|      | exceeded the reserve. The TLP after a bad    |           | credits, and the next TLP is squashed when   | unit)                              |
|      | one was also written.                        |           | the pending verdict fails.                   |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| R10  | A discarded or flushed posted TLP never      | high      | Every removal of a posted descriptor         | lcrc_replay; dpc_contain (flush    |
|      | counted as retired, so a later read from     |           | advances the retired count, and a request    | with reads queued behind writes)   |
|      | that source waited for ever.                 |           | moved by a flush has its barrier cleared.    |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| R11  | After a link-down with 320 reserve cells     | high      | Pending credits per port. FC init advertises | linkdown_congestion                |
|      | held by queued writes, FC init advertised    |           | only backed credits, and unused old credits  |                                    |
|      | the full PD again and the old writes later   |           | and freed old charges return to pending.     |                                    |
|      | returned their credits to the new link.      |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| R12  | Enabling VC1 under VC0 load added 40 header  | high      | VC1 credits count as outstanding from reset. | vc1_enable_load; hdr_hold (buffer  |
|      | credits against 160 free entries with 160    |           |                                              | unit)                              |
|      | outstanding.                                 |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| R13  | An egress link-down during cut-through freed | medium    | A TLP is discarded only after its ingress    | egress_linkdown_cut                |
|      | cells while the ingress was still writing    |           | end, by walking its list.                    |                                    |
|      | the rest.                                    |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| R14  | A completion still in another port's         | medium    | A port not in DL_Active drops and counts     | upstream_linkdown;                 |
|      | pipeline when the upstream link fell reached |           | everything routed to it until DL_Active.     | upstream_linkdown_flight           |
|      | the host after retraining, with a reused     |           |                                              |                                    |
|      | tag.                                         |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| S1   | Reads from a drive to a host that withholds  | high      | A header credit is released early only while | hdr_partition; hdr_hold (buffer    |
|      | non-posted credits returned their header     |           | the partition's free entries exceed the      | unit)                              |
|      | credits early, so from the 57th waiting read |           | port's outstanding header credits.           |                                    |
|      | advertised credits had no entry, and at 256  |           |                                              |                                    |
|      | the next TLP was lost.                       |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| S2   | After upstream link-down, secondary bus      | high      | A link_disable_o output per port, asserted   | upstream_linkdown                  |
|      | reset or release of containment, the drives  |           | for these events. A port leaves DL_Inactive  |                                    |
|      | stayed in DL_Active because retraining keeps |           | only after LinkUp was low and is high again. |                                    |
|      | LinkUp high, and every downstream port       |           |                                              |                                    |
|      | waited in DL_Init.                           |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| S3   | VC1 advertised 16 completion data credits    | high      | VC1 advertises 32 CplD credits, and the      | vc1_cpl512                         |
|      | (256 bytes), so a 512-byte completion on VC1 |           | reserve for the whole advertisement is then  |                                    |
|      | could never be sent to the switch.           |           | exactly 512 cells.                           |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| S4   | ID-based ordering compared a completion's    | high      | A completion compares its completer ID with  | ido_order                          |
|      | requester ID, so a drive's IDO completion    |           | the posted requests' requester IDs.          |                                    |
|      | passed its own earlier posted write and the  |           |                                              |                                    |
|      | host read stale data.                        |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| P1   | An underrun at cycle t while the next entry  | high      | The select and check stages drop their TLP   | issue-pipeline model (planted      |
|      | of the same queue sat in the issue stage:    |           | on a freeze or a change of flush, and the    | fault caught as an invariant);     |
|      | that entry was still pushed, issued and      |           | check also on a VC that is not ready and on  | assertions no_push_while_walking   |
|      | consumed in cycle t, outside the engine's    |           | a freeze decided in its own cycle. The issue | and no_issue_after_freeze;         |
|      | drop list, so it was sent ahead of the       |           | stage is final, so nothing is consumed or    | qm_underrun_rewind                 |
|      | resent TLP or issued twice with its credits  |           | issued before it, and a push in the cycle a  |                                    |
|      | consumed twice.                              |           | walk starts is part of that walk.            |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| P2   | With the issue pipeline one queue issues     | medium    | The rate is stated for one queue: full link  | throughput; throughput_64b;        |
|      | once in seven cycles, so a single source of  |           | rate for TLPs of four beats or more, one TLP | stream_1dw                         |
|      | 64-byte writes per egress (three beats)      |           | a cycle per egress from different queues.    |                                    |
|      | fills only 78% of the link, and two-beat     |           | The 97% target uses 256-byte writes.         |                                    |
|      | TLPs 52%.                                    |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| Q1   | A broadcast from port 0 was not counted in   | medium    | Each copy counts as a posted request of port | bcast_barrier; bcast_fence; no     |
|      | port 0's posted counts towards its ports, so |           | 0 to its port on VC0, raised at the          | test yet holds the drain busy      |
|      | a read or completion from port 0 to port p   |           | broadcast's enqueue and retired when it      | behind a read                      |
|      | on VC0 enqueued after it was met at once and |           | settles for the port, once the writes before |                                    |
|      | reached the drive before the copy.           |           | it have retired.                             |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| Q2   | The 12-bit fence tag of port 0's posted      | low       | The tag is judged by the barrier range rule  | bcast_fence; no test presets the   |
|      | requests was compared as unsigned, so after  |           | against the settled count and the number of  | counts near the wrap               |
|      | 4,096 broadcasts a write tagged 0 was shown  |           | copied broadcasts enqueued.                  |                                    |
|      | while the copy before it was still queued.   |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| Q3   | A link store answer in the cycle of an issue | medium    | The answer is matched against the slots as   | the assertions                     |
|      | or a rewind of its queue had no stated slot, |           | the issue, rewind and enqueue of the same    | answer_matches_named_entry and     |
|      | so B could be loaded twice and issued twice, |           | cycle leave them, and the issue table has a  | candidate_in_order;                |
|      | or a rewound head could be replaced by a     |           | row for it.                                  | qm_underrun_rewind; issue-pipeline |
|      | later entry.                                 |           |                                              | model                              |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| Q4   | A retire and a rewind of one queue in one    | medium    | A rewind is made per record, newest first,   | the assertion                      |
|      | cycle used the count before the retire and   |           | and reads no link. A retire removes the      | rewind_newest_issued;              |
|      | fetched the successor from the tail's        |           | oldest entry and never the one rewound.      | issue-pipeline model               |
|      | unwritten link.                              |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| Q5   | With a final issue stage, three picks each   | medium    | A pick is made only while the records in use | assertion no_issue_when_full;      |
|      | seeing one free record could issue ten TLPs  |           | plus the TLPs in the four stages are fewer   | throughput; hdr_partition          |
|      | into the eight records of the read engine.   |           | than eight.                                  |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| Q6   | A rewound head took its scheduling fields    | low       | The read engine's record keeps the fields as | lcrc_cut_through; random_mix_err   |
|      | from the link store entry of its             |           | issued and the rewind returns them with the  |                                    |
|      | predecessor, which may have been reused, so  |           | head index.                                  |                                    |
|      | its barrier and credits could be another     |           |                                              |                                    |
|      | TLP's.                                       |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| Q7   | A backlog of 64-byte writes in one partition | low       | The text states the drain rate, the round-   | fanout_64b; known issue            |
|      | to seven ports needs 1.4 link store reads a  |           | robin read port and the nine-cycle bound on  | issue-fetch-rate                   |
|      | cycle, so each link is about 79% busy until  |           | answers. No target covers the case.          |                                    |
|      | it drains, against the stated partition read |           |                                              |                                    |
|      | rate.                                        |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| Q8   | The outcome of a TLP routed to a port in the | low       | The interface allows sending or flushing     | upstream_linkdown; relink_queued;  |
|      | cycle it enters or leaves DL_Active was not  |           | such a TLP, counted once, with order kept    | link_disable_traffic               |
|      | stated at the interface, so a reference      |           | among those sent.                            |                                    |
|      | model could not predict it.                  |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| Q9   | The empty-port gate of a containment release | low       | An epoch counter per port (gsw_egr_epoch)    | empty_port_stream;                 |
|      | or a returning link waited for every TLP     |           | gates only on the entries routed before the  | dpc_release_wait                   |
|      | routed to the port, so a continuous write    |           | release or link-down.                        |                                    |
|      | stream to it held the port for good.         |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| Q10  | With a final issue stage, a copy issued in   | medium    | The check stage drops an internal entry when | dpc_contain; upstream_linkdown;    |
|      | the cycle in which the internal TLP source   |           | the port state that sets the flush register  | bcast_barrier; no test moves a     |
|      | saw its port leave DL_Active was also        |           | at the next edge is not DL_Active or the     | link-down across the issue of a    |
|      | discarded, so it was counted twice and its   |           | port is contained.                           | copy                               |
|      | queue could be popped twice.                 |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| B1   | The slot list of the registered bank choice  | medium    | The registered bank choice was withdrawn.    | full_buffer and bad_discard        |
|      | depended on a refusal by the matching of the |           | Built with both slot lists in parallel, its  | (buffer unit, Verilator runs);     |
|      | same cycle, which put the matching and the   |           | refused writes overflowed the four-cell      | make synth                         |
|      | slot selection in series.                    |           | ingress FIFO (assertion cell_fifo_room), so  |                                    |
|      |                                              |           | the writes are matched in the cycle of the   |                                    |
|      |                                              |           | access again, as in R4.                      |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| B2   | With nine or more banks full, a              | high      | The present matching had the same fault      | banks_nine_full (buffer unit)      |
|      | tail-creating write whose own tail bank is   |           | (U1), which is fixed there.                  |                                    |
|      | full can be refused until another port's     |           |                                              |                                    |
|      | packet ends, up to 31 cycles, and its        |           |                                              |                                    |
|      | four-cell FIFO overflows.                    |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| B3   | A second registered bank choice fixed the    | medium    | Not built. Claims registered from read       | rw_every_cycle (buffer unit, 40    |
|      | write slots of cycle n in n - 1. With eight  |           | requests that the engines present a cycle    | reads refused with fixed slots);   |
|      | reads on a new set of banks every cycle, one |           | ahead passed the top-level tests with the    | make synth                         |
|      | bank read in n is always a slot, so a read   |           | latency unchanged, but at +17.4 ps in        |                                    |
|      | or a write must wait in every cycle, and     |           | synthesis against +110.8 ps for the matching |                                    |
|      | refused writes would grow without bound.     |           | of that time, and need the buffer testbench  |                                    |
|      |                                              |           | to drive the early request. The matching as  |                                    |
|      |                                              |           | built (architecture 1.3) reads registered    |                                    |
|      |                                              |           | requests, ranking and rows, and its result   |                                    |
|      |                                              |           | is registered before the bank access. The    |                                    |
|      |                                              |           | buffer and queue slice meets 450 MHz with it |                                    |
|      |                                              |           | (+57.6 ps).                                  |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| C1   | A credit-availability register defined as    | high      | The register holds the Credit Limit minus    | credit_example;                    |
|      | what is left after every TLP in the check    |           | Credits Consumed minus the TLP in the issue  | credit_example_sources;            |
|      | and issue stages counted the TLP being       |           | stage. It is updated by limit raises,        | qm_underrun_rewind; the assertions |
|      | checked against itself, so with 0x66 NP      |           | entries to the issue stage and give-backs,   | hdr_left_exact and                 |
|      | header credits the 102nd request waited for  |           | and an assertion compares it with the value  | data_left_exact; formal.fc_gate    |
|      | an UpdateFC. Charged again at consume, every |           | recomputed from the counters every cycle.    |                                    |
|      | TLP counted twice, and the give-backs of an  |           |                                              |                                    |
|      | underrun walk leaked.                        |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| C2   | With the free-row search split over two      | high      | Enough prefetched rows or searches in flight | rw_every_cycle (buffer unit);      |
|      | cycles, two prefetched rows let a bank       |           | that a bank with a free row always shows     | free-map proof of make formal      |
|      | written every cycle show a row in only two   |           | one, which an assertion checks.              |                                    |
|      | cycles of three. Eight reads on banks 0 to 7 |           |                                              |                                    |
|      | and eight writes a cycle then refused about  |           |                                              |                                    |
|      | 2.7 writes a cycle and overflowed the        |           |                                              |                                    |
|      | four-cell FIFOs.                             |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| C3   | The zero-load latency was 45 of 48 cycles,   | high      | A latency ledger across the timing and       | latency (4, 64, 256 and 512 bytes) |
|      | and a registered bank choice, reads through  |           | memory changes allows three cycles at most,  |                                    |
|      | the registered match, a second check cycle   |           | measured after each change lands.            |                                    |
|      | and a pipelined accounting or                |           |                                              |                                    |
|      | live-value-table stage would add four.       |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| C4   | The header entry of a 512-byte cut-through   | high      | An end record per source, keyed by header    | short_list_pair (two to four short |
|      | TLP is read before its ingress is nullified  |           | entry, is consulted whenever the source's    | TLPs from one source, the first    |
|      | at cell 12, so a written count stored with   |           | progress no longer names the TLP, and an     | chased behind nine long writes);   |
|      | the entry never reaches the engine, and the  |           | assertion checks that no cell past the count | egress_short_list;                 |
|      | stop again races the end status.             |           | is read.                                     | short_list_chase; lcrc_cell_edge;  |
|      |                                              |           |                                              | the assertions                     |
|      |                                              |           |                                              | cell_read_before_close and         |
|      |                                              |           |                                              | cell_sent_before_close, which      |
|      |                                              |           |                                              | count from the ingress's own       |
|      |                                              |           |                                              | closes. Each source keeps the      |
|      |                                              |           |                                              | written count of every header      |
|      |                                              |           |                                              | entry.                             |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| C5   | An in-order read engine holding an unstarted | high      | On leaving the ready state the engine        | vc_leave_issue; vc_leave_walk (VC1 |
|      | VC1 record ahead of two VC0 writes stalls    |           | removes that VC's unstarted records as an    | disabled with 12 to 24 VC1 writes  |
|      | both when VC1 is disabled, and the held      |           | underrun walk does and nullifies a started   | held in the read engine)           |
|      | record's credits are charged again after VC1 |           | one. Only queued entries are held or         |                                    |
|      | initialises.                                 |           | flushed.                                     |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| T1   | With the free-row search in two cycles, the  | medium    | The first stage loads a window of 32 rows    | rw_every_cycle (buffer unit);      |
|      | group summary used in cycle t was registered |           | from the registered summary and hands out    | full_buffer; the assertion         |
|      | in t - 1 and does not show the row found by  |           | one row a cycle to three prefetch slots. The | shows_free_row                     |
|      | the second stage in t - 1. When that row was |           | next group is loaded in the cycle in which   |                                    |
|      | the last free one of its group, the first    |           | the window gives its last row, so a group it |                                    |
|      | stage picks the group again and the search   |           | has emptied is never chosen again, and the   |                                    |
|      | of t + 1 finds nothing. A bank written every |           | assertion shows_free_row checks that a bank  |                                    |
|      | cycle (reads on banks 0 to 7, writes on 8 to |           | with a free row shows one.                   |                                    |
|      | 15) so loses one prefetched row for each     |           |                                              |                                    |
|      | group it empties, shows none after a few     |           |                                              |                                    |
|      | groups while it still has free rows, and     |           |                                              |                                    |
|      | each refused write stays in the FIFO of a    |           |                                              |                                    |
|      | port that writes every cycle.                |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| T2   | The register changes only on limit raises,   | high      | The credits left are reloaded every cycle    | relink_queued;                     |
|      | entries to the issue stage and give-backs,   |           | from the limit, the next Credits Consumed    | link_disable_traffic; the          |
|      | but FC init loads a new limit and clears     |           | and the TLP entering the issue stage, and    | assertions hdr_left_exact and      |
|      | Credits Consumed. Port 3 has 24 posted       |           | they follow the limit while the VC is not    | data_left_exact. No test brings a  |
|      | header credits left (limit 64, 40 consumed)  |           | ready, so FC init restarts them. A TLP is    | link back with a smaller           |
|      | when its link goes down and the drive        |           | charged only when its check consumes. The    | advertisement                      |
|      | returns advertising 16, so the register      |           | assertion against the recomputed value       |                                    |
|      | still shows 24 and 24 writes are sent        |           | covers both.                                 |                                    |
|      | against 16 credits, a receiver overflow at   |           |                                              |                                    |
|      | the drive. If the partner held every credit  |           |                                              |                                    |
|      | of the old link, the register stays zero and |           |                                              |                                    |
|      | the port never sends. A TLP checked with the |           |                                              |                                    |
|      | flush register set enters the issue stage    |           |                                              |                                    |
|      | without consuming, and subtracting it leaves |           |                                              |                                    |
|      | the register short.                          |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| T3   | With a second check cycle the register still | high      | No second check cycle is built. With one     | credit_example_sources             |
|      | subtracts only the TLP in the issue stage.   |           | check cycle the register follows C1.         |                                    |
|      | In the worked example the register shows 1   |           |                                              |                                    |
|      | after 101 requests. Request 102 from port 3  |           |                                              |                                    |
|      | passes the first check cycle in n and is in  |           |                                              |                                    |
|      | the second in n + 1, where request 103 from  |           |                                              |                                    |
|      | port 5 passes the first on the same value,   |           |                                              |                                    |
|      | so both are sent and the 103rd exceeds the   |           |                                              |                                    |
|      | limit.                                       |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| U1   | With banks 0 to 8 full and ports 1 to 7      | high      | A refused tail-creating write may take a     | banks_nine_full (buffer unit); the |
|      | holding their tails in banks 9 to 15, which  |           | bank that holds one other port's tail. When  | assertions wait_bound,             |
|      | they reuse at every group end, the first     |           | two link writes would meet on one link RAM,  | link_writes_apart and              |
|      | tail-creating write of port 0 found no       |           | the write later in the order waits a cycle,  | tails_at_most_two                  |
|      | tail-free bank and was refused until another |           | decided before the matching. Writes that     |                                    |
|      | packet ended, about 22 cycles. Its four-cell |           | waited go first in every phase, so a write   |                                    |
|      | FIFO overflowed and a cell was listed by two |           | waits at most one cycle while a bank it may  |                                    |
|      | TLPs.                                        |           | use has a row.                               |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| U2   | Free rows in fewer banks than writing ports  | high      | The head of the port order rotates every     | bank_held_fill (the model's case   |
|      | (banks 0 to 13 full, 100 rows in each of     |           | cycle, so no port keeps the top-ranked bank. | driven at the ports, with every    |
|      | banks 14 and 15, eight ports writing         |           | With the rotating order no run of the model  | PHY's beats on the same cycles);   |
|      | 512-byte TLPs) allow two writes a cycle      |           | lost a cell, and the free rows of the banks  | bank_near_full; bank_tail_press    |
|      | against 4.4 offered, so the FIFOs overflow.  |           | stayed within 21 of each other near full.    |                                    |
|      | A cycle model of 1.3 reached such a state    |           | The bound is not proved.                     |                                    |
|      | from the ports: with a fixed port order and  |           |                                              |                                    |
|      | beats on the same cycles at every port, the  |           |                                              |                                    |
|      | first port always took the top-ranked bank,  |           |                                              |                                    |
|      | which kept its rows while the other 15       |           |                                              |                                    |
|      | filled, and the last cells of the drives'    |           |                                              |                                    |
|      | reserves found rows in one bank (7 of 16     |           |                                              |                                    |
|      | runs).                                       |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| U3   | Writes that waited take claimed banks in the | medium    | None, a limit stated in architecture 1.3.2   | read_wait_bound (buffer unit);     |
|      | next cycle, so a read engine whose bank      |           | and interface 3.6.6. A read loses its bank   | bank_near_full                     |
|      | ranks first can be refused in every other    |           | only in a write-priority cycle (the cycle    |                                    |
|      | cycle for as long as fresh writes find only  |           | after a refused write or after a cell FIFO   |                                    |
|      | full unclaimed banks (banks 8 to 15 full,    |           | held three cells, U5) and only while its     |                                    |
|      | bank 0 with 300 rows). Its TLPs underrun and |           | bank shows a free row. With eight or more    |                                    |
|      | are sent again.                              |           | banks showing a free row and no fill flag it |                                    |
|      |                                              |           | never loses two cycles in a row, except when |                                    |
|      |                                              |           | two ports whose tails share a bank are due   |                                    |
|      |                                              |           | link writes together. A TLP that runs dry is |                                    |
|      |                                              |           | nullified and sent again in full, and no TLP |                                    |
|      |                                              |           | is lost.                                     |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| U4   | A row returned to a group in the cycle in    | high      | The free-map proofs show that every row      | make formal (buf_free,             |
|      | which the window loads that group could be   |           | returned is offered again and that no row is | buf_free_b13); cell_conservation   |
|      | cleared with the load and never offered      |           | handed out twice.                            | and fill_and_drain (buffer unit)   |
|      | again.                                       |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| U5   | In the read wait of U3 (banks 8 to 15 full,  | high      | Each ingress registers a fill flag while its | read_wait_rate (buffer unit); the  |
|      | the eight engines reading banks 0 to 7) a    |           | cell FIFO holds three or more cells, and the | assertions                         |
|      | port was written one cell every other cycle, |           | flags are ORed into the write-priority       | fill_high_gives_priority and       |
|      | against up to 0.547 that an x4 Gen4 link     |           | register, so the next cycle is a             | cell_fifo_room; make synth         |
|      | delivers. On a copy of the buffer unit       |           | write-priority cycle. A port at the flag is  |                                    |
|      | testbench the four-cell FIFO overflowed      |           | written every cycle and its FIFO falls by    |                                    |
|      | (cell_fifo_room) 64 cycles into the state at |           | 0.453 cells a cycle on average. Reads then   |                                    |
|      | 0.547 cells a cycle and 206 at 0.515, and a  |           | lose more cycles, and the bound of U3 now    |                                    |
|      | cell was lost.                               |           | counts the cycles after a fill flag          |                                    |
|      |                                              |           | (architecture 1.3.2). U2 is not changed.     |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| E1   | The rule that a VC1 TLP may start only       | medium    | Only beats with a DW of a TLP that is not a  | vc_leave_issue; vc_leave_walk (the |
|      | within the first 16 TLP beats after VC1      |           | replay count, and the transmit path holds at | link checker counts the same       |
|      | leaves the ready state counted the beats     |           | most 15 of them. The timing of the leave     | beats)                             |
|      | that carry an LCRC alone and the beats of a  |           | holds (4 cycles after the AXI write          |                                    |
|      | replay. Six one-beat writes ending in lane 7 |           | handshake).                                  |                                    |
|      | ahead of a VC1 start, or a Nak just after    |           |                                              |                                    |
|      | the leave, put the start past beat 16.       |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| E2   | A TLP counted as routed before a LinkUp fall | medium    | The fall takes the three rows of the         | empty_port_stream;                 |
|      | once its first beat had arrived, but TLPs    |           | release: a last beat 48 or more cycles       | upstream_linkdown; relink_queued;  |
|      | whose first beat came within about five      |           | before the fall means before, a first beat   | link_disable_traffic               |
|      | cycles of the fall do not hold the relink    |           | after it means after, and anything else may  |                                    |
|      | and can be sent on the returning link.       |           | go either way.                               |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
| E3   | A broadcast copy is decided when it is       | low       | Broadcast copies are left out of the release | bcast_barrier; dpc_release_wait    |
|      | queued, so a copy of a message that waited   |           | table and its check.                         |                                    |
|      | in the internal function behind another      |           |                                              |                                    |
|      | port's full copy queue can reach a port      |           |                                              |                                    |
|      | after its release, against the release       |           |                                              |                                    |
|      | table.                                       |           |                                              |                                    |
+------+----------------------------------------------+-----------+----------------------------------------------+------------------------------------+
