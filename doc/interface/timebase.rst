Time base and frame table
-------------------------

The time base (``swr_timebase``) keeps the block's picosecond clock, stamps
every PHY timing event, and holds the frame table. The frame table collects
what the PHY, the measurement path and the MAC say about one frame, so the
matcher can join them in whichever order they arrive. The time base also
turns a measurement result into the frame's time of arrival (ToA).

Ports
~~~~~

.. list-table:: ``swr_timebase``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - logic
     - clock, synchronous reset (active low)
   * - ``cfg``
     - in
     - ``tb_cfg_t``
     - increment, rate trim, phase trim and counter load
   * - ``cal_rd``
     - 
     - ``swr_tbl_rd_if.client``
     - RX latency per chain and bandwidth, one entry read per result from
       the host's table
   * - ``cal_port``
     - 
     - ``swr_cal_if.store``
     - host access to the TX calibration table
   * - ``phy_evt_valid``, ``phy_evt``
     - in
     - logic, ``phy_evt_t``
     - PHY timing event
   * - ``phy_cfo_valid``, ``phy_cfo``
     - in
     - logic, ``phy_cfo_t``
     - CFO estimate of a received frame
   * - ``meas``
     - 
     - ``swr_ftab_meas_if.ftab``
     - admission lookup, parameter reads and status marks from the ingest
   * - ``join``
     - 
     - ``swr_ftab_join_if.ftab``
     - claims and answers for the matcher
   * - ``result``
     - 
     - ``swr_vr_if.dst``, ``T = meas_result_t``
     - measurement result from the refinement
   * - ``path_release``
     - out
     - logic
     - one-cycle pulse in the cycle after a result is accepted
   * - ``time_now``
     - out
     - ``ts_t``
     - current time in ps
   * - ``epoch_now``
     - out
     - ``epoch_t``
     - current trim epoch
   * - ``cnt_event``
     - out
     - ``tb_cnt_evt_t``
     - counter events, one-cycle pulses

The counter events are pulses on the fields of ``cnt_event``, each high in
the cycle after its event, and the host interface counts them (Counters in
the host interface section).

.. list-table:: Counter events (``tb_cnt_evt_t``)
   :header-rows: 1

   * - Field
     - Event
     - Counter
   * - ``meas_done``, ``meas_invalid``
     - a result accepted with ``valid`` set or clear
     - 7, 8
   * - ``evict``
     - an entry reallocated while live and unclaimed
     - 9
   * - ``claim_lost``
     - an entry reallocated while claimed
     - 10
   * - ``orphan_cfo``, ``orphan_result``
     - a CFO value or a result that found no matching entry (both can pulse
       in one cycle)
     - 11

Counter
~~~~~~~

The time is a 48-bit count of picoseconds with a 32-bit fraction. To keep
every add within one clock period, the fraction and the whole part are added
in separate registers, and the carry out of the fraction reaches the whole
part one cycle later. The table lists the registers. Each is updated at every
rising edge from the values before the edge, and every sum is taken modulo
the register width.

.. list-table:: Counter registers
   :header-rows: 1

   * - Register
     - Width
     - Next value
   * - ``S`` (step)
     - 48
     - ``{incr_int, incr_frac} + sext(rate_trim)``
   * - ``T1`` (trim stage)
     - 1
     - ``phase_trim_stb``
   * - ``L1`` (load stage)
     - 1
     - ``load_stb``
   * - ``A`` (whole addend)
     - 48
     - ``S[47:32] + (T1 ? sext(phase_trim_ps) : 0)``
   * - ``T2``, ``L2``
     - 1, 1
     - ``T1``, ``L1``
   * - ``F`` (fraction), ``C`` (carry)
     - 32, 1
     - ``{C, F} = F + S[31:0]``, or 0 and 0 when ``L2`` is set
   * - ``I`` (time)
     - 48
     - ``load_value`` when ``L2`` is set, else ``I + A + C``
   * - ``E`` (epoch)
     - ``EPOCH_W``
     - ``E + 1`` when ``T2`` or ``L2`` is set, else ``E``

``time_now`` is ``I`` and ``epoch_now`` is ``E``. The visible time therefore
trails the exact sum of the increments by less than 2 ps. A phase trim
presented in cycle n moves ``I`` by the trim at the edge that ends cycle n+2,
and the epoch steps at that edge. A load presented in cycle n sets ``I`` to
the load value, clears the fraction and steps the epoch at the edge that
ends cycle n+2 as well. When a trim and a load are presented in the same
cycle, the load wins and the epoch steps once. Reset clears every register
above, so the time starts from zero with a zero step.

The strobes are staged, and the values are not. ``phase_trim_ps`` is taken
in cycle n+1 and ``load_value`` in cycle n+2, so both must hold their value
from the strobe's cycle through that cycle. The host drives them from
registers that change only on the next write of the same register, so they
hold.

