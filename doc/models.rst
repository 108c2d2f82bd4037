.. ============================================================================
.. models.rst : protocol models and their findings
.. ============================================================================

=================
7 Protocol Models
=================

Two Murphi models check the protocols that the data link layer and the egress
pipeline must keep. ``make model`` runs them with rumur (Debian package) and
compiles the generated checker with ``-O2 -mcx16``. They run outside CI and
each finishes in well under a second.

7.1 Ack, Nak and Replay
=======================

``dv/murphi/replay.m`` models a transmitting and a receiving data link layer
joined by a TLP channel and a DLLP channel, each two messages deep. The
sequence space is 8, at most 3 TLPs are unacknowledged, and one run sends 7
TLPs, so the sequence numbers wrap. The channel may corrupt or nullify a TLP
and may lose a DLLP, three times in a run. The receiver checks the sequence
number on the first beat against the number that a pass of the pending TLP
would give, and learns the LCRC verdict later, so a second TLP can be accepted
behind a pending one and squashed when that verdict fails. A finished run starts
again, so a state from which nothing moves is reported as a deadlock.

The model checks the properties below.

=================================== ==============================================================
Property                            Check
=================================== ==============================================================
In-order exactly-once delivery      Assertion on every delivered TLP
Window rule                         An Ack or Nak outside the window is an error
Replay buffer                       It holds exactly the unacknowledged TLPs
Freedom from deadlock               rumur's stuttering check, with runs restarting
=================================== ==============================================================

The model explores 97,279 states. Its findings are below.

* An Ack that arrives during a replay and purges every TLP still to be
  replayed must end the replay. Without that, the model resent entries that
  were no longer in its buffer. The transmit DLL stops the replay after the TLP
  being sent when an Ack purges everything. An Ack that purges only part lets
  the replay go on: no new TLP is written to the replay RAM during a replay, so
  the words it reads are intact, and the receiver discards the purged TLPs as
  duplicates.
* With the window rule taken as a strict comparison, an Ack or Nak naming
  ACKD_SEQ (which a receiver sends after a bad TLP) is rejected as a protocol
  error. The rule therefore includes ACKD_SEQ.

The writer had to decide the points below.

* The replay timer is taken to expire only when both channels and the
  receiver are idle. This keeps the state space finite and still reaches every
  state in which the link would otherwise stall.
* A full DLLP channel keeps the newest Ack or Nak, because both are
  cumulative.
* A duplicate is acknowledged and a gap is answered by a Nak at the verdict,
  after the first beat has classified the TLP.

The model leaves out the data of TLPs, DLLP CRC errors (a lost DLLP stands for
them), the AckNak latency timer and the REPLAY_NUM rollover's retrain, which it
only records.

7.2 Egress Issue Pipeline
=========================

``dv/murphi/issue.m`` models one source, one egress port and one VC with a
posted and a non-posted queue, one firing per clock cycle. In each cycle the
ingress may enqueue, the scheduler picks at most one eligible queue, the read
engine sends, holds or underruns its oldest issued TLP, and the partner may
free a buffer and return the credit. A pick passes the select, check and issue
stages of the RTL in the three cycles that follow. The check forwards the
credits of the TLP in the issue stage, and the issue stage issues, records and
consumes. An underrun empties all three stages, and a queue is not picked
while it has a TLP in one of them. The queue
has a commit head, an issue pointer and a successor register that is loaded
from the link store (seen one cycle late) or from an enqueue that lands behind
the last issued entry in the same or a later cycle. The header credit counters
are two bits wide, so they wrap. An underrun nullifies the oldest TLP, drops
the later issued ones, returns their credits and rewinds both queues. One run
enqueues three posted and two non-posted TLPs and allows two underruns.

The model checks the properties below.

=================================== ==============================================================
Property                            Check
=================================== ==============================================================
No TLP beyond the Credit Limit      The partner never receives more than its buffers hold
Ordering                            A non-posted TLP never arrives before the posted TLPs
                                    enqueued ahead of it
Exactly-once, in-order delivery     Per class, by index
Credit balance                      Credits available, held by the partner and in flight add
                                    up to the advertisement
Freedom from deadlock               rumur's stuttering check, with runs restarting
=================================== ==============================================================

The model explores 14,631 states (``make model``). Each of the faults below,
planted in a copy of the model, is caught, which shows that the properties can
fail.

=========================================================== ==========================
Planted fault                                               Caught as
=========================================================== ==========================
Successor register loaded only from the link store          Deadlock
Non-posted barrier ignored                                  Ordering assertion
Credit check skipped                                        Credit balance invariant
Rewind without returning the credits of dropped TLPs        Credit balance invariant
Issue stage kept through an underrun                        Issue pointer invariant
=========================================================== ==========================

The model leaves out data credits, completions, relaxed and ID-based ordering,
more than one source, and VC and port arbitration. With one queue per credit
type, two TLPs of one type are never in the check and issue stages together,
so the forward in the check is not exercised here. It is covered by the
assertions on the Credits Consumed counters in the RTL. Completions obey the same
barrier as non-posted requests, and the other sources only add candidates to
the same arbitration.
