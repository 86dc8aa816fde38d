Ranging integrity
-----------------

Energy that arrives ahead of the direct path makes a range look shorter
than it is. It can be a replayed or injected copy of the frame, a strong
interferer, or noise that crosses the threshold. Four checks look for it.
Each has its own enable and threshold and sets its own cause bit. A flagged
result keeps its arrival time and its valid bit, so you decide what to do
with it. Checks 1 to 3 run on every measurement in both builds. Check 4 runs
on initiator exchanges in AP-full.

Cause bits
~~~~~~~~~~

The causes travel as one 4-bit field (``integ_t``).

.. list-table:: Cause bits
   :header-rows: 1

   * - Bit
     - Cause
     - Set when
   * - 0
     - ``lead``
     - the first path leads the peak of its chain by more than ``lead_span``
   * - 1
     - ``spread``
     - the earliest credible chain leads the second earliest by more than
       ``spread_ps``
   * - 2
     - ``prepath``
     - a block maximum before the first path exceeds ``prepath_k`` times the
       detector's floor
   * - 3
     - ``rtt_floor``
     - the exchange's RTT is below ``rtt_floor`` (AP-full, initiator role)

The bits appear in these places.

.. list-table::
   :header-rows: 1

   * - Where
     - Bits
     - Content
   * - measurement result (``meas_result_t``) and frame-table entry
     - 2:0
     - causes of the combined first path, bit 3 is 0
   * - join answer (``join_rsp_t``)
     - 2:0
     - as stored in the entry, for an RX answer with ``MEAS_DONE``, else 0
   * - exchange record, bits 255:252
     - 3:0
     - causes 1 to 3 of the exchange's RX answer (the frame whose arrival
       the block measured, t4 in the responder role and t2 in the initiator
       role), and cause 4 from the averaging unit
   * - averaging transfer (``avg_xchg_t``)
     - 2:0
     - as in the record, bit 3 is 0
   * - burst summary, bits 179:176
     - 3:0
     - OR of the causes of every exchange the averaging unit received for the
       burst, cause 4 included

A measurement with no credible chain carries no causes. To make room in the
exchange record, its ``burst_seq`` field keeps the low 12 bits of the
burst's sequence number (bits 251:240). The summary keeps all 16.

Check 1, lead
~~~~~~~~~~~~~

The detector evaluates the check on the chain that gives the combined first
path. With ``qc`` the crossing's position in the search window of length
``W'`` (see Detection per chain), the peak sits at position ``W' - 1`` and
the lead in samples is::

   lead = W' - 1 - qc

The cause is set when ``lead > lead_span``. Because the lead is counted in
window positions, wrap needs no special case.

Check 2, chain spread
~~~~~~~~~~~~~~~~~~~~~

The detector keeps the two smallest calibrated times ``t`` (see Calibrated
time) of the credible chains of a measurement, ``t_a <= t_b``. With two or
more credible chains the cause is set when ``t_b - t_a > spread_ps``. On a
tie the difference is 0. With fewer than two credible chains the cause is
clear, so AP-lite with one credible chain never sets it.

Check 3, pre-path energy
~~~~~~~~~~~~~~~~~~~~~~~~