Three registers are kept in another form that gives the same values. ``S``
is kept as its fraction, the carry out of the fraction, and the whole part
for either carry, and ``A`` takes the whole part that the carry picks. ``A``
is kept in 33 bits and sign extended. ``I`` is kept as a low half of 24 bits
and a high half that takes the low half's carry one cycle late, and
``time_now`` adds that carry back, so the time shown is ``I`` in every
cycle.

Timing events
~~~~~~~~~~~~~

A timing event presented in cycle n is stamped with ``I`` and ``E`` of cycle
n. Its base time is ``t_base = I + phase`` (modulo 2^48), where ``phase`` is
the event's sub-cycle phase in ps. For a TX event the time of departure is
``ToD = t_base + tx_cal[4 x chain + bw]`` with ``chain`` the event's chain
field and ``tx_cal`` the entry as written by the calibration accesses
acknowledged before cycle n. Calibration values are signed and sign
extended.

The event allocates its frame-table entry at the edge that ends cycle n, so
the entry is visible to lookups, marks and claims from cycle n+1. Its epoch
and RX parameters are written to the register file at the edge that ends
cycle n+1 and its time word at the edge that ends cycle n+2 (see the storage
below).

TX calibration
~~~~~~~~~~~~~~

The TX calibration table (``tx_cal``, 16 entries of 16 bits, index
``4 x chain + bw``) is kept in the fourth word of the frame table's register
file, entry ``i`` in bits [15:0] of address ``4i + 3``. A TX event reads its
entry in its own cycle, ahead of every other read of the register file, and
no calibration entry is written in that cycle. An entry that has not been
written since reset reads as zero.

The host reaches the table through ``cal_port``. The host holds ``req`` with
``write``, ``index``, ``wdata`` and ``wstrb`` until ``ack``, which is high
for one cycle, and drops ``req`` in the cycle after ``ack``. Every access
first reads the entry's word, taking the read port only when the frame
table's own reads leave it free. A read is acknowledged in the cycle after
that read, with the entry on ``rdata``. A write replaces the bytes whose
``wstrb`` bit is set and keeps the others, and it is written and
acknowledged in the cycle after the read when the write port is free, after
the PHY's words and the result's writes. Otherwise the word is read again.
The access does not read while the arrival time holds its time word on the
port. With an idle frame table, an access whose ``req`` rises in cycle n is
acknowledged in cycle n+2.

**Least spacing.** Two timing events must be at least two cycles apart. An
event in cycle n+1 after one in cycle n would write its epoch at the same
edge as the time word of the first, and one of the two would be lost. The
checker asserts the spacing.

The frame table
~~~~~~~~~~~~~~~

The table has ``FTAB_ENTRIES`` (16) entries. A frame with tag ``t`` uses
entry ``t[3:0]``, and the entry matches a request only when its full 8-bit
tag equals the request's tag. A timing event allocates its entry and
overwrites everything the previous frame of that index left, including a
claim. If the previous frame was still live, ``cnt_evict`` counts it when it
was unclaimed and ``cnt_claim_lost`` when it was claimed. The claiming
matcher slot gets no answer and ends by its own timeout.

.. list-table:: Entry contents
   :header-rows: 1

   * - Field
     - Set by
     - Content
   * - live, tag, kind
     - timing event
     - entry in use, frame tag, RX or TX
   * - bw, tone map, chain field, coarse, toff
     - timing event
     - the event's fields
   * - time
     - timing event
     - ``t_base`` for RX, the ToD for TX
   * - epoch
     - timing event
     - ``E`` when the event was stamped
   * - CFO
     - CFO input
     - last CFO value for the tag, 0 until one arrives
   * - status
     - timing event, marks, result
     - ``meas_status_e``, ``MEAS_NONE`` for RX and ``MEAS_TX`` for TX at allocation
   * - ToA, SNR, LOS ratio, flags, chain, causes
     - result
     - the arrival time, the result's quality fields and its integrity
       causes 1 to 3
   * - claimed, slot
     - matcher
     - claim and the matcher slot that holds it

**Storage.** Live, tag, kind, status, claim, slot and the answer's due bit
are in flops. The CFO values are in a 32x46 register
file of their own, one word per entry (bits [23:0]), beside a flag per entry
in flops that is set when a CFO value is written and cleared by the
allocation, so an entry whose flag is clear answers a CFO of 0. The other
fields are in a 64x64 register file with one read and one write port, four
words per entry, and no field is kept twice. The fourth word of each entry
holds the TX calibration table.

