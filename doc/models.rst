..
   ============================================================================
   models.rst
   Rumur models of CXS activation and link replay
   ============================================================================

==================
8. Protocol models
==================

8.1 Design
==========

Three protocols of the adapter are model-checked with Rumur before their RTL
is written. ``dv/model/cxs_activation.m`` holds one CXS transmitter and one CXS
receiver with the STOP, ACTIVATE, RUN and DEACTIVATE handshake and the credit
loop between them. ``dv/model/go_back_n.m`` holds ``snz_link_tx`` and
``snz_link_rx`` of one link direction, with the retry buffer, the transmit
pipeline, both timers and retrain. ``dv/model/selective_replay.m`` holds the
same two units in FEC mode, with selective replay, the receive replay buffer,
the replay queue, both timers and retrain. Every signal path between the two
sides of a model has its own delay, chosen freely by the checker, so every race
that the paths allow is explored.

Each model is built at the smallest size at which requests collide. The checks
are invariants, assertions inside rules, cover points and Rumur liveness
properties. A Rumur liveness property requires that from every reachable state
some state that satisfies it can still be reached. A cover point that is never
hit counts as an error, so a model passes only if every race that it lists has
been reached.

``dv/model/check_faults.py`` plants twenty-seven known faults, one at a time, in
copies of the models and requires each to be caught by the named check. It
shows that the checks can fail.

8.2 Running the Models
======================

The models run outside CI. The commands below are run from the repository
root. Every verifier exits with status 0 only when it finds no error and hits
every cover point, and the fault check exits with status 0 only when every
planted fault is caught by its expected check.

.. code-block:: sh

   mkdir -p build/model
   rumur dv/model/cxs_activation.m --threads 4 --output build/model/cxs_activation.c
   cc -O2 -mcx16 -o build/model/cxs_activation build/model/cxs_activation.c -lpthread
   timeout 300 build/model/cxs_activation
   rumur dv/model/go_back_n.m --threads 4 --output build/model/go_back_n.c
   cc -O2 -mcx16 -o build/model/go_back_n build/model/go_back_n.c -lpthread
   timeout 300 build/model/go_back_n
   rumur dv/model/selective_replay.m --threads 4 --output build/model/selective_replay.c
   cc -O2 -mcx16 -o build/model/selective_replay build/model/selective_replay.c -lpthread
   timeout 300 build/model/selective_replay
   python3 dv/model/check_faults.py build/model/faults

``make model`` runs the same steps through ``scripts/run_models.sh``. It and
the fault check take the thread count from the variable ``MODEL_THREADS``
(default 4). Rumur comes from the Debian package ``rumur`` (version
v2025.02.02 was used).

8.3 CXS Activation Model
========================

8.3.1 Contents
--------------

The transmitter stands for the egress port or for an upstream CXS transmitter,
and the receiver stands for the ingress port. Each side takes its handshake
state from its own view of the two wires, as the CXS reference document defines
it. The table gives the states.

=================  ===============  ===============
State              CXSACTIVEREQ     CXSACTIVEACK
=================  ===============  ===============
STOP               0                0
ACTIVATE           1                0
RUN                1                1
DEACTIVATE         0                1
=================  ===============  ===============

The paths between the sides are listed in the next table.

=======================  ===========================================  ====================================
Path                     Model                                        Direction
=======================  ===========================================  ====================================
CXSACTIVEREQ             register copied after any delay              transmitter to receiver
CXSACTIVEACK             register copied after any delay              receiver to transmitter
CXSDEACTHINT             register copied after any delay              receiver to transmitter
CXSCRDGNT                counter of grants in flight                  receiver to transmitter
CXSVALID, CXSCRDRTN      in-order channel of flits and returns        transmitter to receiver
=======================  ===========================================  ====================================

A level path holds at most one change in flight, because the four-phase
handshake changes a wire only after the other wire has answered. The model
asserts this on every change. Flits and credit returns share one channel
because the CXS reference document gives them the same timing. Grants are
identical tokens, so a count describes their channel exactly.

Each side takes one step per clock. A transmitter step can take a grant and
send a flit or return a credit in the same step, and the counter then moves by
the sum. A receiver step can grant and take a flit or return in the same step.
The receiver may also grant in the step in which it raises CXSACTIVEACK, which
the CXS reference document allows.

The transmitter runs in one of two modes, chosen at reset. As an upstream it
may request activation in any STOP state, may deactivate in any RUN state and
may return credits in RUN. As the egress port it follows the rules of
section 8.3.2. The receiver follows the ingress rules. The receiver's link input
and the egress link input change at any time, and the egress stream buffer
gains data at any time while its link is up.

8.3.2 Rules
-----------

The rules below are those of the interface specification, with the points that
it left open decided as listed. They are part of the specification.

1. The egress requests activation only in STOP, only while its link is up and
   ``i_deact_req`` and CXSDEACTHINT are low, and only after the link has come
   up or when its stream buffer holds data. The model also passes without the
   ``i_deact_req`` and CXSDEACTHINT conditions, which are kept to avoid an
   activation that is at once undone.
2. The egress deactivates only from RUN, on CXSDEACTHINT, ``i_deact_req`` or
   link down. If the link falls in ACTIVATE, the request stays asserted until
   CXSACTIVEACK arrives, and the egress then enters RUN and deactivates at
   once, because the handshake has no path from ACTIVATE to STOP.
3. The egress counts every grant in ACTIVATE, RUN and DEACTIVATE. It returns
   credits only in DEACTIVATE, one per clock, and keeps returning grants that
   arrive until it sees CXSACTIVEACK low. A grant never arrives in STOP (this
   is checked).
4. The egress never asserts CXSVALID and CXSCRDRTN in the same clock.
5. The ingress raises CXSACTIVEACK only while the link is active. While the
   link is down in ACTIVATE it holds the upstream in ACTIVATE.
6. The ingress lowers CXSACTIVEACK in DEACTIVATE as soon as every credit is
   back, whether or not the link is active. A version that waits for the link
   fails liveness (fault ``stop_needs_link`` in section 8.6).
