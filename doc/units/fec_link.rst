====================
7.7 FEC link layers
====================

In FEC builds (``FEC = 1``) the top level replaces ``snz_link_tx`` and
``snz_link_rx`` with the units below and places the two FEC codec units
between them and the lane unit. The rules they follow are those of section
13. The released link layers are not changed. Section 13.2 gives the
comparison of a ``FEC = 0`` build with the released adapter.

==========================  ======================================================
Module                      Content
==========================  ======================================================
``snz_link_tx_fec``         Header, extension and CRC stages, retry buffer, far
                            acknowledge, replay timer and flit choice
``snz_link_tx_fec_replay``  Clipping of received NAK runs and the replay queue
``snz_fec_enc``             Parity bytes of every transmitted flit
``snz_fec_dec``             Syndromes, location and correction of every received
                            flit
``snz_link_rx_fec``         CRC stages, receive checks and counts, delivery stage
``snz_link_rx_fec_window``  Expected number, held set, found runs, NAK timer and
                            NAK send queue
``snz_link_rx_fec_search``  Pipelined search of the held set for the timer run
``snz_ram_2p``              Two-port wrapper of the receive replay buffer
==========================  ======================================================

7.7.1 Transmit link layer
=========================

``snz_link_tx_fec`` keeps the pipeline of ``snz_link_tx``: a header stage in
the clock of the tick, then the three CRC stages. The covered bits leave the
header stage towards the encoder in the clock they enter the CRC stages, and
the flit with its CRC follows three clocks later, as section 13.9.1 requires.
A flit that has entered the CRC stages always leaves them, so a retrain does
not drop it as in CRC mode. Slot 14 of the flit carries the header extension
and eight zero bytes for the parity, and map entry 13 is zero.

The retry buffer is ``snz_ram_1p`` with RETRY_DEPTH rows of the payload,
written in the clock a new flit is taken. A replay row is read only in a
clock without a take. The row is read again in every clock until its tick,
so the numbers of a queued run are checked against the acknowledge of the
clock before the flit cycle.

Received NAK runs are clipped to the sent and unacknowledged numbers in
``snz_link_tx_fec_replay``. A run is kept as its first number and the number
after its last, and every clock the head run is checked against the present
window. A head run whose numbers are all acknowledged leaves the queue
without a flit cycle. The queue holds the head run in its own register and
15 more behind it.

The payload ready is registered from the next state, as in ``snz_link_tx``.
An acknowledge that frees entries adds only its window compares in the clock
itself. The replay timer, the head replay report and the no-progress flag
follow section 13.6.5. The events leave from registers.

7.7.2 Receive link layer
========================

``snz_link_rx_fec`` takes the corrected flit and the codeword outcomes from
``snz_fec_dec``. The outcomes travel beside the three CRC stages, and the
sequence stage classifies each flit by the table of section 13.5. The window
stage and the delivery stage follow, so a flit is delivered five clocks
after it leaves the decoder on an idle link.

``snz_link_rx_fec_window`` keeps ``e``, ``e - 1``, ``e + 1`` and ``h - e`` in
registers, so every distance of the arriving number takes one subtraction.
The held set is a register of RETRY_DEPTH bits indexed by the number modulo
RETRY_DEPTH. A flit ahead of ``e`` that is not held is written into the
receive replay buffer in the window stage. The read of a held ``e`` is
issued in the window stage and its data meets the arriving flit in the
delivery stage. A number is written only while it is missing and read only
while it is held, so a read and a write of the same entry never meet.

In the small build held flits drain at one per flit cycle. The flit cycle
follows the arriving flits and runs on a count of four clocks while none
arrive. The NAK timer search runs in three stages in
``snz_link_rx_fec_search``: the held set is searched in groups of 16 from
the entry of ``e``, so a timer run is queued three clocks after the timer
fires. The NAK send queue holds four runs. Its head valid leaves from its own
register, and ``snz_link_tx_fec`` pops the head in the clock of the flit that
carries it.

7.7.3 Receive replay buffer
===========================

``snz_ram_2p`` holds RETRY_DEPTH entries of 1811 bits: the 13 payload slots,
the slot count and 13 slot map entries. Under ``SYNTHESIS`` it is built from
the platform's register-file macros as given below. In simulation it is a
behavioral model whose read of an entry written in the same clock returns
unknown data, and whose assertion ``snz_ram_2p_collision_a`` fails on it.

=======  ======================  =======  ====  ======
Build    Macro                   Columns  Rows  Count
=======  ======================  =======  ====  ======
Large    ``fakeregfile_128x64``  29       2     58
Small    ``fakeregfile_64x64``   29       1     29
=======  ======================  =======  ====  ======

The write enable, read enable and write mask of the macro are driven active
high. Its Liberty file gives neither polarity nor whether the read data holds
while the read enable is low. The link layer uses the read data only in the
clock after a read, so it does not depend on the hold.

7.7.4 Timing budgets
====================

Two signals between the FEC units are not registered at the sending unit.
Their budgets in ``syn/constraint.sdc`` are given below, in picoseconds after
the clock edge, and section 11.3.2 gives their reasons.

=================================  ======  ==========================================
Signal                             Budget  Reason
=================================  ======  ==========================================
``snz_link_tx_fec.o_pay_ready``    667     As ``snz_link_tx`` (section 11)
``snz_link_tx_fec.o_nak_take``     500     The head run leaves the NAK send queue in
                                           the clock its header takes it
=================================  ======  ==========================================

The covered bits (``o_cover``) leave the header register. An idle flit has
its payload cleared as the register loads, so the late take reaches the
D inputs of the payload bits and no gate lies between the register and the
encoder.