Each chain evaluates the check from its block maxima while its power is in
the power RAM, and the combined result takes the flag of the chain that
gives the first path. A block holds ``B = N / 64`` samples, and block ``b``
holds indices ``b x B`` to ``b x B + B - 1``. With the crossing index ``ic``
(0 to N - 1), guard ``G = prepath_guard`` and span ``S = prepath_span``, the
guard and its far end are first cut to N - 1 samples, and ``floor`` rounds
toward minus infinity::

   G' = min(G, N - 1)
   E  = min(G + S, N - 1)
   bc = floor(ic / B)                       first path's block
   bg = floor((ic - G') / B)                first block touching the guard
   bs = floor((ic - E) / B)                 block of the span's far end
   nb = min(8, bg - bs, 63 - (bc - bg))

``bg`` and ``bs`` are negative when the guard or the span reaches past index
0. The check reads blocks ``(bg - k) mod 64`` for ``k = 1`` to ``nb``. Every
block from ``bg`` to ``bc`` is left out, so no block that holds a sample of
the guard or of the first path's block is read. The span is rounded outward
at its far end, and a span longer than 8 blocks is cut to the 8 blocks
nearest the guard, also when it is as long as the CIR. ``nb`` never reaches
``bc`` from behind, so a span that wraps the whole CIR stops one block short
of the first path, and a guard of N - 1 samples or more leaves nothing to
read. With ``nb = 0`` the cause is clear. With ``M`` the largest block maximum read::

   T_pre = floor(F x prepath_k / 2^12)

with ``F`` the detector's floor (the noise floor taken as at least one power
LSB, see CIR power and first-path detection), and the cause is set when
``M > T_pre``. ``prepath_k`` has the format of
``noise_k`` (unsigned 8.8). A chain with no first path does not evaluate the
check. The detector's throughput section gives what the reads add to the
stall between chains.

Check 4, RTT floor
~~~~~~~~~~~~~~~~~~

The averaging unit evaluates the check on every initiator exchange that it
receives with ``stamps_valid = 1``. It computes the signed RTT ``R`` (see
RTT arithmetic) and sets the cause when ``R < rtt_floor``, both read as
two's complement, ``rtt_floor`` sign-extended from 32 bits. RTT is valid
for magnitudes under 2^47 ps. A flagged exchange is not stored, so it is
left out of the burst's statistics, and the summary counts it in
``n_flagged`` (bits 185:180) and in ``n_dropped``. An exchange that is not
flagged is stored only when R fits the stored range, as before.

The RTT is known only in the averaging unit, so an initiator exchange goes
to the averaging unit before its record. The averaging unit answers every
transfer, in order, with one ``floor_valid`` pulse that carries
``floor_flag``, and the matcher puts the flag into bit 3 of the record's
causes and only then offers the record. An exchange without valid stamps is
answered with the flag clear. The burst's close still follows every record
of the burst, so the summary follows them as before.

Thresholds and registers
~~~~~~~~~~~~~~~~~~~~~~~~

Spans and the guard count samples of the frame's own bandwidth, like the
detector's window. The defaults suit 80 MHz channels at 1024 points. On
the 60 accuracy channels only the pre-path check fires, once, on a channel
whose direct path the detector misses, so the flag is right there.

.. list-table:: Ranging-integrity registers
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x0440
     - ``INTEG_CTRL``
     - RW
     - F (7 in AP-lite)
     - [0] ``lead_en``, [1] ``spread_en``, [2] ``prepath_en``, [3]
       ``rtt_floor_en`` (AP-full only, reads 0 in AP-lite)
   * - 0x0444
     - ``INTEG_LEAD``
     - RW
     - 18
     - [10:0] ``lead_span`` in samples (24)
   * - 0x0448
     - ``INTEG_SPREAD``
     - RW
     - 3D090
     - [19:0] ``spread_ps`` in ps (250,000)
   * - 0x044C
     - ``INTEG_PREPATH``
     - RW
     - 80040
     - [10:0] ``prepath_span`` (64), [26:16] ``prepath_guard`` (8), in
       samples
   * - 0x0450
     - ``INTEG_PREPATH_K``
     - RW
     - 8000
     - [15:0] ``prepath_k``, unsigned 8.8 (128, 21 dB)
   * - 0x0454
     - ``INTEG_RTT_FLOOR``
     - RW
     - 0
     - [31:0] ``rtt_floor``, signed ps (AP-full only, reads 0 in AP-lite)

A check whose enable is clear never sets its cause. The detector reads its
fields while it works on a chain and the averaging unit reads its fields
when it computes an RTT, so change them only between measurements.

Counters and interrupt
~~~~~~~~~~~~~~~~~~~~~~

The host interface counts every exchange record it accepts from the matcher
once for each cause bit set in it, in counters 32 to 35 (``INTEG_LEAD``,
``INTEG_SPREAD``, ``INTEG_PREPATH``, ``INTEG_RTT_FLOOR``, at 0x0580 to
0x058C). They wrap at 2^32, are cleared only by reset, and include a record
in every read that executes 48 or more cycles after the record is accepted
(Counters in the host interface section). Summaries are not counted, because
their exchanges were.

Interrupt cause 6, ``INTEGRITY``, is set for every exchange record accepted
with any cause bit set. It is not coalesced. It is masked by bit 6 of
``IRQ_ENABLE`` and cleared by writing 1 to bit 6 of ``IRQ_STATUS``, like the
other causes.