7. The ingress grants only in RUN, while the link is active and fewer than
   CXS_MAX_CREDIT credits are outstanding. It may grant in the clock in which
   it enters RUN. It grants nothing in DEACTIVATE, although the CXS reference
   document allows it.
8. The ingress takes flits and credit returns in RUN and DEACTIVATE whether or
   not the link is active. A flit taken while the link is down is dropped and
   its credit is still freed.

8.3.3 Properties
----------------

The model checks the properties in the table.

=====================================================  =========  ==============================================================================
Property                                               Kind       Condition
=====================================================  =========  ==============================================================================
credits conserved                                      invariant  receiver outstanding = grants in flight + transmitter count + items in flight
receiver STOP holds every credit                       invariant  receiver in STOP implies no credit outstanding
transmitter STOP holds no credit                       invariant  transmitter in STOP implies count, grants and items in flight all zero
credit granted to a transmitter in STOP                assertion  on every grant taken
flit sent outside RUN                                  assertion  on every send
flit received outside RUN and DEACTIVATE               assertion  on every flit taken by the receiver
credit return received outside RUN and DEACTIVATE      assertion  on every return taken by the receiver
flit or return without an outstanding credit           assertion  on every item taken by the receiver
transmitter holds more than CXS_MAX_CREDIT             assertion  on every transmitter step
CXSACTIVEREQ or CXSACTIVEACK changed twice in flight   assertion  on every change of either wire
both sides reach RUN or STOP                           liveness   both in RUN, or both in STOP
transmitter can reach RUN with a credit                liveness   both in RUN and the transmitter holds a credit
both sides return to a quiet STOP                      liveness   both in STOP with every count and channel empty
=====================================================  =========  ==============================================================================

A credit is never reused because every item that the transmitter sends must
find a credit outstanding at the receiver, and the conservation invariant
accounts for every credit in every place. The flit-outside-RUN assertion
follows from the send rule, so it catches only a change to that rule. The
receive-side assertions are the ones that check the races.

The model hits each cover point in the table.

=========================================  ===============================================================
Cover point                                Race
=========================================  ===============================================================
grant arrives in ACTIVATE                  CXSCRDGNT overtakes CXSACTIVEACK
grant arrives in DEACTIVATE                grant issued in RUN reaches a transmitter that has deactivated
grant meets a send                         counter unchanged by a grant and a flit in one clock
grant meets a return                       counter unchanged by a grant and a return in one clock
grant in the clock that enters RUN         receiver grants with the rise of CXSACTIVEACK
flit arrives in DEACTIVATE                 flit in flight when CXSACTIVEREQ falls
flit dropped while the link is down        ingress link falls with flits in flight
grant meets an arrival                     receiver grants and frees a credit in one clock
acknowledge held off by link down          upstream held in ACTIVATE
=========================================  ===============================================================

8.3.4 What the Model Leaves Out
-------------------------------

The model leaves out the points below. Each is covered by the unit tests or
does not change the handshake.

* Parity and quarantine. A quarantine clear acts as a port reset of both sides,
  which the model does not hold.
* The two-flop synchronizer and the parity settling time on CXSACTIVEREQ.
  These only lengthen the delay of that path, which the model already leaves
  free.
* The ingress slot queue. A free choice not to grant stands for a full queue.
* A flit and a credit return in the same clock from an upstream transmitter.
  The ingress must free two credits in that clock. The model does not send
  both at once.
* Data content, CXSCNTL and continuous-data mode.
* The ingress grant in DEACTIVATE that the CXS reference document allows.

8.3.5 Results
-------------

The table gives the measured runs of the committed model (CXS_MAX_CREDIT = 3,
both transmitter modes in one run) and of size variants made by changing that
constant. Runs used 8 threads.

================  ==========  ============  =============  ==========
CXS_MAX_CREDIT    States      Rules fired   Time           Result
================  ==========  ============  =============  ==========
2                 3,392       18,766        0.04 s         pass
3                 7,520       44,766        0.08-0.23 s    pass
4                 15,344      95,870        0.20 s         pass
================  ==========  ============  =============  ==========

The runs at sizes 2 and 4 were made before the cover points were added. Cover
points do not change the state count.

8.4 Go-Back-N Model
===================

8.4.1 Contents
--------------

The model holds data traffic in one direction. The transmitter is
``snz_link_tx`` and the receiver is ``snz_link_rx`` of the far side. The
reverse direction carries the far acknowledge and NAK, regenerated in every
flit, and carries no data of its own. The sizes are given in the table.

===================  =======  =======================================================
Constant             Value    Meaning
===================  =======  =======================================================
SEQ_MOD              8        3-bit sequence numbers (256 in the RTL)
RETRY_DEPTH          4        retry buffer rows and window (128 or 32 in the RTL)
NUM_PACKETS          9        data flits sent, so the sequence wraps once
PIPE_STAGES          2        transmit pipeline stages after the flit is built
FWD_DEPTH            2        flits on the forward wire
REV_DEPTH            2        flits on the reverse wire
RETRAIN_LIMIT        2        replays without progress that start a retrain
===================  =======  =======================================================

With SEQ_MOD equal to twice RETRY_DEPTH the model has the same ratio as the
large build, which is where the sequence comparisons are tightest.

The transmitter holds the next sequence number, the oldest unacknowledged
number (the far acknowledge plus one), the replay pointer, the no-progress
count, the retry buffer rows and the pipeline. On each flit cycle it builds a
replay flit if a replay is in progress, else a new data flit if one is offered
and the window has room, else an idle flit carrying the next sequence number.
The built flit spends PIPE_STAGES flit cycles in the pipeline before it is on
the wire. An acknowledge or NAK that arrives meanwhile does not recall it. A
replay reads the retry buffer, so a row that has been overwritten would be sent
with the wrong data and be caught by the receiver's delivery check.

The receiver holds the expected sequence number, the discard state and the
pending NAK. Each wire is an in-order channel that can corrupt any flit, which
the receiving side then sees as a CRC error. The forward wire blocks the
transmitter when it is full, and the reverse side sends a flit whenever its
wire has room.

