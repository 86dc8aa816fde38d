CIR power and first-path detection
----------------------------------

Two units turn each chain's channel impulse response (CIR) into a first-path
estimate. The CIR power unit (``swr_cir_power``) squares every IFFT output
sample into the power RAM and keeps a summary of the chain. The first-path
detector (``swr_fp_detect``) reads that summary and a few words of the power
RAM, finds the chain's first path, and combines the chains of a measurement
into one result for the refinement. All arithmetic below is on non-negative
integers unless a quantity is called signed, and ``floor`` is the usual
rounding toward minus infinity.

In this section ``N = 2^log2n`` is the transform size of the chain (64 to
2048), ``B = N / 64`` is the block size (1 to 32 samples), and ``P[i]`` is the
power of the sample with natural time index ``i``.

Ports
~~~~~

.. list-table:: ``swr_cir_power``
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - logic
     - clock, synchronous reset (active low)
   * - ``abort``
     - logic
     - drop the measurement in progress (one-cycle pulse)
   * - ``cfg``
     - ``cir_cfg_t``
     - tail window of the noise estimate
   * - ``in``
     - ``swr_cplx_if.dst``, ``W = 18``
     - IFFT output of detection blocks, one sample per beat
   * - ``rd``
     - ``swr_cir_rd_if.store``
     - chain summary, super-block maxima, power RAM and block-maximum reads
   * - ``fine``
     - ``swr_fine_if.store``
     - the refinement's fine response in the power RAM

.. list-table:: ``swr_fp_detect``
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - logic
     - clock, synchronous reset (active low)
   * - ``abort``
     - logic
     - drop the measurement in progress (one-cycle pulse)
   * - ``cfg``
     - ``det_cfg_t``
     - threshold factors, search window, pre-cursor span, minimum SNR,
       enables and thresholds of integrity checks 1 to 3
   * - ``cal_rd``
     - ``swr_tbl_rd_if.client``
     - RX latency calibration per chain and bandwidth, one entry read per
       chain from the host's table
   * - ``rd``
     - ``swr_cir_rd_if.reader``
     - chain summary, super-block maxima, power RAM and block-maximum reads
   * - ``out``
     - ``swr_vr_if.src``, ``T = fp_result_t``
     - combined first path of the measurement, to the refinement

Input samples
~~~~~~~~~~~~~

A chain arrives as exactly ``N`` beats on ``in``, one for every natural index
``in.idx`` from 0 to N-1 in any order, with ``in.last`` on the final beat. The
side information ``in.info`` (``blk_info_t``) is the same on every beat of a
chain, except ``sat`` and ``ovf``, which the unit ORs over all beats. Only
detection blocks (``info.zoom = 0``) may reach this unit. ``in.re`` and
``in.im`` are signed 18-bit values.

Sample power
~~~~~~~~~~~~

Each sample is squared and scaled by 2^-11 with rounding half up, then
saturated to 24 bits::

   P = min(2^24 - 1, floor((re^2 + im^2 + 2^10) / 2^11))

The sum is at most 2^35, so only the sample ``re = im = -2^17`` saturates.
The power is written to the power RAM (2048 words of 24 bits) at address
``in.idx``. Words at addresses N and above keep stale data and are never
read by the detector.

Chain summary
~~~~~~~~~~~~~

While the chain streams, the unit keeps the following values. They are
reported in ``cir_summary_t`` once the last sample is in the power RAM.

Peak
   ``peak_pwr`` is the largest ``P[i]`` of the chain and ``peak_idx`` the
   lowest index ``i`` at which it occurs.

Block maxima
   Entry ``j`` (0 to 63) of the block-maximum table holds the largest power
   among samples ``j*B`` to ``j*B + B - 1``. At N = 64 each entry is one
   sample. The table is a register file, read one entry at a time.

Super-block maxima
   ``rd.super_max[k]`` (k = 0 to 7) is the largest of block maxima ``8k`` to
   ``8k + 7``. All eight are visible at once.

Noise floor
   The tail window starts at ``s = tail_start mod N`` (the low ``log2n``
   bits of ``tail_start``) and is ``2^L`` samples long, with
   ``L = min(tail_log2len, log2n)``. Its samples are ``(s + m) mod N`` for
   ``m = 0 .. 2^L - 1``, so a window that runs past N-1 continues at index 0,
   and a length of N or more covers the whole CIR exactly once. With
   ``S`` the sum of their powers (up to 35 bits), the noise floor has four
   fraction bits (unsigned 20.4)::

      noise_pwr = min(2^24 - 1, floor(S * 2^4 / 2^L))

   The sum is exact and only the final shift truncates.

