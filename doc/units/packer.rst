==========
7.2 Packer
==========

7.2.1 Design
============

The packer (``snz_packer``) builds one flit payload at a time from the ingress
slot queues and hands it to the transmit link layer under valid/ready. It is a
two-stage pipeline. The first stage selects the runs of the flit and pops them
from the queues, and the second stage moves the popped slots into payload slot
order through a crossbar. An output register with one skid entry follows.

The first stage is split into a run limit per port and a short network over
the ports. Each run limit is computed from registered state only: the queue view
that the ingress presents, the credit thermometer of the stream and the deficit
thermometer of the port. It is the number of slots that the port could send from
its queue head in this flit, and it is given both one-hot and as a thermometer.
The network then adds the limits of the ports ahead of each port in round-robin
order. Sums saturate at the slots of a flit, so they are associative, and
each port position is formed by two levels of one-hot by thermometer sums
instead of a walk over the ports. No adder lies between the queue head and the
takes. Credit and deficit are each kept as a base minus the take of the last clock, so the take only lands in
registers, and every base carries its own thermometer. The turn state is also
kept decoded per port. Whether each port starts a fresh turn, and which ports
are ahead of it in round-robin order, are registered from the next turn state
in the same clock as the current port itself, so the current port drives no
logic in the selection.

The take of every port leaves the unit from a register (``take_r``) and pops
the ingress queue at the end of the next clock. No combinational path crosses
between the packer and an ingress port in either direction, because every queue
output is a flop as well. In the clock after a take the queue view still holds
the slots of that take, which is the take in flight. The ingress therefore
presents 28 slots, a thermometer of its count, and the head group length for
each of the 15 possible takes in flight. The packer shifts every view by its own
take in flight, selected by a one-hot copy (``flight_r``), so the selection
sees exactly the queue that the take will leave behind. The slot data, which
goes only to the selection stage, is shifted by an inverted copy
(``flight_data_n_r``), so the control bits of the view see a light load. A port can take on
consecutive clocks, up to a whole flit in every clock.

The selection stage holds the run positions and the slot count as
thermometers and the run lengths one-hot, as the position network forms them.
The crossbar stage turns them into binary.

The parameter ``SLOT_LIMIT`` sets the payload slots of a flit. It is 14 in
CRC mode and 13 in FEC builds, where payload slot 13 is not used (section
13.3.1). The position network then saturates at 13, the run limit of every
port stops at 13 and the crossbar drives only payload slots 0 to 12, so slot
13 and slot map entry 13 are zero. A flit of 13 slots is full, so the port
whose run reaches it stays current, as at 14. Takes, credit and deficit
count only the slots placed. The queue window stays 14 slots wide, so a group
that ends in window slot 13 is still known to be whole. With the default of
14 the logic is that of CRC mode.

The unit is built from the modules below.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``snz_packer``
     - Position network, takes, turn state, pipeline, output skid entry
   * - ``snz_packer_table``
     - Run limit of one port
   * - ``snz_packer_credit``
     - Remote credit, freed delta and credit thermometer of one stream
   * - ``snz_packer_deficit``
     - Deficit and deficit thermometers of one port
   * - ``snz_packer_xbar``
     - Slot crossbar from port runs to payload slots

7.2.2 Ports
===========

The parameters are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
     - Description
   * - ``NUM_PORTS``
     - 4
     - 2
     - Ingress ports and streams
   * - ``QUEUE_SLOTS``
     - 112
     - 80
     - Slots of each ingress queue
   * - ``SLOT_LIMIT``
     - 14 (13 with FEC)
     - 14 (13 with FEC)
     - Payload slots per flit, 1 to 14

The ports are listed in the table below. Stream ``p`` enters at ingress port ``p``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``i_q_slots[p][0:27]``
     - in
     - First 28 slots of the queue of port ``p``, slot 0 oldest, take in flight included
   * - ``i_q_count[p]``
     - in
     - Slots in the queue, take in flight included
   * - ``i_q_avail[p][1:59]``
     - in
     - Count thermometer, bit *v* set when at least *v* slots are queued
   * - ``i_q_grp_valid[p][k]``, ``i_q_grp_len[p][k]``
     - in
     - For a take in flight of *k* slots (0 to 14), whether the group holding
       slot *k* has its end in the queue, and the slots left in it
   * - ``o_q_take[p]``
     - out
     - Slots to pop at the end of this clock (0 to 14), from a register
   * - ``i_link_active``
     - in
     - Selection runs only while high. A falling edge clears the unit.
   * - ``i_credit_init``, ``i_far_pool[s]``
     - in
     - Load the far pool size of every stream and clear its counts
   * - ``i_far_valid``, ``i_far_freed[s]``
     - in
     - Cumulative freed count of every stream from a CRC-good far flit
   * - ``i_quantum[p]``
     - in
     - Deficit quantum of port ``p`` in slots
   * - ``o_pay_valid``, ``o_pay``, ``i_pay_ready``
     - out, out, in
     - Payload towards ``snz_link_tx``, transferred when valid and ready are high

