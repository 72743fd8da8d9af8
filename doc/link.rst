================
4. Link protocol
================

4.1 Slots and packing
=====================

Every used 16-byte slot of a CXS flit becomes one slot in the ingress queue of
its port, tagged with start, end, end pointer, end error, prcltype and group
end. The packer builds one flit payload per flit cycle from these queues
under the rules below:

* A group is eligible only when all of it is in its queue and the remote pool
  of its stream holds credits for all of its slots. The credits are consumed
  when the group starts.
* Ports are served in deficit-weighted round-robin order, with one quantum
  per port counted in slots. The packer switches ports only at group ends.
* A flit carries at most one contiguous run of slots per stream and at most
  14 payload slots.
* A group that does not fit in the rest of a flit spills into the next flit,
  which then starts with its remaining slots. Another stream's slots never
  fall inside a group on the link.

Because a group holds at most 32 slots and becomes eligible only when whole
and fully credited, a port never holds the packer while it waits for credit
or for its upstream.

A port is served in turns. Each turn is given exactly one quantum, the value
of the port's ``quantum`` field (section 6.2) when the turn begins, and that
value is added to the deficit of the port under the rules of section
7.2.3.1. A turn begins in the clock in which the packer chooses the payload
that carries its first slot. On the lanes a turn is a run of consecutive
payload slots of one stream in the data flits, which may continue over
several flits and ends at a group end. Two turns of one port follow each
other directly only when no other port has an eligible group.

4.2 Remote credit pools
=======================

The receiver of each direction has one pool per stream, 1024 slots in the
large build and 512 in the small build. The sender keeps, per stream, the
pool size, the slots it has consumed and the far freed count, the last two
modulo 2048. Its available credit is

``available = pool - ((consumed - far_freed) mod 2048)``.

The receiver adds one to the freed count of a stream for every slot that its
egress port takes from the stream buffer, and every header that it sends
carries the four freed counts. A far freed count is taken from every flit
with a good CRC.

Credit initialization exchanges the pool size of every stream over the
sideband on every training that starts from reset or from link down, and is
skipped only on a retrain. It clears the consumed and far freed counts on
both sides.

4.3 Sequence numbers and acknowledgment
=======================================

Data flits are numbered modulo 256 from 0 after the link comes up. Sequence
comparisons use a window of 128. The transmitter keeps at most
``RETRY_DEPTH`` data flits unacknowledged (128 in the large build, 32 in the
small build), so a new data flit with sequence number ``n`` is sent only if
``(n - oldest unacknowledged) mod 256`` is below ``RETRY_DEPTH``.

The receiver accepts a data flit with a good CRC whose sequence number equals
the expected one, passes it to the unpacker and advances the expected number.
With ``d = (sequence - expected) mod 256``, a data flit is ahead when ``d`` is
1 to ``RETRY_DEPTH - 1`` and is a duplicate for any other nonzero ``d``, and
a duplicate is dropped silently. An idle flit is never behind, so an idle
flit with a nonzero ``d`` is ahead. A single split of the sequence space at
half its size cannot be used, because an idle flit can be a full window
ahead while a duplicate can be a full window behind. The acknowledge field of every flit sent carries the last accepted
sequence number, so acknowledgments are coalesced. An acknowledge frees every
retry entry up to its value, and a freed entry can be written again in the
same clock.

Until the first flit with a good CRC arrives after the link comes up, flits
with a bad CRC are ignored and not counted, because the far side may still be
sending alignment markers.

4.4 Acknowledgment round trip
=============================

The acknowledgment round trip is measured from the clock in which a data flit
is written into the retry buffer to the clock in which its acknowledge frees
the entry. With 128 and 32 entries both builds sustain full rate with a round
trip of 128 clocks.

4.5 NAK, replay and discard
===========================

The receiver requests a replay with the NAK bit of the header that it sends,
and the transmitter then sends again every data flit from acknowledge + 1
onward, in sequence order (go-back-N). The replay timer of the transmitter
recovers when a NAK or an acknowledge is lost. The rules below use
``d = (sequence - expected) mod 256`` of section 4.3.

The receiver classifies every flit with a good CRC as shown in the table
below.

=================================  ===========================================================
Flit                               Action
=================================  ===========================================================
Data, ``d = 0``                    Accepted, ends discard state
Data, ``d`` = 1 to RETRY_DEPTH-1   Ahead, enters discard state
Data, any other ``d``              Duplicate, dropped without further action
Idle, ``d = 0``                    Ends discard state
Idle, ``d != 0``                   Ahead, enters discard state
=================================  ===========================================================

A flit with a bad CRC also enters discard state, except before the first
flit with a good CRC after the link comes up or returns from retrain. Entering
discard state requests one NAK. Errors in discard state request nothing more.
The NAK is placed in exactly one outgoing header and then withdrawn. When the
receiver has stayed in discard state for ``nak_timeout`` clocks after its NAK
was sent, it requests the NAK again. Ending discard state also withdraws a
NAK that has not yet been sent. Acknowledge, NAK and freed counts are taken
from every flit with a good CRC, in discard state too.