Timers hold no state. The replay timer can expire whenever flits are
outstanding and the NAK timer whenever the receiver is in discard state. Two
timer modes are chosen at reset. With eager timers a timer can expire at any
such moment, including with acknowledges in flight. With quiet timers a timer
expires only when nothing that could end the wait is still in flight, which
stands for a timeout longer than the round trip. Retrain is either enabled,
both from the no-progress count and as a request at any time, or disabled. The
four combinations are explored in one run.

A retrain empties both wires and the transmit pipeline, clears the
no-progress count, the pending NAK and the discard state, keeps the expected
sequence, the next sequence and the retry buffer, and starts a replay of every
unacknowledged flit that counts as the first of a new count.

8.4.2 Rules
-----------

The rules below are those of the architecture and its review, with the points
that they left open decided as listed. They are part of the specification.

1. Sequence comparison in ``snz_link_rx``, with d = (seq - expected) mod 256.
   A data flit with d = 0 is accepted. A data flit with d from 1 to
   RETRY_DEPTH - 1 is ahead, and a data flit with any other d is a duplicate
   and is dropped without a NAK. An idle flit with d = 0 ends discard state,
   and an idle flit with any other d is ahead. An idle flit is never behind,
   because it carries the next new sequence number, and it can be a full
   RETRY_DEPTH ahead (d = 128 in the large build), while a duplicate can be a
   full RETRY_DEPTH behind. A single split of the sequence space at 128 cannot
   tell these two apart (section 8.7.1).
2. A flit that is ahead, or a flit with a bad CRC, puts the receiver into
   discard state and requests one NAK if it was not already in discard state.
   Further errors in discard state request nothing.
3. The pending NAK is placed in the header of exactly one outgoing flit and
   then cleared. The NAK timer requests it again while discard state lasts.
4. Accepting the expected data flit, or an idle flit with the expected
   sequence, ends discard state and also clears a NAK that is still pending.
5. At the transmitter the acknowledge of a CRC-good flit is applied first. Any
   advance clears the no-progress count. A NAK in the same flit is then acted
   on, so a NAK with progress leaves the count at 1.
6. A NAK whose acknowledge + 1 equals the next new sequence number starts no
   replay, stops none and is not counted. Any other NAK starts a replay from
   acknowledge + 1, restarting a replay that is in progress, and adds 1 to the
   no-progress count.
7. The replay timer starts a replay from the oldest unacknowledged flit and
   adds 1 to the count. It runs only while flits are outstanding.
8. An acknowledge that arrives during a replay does not move the replay
   pointer. The rows it frees still hold their flits, because no new flit is
   written during a replay, so the replayed duplicates are correct and dropped.
9. Replay flits are sent on consecutive flit cycles from the first flit cycle
   of the replay. No idle flit is sent during a replay, so the retry buffer
   read must be started early enough to fill the first replay flit cycle
   (section 8.7.2).
10. Retrain also drops the flits in the ``snz_link_tx`` pipeline. They are
    sent again by the replay that follows, because they were written into the
    retry buffer when they were built.
11. The no-progress count saturates at the retrain threshold.

8.4.3 Properties
----------------

The model checks the properties in the table.

====================================================================  =========  ==============================================================
Property                                                              Kind       Condition
====================================================================  =========  ==============================================================
data flit delivered out of order or twice                             assertion  an accepted flit is the next packet in order
sequence classified ahead is not ahead                                assertion  classification agrees with the true packet number
sequence classified as duplicate is not a duplicate                   assertion  classification agrees with the true packet number
data flit beyond the window of the acknowledges on the wire           assertion  on every data flit leaving the pipeline
replay pointer outside the retry buffer                               assertion  on every replay flit
acknowledge ahead of the transmitted sequence                         assertion  on every acknowledge taken
acknowledge misread across the wrap                                   assertion  the modulo advance gives the true packet number
acknowledge ahead of delivery                                         assertion  on every acknowledge taken
retrain from replays on a link that sent no data                      assertion  on every retrain from the no-progress count
retrain from replays without a corrupted flit                         assertion  same, with quiet timers only
acknowledge behind delivery                                           invariant  oldest unacknowledged <= expected <= next
retry window                                                          invariant  at most RETRY_DEPTH flits outstanding
every packet delivered and acknowledged                               liveness   all delivered, all acknowledged, no discard, no replay
====================================================================  =========  ==============================================================

The packet number in each flit is checker state. The RTL sees only its
sequence number, which is the packet number modulo SEQ_MOD. Because retrain can
be disabled, the liveness property shows that NAKs and timers alone recover
from every reachable state once corruption stops. With retrain enabled it is
weaker, because a retrain request is always possible.

The model hits each cover point in the table.

==========================================  ===================================================
Cover point                                 Case
==========================================  ===================================================
idle flit ends discard                      design review finding 11
idle flit a whole window ahead              sequence rule 1
duplicate a whole window behind             sequence rule 1
NAK with nothing to replay                  rule 6
NAK restarts a replay across the wrap       NAK during a replay while the sequence wraps
NAK meets a data flit in the pipeline       built flit not recalled
retrain on replays without progress         design review finding 4
retrain with flits outstanding              replay after retrain
==========================================  ===================================================

8.4.4 What the Model Leaves Out
-------------------------------

The model leaves out the points below.

* Data in the reverse direction. Its go-back-N is the same protocol, and its
  acknowledges and NAKs already travel on every reverse flit.
* Slot maps, remote credits and freed counts. Freed counts are absolute values
  like the acknowledge, and the model checks the acknowledge.
* The rule that bad flits are ignored until the first CRC-good flit after link
  up, link down, and credit initialization.
* Timer values and the round trip. Timers expire at free moments, limited only
  as described in section 8.4.1.
* The replay timer during a replay in quiet mode. In eager mode it can expire
  at any time.
* Fairness. The liveness property shows that completion can always be
  reached, not that it must be. A livelock that depends on the relative speed
  of the two sides would not be found.
* A pipeline of the full four stages and wires of realistic depth. The pipeline
  and the wire both add delay before the receiver, and two stages are enough to
  let a NAK meet several flits already built.

8.4.5 Results
-------------

The table gives the two measured runs of the committed model on 8 threads. Most
of the time is spent in the liveness proof, which runs mostly on one thread.