7.2.3 Operation
===============

7.2.3.1 Runs and turns
----------------------

A flit holds at most one run per stream and at most ``SLOT_LIMIT`` slots. The
current port is served first and every further port in round-robin order, so a port can
appear only once per flit. A run always starts at the head of its queue and
takes whole groups in order. A port is reached only when the runs of the ports
ahead of it stopped at group boundaries with room left, and it then starts where
they end. When the flit fills inside a port's run, that port stays current and
the next flit begins with it, so a group that does not fit spills into the next
flit and is never interleaved with another stream.

Ports are served in deficit-weighted round robin with per-slot accounting. A
fresh turn adds the port's quantum to its deficit, every slot sent subtracts one,
and a group may start only while the deficit is above zero. A group that starts
is finished even when it drives the deficit negative, and the negative value is
carried into the port's next turn. A turn that ends because nothing more is
eligible forfeits a positive deficit. A port with a quantum of zero is never
served. Under saturation the long-term slot shares follow the quanta.

7.2.3.2 Group eligibility
-------------------------

A group may start only when it is whole in its queue and its stream has credit
for all of it. The remaining slots of a started group are always eligible. The
length of a group is known when its group end lies in the 14-slot window, or
from ``i_q_grp_len`` for the head group. The window and the head group are
those past the take in flight. A group that starts inside the window
but ends past it is whole once at least 32 slots follow its start, because the
ingress closes every group at 32 slots. Such a group is started only when the
stream's credit covers 32 slots beyond its start. The run limit reaches slot
*k* when that slot is queued, every group started before it found a positive
deficit above its offset, and the group holding slot *k* is whole and fits the
credit.

7.2.3.3 Remote credits
----------------------

The credit that the selection checks is the pool less the slots sent and not yet
freed, pool - ((sent - far freed) mod 2048), counted from the window head. A
group ending at window slot *e* fits when this credit is at least *e* + 1. The
check is the same as charging each group in full when it starts, because the
slots of a started group that are still queued are counted in the credit, and
a group reserved against 32 slots is never longer than 32.

The credit is kept as a base and the take of the last clock, and the base carries
a thermometer of 59 bits. Shifting that thermometer by the last take gives the
45-bit credit thermometer that the run limits read. A far freed count is turned
into a delta against the last count in the clock it arrives, and the registered
delta joins the base one clock later, so the check sees freed slots two clocks
after they are reported, which is conservative. ``i_credit_init`` loads the pool
sizes and clears the freed counts. A falling edge of ``i_link_active`` clears
the credit, and freed counts are ignored while the link is inactive.

7.2.3.4 Deficits
----------------

A fresh turn is decided in the clock in which it begins, on thermometers built
in the clock before. The quantum of a fresh turn is therefore the value of
``i_quantum`` in the clock before the turn begins, and exactly that value is
added to the deficit of the turn, so a turn is decided on and charged one
quantum. The value is kept for that clock in ``quantum_r``. A value that first
appears on ``i_quantum`` in clock *c* is used by the fresh turns that begin in
clock *c* + 1 and later, and a turn in progress keeps the quantum it began
with.

The deficit of the last clock (its level) is registered together with
``level_added_r``, the level plus the quantum of a fresh turn begun in that
clock, and with the five thermometers given in the table below. They cover
offsets 0 to 28, and each is shifted by the take of the last clock, except the
thermometer of the quantum alone, which is read only after a forfeit.

.. list-table::
   :header-rows: 1

   * - Thermometer
     - Value
     - Read by
   * - ``level_above_r``
     - Level
     - A held turn, when the last clock began no fresh turn
   * - ``added_above_r``
     - Level plus the quantum of the fresh turn begun in the last clock
     - A held turn that began as a fresh turn in the last clock
   * - ``plus_one_above_r``
     - Level plus the quantum of a fresh turn in this clock
     - A fresh turn, when the last clock began no fresh turn and forfeited
       nothing
   * - ``plus_two_above_r``
     - Level plus both of these quanta
     - A fresh turn, when the last clock began a fresh turn that ended there
       without a forfeit
   * - ``quantum_above_r``
     - Quantum of a fresh turn in this clock (offsets 0 to 14)
     - A fresh turn after a forfeit