.. list-table:: Register file words of entry ``e`` (address ``4e + w``)
   :header-rows: 1

   * - Word ``w``
     - Bits
     - Written by
   * - 0, time
     - [47:0] ``t_base`` or ToD, [63:48] coarse
     - timing event
   * - 1, info
     - [3:0] epoch, [5:4] result chain, [13:6] flags, [15:14] bw, [18:16]
       tone map, [20:19] chain field, [36:21] toff, [39:37] causes
     - timing event (epoch and the event's fields, rest zero), then the
       result (epoch, result chain, flags and causes, rest zero)
   * - 2, arrival
     - [47:0] ToA, [55:48] SNR, [63:56] LOS ratio
     - result
   * - 3, TX calibration
     - [15:0] ``tx_cal`` entry ``e`` (the word belongs to the table, not to
       frame-table entry ``e``)
     - host, through ``cal_port``

The write port serves, in this order, the time word of the event presented
two cycles before, the info word of the event presented in the cycle before,
the result's two words, and then a calibration write. These two pending words of the last timing event
form the write buffer of the PHY side, which never waits. The result's
writes yield to them and go in the first cycle that neither takes, so a run
of events at the least spacing holds the result's writes back until the run
ends. A read of an entry waits while the entry is being allocated or while
one of its buffered words has not retired, so a join is answered, and an
arrival time formed, only from written words.

**CFO.** A CFO value presented in cycle n is written at the edge that ends
cycle n into a live RX entry with the same tag, or into the entry that an RX
event with the same tag allocates at that edge. It may arrive in the same
cycle as its RX event or later. A CFO value that finds no such entry is
dropped and signalled on ``cnt_event.orphan_cfo``.

**Admission lookup.** The ingest drives ``lookup_tag``, and ``lookup_hit``
answers in the same cycle from the flops. It is set only for a live RX entry
with that tag whose status is ``MEAS_NONE``. A TX entry, an entry of another
tag, a released entry and an entry whose measurement was already admitted or
dropped all miss, so an RX event is admitted at most once.

**Parameter reads.** The ingest reads an entry's RX parameters from its info
word. It holds ``param_req`` with ``param_tag`` in a cycle, and the read is
granted (``param_gnt``) in that cycle unless a TX event reads its
calibration row in it, or the entry's info word is written at the end of it
(the event's own word in the cycle after the event, or the result's). The
fields follow in the cycle after the grant, as the table shows. They are
valid only in that cycle, because the next read of the port replaces them.

.. list-table:: Parameter read, the cycle after the grant
   :header-rows: 1

   * - Output
     - Content
   * - ``param_live``
     - the entry was a live RX entry with the tag of ``param_tag`` in the
       cycle of the grant
   * - ``param_bw``, ``param_map``, ``param_chains_m1``, ``param_toff``
     - the event's bandwidth, tone map, chain count minus one and timing
       offset, as the info word holds them

The read port serves, in this order, a TX event's calibration read, a
parameter read, the answer's reads, the arrival time's reads and the
calibration accesses. A TX event that arrives one cycle before the first
tone of a measurement therefore delays its parameter read by one cycle.

**Status marks.** A mark is applied at the end of the cycle it is presented,
to a live RX entry with the mark's tag. ``MEAS_PENDING`` is applied only
from ``MEAS_NONE``. A drop status (``MEAS_DROP_*``) is applied from
``MEAS_NONE`` or ``MEAS_PENDING``. Every other mark, and every mark for an
entry that does not match, is ignored. A lookup in the cycle of a mark sees
the entry as it was before the mark.

Arrival time
~~~~~~~~~~~~

The time base takes one result at a time. ``result.ready`` is high outside
reset while no result is being processed, so a result presented to an idle
time base is accepted in the cycle it is presented. ``path_release`` pulses
in the cycle after the acceptance. The time base then reads the entry's
info and time words and forms ``D - rx_cal`` over nine cycles. It reads the
time word again, adds it over two cycles, and then writes the arrival word
and the info word, each in the first cycle that the PHY's writes leave free.
The time word must stay on the read port for both halves of the add. A TX
event's calibration read or a parameter read in the cycle of the low half
takes the port, so the time word is read once more before the high half,
which adds a cycle or more.
At each of the two writes, the entry must still be a live RX entry with the
result's tag and status ``MEAS_PENDING``. Otherwise the result is dropped
there and signalled on ``cnt_event.orphan_result``. The status is set at the edge of the second write, and the
result pulses ``cnt_event.meas_done`` or ``cnt_event.meas_invalid`` in the
cycle after that edge, or after the edge at which it is dropped. When neither PHY events nor
answer reads come between, a result accepted in cycle n sets the status at
the edge that ends cycle n+15, and ``result.ready`` is high again from cycle
n+16.

A result with ``valid`` clear sets the status to ``MEAS_INVALID`` and copies
the quality fields. A valid result sets ``MEAS_DONE``, the quality fields
and the arrival time

``ToA = t_base + D - rx_cal[4 x chain + bw]`` (modulo 2^48)

where ``chain`` is the result's chain, ``bw`` the event's bandwidth, and
``D`` the signed delay in ps:

* ``x = coarse x 1024 + fp_pos`` (27-bit signed, in 1/1024 sample),
* ``y = x x 3125``,
* ``D = floor((y + 2^(5+bw)) / 2^(6+bw))``.

Because ``Ts = 50000 / 2^bw`` ps and ``50000 = 3125 x 16``, ``D`` is
``x x Ts / 1024`` rounded to the nearest picosecond, with halves rounded up.
The product by 3125 is formed as ``x x 5^5``, five steps of ``4x + x``, and
the rounding as ``floor((floor(y / 2^(5+bw)) + 1) / 2)``, which is equal.
The time base asks for the ``rx_cal`` entry in the cycle after it reads
the info word and holds it in a register for the last cycle of the nine.
The entry arrives at most three cycles after the request, so the read adds
no cycle.

Joins
~~~~~

The matcher claims a frame on behalf of one of its slots. A request is
taken in a cycle in which ``req_valid`` and ``req_ready`` are both high.
``req_ready`` is low only while a miss answer (below) waits for the answer
register.

.. list-table:: Join requests
   :header-rows: 1

   * - Request
     - Entry state
     - Outcome
   * - ``JOIN_CLAIM_TX``
     - live TX entry with the tag, unclaimed
     - claimed, answered with ``MEAS_TX`` and the ToD
   * - ``JOIN_CLAIM_RX``
     - live RX entry with the tag, unclaimed, status final
     - claimed, answered
   * - ``JOIN_CLAIM_RX``
     - live RX entry with the tag, unclaimed, ``MEAS_NONE`` or ``MEAS_PENDING``
     - claimed, answered when the result or a drop mark arrives
   * - either claim
     - anything else (not live, other tag, other kind, already claimed)
     - miss answer, entry unchanged
   * - ``JOIN_CANCEL``
     - live entry with the tag, claimed by ``req_slot``, its answer not
       being fetched
     - claim dropped, the entry stays live and may be claimed again
   * - ``JOIN_CANCEL``
     - anything else
     - no effect

A final status is ``MEAS_DONE``, ``MEAS_INVALID`` or any ``MEAS_DROP_*``.
An answer (``join_rsp_t``) carries the claiming slot, the tag, the status,
the epoch, the CFO, the quality fields, the chain and the integrity causes.
Its stamp is the ToD for ``MEAS_TX``, the ToA for ``MEAS_DONE``, and zero
otherwise. The quality fields are those of the result for ``MEAS_DONE`` and
``MEAS_INVALID`` and zero otherwise. The chain is the result's for
``MEAS_DONE`` and ``MEAS_INVALID``, the event's for ``MEAS_TX``, and 0
otherwise. The causes are those of the result for ``MEAS_DONE``
only, with bit 3 zero, so an invalid result answers none.
A miss answer carries the request's slot and tag, status ``MEAS_NONE`` and
zeros elsewhere.

Each entry has a due bit, which is set when the entry is live, claimed and
has a final status, and cleared when its answer is loaded. The bit is formed
from the state that the entry takes at each edge, so a claim taken at the
edge that writes the result's status, or that applies a drop mark, makes the
answer due at that edge, and the answer is sent exactly once with the
claiming slot.

Answers leave through one answer register, which is held until
``rsp_ready``. When the register is free and no answer is being fetched, a
waiting miss answer is loaded first. Otherwise the entry with the due bit
set and the lowest index is picked, and its info word and then its
time or arrival word are read from the register file. The answer is loaded
in the cycle after the last read, and the entry is released at that edge,
so later lookups and claims of that tag miss. An answer is presented four
cycles after its claim at the earliest. A timing event that reallocates the
entry while its answer is being fetched ends the fetch, and the claim is
counted as lost. A cancel does not withdraw an answer that is being fetched
or was loaded, so that answer is still presented after the cancel has been
accepted. Answers leave one at a time in fetch order, and a miss answer
waits for the fetch, so such a late answer comes before the answer of any
claim accepted after the cancel.

When several things change one entry at the same edge, an allocation by a
timing event overrides all others. Of the rest, a release by the answer
register overrides a cancel, and a result write overrides a mark. The other
combinations cannot change the same entry at one edge.

Reset
~~~~~

Reset frees every entry, empties the answer and miss registers, ends any
fetch and any result in progress, lowers the counter events, and sets the time,
fraction, step and epoch to zero. The register file is not cleared, and no
word of it is used before its entry is allocated again. A result or join request
is not accepted during reset, and timing events, CFO values and marks
presented during reset are ignored.