==============  =============  ===========  ==========  ==========  ==========
States          Rules fired    Time         User time   Memory      Result
==============  =============  ===========  ==========  ==========  ==========
8,278,012       51,355,672     103-136 s    158-167 s   391 MiB     pass
==============  =============  ===========  ==========  ==========  ==========

Two later runs by ``make model`` on 4 threads, on a machine shared with other
jobs, reached the same counts in 83 s and 111 s.

8.5 Selective Replay Model
==========================

8.5.1 Contents
--------------

The model holds data traffic in one direction in FEC mode. The transmitter is
``snz_link_tx`` and the receiver is ``snz_link_rx`` of the far side, both with
the selective replay of section 13.6. The reverse direction carries the far
acknowledge in every flit, and the run at the head of the receiver's NAK send
queue when there is one. It carries no data of its own. The sizes of the model
and of the RTL are given in the table.

===================  =======  ==============  ==================================================
Constant             Model    RTL             Meaning
===================  =======  ==============  ==================================================
SEQ_MOD              8        512             sequence numbers
RETRY_DEPTH          4        256 or 64       window, retry buffer rows and receive buffer rows
FIRST_ID             3        0               number of the first data flit
NUM_PACKETS          6        no limit        data flits sent (3 to 8)
QUEUE_DEPTH          2        16              runs in the replay queue
NAK_DEPTH            1        4               runs in the NAK send queue
FWD_DEPTH            2        not a size      flits on the forward wire
REV_DEPTH            1        not a size      flits on the reverse wire
===================  =======  ==============  ==================================================

RETRY_DEPTH 4 is the smallest window in which runs collide. It can hold two
missing runs with a held flit between them, one of them two flits long (for
example 3 missing, 4 held, 5 and 6 missing). A window of 2 holds one run only,
and a window of 3 holds two runs only when both are single flits. With SEQ_MOD
equal to twice RETRY_DEPTH the model has the ratio of the large build, in which
a duplicate a whole window behind and an idle flit a whole window ahead lie
closest together. The small build's ratio of 8 leaves more room.

Numbering starts at 3 instead of 0. The protocol uses numbers only modulo
SEQ_MOD, so the first number only places the wrap. Six data flits then fill
the window, slide it by more than a window and cross from 7 to 0 with the
window full.

The NAK send queue holds one run, the smallest queue that can be full. A run
found or formed by the NAK timer while another waits is then dropped, as
section 13.6.3 gives for a full queue. The RTL's four runs are a size chosen
for throughput, and the rule is the same at any depth. With one place the
model never has two runs waiting in the receiver, although a queued run and a
run on the reverse wire can be in flight together. The replay queue holds two
runs, the smallest queue in which a run waits behind another and a third is
dropped. The reverse wire holds one flit. The first version of the model had
two, and with the NAK send queue added that size did not finish within the
limit of 300 s (section 8.5.6).

The transmitter holds the next number ``n``, the oldest unacknowledged number
``u``, the retry buffer rows and the replay queue. Replays are read from the
retry buffer. A freed row is undefined in the model, so a replay that reads
one is an error. The receiver holds the expected number ``e``, the highest
next number ``h`` shown by the sender, the held bitmap and the receive replay
buffer, both indexed by number modulo RETRY_DEPTH, and the NAK send queue. The
delivery of a held flit is a step of its own, so arrivals, acknowledges and
replays fall between the deliveries of a backlog in every order.

The paths between the two sides are listed in the table.

==========================  =====================================================  =======================
Path                        Model                                                  Direction
==========================  =====================================================  =======================
Data and idle flits         in-order channel of FWD_DEPTH flits                    transmitter to receiver
Acknowledge and NAK run     in-order channel of REV_DEPTH headers                  receiver to transmitter
==========================  =====================================================  =======================

Either wire can lose any flit. A corrupted flit is counted as bad and does
nothing else (section 13.5), so it acts as a lost flit and the model has lost
flits only. A lost reverse flit loses its acknowledge and its NAK run. Losses
are not bounded, because the state space stays finite without a bound.

Timers hold no state. The replay timer can expire whenever flits are
outstanding and no retrain is in progress, and its replay takes the flit cycle
in which it expires. The NAK timer can fire whenever ``e`` is missing and no
retrain is in progress, whether or not the run at ``e`` was requested. A timer
that can expire at any such moment covers every timeout value, so clearing a
timer (on acknowledge progress and head replays for the replay timer, on an
advance of ``e`` and on its own firing for the NAK timer) removes no behaviour
and is not modelled.

Retrain is either enabled, as a request at any time, or disabled, and both are
explored in one run. A retrain lasts from its start step to its end step.
Neither side sends a flit in between, and the flits already on the wires may
still arrive or be lost. Whatever is left on the wires is lost at the end. One
flag stands for the retrain of both dies.

8.5.2 Rules
-----------

The model follows the rules of section 13.6 listed below. Numbers are
compared modulo 512 in the RTL and modulo SEQ_MOD in the model.

1. Every good flit shows the sender's next number ``N``, a data flit's number
   + 1 or an idle flit's number. When ``N`` lies 1 to RETRY_DEPTH above ``e``
   and above ``h``, the numbers from the old ``h`` to ``N - 1``, less a data
   flit's own number, form one found run and ``h`` becomes ``N`` (section
   13.6.2, step 2).
2. A found run is placed in the NAK send queue at once, in arrival order. A run
   that finds the queue full is dropped, and a run found during a retrain is
   not queued (section 13.6.3).
3. A data flit whose number is held is a duplicate, at ``d = 0`` as well, and
   at ``d = 0`` the held copy is delivered. Otherwise a flit at ``d = 0`` is delivered, a
   flit at ``d`` = 1 to RETRY_DEPTH - 1 is held, and any other data flit is a
   duplicate. Every delivery removes its number from the held set (section
   13.6.2, step 3).
4. Every reverse flit carries the acknowledge ``e - 1`` and takes the run at
   the head of the NAK send queue, if there is one (sections 13.6.2 and
   13.6.3).
5. The NAK timer run starts at ``e`` and stops before the first held number
   after ``e``, or ends at ``h - 1``. It is queued in the step in which the
   timer fires and is dropped at a full queue (section 13.6.3).
