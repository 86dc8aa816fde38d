RTT and burst averaging
-----------------------

The averaging unit (``swr_rtt_avg``, AP-full only) turns the initiator
exchanges of a burst into one summary record. It owns eight burst slots.
The scheduler claims a slot before it starts an initiator burst, the matcher
hands over every ended exchange of the burst, and the unit computes each
exchange's round-trip time with the clock-ratio correction, checks it
against a programmable floor (ranging-integrity check 4), and inserts it
into the burst's slot, which keeps its values sorted. When the burst ends, a
programmable fraction is trimmed from each end, and the mean, minimum and
variance of the rest go to the host as a ``REC_SUMMARY`` record.

The values are 24-bit words in one 256-word one-port RAM (a 256 x 32
macro), 32 words per slot (slot s uses words 32 x s to 32 x s + 31). A slot
holding n values keeps them in its words 0 to n - 1 in ascending order. The
products go through a sequential multiplier owned by the unit, and the two
divisions of each summary through a sequential divider, which no other unit
uses.

Ports
~~~~~

.. list-table:: ``swr_rtt_avg``
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - logic
     - clock, synchronous reset (active low)
   * - ``cfg``
     - ``avg_cfg_t``
     - ``trim_frac``, ``carrier_recip``, ``rtt_floor_en`` and ``rtt_floor``,
       see below
   * - ``avg_claim_valid``, ``avg_claim_ready``, ``avg_claim_slot``
     - in, out, out (3 bits)
     - slot claim by the scheduler
   * - ``avg_free_valid``, ``avg_free_slot``
     - in, in (3 bits)
     - return of a claimed slot whose burst never opened
   * - ``xchg``
     - ``swr_xchg_if.mon``
     - opens, outcomes, aborts and credits between scheduler and matcher,
       watched only
   * - ``xchg_in``
     - ``swr_vr_if.dst``, ``avg_xchg_t``
     - ended initiator exchanges from the matcher
   * - ``mult``
     - ``swr_arith_if.client``, AW 56, BW 48, RW 56
     - the unit's sequential multiplier (``swr_mult_seq``)
   * - ``div``
     - ``swr_arith_if.client``, AW 48, BW 32, RW 48
     - the sequential divider (``swr_divider``)
   * - ``summary``
     - ``swr_vr_if.src``, 256 bits
     - summary records (``summary_rec_t``) to the host's ``srec`` port
   * - ``floor_valid``
     - out
     - one-cycle answer to a transfer on ``xchg_in``, see RTT floor
   * - ``floor_flag``
     - out
     - the exchange is below the RTT floor, valid with ``floor_valid``
   * - ``cnt_event``
     - out, ``avg_cnt_evt_t``
     - counter events, one-cycle pulses: ``bursts`` for a summary accepted by
       the host (counter ``AVG_BURSTS``), ``orphans`` for an exchange received
       with no burst known (counter ``AVG_ORPHANS``)

Each pulse is high in the cycle after its event, and the host interface
counts them (Counters in the host interface section).

.. list-table:: Configuration (``avg_cfg_t``)
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``trim_frac``
     - 8
     - fraction trimmed from each end of a burst, in 1/256 (unsigned)
   * - ``carrier_recip``
     - 32
     - reciprocal carrier frequency, round(2^63 / f_c) with f_c in Hz
       (unsigned), 0 turns the correction off
   * - ``rtt_floor_en``
     - 1
     - turns the RTT floor check on
   * - ``rtt_floor``
     - 32
     - RTT floor in ps (signed)

The carrier reciprocal covers carriers from 2.15 GHz upwards. For channel
36 at 5.18 GHz it is 1,780,573,752, and for channel 1 at 2.412 GHz it is
3,823,951,922. The unit reads ``carrier_recip`` when the RTT engine asks
for an exchange's first product (three cycles after the transfer, or later
while the close engine holds the multiplier), ``rtt_floor_en`` and
``rtt_floor`` in the cycle before the unit answers the transfer, and
``trim_frac`` in the cycle after a burst close starts. Change them only
while no exchange and no close is in progress.

Slot claims and bursts
~~~~~~~~~~~~~~~~~~~~~~

Each slot is free, claimed, live, draining, waiting for the close engine or
closing. After reset every slot is free.