The late decisions of a clock land only in small registers: the take, whether
the port began a fresh turn and whether it forfeited. In the next clock these
select one of the thermometers and shift it by the take, so the deficit above
each group start offset is a select of registers, for a continuing turn and
for a fresh turn alike. The selects are driven by decoded copies of the fresh
turn and forfeit flags, one set for a held turn and an inverted set for a
fresh turn. The take has three copies, which shift the level, the two
thermometers of the level plus one quantum, and (inverted) the level plus two
quanta, so the load of the flags and of the take is spread over several flops.
The new level and the four sums are formed from registers and ``i_quantum``
alone. The two quanta of the sum for two fresh turns in a row are added while
the level is formed, so no sum is deeper than a subtraction and one addition.

7.2.3.5 Pipeline and handshake
------------------------------

Selection fires in a clock when the link is active, ``i_credit_init`` is low,
and the selection stage will be free, which holds unless both the selection
stage and the skid entry are occupied. This uses registered occupancy only, so
``i_pay_ready`` never reaches the takes. The take chosen in a clock is on
``o_q_take`` in the next clock, and the queue pops it at the end of that clock. Up to three payloads are held (the
selection stage, the output register and the skid entry), which lets a full
pipeline continue at one flit per clock and lets the small build fill its
buffer between flit cycles. A selection with no slots produces no payload.
The output payload is held unchanged while ``o_pay_valid`` is high and
``i_pay_ready`` is low. A slot presented at a queue head in clock *t* is in the
output register in clock *t* + 2 on an idle link. While ``i_link_active`` is
low no slot is chosen, and the pipeline, the turn state, the deficits and the
take register are cleared. A take still on ``o_q_take`` in the first clock of a
link down is ignored by the ingress, which empties its queue in that clock.

7.2.4 Registers
===============

The state of the unit is listed below. Every control register is reset by
``i_rst_n``, and the pipeline data registers carry no reset.

.. list-table::
   :header-rows: 1

   * - Register
     - Width
     - Contents
   * - ``cur_r``
     - 2 (1 small)
     - Current port
   * - ``fresh_r``
     - 1
     - The current port starts a new turn in the next flit
   * - ``port_fresh_r[p]``
     - 1
     - Port ``p`` starts a fresh turn in the next flit
   * - ``ahead_r[p][q]``
     - 1
     - Port ``q`` is served before port ``p`` in the next flit
   * - ``in_group_r[p]``
     - 1
     - Head of port ``p`` continues a started group
   * - ``take_r[p]``, ``flight_r[p]``, ``flight_data_n_r[p]``
     - 4, 15 one-hot, 15
     - Take in flight of port ``p``, driven on ``o_q_take[p]``, its one-hot
       copy and the inverse of that copy
   * - ``quantum_r`` (per port)
     - 8
     - ``i_quantum`` of the last clock, the quantum of a fresh turn in this clock
   * - ``level_r``, ``level_added_r`` (per port)
     - 11 each, signed
     - Deficit of the last clock, and the same plus the quantum of the fresh
       turn begun in that clock
   * - ``level_above_r``, ``added_above_r``, ``plus_one_above_r``,
       ``plus_two_above_r`` (per port)
     - 29 each
     - Deficit thermometers (section 7.2.3.4)
   * - ``quantum_above_r`` (per port)
     - 15
     - Thermometer of the quantum of a fresh turn in this clock, read after a
       forfeit
   * - ``spent_r`` (per port)
     - 15, one-hot
     - Take of the last clock, still to be subtracted from the level
   * - ``spent_one_r``, ``spent_two_n_r`` (per port)
     - 15, 15
     - Copies of ``spent_r`` that shift the two thermometers of the level plus
       one quantum and (inverted) the thermometer of the level plus two quanta
   * - ``added_r``, ``forfeit_r`` (per port)
     - 1, 1
     - The port began a fresh turn in the last clock, or forfeited its deficit
   * - ``keep_level_r``, ``keep_plus_r``, ``keep_level_n_r``, ``keep_plus_n_r``,
       ``forfeit_n_r`` (per port)
     - 1 each
     - Copies of ``added_r`` and ``forfeit_r`` that select the thermometers,
       for a held turn and (inverted) for a fresh turn
   * - ``base_r``, ``base_th_r`` (per stream)
     - 11, 59
     - Credit base and its thermometer
   * - ``sent_r`` (per stream)
     - 15, one-hot
     - Take of the last clock, still to be subtracted from the credit base
   * - ``far_freed_r``, ``delta_r`` (per stream)
     - 11, 11
     - Last far freed count, and the delta to be added to the base
   * - ``s1_*``
     - 7,802 (large)
     - Selection stage: the 14-slot window of every port past its take in flight,
       run positions (thermometer), run lengths (one-hot) and the slot count
       (thermometer)
   * - ``out_r``, ``skid_r``
     - 1,950 each
     - Output payload and skid entry