6. The transmitter applies the acknowledge of a flit before its run. Of the
   run it keeps the numbers that are sent and unacknowledged, by the formula
   of section 13.6.4, and queues nothing when none are left. The replay queue
   keeps arrival order, and a run that finds it full is dropped.
7. Each flit cycle sends the timer replay of the oldest unacknowledged flit,
   else the next number of the head run, else a new data flit if one is
   offered and the window has room, else an idle flit. Numbers of the head run
   that are acknowledged by then are skipped without a flit cycle, and a run
   left with no numbers leaves the queue. The timer replay leaves the queue
   unchanged, so it can fall between two flits of a run (section 13.6.4).
8. At the start of a retrain the receiver keeps ``e``, ``h`` and its held
   flits and empties its NAK send queue, and the transmitter empties its
   replay queue. While the retrain lasts neither timer runs, the transmitter
   ignores arriving NAK runs and takes their acknowledges, and the receiver
   goes on delivering held flits. At the end the transmitter queues one run of
   every unacknowledged flit, ``u`` to ``n - 1``, if any flit is outstanding
   (sections 13.6.3 and 13.6.6).

The model departs from section 13.6 in the points below.

* The NAK timer run is queued in the step in which the timer fires. The RTL
  may queue it up to 4 clocks later, from the state at the start of the firing
  clock, and drops it if ``e`` advances meanwhile. A replay can be held in
  those clocks, so an RTL timer run can request a number that is held by the
  time it is queued. The replay of that number is then dropped as a
  duplicate. The model's check
  that a run requests only missing numbers holds because its queueing is
  immediate.
* A timer run and a found run of the same clock are two steps in the model.
  The free order of steps contains the order of section 13.6.3, timer run
  first.
* The held copy at ``e`` is delivered by the next delivery step, not in the
  flit cycle of the arriving copy.
* The idle flit that section 13.6.4 sends when a replay becomes due carries
  ``n``, as an idle flit sent in the step before does, so the free order of
  steps contains it.
* The upper limit of the clipping never acts, because ``h`` never passes
  ``n`` and link down is not modelled.

8.5.3 Properties
----------------

The model checks the properties in the table.

================================================  =========  ======================================================================
Property                                          Kind       Condition
================================================  =========  ======================================================================
data flit delivered out of order or twice         assertion  a flit delivered from the wire is the next packet in order
held flit delivered out of order or twice         assertion  a flit delivered from the buffer is the next packet in order
flit held outside the receive window              assertion  a flit is held only from ``e + 1`` to ``e + RETRY_DEPTH - 1``
held entry holds another flit                     assertion  a flit dropped as already held has the held flit's number
flit classified as duplicate is not a duplicate   assertion  its true number is up to RETRY_DEPTH behind ``e``
next number misread across the wrap               assertion  the modulo next number gives the true number
NAK run requests a number that is not missing     assertion  every number of a queued found or timer run is missing
replay of a number outside the retry window       assertion  every replay reads the row of a sent, unacknowledged flit
acknowledge ahead of the transmitted sequence     assertion  on every acknowledge taken
acknowledge misread across the wrap               assertion  the modulo advance gives the true number
acknowledge ahead of delivery                     assertion  on every acknowledge taken
NAK run outside the retry window                  assertion  every clipped run lies from ``u`` to ``n - 1``
acknowledge behind delivery                       invariant  ``u`` <= ``e``
highest number seen between e and the window end  invariant  ``e`` <= ``h`` <= ``e + RETRY_DEPTH``
highest number seen was sent                      invariant  ``h`` <= ``n``
retry window                                      invariant  at most RETRY_DEPTH flits outstanding
held flits inside the receive window              invariant  every held row holds its own flit from ``e`` to ``h - 1``
every packet delivered and acknowledged           liveness   all delivered and all acknowledged
================================================  =========  ======================================================================

The packet number in each flit is checker state, as in the go-back-N model.
The window invariant shows that the transmitter never sends beyond its window,
and the receive window assertion and invariant show that no held flit is
written outside the window or over another. A read of an empty receive buffer
row or of a freed retry buffer row is an error too, because both are
undefined. Because retrain can be disabled, the liveness property shows that
NAK runs and the two timers recover from every reachable state once losses
stop.

The model hits each cover point in the table.

================================================  =======================================================
Cover point                                       Case
================================================  =======================================================
two missing runs in the window                    two runs pending at the receiver
found run dropped at a full NAK send queue        section 13.6.3
timer run dropped at a full NAK send queue        section 13.6.7
NAK timer run stops before a held number          section 13.6.3
NAK run across the sequence wrap                  section 13.6.7
stale run clipped at the transmitter              section 13.6.4, a run that holds acknowledged numbers
stale run wholly acknowledged on arrival          section 13.6.7, a run with no numbers left
second NAK run queued                             two runs pending at the transmitter
NAK dropped at a full replay queue                section 13.6.4
timer replay of a flit in a queued NAK run        section 13.6.7
queued run partly acknowledged before its replay  section 13.6.4
queued run wholly acknowledged before its replay  section 13.6.7
replay written while held flits drain             section 13.6.7
flit at e while its held copy waits               section 13.6.2, section 8.5.4
held flit received again                          section 13.6.7
retrain during a backlog                          section 13.6.7
run found during a retrain                        section 13.6.3
NAK run ignored during a retrain                  section 13.6.6
delivery across the sequence wrap                 sequence wrap
duplicate a whole window behind                   section 13.6.7, a timer replay a whole window behind ``e``
idle flit a whole window ahead                    section 13.3.2, a run of RETRY_DEPTH numbers
================================================  =======================================================

8.5.4 Finding That Became a Rule
--------------------------------

The first version of the model was written before section 13 was final. A
variant of it that followed the architecture, which delivers every good data
flit at ``e``, failed the invariant on held flits, because the held copy of
``e`` stayed in its row after the arriving copy was delivered (section 8.7.5).
The first version took the fix as a rule of its own, and section 13.6.2 now
specifies it. The planted fault ``arrival_at_held_e_delivered`` puts the
architecture's rule back into the present model, which fails the same
invariant after 5,446 states with the same sequence of events.

The present model found no counterexample to section 13.6.