.. list-table:: ``cir_summary_t`` fields
   :header-rows: 1

   * - Field
     - Value
   * - ``tag``, ``bw``, ``chain``, ``last_chain``, ``log2n``, ``bexp``
     - ``in.info`` of the chain's first beat
   * - ``sat``, ``ovf``
     - OR of ``in.info.sat`` and ``in.info.ovf`` over the chain's beats
   * - ``peak_pwr``, ``peak_idx``
     - peak power and its lowest index
   * - ``noise_pwr``
     - noise floor, unsigned 20.4

Store handshake
~~~~~~~~~~~~~~~

``rd.sum_valid`` rises after the chain's last power word is written, and
``rd.sum`` and ``rd.super_max`` then hold steady. The detector may read the
power RAM and the block-maximum table while ``rd.sum_valid`` is high, and
it may read both in the same cycle. Both reads return data in the cycle
after the request and hold it until the next read. Reads at other times
return undefined data. The detector ends the chain with a one-cycle
``rd.release_chain``, which clears ``rd.sum_valid`` in the next cycle.

``in.ready`` is low from the cycle after the chain's last beat is accepted
until the cycle after ``rd.release_chain``, so the next chain's first sample
never overwrites a word that the detector may still read. No beat is lost
while the IFFT is held. Because the power RAM has one port, writes and reads
never meet: writes happen only while ``rd.sum_valid`` is low, and reads are
honoured only while it is high. ``in.ready`` does not depend on ``in.valid``.

Fine response port
~~~~~~~~~~~~~~~~~~

The refinement keeps its fine response in the power RAM through ``fine``.
A word of 36 bits at address ``a`` (0 to 127) is split over the two banks of
the RAM, which hold the even and the odd power indices. The low 18 bits go
to even index ``2a`` and the high 18 bits to odd index ``2a + 1``. One access
is made per cycle (``fine.en``, with ``fine.we`` for a write), and read data
follows one cycle after the request. The refinement may use the port only
after the detector has released the last chain of a measurement and before
the measurement ends. Power writes and detector reads take precedence, and
the checker asserts that ``fine.en`` is never high while a chain is stored or
read. A fine write overwrites power words, which is harmless because the
next chain rewrites every word before it is read.

Detection per chain
~~~~~~~~~~~~~~~~~~~

The detector takes a chain when ``rd.sum_valid`` is high and it has no
result waiting on ``out``. It reads ``cfg`` and ``cal`` while it works on the
chain, so change them only between measurements. The factors have these
formats.

.. list-table:: ``det_cfg_t`` fields
   :header-rows: 1

   * - Field
     - Format
     - Meaning
   * - ``noise_k``
     - unsigned 8.8
     - noise factor k (for example 10 dB is 2560)
   * - ``peak_f``
     - unsigned 0.16
     - peak factor f, the linear form of "peak minus d" (for example -20 dB
       is 655)
   * - ``window``
     - 11 bits
     - search window W in samples, ending at the peak
   * - ``precursor``
     - 11 bits
     - span at the end of the CIR read as negative delay
   * - ``min_snr``
     - unsigned 5.3, log2 units
     - smallest first-path SNR of a credible chain
   * - ``lead_en``, ``spread_en``, ``prepath_en``, ``lead_span``,
       ``spread_ps``, ``prepath_span``, ``prepath_guard``, ``prepath_k``
     - as the integrity registers
     - integrity checks 1 to 3 (see Ranging integrity)

Floor
   The detector works with the floor ``F = max(noise_pwr, 16)``, the
   summary's noise floor taken as at least one power LSB (16 in 20.4). The
   power words are rounded to whole LSBs, so a tail whose samples lie mostly
   under one LSB averages low, and to 0 when almost every word rounds to 0.
   Over such a floor a crossing of a few LSBs would pass the SNR test and
   a pre-path maximum of a few LSBs would set the pre-path cause. ``F``
   stands for the noise floor in the threshold, the SNR and the pre-path
   check (see Ranging integrity).