7.2.5 Assertions
================

The concurrent assertions below are placed at the end of the modules.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``snz_flight_within_count_a``
     - The take in flight never exceeds the queue count
   * - ``snz_take_within_count_a``
     - A new take and the take in flight together never exceed the queue count
   * - ``snz_take_within_view_a``
     - A new take ends on a slot that the shifted view shows as queued
   * - ``snz_take_within_flit_a``
     - A take never exceeds 14
   * - ``snz_take_encoded_a``
     - The binary take and the next group flag match those formed from the
       one-hot take
   * - ``snz_flight_onehot_a``, ``snz_flight_copy_a``
     - The one-hot copy of the take in flight is one-hot and equals it, and the
       inverted copy is its inverse
   * - ``snz_no_take_idle_a``, ``snz_no_flight_idle_a``
     - No take is chosen while the link is inactive, and none is driven in the
       clock after
   * - ``snz_port_fresh_a``, ``snz_turn_decode_a``
     - The registered fresh flags and the ahead matrix match the current port
       and ``fresh_r``
   * - ``snz_group_only_current_a``
     - Only the current, continuing port can be inside a group
   * - ``snz_group_rest_goes_a``, ``snz_group_rest_queued_a``
     - The rest of a started group can always go, and it is whole in its queue
   * - ``snz_slot_count_a``
     - A valid payload holds 1 to 14 slots
   * - ``snz_slot_limit_range_a``
     - ``SLOT_LIMIT`` lies from 1 to 14
   * - ``snz_takes_within_limit_a``
     - The takes of all ports in one clock add up to at most ``SLOT_LIMIT``
   * - ``snz_slot_limit_a``
     - A valid payload holds at most ``SLOT_LIMIT`` slots, and its slots and
       slot map entries from ``SLOT_LIMIT`` on are zero
   * - ``snz_runs_contiguous_a``
     - Each stream forms one contiguous run in a payload
   * - ``snz_pay_stable_a``
     - The payload is held while valid and not ready
   * - ``snz_no_pay_after_down_a``
     - No payload in the clock after the link is inactive
   * - ``snz_skid_not_overrun_a``, ``snz_skid_behind_out_a``
     - The skid entry is never overwritten and is used only behind the output register
   * - ``snz_credit_formula_a``
     - Credit equals pool - (sent - applied freed)
   * - ``snz_credit_in_pool_a``
     - Credit never exceeds the pool
   * - ``snz_credit_base_th_a``, ``snz_credit_thermometer_a``
     - The base thermometer matches the base, and the credit thermometer the credit
   * - ``snz_credit_take_covered_a``
     - A take never exceeds the credit
   * - ``snz_credit_take_onehot_a``, ``snz_deficit_take_onehot_a``
     - The one-hot take is one-hot and equals the binary take
   * - ``snz_credit_no_take_idle_a``
     - No take while the link is inactive
   * - ``snz_deficit_base_th_a``, ``snz_deficit_quanta_a``
     - The thermometers and the sum kept beside the level match the level,
       ``quantum_r`` and the quantum it held in the clock before
   * - ``snz_deficit_turn_above_a``
     - The thermometer that the run limit reads is that of the deficit, plus
       ``quantum_r`` for a fresh turn
   * - ``snz_deficit_fresh_charge_a``
     - After a fresh turn that forfeits nothing, the deficit plus the take of
       the turn has the thermometer that the turn was decided on
   * - ``snz_deficit_select_copy_a``, ``snz_deficit_spent_copy_a``
     - The select copies match ``added_r`` and ``forfeit_r``, and the take
       copies match ``spent_r``
   * - ``snz_deficit_in_range_a``
     - The deficit stays within plus or minus 256 slots

7.2.6 Verification
==================

The unit testbench (``dv/unit/packer``, top module ``tb_packer``, parameters
``SMALL`` and ``SLOT_LIMIT``) models the ingress queues and the far receive
pools itself. Its queues pop the take on ``o_q_take`` at the end of the clock, as the ingress
does, and present the 28-slot view, the count thermometer and the group length
for every take in flight. Groups
carry their port, sequence number, group length and index in their slot data,
and slots past the queue count are driven with random values. Its checks come
from its own model: every take fits the queue that the packer saw in the clock
it was chosen, less the take then in flight, every slot leaves exactly once and
in order per port with its tags, no group is interleaved with another stream,
a stream forms one run per flit, the takes of one clock and the slot count stay
within ``SLOT_LIMIT``, unused slots and their slot map entries are zero, every
group is whole in its queue when its first slot is taken, the credit of every
started group is within the pool, and a held payload is stable. It measures
the fraction of flit cycles that carry a full flit of ``SLOT_LIMIT`` slots
(fill) and the slot share of every port. Fairness passes when every share is
within 10 percent (relative) of the port's quantum divided by the sum of the quanta.