8.5.5 What the Model Leaves Out
-------------------------------

The model leaves out the points below, besides those of section 8.5.2.

* Data in the reverse direction, slot maps, remote credits and freed counts,
  as in section 8.4.4.
* The FEC code. A corrected flit is a good flit, and an uncorrectable or
  CRC-bad flit acts as a lost flit.
* Head replays, the no-progress count (section 13.6.5), the bad-flit run and
  the lane correction rule, which start a retrain. Retrain is a request at any
  time.
* Link down, reset and the counters.
* Timer values and the round trip. Timers expire at free moments.
* Clock-level timing. Flit cycles of the two sides are steps in any order, so
  the model does not show that the receiver delivers one flit per flit cycle
  or that a replay is read a clock ahead of its flit cycle.
* The two dies' own retrain spans. The model has one flag, so a reverse flit
  sent by a die that has left the retrain never reaches a transmitter that is
  still in it.
* The two-port RAM of the receive replay buffer. The model shows that a
  replay is written while held flits drain, and the RAM wrapper must take the
  write and the read in one clock.
* Fairness, as in section 8.4.4.
* The RTL's sizes of section 8.5.1, which are a NAK send queue of four runs,
  a replay queue of sixteen, a window of 256 or 64 with numbers modulo 512,
  and any number of flits. Runs longer than four, deeper wires and the ratio
  of 8 of the small build are not explored either.

8.5.6 Results
-------------

The table gives the run of the committed model by ``make model`` on 4
threads, on a machine shared with other jobs. Most of the time is spent in the
liveness proof. The memory was measured in a separate run of the same
verifier, which reached the same counts in 75 s.

==============  =============  ===========  ==========  ==========
States          Rules fired    Time         Memory      Result
==============  =============  ===========  ==========  ==========
3,611,750       23,025,584     80 s         196 MiB     pass
==============  =============  ===========  ==========  ==========

The variants below were each run once with the change named, on 4 threads
unless stated. They are not committed. The variant on 2 threads ran beside
another verifier. The two variants that were stopped explored their whole
state space without an error and hit every cover point, and the count given
is the number of states left to the liveness proof. The last four variants
have every cover point removed, so that only the assertions, invariants and
liveness property decide them.

==========================================================  ==============  ========  ===================================================
Variant                                                     States          Time      Result
==========================================================  ==============  ========  ===================================================
NAK_DEPTH 2 and REV_DEPTH 2                                 over 46.4 M     300 s     no error in the search, liveness not decided, stopped
NAK_DEPTH 1 and REV_DEPTH 2                                 over 15.7 M     300 s     no error in the search, liveness not decided, stopped
NAK_DEPTH 1 and REV_DEPTH 2, five flits from 4 (2 threads)  10,721,810      289 s     pass
NAK timer removed                                           270,054         4 s       pass
replay timer removed                                        1,875,300       33 s      pass
both timers removed                                         74,063          1 s       liveness "every packet delivered and acknowledged"
                                                                                      violated
no replay after a retrain                                   3,538,574       67 s      pass
==========================================================  ==============  ========  ===================================================

Each timer alone recovers every lost flit, and so does the pair without the
replay after a retrain, so none of these changes is caught (section 8.6).

8.6 Planted Faults
==================

``check_faults.py`` applies each fault in the table to a copy of its model and
expects the named check to fail. The run by ``make model`` on 4 threads caught
all twenty-seven. That run of ``make model``, the three verifiers included,
took 512 s.

=============================  ==============  ===========================================================  =======================================================
Fault                          Model           Change                                                        Caught by
=============================  ==============  ===========================================================  =======================================================
stop_with_credit_out           activation      ingress enters STOP with credits outstanding                 receiver STOP holds every credit
grant_in_activate_dropped      activation      egress ignores a grant in ACTIVATE                           credits conserved
grant_meeting_send_lost        activation      grant lost when it meets a send or return                    credits conserved
no_return_in_deactivate        activation      transmitter returns no credit in DEACTIVATE                  both sides reach RUN or STOP
stop_needs_link                activation      ingress lowers CXSACTIVEACK only while the link is up        both sides return to a quiet STOP
send_in_activate               activation      egress sends in ACTIVATE                                     flit sent outside RUN
dropped_flit_keeps_credit      activation      flit dropped at link down does not free its credit           credits conserved
request_in_deactivate          activation      transmitter requests again before CXSACTIVEACK falls         CXSACTIVEREQ changed twice in flight
idle_by_half_window            go-back-N       architecture's split of the sequence space at half           sequence classified as duplicate is not a duplicate
duplicate_taken_as_ahead       go-back-N       a duplicate RETRY_DEPTH behind is taken as ahead             sequence classified ahead is not ahead
idle_keeps_discard             go-back-N       only a data flit ends discard state (finding 11)             every packet delivered and acknowledged
empty_nak_counted              go-back-N       a NAK with nothing to replay is counted (finding 11)         retrain from replays on a link that sent no data
retrain_keeps_count            go-back-N       retrain keeps the no-progress count (finding 4)              retrain from replays without a corrupted flit
window_one_too_wide            go-back-N       window test uses <= RETRY_DEPTH                              retry window
retrain_without_replay         go-back-N       retrain starts no replay                                     retrain from replays without a corrupted flit
window_one_too_wide            selective       window test uses <= RETRY_DEPTH                              retry window
duplicate_held_as_ahead        selective       a duplicate RETRY_DEPTH behind is held                       flit held outside the receive window
ack_of_highest_received        selective       acknowledge carries h - 1 instead of e - 1                   acknowledge ahead of delivery
idle_shows_one_more            selective       an idle flit shows its number + 1 as the next number         highest number seen was sent
drain_keeps_entry              selective       a delivered held flit stays in the held bitmap               held flits inside the receive window
acknowledged_not_skipped       selective       acknowledged numbers of a queued run are replayed            replay of a number outside the retry window
duplicate_moves_next_seen      selective       a duplicate's next number can move h                         next number misread across the wrap
ack_only_with_nak              selective       acknowledge taken only from headers with a NAK run           every packet delivered and acknowledged
timer_run_takes_held           selective       the NAK timer run includes the first held number after it    NAK run requests a number that is not missing
found_run_from_e               selective       a found run starts at ``e`` instead of the old ``h``         NAK run requests a number that is not missing
arrival_at_held_e_delivered    selective       a copy arriving at a held ``e`` is delivered (architecture)  held flits inside the receive window
stale_run_not_clipped          selective       every received run is queued whole                           NAK run outside the retry window
=============================  ==============  ===========================================================  =======================================================