.. list-table:: Slot life
   :header-rows: 1

   * - Event
     - Effect
   * - ``avg_claim_valid`` and ``avg_claim_ready``
     - the slot on ``avg_claim_slot`` becomes claimed
   * - ``avg_free_valid``
     - the named slot becomes free if it is claimed, and nothing happens
       otherwise
   * - ``open_valid`` with ``open_role = 1`` and ``open_retry = 0``
     - slot ``open_avg_slot`` becomes live with ``open_session``,
       ``open_gen`` and ``open_burst_seq``, and its counts are cleared
   * - ``out_valid``, ``out_ready`` and ``out_kind = OUT_NEXT``
     - the live slot whose session and generation equal ``out_session`` and
       ``out_gen`` notes that its burst has had an exchange
   * - ``out_valid``, ``out_ready`` and ``out_kind = OUT_BURST_END``
     - the live slot whose session and generation match waits for the close
       engine, or becomes free at once if it has not had an exchange
   * - ``abort_valid`` and ``abort_ready``
     - the live slot of ``abort_session`` starts draining
   * - the drain ends (see Abort)
     - every draining slot waits for the close engine
   * - the close engine starts on the slot
     - the slot is closing
   * - the summary is accepted on ``summary``
     - the slot becomes free

A burst that reaches ``OUT_BURST_END`` without any ``OUT_NEXT`` had its
burst request fail, because every exchange gives its ``OUT_NEXT`` before the
burst can end. Such a burst gets no summary. The matcher's ``FAILED`` or
``TIMEOUT`` record of the request takes the place of the summary in the
result space that the scheduler reserved for the burst.

``avg_claim_ready`` is high while a slot is free, and ``avg_claim_slot``
names the lowest free slot. Both depend only on the slot states, never on
``avg_claim_valid``, so a ninth claim while eight bursts hold slots sees
``avg_claim_ready`` low. A claim and a free of another slot in the same
cycle are both carried out. A slot freed in a cycle can be claimed from the
next cycle.

Exchanges
^^^^^^^^^

The RTT engine takes one exchange at a time. When it is idle and
``xchg_in.valid`` is high, it forms the intervals t4 - t1 and t3 - t2 over
the next cycles and raises ``xchg_in.ready`` two cycles later, so a transfer
takes at least three cycles. The source must therefore hold the exchange
steady from the cycle that ``xchg_in.valid`` rises until the transfer, as
the valid/ready rule requires. The exchange names its burst by ``session``
and ``avg_slot``. What happens to it depends on that slot, sampled in the
cycle of the transfer.

.. list-table::
   :header-rows: 1

   * - Slot named, exchange
     - Effect
   * - live with this session, ``stamps_valid = 1``
     - the RTT is computed, checked against the floor and stored as below
   * - live with this session, ``stamps_valid = 0``
     - counted in ``n_exchanges`` and ``n_dropped``
   * - draining with this session, ``stamps_valid = 1``
     - the RTT is computed and checked against the floor, and the exchange
       is counted in ``n_exchanges`` and ``n_dropped``
   * - draining with this session, ``stamps_valid = 0``
     - counted in ``n_exchanges`` and ``n_dropped``
   * - any other state, or another session
     - signalled on ``cnt_event.orphans`` and dropped

For every exchange of a live or draining burst, bits 2:0 of the transfer's
``integrity`` are ORed into the burst's causes. Bit 3 arrives as 0 and is
not read.

When its RTT is ready (about 100 cycles later) and the insertion is free,
the value is handed to the insertion and ``n_stored`` rises by one. An RTT
below the floor, outside the stored range given below, or one that finds 32
values already stored, is not stored and counts in ``n_dropped``.
``n_exchanges`` is ``n_stored + n_dropped`` saturated at 63, and
``n_dropped`` and ``n_flagged`` saturate at 63 too.

The insertion walks down the slot from word n - 1. It reads a word, and if
that value is larger than the new one it writes it one word up and goes on
with the word below. Otherwise it writes the new value above the word read
and stops, and it writes the new value to word 0 when every stored value is
larger. A value placed after k moves takes 2 k + 2 cycles, at most 64 with
31 moves, while the RTT engine already computes the next exchange. Equal
values keep their order of arrival.

RTT arithmetic
^^^^^^^^^^^^^^

In the initiator role t1 and t4 are the peer's stamps and t2 and t3 are
ours. The CFO is the received carrier minus the local carrier, taken from
the peer frame that gave t2. All operations below are on exact integers
unless a width is given.