The transmitter applies the acknowledge of a flit before its NAK. A NAK
starts a replay from its own acknowledge + 1, and a NAK that arrives during a
replay restarts the replay from that point. A NAK whose acknowledge + 1
equals the next new sequence number has nothing to replay. It starts no
replay, stops none and is not counted. No new data flit is taken in the flit
cycle in which any NAK arrives. The replay timer counts the clocks
since the last acknowledge progress while data flits are outstanding. When it
reaches ``replay_timeout`` it starts a replay from the oldest unacknowledged
flit. Every replay start also restarts the timer.

A replay sends its flits on consecutive flit cycles, from the first flit
cycle after the NAK or timer expiry that started it until the last
unacknowledged flit has been sent. No new data flit and no idle flit is sent
in between. The flit cycle in which the NAK or expiry arrives still carries
the flit chosen before it, which is never a new data flit. An acknowledge
that arrives during a replay does not shorten it, so already acknowledged
flits can be sent again, and the receiver drops them as duplicates. A
replayed flit carries the slot count, sequence number, slot map and payload
with which it was first sent, and a freshly generated acknowledge, NAK and
freed counts with a new CRC.

Each replay start is counted for the link manager. A replay that starts with
no acknowledge progress since the previous replay start counts as a replay
without progress. The link manager retrains the link when the number of
consecutive replays without progress, counting the first replay of the
series, reaches ``retrain_threshold``.

During retrain the replay timer and the NAK timer stop, the receiver leaves
discard state, withdraws a pending NAK and keeps its expected sequence
number, and the transmitter drops the flits in its pipeline. When the link is
active again the transmitter replays every unacknowledged flit, and that
replay is the first of a new series.

The timer values are given in the table below, with their reset values.

==================  =======  ===================================================
Register field      Reset    Meaning
==================  =======  ===================================================
``replay_timeout``  512      Clocks without acknowledge progress before a replay
``nak_timeout``     512      Clocks in discard state after a NAK before another
==================  =======  ===================================================

Both timeouts should exceed the acknowledgment round trip. A shorter replay
timeout only causes needless replays, which the receiver drops as duplicates.

4.6 Link health
===============

Replays detect failing lanes only while data flits are outstanding. The
receiver therefore also watches the flits themselves, idle flits included,
so a dead or badly degraded link is noticed without traffic.

The receiver keeps a count of consecutive flits with a bad CRC. It counts
only in ACTIVE and only after the first flit with a good CRC since the link
came up or returned from retrain, which are the flits that raise
``crc_error``. Every flit with a good CRC clears the count, and the count is
zero in every state other than ACTIVE, so entering RETRAIN clears it. When a
bad flit brings the count to ``bad_flit_threshold`` or past it, the receiver
reports one bad-flit run. A run is reported once, and the next run starts
after a good flit or a retrain. A ``bad_flit_threshold`` of 0 turns the rule
off.

A bad-flit run is a local retrain request of the link manager (section
5.4). The retrain runs the PRBS step, so the lanes that fail are found,
mapped out and replaced by spares. With more failing lanes than spares the
link goes down in the alignment step of the retrain instead. From LINK_DOWN
the link manager starts a full training 64 clocks later, and every training
that still finds too many failing lanes ends in LINK_DOWN again. Once the
lanes recover, a training passes and the link returns to ACTIVE with credit
initialization, without software action.

The rule sees a lane fault only through the flits that it corrupts. The
payload slots of an idle flit are zero (section 3.1), so a lane that is stuck
at 0 and carries only payload bits corrupts no idle flit. Such a lane is found
by this rule or by replay once data flits cross it, and a lane stuck at 1 is
found on an idle link.

A link that reaches ACTIVE and then receives no flit with a good CRC for
``train_timeout`` clocks also requests a retrain, because the count above
starts only at the first good flit. This covers lanes that fail between the
PRBS step and the first flit.

The reset value of ``bad_flit_threshold`` is 512 flits, which is the reset
value of the replay and NAK timeouts in flit cycles. Even at a flit error
rate of 1e-2 a run of 512 independent errors has a probability of 1e-1024,
so a run means a lane fault. Error bursts of a few hundred flits stay below
it, and replay recovers from them without a retrain. A dead link is found within 512 flit cycles (853 ns in the large build,
3.4 us in the small build). In the large build this is sooner than the four
replays of 512 clocks that retrain a busy link. In the small build the four
replays can come first, so either rule can start the retrain of a busy link.

The per-lane PRBS error counters and the failing-lane bits show the result of
the last PRBS step, in training or in retrain, and do not change while the
link is ACTIVE. A lane that fails in ACTIVE shows up first as CRC errors and
bad-flit runs. The retrain that the run starts counts the lane's PRBS errors
again, so afterwards the counters and the receive map show the failing lane.