The testbench runs the scenarios below in each of three builds: large, small
and ``fec``, which has the large parameters with ``SLOT_LIMIT`` 13 (``make
unit-packer-fec``). The small build raises ``i_pay_ready`` only on every
fourth clock.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Traffic
     - Pass condition beyond the checks
   * - ``latency``
     - One slot on an idle link
     - Payload valid 2 clocks after the slot is at the queue head
   * - ``fill_64B``
     - 4-slot groups at CXS rate on every port
     - Fill of at least 0.994
   * - ``fill_4_512B``
     - One packet of 1 to 32 slots per group at CXS rate
     - Fill of at least 0.994
   * - ``long_groups``
     - 32-slot groups at CXS rate
     - Fill reported
   * - ``fairness``
     - Quanta 16, 48, 32, 64 with every queue kept full
     - Shares within tolerance
   * - ``credit_starved``
     - Pools of 32 to 41 slots, slow freed returns
     - None
   * - ``held_down``
     - Data and credit loaded while the link is down, link flaps
     - None
   * - ``backpressure``
     - Ready high on 15 percent of flit cycles
     - None
   * - ``idle_ports``
     - Only ports 0 and 2 send
     - None
   * - ``random_0`` to ``random_3``
     - Random arrival, readiness, returns, quanta, pools and link flaps
     - None
   * - ``quantum_writes``
     - Traffic of ``fairness``, every quantum rewritten at random clocks 0 to
       40 apart for 8,000 clocks (a quarter of the values 0 to 3, the rest 1
       to 255), then set back
     - Shares within tolerance from clock 9,000

The fill measured with seed 1 is given below. The ``fec`` column comes from
``make unit-packer-fec``, where a full flit holds 13 slots.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Large build
     - Small build
     - ``fec`` build
   * - ``fill_64B``
     - 1.0000 (7,600 flit cycles)
     - 1.0000 (1,900 flit cycles)
     - 1.0000 (7,600 flit cycles)
   * - ``fill_4_512B``
     - 1.0000 (7,600 flit cycles)
     - 0.9963 (1,900 flit cycles)
     - 1.0000 (7,600 flit cycles)
   * - ``long_groups``
     - 1.0000 (3,600 flit cycles)
     - 1.0000 (900 flit cycles)
     - 1.0000 (3,600 flit cycles)

7.2.7 Timing
============

Every path of the selection starts at a register of the packer or at a queue
output, which is a flop in the ingress, and ends at a register of the packer.
The longest runs from the queue views and the deficit registers through the
window and deficit selects, the run limit, the position network and the take
to ``take_r``, ``in_group_r``, the turn state and the small decision registers
of the credit and the deficit. The selection stage registers the codes that
the position network forms, so it sits off this path. The take then reaches
the ingress from ``take_r`` and lands only in the queue's next-state logic, so
the loop through both units is broken into two register-to-register paths.

Whether a port's run reaches the end of the flit is the last result of the
position network. The binary take and the next group flag are therefore formed
for both outcomes, from ``SLOT_LIMIT`` minus the port's position and from its
run limit, and the end-of-flit flag chooses between them. The one-hot take, which the
flight, credit and deficit registers load, is chosen the same way.

The unit alone (``make synth-unit UNIT=snz_packer``, large build, timed by a
short script after synthesis) meets 600 MHz with 55.5 ps at the slow corner.
Its worst paths start at the queue view inputs with their input budget and end
in the ahead matrix of the turn state and in ``take_r``. The small build
(``UNIT_PARAMS="NUM_PORTS 2 QUEUE_SLOTS 80"``) meets it with 141.9 ps, on the
registered ``o_pay_valid`` against its output budget. The figures are given in
the synthesis chapter. The packer with ``SLOT_LIMIT`` 13 of the FEC builds has
not been through ``make synth-unit``.

7.2.8 Limits
============

A port in a flit can only follow the ports before it in round-robin order, so a
small quantum (below about 14 slots) with short groups leaves flits partly
filled. A group whose end lies past the 14-slot window cannot start until 32
slots of its queue follow its start or it reaches the head, which can leave the
end of a flit empty when a queue holds fewer than about 46 slots.