.. list-table::
   :header-rows: 1

   * - Step
     - Value
   * - peer interval
     - ``P = (t4 - t1) mod 2^48``, read as a signed 48-bit number
   * - local interval
     - ``L = (t3 - t2) mod 2^48``, read as a signed 48-bit number
   * - clock ratio
     - ``K = cfo_hz x carrier_recip`` (cfo_hz signed 24-bit, so
       abs(K) < 2^55)
   * - correction
     - ``C = floor((L x K + 2^62) / 2^63)``, which is L x delta rounded
       half up, with delta = K / 2^63
   * - RTT
     - ``R = P - L - C`` in ps

R is stored when -2^23 <= R <= 2^23 - 1, which covers round trips of
8.39 us, about 1,250 m of one-way distance. A difference whose raw value is
2^47 or more is negative, so a timestamp wrap inside an exchange gives the
right interval, and a peer stamp that lies before its partner gives a
negative interval instead of a huge one.

The unit computes K and then L x K on the multiplier in signed mode (K with
``a`` = the sign-extended CFO and ``b`` = the carrier reciprocal, then
``a`` = K and ``b`` = L). C is bits 111 to 63 of the second product,
sign-extended to 112 bits, plus its bit 62.

RTT floor
^^^^^^^^^

With ``rtt_floor_en`` set, an exchange is flagged when its RTT R is below
``rtt_floor``. R is the exact value of the table above, read as signed,
and is compared before the stored range is checked. ``rtt_floor`` is
sign-extended from 32 bits. A flagged exchange is not stored, and it counts
in ``n_flagged`` and ``n_dropped``. With ``rtt_floor_en`` clear no exchange
is flagged. An exchange whose RTT is 400 ps below zero (t4 - t1 = 50,000 ps
and a corrected turnaround of 50,400 ps) is therefore flagged by a floor of
0, and with the check off it is stored and sorts below every positive
value.

The unit answers every transfer on ``xchg_in`` with a one-cycle pulse on
``floor_valid``, in the order of the transfers, and each answer comes
before the next transfer. ``floor_flag`` is set with it for a flagged
exchange only. The matcher puts the flag into bit 3 of the exchange
record's causes.

.. list-table:: Floor answer, counted from the transfer cycle
   :header-rows: 1

   * - Transfer
     - ``floor_flag``
     - Answer
   * - ``stamps_valid = 0``, or no known burst
     - 0
     - in the next cycle
   * - ``stamps_valid = 1`` to a live or draining burst
     - the check's result
     - after 108 cycles with the multiplier free, up to 112 when the
       products are negative, and at most 163 while a close product holds
       the multiplier

The answer is given as soon as the RTT is known. It never waits for the
insertion or for a summary.

Burst close
~~~~~~~~~~~

Slots that are closed wait for the one close engine, which takes them in
round-robin order. It starts on a slot only when neither the RTT engine nor
the insertion holds a value of that slot. Because the matcher ends a burst
only after every exchange of it has been transferred, the close therefore
follows the burst's last value through the same in-order path and starts
only after that value has been inserted. The close engine reads the sorted
values v(0) <= v(1) <= ... <= v(n-1) of the n = ``n_stored`` values from the
slot's words, v(T) first and then one value per product.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - trim per end
     - ``T = floor(n x trim_frac / 256)``
   * - values used
     - ``m = n - 2 T``. With m < 2 the summary is ``SST_INVALID``
   * - minimum
     - ``v(T)``
   * - sum
     - ``S = v(T) + ... + v(n-T-1)``
   * - mean
     - ``sign(S) x floor((abs(S) x 256 + floor(m / 2)) / m)``, in 1/256 ps,
       which is S / m rounded half away from zero
   * - spread
     - ``D = m x (v(T)^2 + ... + v(n-T-1)^2) - S^2``
   * - variance
     - ``floor(D / m^2)`` in ps^2 when D < 2^48, and 2^48 - 1 otherwise

The variance is the population variance of the values used, rounded down.
It reads 2^48 - 1 once D reaches 2^48, that is from a standard deviation of
about 2^24 / m ps upwards. The unit forms D from the deviations
d = v - v(T), which gives the same D with narrower products. The mean is
computed on the divider as a signed division of
``S x 256 + sign(S) x floor(m / 2)`` by m, and the variance as an unsigned
division of D by m^2.

The summary of a draining slot is ``SST_ABORTED``, and the close engine
does not read its values.

Summary record
~~~~~~~~~~~~~~