A NAK that is ignored during a replay, or the NAK timer removed, is not caught
in the go-back-N model. Both only slow recovery, because the replay in progress
or the replay timer still resends every lost flit. In the selective replay
model the NAK timer removed, the replay timer removed, or the replay after a
retrain removed, is not caught either (section 8.5.6), because each timer alone
recovers every lost flit. A NAK send queue that overwrites its last run
instead of dropping the new one is not caught for the same reason, and it was
not planted.

8.7 Counterexamples and Directed Tests
======================================

8.7.1 Idle Flit a Whole Window Ahead
------------------------------------

The first run of the go-back-N model, with the half-space comparison of the
architecture, stopped on the check that a flit taken for a duplicate really is
one. The transmitter filled its window with data flits 0 to 3, every one of
them was corrupted, and the idle flit that followed carried sequence 4, the
next new number. At the receiver d = 4 = SEQ_MOD / 2, so the flit was taken for
a duplicate. The fix is sequence rule 1 of section 8.4.2.

The model shows that this idle flit reaches only a receiver that is already in
discard state (a cover point that requires the opposite is never hit), so both
classifications act alike at the ports. The test therefore checks the outcome,
and ``snz_link_rx`` carries an assertion that an idle flit is never taken for a
duplicate.

The table gives the directed test for the large build.

=========  ==================================================================================================
Step       Stimulus and expected result
=========  ==================================================================================================
Stimulus   After link up, one CRC-good idle flit with sequence 0. Then data flits 0 to 127 with bad CRC, sent
           while no acknowledge arrives, then a CRC-good idle flit with sequence 128, then the replay of 0 to
           127 with good CRC.
Expected   One NAK with acknowledge 255 after the first bad flit, and no further NAK before the replay. The
           idle flit with sequence 128 is not accepted and requests no NAK. The replay is accepted in order and
           the local acknowledge reaches 127. The assertion on the idle flit does not fire.
=========  ==================================================================================================

8.7.2 Idle Flit During a Replay
-------------------------------

Sequence rule 9 came from two variants of the model that let the transmitter
send an idle flit in any flit cycle of a replay, for example while the first
row is read from the retry buffer.

With the idle flit carrying the next new sequence number, the check that a
retrain from the no-progress count follows a corrupted flit failed after
18,398 states. A retrain started a replay from 1 with flits 1 to 3
outstanding. The idle flit sent ahead of the first replay flit carried 4, so
the receiver, expecting 1, entered discard state and sent a NAK. The NAK
restarted the replay and raised the count to the limit, and the link retrained
again with no error on either wire. On the RTL every replay that starts with
such an idle flit triggers the next one.

With the idle flit carrying the replay pointer, the classification check failed
after 3,619 states. A replay of flits that the receiver already holds puts the
pointer behind the expected number, and the idle flit was then taken as ahead
and caused a needless NAK. With that check removed, the variant did not finish
within 14 minutes (3.2 GB of states) and was stopped, so its effect on
delivery is not known.

Neither value is safe, so no idle flit may be sent between the first and the
last flit of a replay. The fix is sequence rule 9 of section 8.4.2.

The table gives the directed test.

=========  ==================================================================================================
Step       Stimulus and expected result
=========  ==================================================================================================
Stimulus   Ten data flits outstanding and the packer idle. A NAK with acknowledge + 1 at the oldest flit, and
           separately a retrain request.
Expected   The lane monitor sees the replayed flits on consecutive flit cycles with consecutive sequence
           numbers, and no idle flit between the first and the last. No further NAK arrives from the far
           receiver, and the no-progress count is 1 after the replay.
=========  ==================================================================================================

8.7.3 Activation Handshake
--------------------------

No counterexample arose in the activation model except from the planted faults
of section 8.6. The tests below drive the races that the cover points of section
3.3 reach, with the outcome that the model requires. They are written for the
ingress and egress unit testbenches, with the far side played by the
testbench.

.. list-table::
   :header-rows: 1
   :widths: 6 47 47

   * - Test
     - Stimulus
     - Expected
   * - A1
     - Egress in ACTIVATE receives two CXSCRDGNT pulses before CXSACTIVEACK arrives.
     - Both credits counted. No CXSVALID before RUN. Two flits sent in RUN without further grants.
   * - A2
     - Egress in RUN with one credit sends a flit in the clock in which a grant arrives.
     - Counter stays at 1 and a second flit is sent in the next clock.
   * - A3
     - Egress lowers CXSACTIVEREQ with 2 credits, then 3 grants arrive, one of them in the clock of a return.
     - Five CXSCRDRTN pulses in total, one per clock, counter never above CXS_MAX_CREDIT. STOP only after CXSACTIVEACK falls, with the counter at 0.
   * - A4
     - Upstream sends its last flit and lowers CXSACTIVEREQ in the same clock, the flit delayed by 3 clocks, then returns its other credits.
     - Ingress accepts the flit in DEACTIVATE, then takes the returns, and lowers CXSACTIVEACK only after the last return. No grant in DEACTIVATE.
   * - A5
     - Link down while the upstream is in ACTIVATE.
     - No CXSACTIVEACK and no grant until the link is active again. CXSACTIVEACK rises after the link rises, with a grant no earlier than that clock.
   * - A6
     - Link falls in RUN with flits in flight, then the upstream deactivates and returns its credits.
     - Flits dropped and counted, each credit freed. Ingress reaches STOP while the link is still down.
   * - A7
     - Ingress grants in the clock in which it raises CXSACTIVEACK. Later a flit, and then a return, each arrive in a clock in which the ingress grants.
     - Outstanding count unchanged in that clock. Never more than CXS_MAX_CREDIT outstanding.
   * - A8
     - Egress link falls in ACTIVATE.
     - Request held until CXSACTIVEACK, then RUN and DEACTIVATE, no flit sent, every credit returned.