Threshold
   With ``F`` and ``peak_pwr`` from the summary::

      T_noise = floor(F * noise_k / 2^12)
      T_peak  = floor(peak_pwr * peak_f / 2^16)
      T       = max(T_noise, T_peak, 1)

   A sample crosses when ``P[i] >= T``, so a sample of power 0 never
   crosses. T is not saturated, so T above 2^24 - 1 is never crossed.

Search window
   The window length is ``W' = min(max(window, 1), N)`` and its first index
   is ``s = (peak_idx - W' + 1) mod N``. Position ``q`` (0 to W'-1) is index
   ``(s + q) mod N``, and position W'-1 is the peak. The window wraps past
   index 0 into the end of the CIR when the peak is early.

Crossing
   ``qc`` is the smallest position whose sample crosses. If none crosses
   (only possible when ``T > peak_pwr``, and always when ``peak_pwr`` is 0),
   the chain has no first path and is not credible.

Local peak
   ``ql`` is the smallest position ``q`` from ``qc`` onward that satisfies
   any of ``q = W' - 1``, ``q = qc + 15`` or ``P(q + 1) < P(q)``, where
   ``P(q)`` is the power at position q. The local peak is therefore the first
   sample after which the power falls, looked for over at most 16 positions
   and never past the peak.

Delays
   The crossing index is ``ic = (s + qc) mod N``. It is a negative delay
   (``wrapped``) when ``ic + precursor >= N``. The signed crossing delay is
   ``dc = ic - N`` when wrapped and ``ic`` otherwise, and the local-peak delay
   is ``dl = dc + (ql - qc)``. Both fit ``IDX_W + 2`` signed bits.

Log form
   ``L8(x)`` is log2 in units of 1/8 with a truncated three-bit mantissa.
   For ``x = 0`` it is 0. Otherwise, with ``e = floor(log2(x))``::

      L8(x) = 8 * e + floor(x * 8 / 2^e) - 8

   For 24-bit x the result lies in 0 to 191. One unit is about 0.376 dB.

Metrics
   The first-path power ``fp_pwr`` is ``P(ql)``. ::

      snr         = min(255, max(0, L8(fp_pwr) - L8(F) + 32))
      los_ratio   = L8(peak_pwr) - L8(fp_pwr)
      los_spacing = W' - 1 - ql

   The constant 32 accounts for the four fraction bits of ``F``, so ``snr``
   is the first-path-to-noise ratio in 1/8 log2 units. Because ``F`` is at
   least 16, ``snr`` is at most ``L8(fp_pwr)``, and a first path under
   ``2^(min_snr / 8)`` LSBs of power is never credible (64 LSBs at the reset
   ``min_snr`` of 48). ``los_ratio`` is 0 when the first path is as
   strong as the peak, and ``los_spacing`` is the distance in samples from
   the local peak to the peak.

Credible chain
   A chain is credible when it has a first path, ``snr >= min_snr``, and
   neither ``sat`` nor ``ovf`` is set.

Operating point
   At the reset ``noise_k`` of 12 dB every crossing of ``T_noise`` reads an
   ``snr`` of 32 or more. For a ``noise_k`` of 2048 or more it reads less
   than 2 units under ``8 * log2(noise_k / 2^8)``. A ``min_snr`` at or under
   the least ``snr`` of a crossing rejects no crossing of the noise
   threshold, so noise alone is credible whenever its largest word reaches
   the threshold. The reset ``min_snr`` of 48 (about 18 dB) lies 6 dB over
   the reset threshold, and a chain is then credible only if the local peak
   of its first crossing reads an ``snr`` of 48 or more. A first crossing
   whose local peak reads less makes the chain not credible, and no later
   crossing is looked for.

Calibrated time
   For a credible chain the detector forms, in signed picoseconds::

      t = dc * Ts - rx_cal[4 * chain + bw],   Ts = 50000 >> bw

   ``rx_cal`` entries are signed 16-bit values in picoseconds. The
   detector reads the chain's entry in the cycle after it takes the chain,
   so a calibration written while a chain is in the detector applies from
   the next chain.

Integrity flags
   Once a chain's crossing is found, the detector evaluates the lead
   (check 1) and the pre-path energy (check 3) of that chain by the
   formulas of Ranging integrity, before it releases the chain. A chain
   without a first path evaluates neither. Both flags stay with the chain,
   so the combined result carries the flags of the chain that gives the
   first path.

Combining chains
~~~~~~~~~~~~~~~~