.. list-table:: ``summary_rec_t`` (256 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 3:0
     - ``rtype``
     - ``REC_SUMMARY``
   * - 7:4
     - ``status``
     - ``SST_VALID``, ``SST_INVALID`` or ``SST_ABORTED``
   * - 15:8
     - ``session``
     - from the burst's open
   * - 21:16
     - ``n_exchanges``
     - exchanges received for the burst
   * - 27:22
     - ``n_dropped``
     - exchanges received and not stored
   * - 33:28
     - ``n_stored``
     - values stored (n)
   * - 39:34
     - ``n_used``
     - m, or max(m, 0) when invalid, 0 when aborted
   * - 79:40
     - ``rtt_mean``
     - signed, in 1/256 ps
   * - 111:80
     - ``rtt_min``
     - signed, in ps
   * - 159:112
     - ``variance``
     - unsigned, in ps^2
   * - 175:160
     - ``burst_seq``
     - from the burst's open
   * - 179:176
     - ``integrity``
     - bits 2:0 the OR of the causes of every exchange received for the
       burst, bit 3 set when ``n_flagged`` is not 0
   * - 185:180
     - ``n_flagged``
     - exchanges left out by the RTT floor
   * - 255:186
     - ``reserved``
     - 0

``rtt_mean``, ``rtt_min`` and ``variance`` are 0 in an invalid or aborted
summary. ``integrity`` and ``n_flagged`` are given in every summary, an
aborted one included. ``summary.valid`` holds the record steady until ``summary.ready``.
In the cycle after the host accepts it, ``cnt_event.bursts`` pulses and the
slot is free.

Ordering
^^^^^^^^

The matcher sends an initiator exchange to the unit before its record, and
offers the record only after the floor answer. It gives ``OUT_BURST_END``
only after every exchange of the burst has retired, which is after the host
has accepted its record. Because the close waits for the RTT engine and the
insertion as above, a burst summary always follows every exchange record of
its burst, and a slot is free again only after its summary has been
accepted, so no value can land in a slot that another burst has claimed.
Summaries of different bursts leave in the order their closes start.

Abort
~~~~~

An abort of a session with a live burst ends the burst with an
``SST_ABORTED`` summary. The matcher gives no ``OUT_BURST_END`` for an
aborted burst, and it can still send aborted exchanges of it after
``abort_ready`` (their records must first be accepted by the host). The slot
therefore drains. Exchanges of it are counted and dropped, and the slot is
neither closed nor reused while such an exchange can still arrive. An
exchange with valid stamps still has its RTT computed for the floor answer,
and counts in ``n_flagged`` when it is flagged.

The unit tells the end of the drain from the matcher's credits. A burst that
the matcher ends returns two credits in one ``credit_valid`` pulse with
``credit_count = 2``, and only after all its exchanges have gone to the unit.
The unit keeps the number of bursts ended and not yet returned. It rises
by one on every ``OUT_BURST_END`` transfer and on every abort that finds a
live slot, and falls by one on every ``credit_count = 2`` pulse. While it is
0, the drain ends and every draining slot waits for the close engine. The
summary of an aborted burst can therefore also wait for other bursts that
the matcher has ended and not yet retired.

An exchange that arrives in the same cycle as the abort transfer is handled
as for a live burst. An RTT still being computed when the abort arrives is
stored as usual and counts in ``n_stored``.

Timing
~~~~~~

The RTT engine takes 111 cycles per exchange while the multiplier is free,
and up to 115 when its products are negative, most of it in the two
multiplications. The insertion of one value takes less than that, so it
never holds the engine up. From ``OUT_BURST_END`` to the summary, the close
of a burst of n stored values with m used takes at most n + 60 m + 230
cycles when the host does not hold it up (1,923 cycles for 32
values and 273 for 2 in the unit test). The engines share the multiplier.
The RTT engine goes first when both ask, and in the cycle that an answer
arrives only the engine that owns it may ask, so the RTT engine chains its
second product and the close engine reads its answer over two cycles. The
RAM port serves the insertion first, and the close engine's read waits while
an insertion runs.

Reset
~~~~~

Reset clears every slot to free, lowers the counter events, and clears the drain count, the RTT
engine, the insertion and the close engine. Stored values and bursts in
progress are forgotten and give no summary. The RAM contents are not reset
and are not read before they are written again. While ``rst_n`` is low,
``avg_claim_ready``, ``xchg_in.ready``, ``summary.valid`` and
``floor_valid`` are low. A transfer whose floor answer is still due when
reset is asserted gets no answer. From the first cycle after reset a claim
is accepted.