8.7.4 Go-Back-N Directed Tests
------------------------------

The tests below come from the planted faults and cover points of the
go-back-N model. They are written for the top-level testbench with two
adapters back to back.

.. list-table::
   :header-rows: 1
   :widths: 6 47 47

   * - Test
     - Stimulus
     - Expected
   * - G1
     - Idle link, one idle flit corrupted, then a long run with a bit error on one idle flit in every 1000.
     - One NAK per error with nothing replayed, no replay counted, discard state ended by the next good idle flit, no retrain.
   * - G2
     - Lane stuck in the middle of a replay.
     - One retrain, after which the replay is the first of a new count. No second retrain. Every packet delivered once.
   * - G3
     - Far acknowledges held back until 128 flits (32 small) are outstanding, with the packer offering data.
     - Only idle flits are sent while the window is full. No data flit at oldest + RETRY_DEPTH.
   * - G4
     - Replay that leaves a duplicate RETRY_DEPTH behind expected (replay timer set below the round trip).
     - Duplicate dropped with no NAK and no discard state.
   * - G5
     - NAK during a replay whose range crosses sequence 255 to 0.
     - Replay restarts from the NAK's acknowledge + 1, each packet delivered once.
   * - G6
     - NAK arriving while data flits are in the ``snz_link_tx`` pipeline.
     - Those flits are still sent. The receiver drops or discards them and delivery stays in order.
   * - G7
     - Retrain requested with flits outstanding and in the pipeline.
     - Every unacknowledged flit replayed, no loss, count restarted at 1.

8.7.5 Flit at e While Its Held Copy Waits
-----------------------------------------

The architecture delivers every good data flit at ``e``. A variant of the
selective replay model that followed this rule failed the invariant on held
flits after 9,547 states. Flits 3 and 4 were sent and 3 was lost. Flit 4 was
held, the timer replay of 3 arrived and was delivered, and ``e`` became 4 with
flit 4 held and waiting for its delivery step. The acknowledge of 3 reached the
transmitter, whose replay timer then sent the oldest unacknowledged flit, 4.
That copy arrived at ``e`` and was delivered, so ``e`` became 5 while row 0
still held flit 4. The stale entry lies behind ``e``. When ``e`` comes round to
the row again it is delivered in place of flit 8, or it makes the receiver
drop flit 8 as already held.

In the RTL the same meeting is expected after a retrain during a backlog. The
replay of every unacknowledged flit arrives at one flit per flit cycle, in
step with the delivery of the held flits, so each replayed copy of a held flit
can arrive at ``e`` in the flit cycle in which its held copy is due. The fix is
the rule of section 13.6.2, under which the arriving copy is dropped and the
held copy is delivered. Delivering the arriving copy and freeing the held
entry in the same clock is equivalent.

The table gives the directed test.

=========  ==================================================================================================
Step       Stimulus and expected result
=========  ==================================================================================================
Stimulus   Data flits 10 to 20 sent, flit 10 lost and 11 to 20 held. A retrain is requested before any replay
           of 10 arrives, and the replay after the retrain sends 10 to 20 on consecutive flit cycles. Traffic
           then goes on past the next use of the same receive buffer rows.
Expected   Packets of 10 to 20 delivered once each and in order, the ten replayed copies of 11 to 20 dropped as
           duplicates, the held set empty after the drain, and every later packet delivered exactly, including
           those that reuse the rows of 10 to 20.
=========  ==================================================================================================

8.7.6 Selective Replay Directed Tests
-------------------------------------

The tests below come from the cover points of the selective replay model. They
run in the FEC link layer unit testbench (``dv/unit/link_fec``, section 12.5.4),
which connects the two FEC link layers back to back.

.. list-table::
   :header-rows: 1
   :widths: 6 47 47

   * - Test
     - Stimulus
     - Expected
   * - S1
     - Flits 10, 12 and 13 lost within one round trip.
     - NAK runs (10, 1) and (12, 2) sent once each in that order, only those three flits replayed, every packet delivered once and in order.
   * - S2
     - Replay timer set below the round trip, the oldest unacknowledged flit lost, so its NAK run and its timer replay meet.
     - The flit sent by both, the later copy dropped as a duplicate, delivery in order.
   * - S3
     - Flits 10 and 25 lost, the replay of 10 arrives first, and the replay of 25 arrives while 11 to 24 drain.
     - Flit 25 held during the drain and delivered in its turn. The receive buffer's assertions do not fire.
   * - S4
     - Small build. Flit 10 lost with later flits held, a ``nak_timeout`` of 2 and a long ``replay_timeout``, so that NAK timer runs of 10 fill the NAK send queue and the replay queue.
     - Runs that find either queue full dropped, those at the replay queue counted in NAKS_DROPPED. Flit 10 replayed, no loss.
   * - S5
     - Flits 506 to 511 and 0 to 3 lost.
     - One NAK run (506, 10), the ten flits replayed in order across the wrap, each packet delivered once.
   * - S6
     - Replay timer set below the round trip with RETRY_DEPTH flits outstanding, so that a timer replay arrives a whole window behind ``e``.
     - Duplicate dropped and counted, no flit held, no NAK.
   * - S7
     - Flits 10 and 15 lost and the NAK run of 15 lost, with the replay timer set well above the NAK timer.
     - Flit 10 replayed from its NAK run, and the run of 15 requested again by the NAK timer once ``e`` reaches 15. Every packet delivered once.
   * - S8
     - Flits 10 to 12 lost, with a ``nak_timeout`` and a ``replay_timeout`` of a few clocks, so that a NAK run of 10 waits in the NAK send queue while the timer replay of 10 is delivered.
     - The run leaves with an acknowledge that covers part of it, and the far transmitter replays only its unacknowledged numbers. Every packet delivered once.
   * - S9
     - A retrain requested with a run in the NAK send queue and flits in flight, one of them lost so that a later flit arriving during the retrain finds a run.
     - No run sent or queued during the retrain. The run found during it counted in SEQ_ERRORS and not requested, its flits sent by the replay after the retrain. Every packet delivered once.