Chains are taken in the order they arrive. The first credible chain becomes
the best, and a later credible chain replaces it only if its ``t`` is
strictly smaller, so on a tie the chain that arrived first (the lower chain
number) wins. Beside the best ``t`` the detector keeps the second smallest
``t`` of the credible chains, from which it evaluates the chain spread
(check 2) in the cycle after the chain that carries ``last_chain`` is
combined. The result is offered on ``out`` in the next cycle and held until
accepted.

.. list-table:: ``fp_result_t`` fields
   :header-rows: 1

   * - Field
     - Credible result
     - No credible chain
   * - ``tag``, ``bw``, ``log2n``
     - from the last chain's summary
     - same
   * - ``credible``
     - 1
     - 0
   * - ``chain``, ``bexp``
     - the best chain and its block exponent
     - 0
   * - ``cross_idx``, ``peak_idx``
     - ``dc`` and ``dl`` of the best chain
     - 0
   * - ``fp_pwr``, ``snr``, ``los_ratio``, ``los_spacing``
     - metrics of the best chain
     - 0
   * - ``flags.no_credible``
     - 0
     - 1
   * - ``flags.wrapped``
     - best chain's crossing is a negative delay
     - 0
   * - ``flags.sat``, ``flags.ovf``
     - OR over all chains of the measurement
     - same
   * - ``flags.fit_reject``, ``flags.fit_fallback``, ``flags.spare``
     - 0
     - 0
   * - ``integrity``
     - causes 1 to 3 of the best chain and of the measurement (see Ranging
       integrity), bit 3 is 0
     - 0

With no credible chain the refinement does not run, and the measurement
result is invalid and carries no time.

Abort and reset
~~~~~~~~~~~~~~~

``abort`` is a one-cycle pulse shared with the ingest and the IFFT. In
``swr_cir_power`` it discards the samples in its pipeline and the chain in
progress, clears ``rd.sum_valid`` and returns to waiting for a first
sample. In ``swr_fp_detect`` it stops any search, forgets the chains
combined so far and withdraws a result waiting on ``out``. A beat offered in
the cycle of ``abort`` is accepted and discarded. Reset does the same as
abort. ``in.ready`` is low while ``rst_n`` is low and rises at the first
clock edge at which ``rst_n`` is high, so a beat offered in the first cycle
after reset waits one cycle.
The contents of the power RAM are not reset and are never read before they
are written. From the detector's release of a measurement's last chain to
the path release, the refinement owns the power RAM through the fine port
and keeps its fine response there. The refinement section gives the owners
of the RAM in full.

Throughput
~~~~~~~~~~

The power unit accepts one beat per cycle and writes a sample's power at
the third clock edge after the beat is accepted.

The detector finds the crossing without a pass over the block table. It
forms the threshold with two products of 10 cycles each, then compares the
eight super-block maxima with it at once and picks the first super-block in
window order that reaches it. It reads that super-block's block maxima in
window order, one a cycle, up to the first that reaches the threshold, and
then reads power words from that block onward to the crossing and the local
peak. Only a block that the window enters part way can reach the threshold
with no sample of the window crossing. The search then goes on from the
next block, so it reads the block maxima of at most two super-blocks and
the words of at most two blocks and the 15 samples after the crossing
(at most 2B + 18 words).

The pre-path check reads the block maxima while the search reads the power
words from the crossing to the local peak. Its threshold is a third product
of 10 cycles, which starts as the peak product ends and runs during the
search. The check issues its first read two cycles after the crossing's
power word arrives, or later if the threshold product has not ended, and
then reads its ``nb`` block maxima (at most 8) one a cycle.

The detector releases the chain (``rd.release_chain``) in the cycle after
both the search has read its last power word and the check has issued its
last read, and forms the calibrated time and combines the chain while the
next chain streams in. The check therefore adds at most 9 cycles to the
hold, when the crossing is the last position of the window and 8 blocks are
read, and 2 cycles when it reads none. At 2048 points with the default
integrity settings the IFFT is held for 44 cycles per chain with the
crossing near the peak, and for 64 to 69 cycles with the crossing 16 to 54
blocks before the peak and up to 46 blocks after the window start (``make
test-fpdet_path``). The bound is about 144 cycles, reached only when the
window's partial first block reaches the threshold without a crossing, the
crossing then lies at the end of a block in another super-block, and the
check reads 8 blocks.
