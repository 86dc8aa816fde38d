Refinement
----------

The refinement (``swr_refine``) turns the detector's coarse first path into
a first-path position to 1/1024 sample. A peak fit cannot separate the
direct path from an echo 10 ns later at 80 MHz, so the refinement fits a
local multipath model instead. It first zooms the best-energy chain to
1/8-sample spacing by asking the ingest for eight replays through the IFFT,
each delayed by a further 1/8 sample, and keeps a window of 16 samples
(128 fine points) around the coarse crossing in the power RAM. It then
extracts up to five paths from that fine response with a sequential engine
that uses the ingest's complex multiplier and a divide step of its own, and
reports the earliest credible path. The fit's work is capped, so a
measurement has a fixed worst-case latency.

In this section all values are two's complement integers, ``>>`` on a
signed value is an arithmetic shift (a floor), ``clamp(v, lo, hi)`` limits
``v`` to the range ``lo`` to ``hi``, and ``bitlen(x)`` is the number of bits
of the unsigned value ``x`` without leading zeros (``bitlen(0) = 0``).

Ports
~~~~~

.. list-table:: ``swr_refine``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - logic
     - clock, synchronous reset (active low)
   * - ``abort``
     - in
     - logic
     - one-cycle pulse that drops the measurement in progress
   * - ``cfg``
     - in
     - ``refine_cfg_t``
     - enable, fit tolerance and path threshold
   * - ``cal_rd``
     - 
     - ``swr_tbl_rd_if.client``
     - RX latency per chain and bandwidth, two entries read per measurement
       from the host's table
   * - ``fp_in``
     - 
     - ``swr_vr_if.dst``, ``T = fp_result_t``
     - combined first path from the detector
   * - ``replay``
     - 
     - ``swr_replay_if.refine``
     - best chain and zoom pass requests to the ingest
   * - ``zoom_in``
     - 
     - ``swr_cplx_if.dst``, ``W = 18``
     - IFFT output; only blocks with ``info.zoom = 1`` are used
   * - ``cmul``
     - 
     - ``swr_cmul_if.user``, 18, 18, 37
     - the ingest's complex multiplier, granted in the fit phase
   * - ``fine``
     - 
     - ``swr_fine_if.user``, 7, 36
     - fine response, kept in the power RAM (see Power RAM ownership)
   * - ``pulse_win``
     - 
     - ``swr_win_if.unit``, 16, 32
     - host window onto the pulse tables
   * - ``result``
     - 
     - ``swr_vr_if.src``, ``T = meas_result_t``
     - measurement result to the time base
   * - ``path_release``
     - out
     - logic
     - one-cycle pulse in the cycle after ``result`` is accepted

.. list-table:: ``refine_cfg_t`` fields
   :header-rows: 1

   * - Field
     - Format
     - Meaning
   * - ``enable``
     - 1 bit
     - 0 skips the zoom and the fit (fallback result)
   * - ``fit_tol``
     - unsigned, 1/8 sample
     - largest distance between the fitted first path and the detector's
       crossing (default 8)
   * - ``path_thresh``
     - unsigned 0.16
     - smallest power of a credible path relative to the strongest path
       (-15 dB is 2072)

``cfg`` is sampled when ``fp_in`` is accepted. Once ``replay.best_valid``
is seen, the unit reads the calibration of chain c and then of chain b
through ``cal_rd``, one request at a time, and starts the conversion below
in the cycle after the second entry arrives. Change them only between
measurements.

Operation
~~~~~~~~~

``fp_in.ready`` is high while the unit is idle. An accepted first path
takes one of three courses.

* ``credible = 0``: the result is invalid and is offered at once.
* ``credible = 1`` and ``enable = 0``: the result is the detector's local
  peak on the detector's chain, with ``flags.fit_fallback`` set.
* Otherwise the unit waits for ``replay.best_valid``, runs the zoom and the
  fit on ``replay.best_chain``, and offers the fitted result.

The result is held on ``result`` until accepted. ``path_release`` pulses in
the next cycle, and ``fp_in.ready`` rises again in the cycle after that.

Frames and the window
~~~~~~~~~~~~~~~~~~~~~

Let ``bw`` be ``fp_in.bw``, ``c`` the detector's chain (``fp_in.chain``),
``b`` the best-energy chain (``replay.best_chain``), ``L`` the best chain's
``log2n`` and ``N = 2^L``. The detector's crossing is moved into chain b's
frame through the calibration, in 1/1024 sample::

   diff   = rx_cal[4 b + bw] - rx_cal[4 c + bw]            (17-bit signed)
   offset = (diff * 343597 * 2^bw + 2^23) >> 24
   xref   = cross_idx * 1024 + offset
   base   = (xref >> 10) - 4

343597 is ``round(2^24 * 1024 / 50000)``, so ``offset`` is ``diff / Ts``
in 1/1024 sample. ``base`` is the first integer sample of the window, and
fine point ``f`` (0 to 127) stands for the position ``base + f / 8`` of
chain b.

Zoom
~~~~

The unit requests passes 0 to 7 in that order on ``replay`` (``req_valid``
with ``req_pass``, held until ``req_ready``). ``req_center`` carries
``base``. It may present the next request as soon as the previous one is
taken. Pass ``m`` is the best chain delayed by ``m / 8`` sample, so its
sample ``n`` is the response at ``n - m / 8``.

``zoom_in.ready`` is high in every cycle outside reset. A beat is kept only
while the unit waits for zoom blocks and only if ``info.zoom = 1``. The
first zoom block received gives the reference exponent ``e0 = info.bexp``.
For a beat of pass ``m = info.zoom_pass`` with index ``n = idx`` and
exponent ``e = info.bexp``, let ``rel = (n - base) mod N``. The beat is
written to fine point

* ``f = 8 rel`` if ``m = 0`` and ``rel <= 15``,
* ``f = 8 rel - m`` if ``m > 0`` and ``1 <= rel <= 16``,

and is dropped otherwise. Both components are aligned to the reference
scale with ``d = e - e0``: ``clamp(v << d, -2^17, 2^17 - 1)`` for ``d >= 0``
and ``v >> -d`` for ``d < 0``. The stored value of fine point f is
``r[f] = (r_re, r_im)``. Every fine point is written exactly once, in the
cycle after its beat is kept. The zoom ends with the last beat of the eighth
zoom block. ``info.sat`` or
``info.ovf`` on the last beat of any zoom block sets ``flags.sat`` or
``flags.ovf`` of the result.

Pulse tables
~~~~~~~~~~~~

Each tone map has a pulse table of 64 signed 16-bit values, loaded by the
host through ``pulse_win``. ``P[j]`` is the map's band-limited response at
``j / 8`` sample, scaled so that ``P[0] = 16384``::

   P[j] = round(16384 * p(j / 8) / p(0)),  p(x) = sum_k w_k cos(2 pi k x / N)

with ``w_k`` the map's window weight of taken tone ``k`` and the sum over
the taken tones. The response is assumed even (a symmetric tone set and
window), and it is taken as zero from 8 samples on, so ``P[64] = 0`` is not
stored. Window word ``k`` of map ``t`` is at address ``32 t + k`` and holds
``P[2k]`` in bits [15:0] and ``P[2k + 1]`` in bits [31:16]. The unit reads
the table of ``replay.best_map``.

.. list-table:: ``pulse_win`` accesses
   :header-rows: 1

   * - Request
     - Outcome
   * - read, address below 256
     - ``ack`` with the word in ``rdata``
   * - write, address below 256
     - the word is written, then ``ack``
   * - any other request
     - ``ack`` with ``err``

The eight tables are one single-port RAM of 128 words of 64 bits (8 kbit),
with two window words in each RAM word, so a write reads the RAM word and
writes it back merged. ``addr``, ``op`` and ``wdata`` must be held until
``ack``. A request taken at a clock edge is acknowledged in the cycle that
follows, and the unit ignores ``req`` in the cycle after an acknowledgment.
A host request is served only while the unit is not fitting, so a request
that arrives during a fit waits for the fit to end. Do not write a table
while a measurement uses it.

Fit
~~~

The fit keeps a list of paths, each with a position ``tau`` (unsigned, in
1/1024 sample from ``base``, so ``tau >> 7`` is a fine point and
``w = tau mod 128`` the fraction), an amplitude ``a = (a_re, a_im)`` (18-bit
signed), its power ``pw`` and two coefficient pairs::

   v = (a * w + 64) >> 7      (each component)
   u = a - v

**Residual.** The residual at fine point f, leaving out path ``x`` (or no
path), is formed from every other path ``j`` with ``h = tau_j >> 7`` and
``w = tau_j mod 128``:

* if ``128 f < tau_j``: ``i = h - f``, ``(c0, c1) = (u_j, v_j)``,
* else if ``w = 0``: ``i = f - h``, ``(c0, c1) = (u_j, v_j)``,
* else: ``i = f - h - 1``, ``(c0, c1) = (v_j, u_j)``,

with ``(p0, p1) = (P[i], P[i + 1])`` if ``i < 64`` and ``(0, 0)`` otherwise.
The sums run exactly over these products::

   acc  = sum_j (c0 * p0 + c1 * p1)              (each component)
   e    = clamp(r[f] - ((acc + 8192) >> 14), -131071, 131071)
   pw   = e_re^2 + e_im^2

**Local fit** from a start point s, leaving out path x:

1. ``fm = clamp(s, 1, 126)`` and ``moves = 0``. The move limit ``M`` is 4
   when no path is left out (a new path) and 1 when one is (a
   re-estimation).
2. Form the residuals at ``fm - 1``, ``fm`` and ``fm + 1`` with powers
   ``p-``, ``p0`` and ``p+``.
3. If ``moves < M``, ``p- > p0`` and ``fm > 1``: decrease ``fm``, increase
   ``moves`` and go to 2. Else if ``moves < M``, ``p+ > p0`` and
   ``fm < 126``: increase ``fm``, increase ``moves`` and go to 2.
4. ``den = 2 p0 - p- - p+`` and ``num = p+ - p-``. If ``den <= 0`` the
   offset is ``q = 0``. Otherwise ``sh = max(0, bitlen(den) - 24)`` and
   ``q = floor(((|num| >> sh) << 6) / (den >> sh))``, limited to 64 and
   given the sign of ``num``.
5. The path found has ``tau = 128 fm + q``, ``a = e`` at ``fm`` and
   ``pw = p0``.

A move evaluates only the new point, because the other two residuals of
step 2 are those of the previous step. The division is a restoring division
inside the unit, one quotient bit a cycle, so a local fit never waits.

**Extraction.** Starting with no path, the fit repeats the following up to
five times.

1. Scan: form the residual (no path left out) at ``f = 2, 6, 10, ..., 126``
   and take the first point of largest power.
2. Run the local fit from that point, with no path left out.
3. If a path is already held and ``pw << 10`` is less than the largest
   ``pw`` held, stop the fit (the new path is 30 dB down).
4. Append the path, then run up to 12 rounds. A round takes every path
   ``k`` in list order, runs the local fit from ``(tau_k + 64) >> 7``
   leaving out path k (a re-estimation), and replaces path k at once. A
   round ends the loop when no ``tau`` moved by 16 or more.

The fit makes at most 80 re-estimations in all. When 80 have been made and
another is due, the fit stops at once and selects the first path from the
list as it stands. With at most 5 paths, 12 rounds after each new path and
80 re-estimations, the fit's work has a fixed bound (see Timing).

**First path.** With ``pmax`` the largest ``pw`` held, a path is credible
when ``pw >> 3 >= (pmax >> 19) * path_thresh``. The first path is the
credible path of smallest ``tau`` (the earlier list entry on a tie), and
its position is ``pos = base * 1024 + tau``.

**Check.** The fit is rejected when ``|pos - xref| > fit_tol * 128``.

Result
~~~~~~

.. list-table:: ``meas_result_t`` fields
   :header-rows: 1

   * - Field
     - Fitted
     - Rejected
     - No credible chain
     - Fallback
   * - ``tag``
     - ``fp_in.tag``
     - same
     - same
     - same
   * - ``valid``
     - 1
     - 0
     - 0
     - 1
   * - ``chain``
     - b
     - b
     - ``fp_in.chain``
     - c
   * - ``fp_pos``
     - ``pos``
     - 0
     - 0
     - ``peak_idx * 1024``
   * - ``snr``, ``los_ratio``, ``los_spacing``
     - from ``fp_in``
     - same
     - same
     - same
   * - ``flags``
     - ``fp_in.flags`` with zoom ``sat`` and ``ovf`` added
     - and ``fit_reject``
     - ``fp_in.flags``
     - and ``fit_fallback``
   * - ``integrity``
     - ``fp_in.integrity``
     - same
     - same (0 from the detector)
     - same

``fp_pos`` is in 1/1024 sample of the chain in ``chain``, so the time base
applies that chain's calibration. A rejected fit keeps its causes, and the
frame table stores them but does not answer them, because the result is
invalid.

Shared resources
~~~~~~~~~~~~~~~~

The multiplier is used only while ``cmul.grant`` is high. The ingest raises
``grant`` after pass 7 and holds it until the path is idle, and the unit
starts the fit only when it sees ``grant``. Operands issued in cycle n
return in cycle n+3. Real products use ``b_im = 0``, and a power uses
``b = (e_re, -e_im)``.

Power RAM ownership
~~~~~~~~~~~~~~~~~~~

The fine response is kept in the power RAM, which the power unit and the
detector use for the chains of a measurement. The owner of the RAM is
decided by the measurement's progress, not by arbitration.

.. list-table:: Owner of the power RAM
   :header-rows: 1

   * - Interval
     - Owner
   * - from a chain's first power write to the detector's release of that
       chain
     - power unit and detector
   * - from the detector's release of the last chain to ``path_release``
     - refinement, through ``fine``
   * - from ``path_release``, or from ``abort``, to the next chain's first
       power write
     - nobody

The refinement writes ``fine`` only while it keeps zoom beats and reads it
only while it fits, both between taking a credible ``fp_in`` and offering
its result. The detector offers ``fp_in`` only after it has released the
last chain, and no beat of the next measurement enters the path before
``path_release``, so the two owners never meet. ``fine.en`` is low from the
cycle after ``abort`` until the cycle after the unit keeps the first zoom
beat of a later measurement, so a measurement that starts in the cycle after an abort (or
right after ``path_release``) finds the RAM free. Its chains overwrite the
old fine response, which is never read again. The power unit's checker
asserts that ``fine.en`` is never high while a chain is stored or read.

Abort and reset
~~~~~~~~~~~~~~~

``abort`` drops the measurement in any state, withdraws a result not yet
accepted, ends any request on ``replay``, and returns the unit to idle with
no result and no ``path_release``. ``fp_in.ready`` is high in the cycle after
``abort``. Products that return from the multiplier after the abort are
ignored. Reset does the same and holds ``fp_in.ready`` low until the first
cycle after reset. The fine response and the pulse tables are in RAMs and
keep their contents, and the fine response is never read before the zoom
has written it. The fit's path list (coefficients and powers in a register
file, positions in flops) is not reset either, and the fit reads only words
that it has written in the same fit.

Timing
~~~~~~

The two calibration reads take three cycles more than the step they
replace when the table's port is free, and each can wait up to three more
cycles behind the other readers of the table. The zoom takes eight passes
of N beats plus the IFFT's latency. A residual
group of ``c`` points with ``n`` paths in the sum takes ``2 c n + c + 11``
cycles (a point with no path counts 1 instead of ``2 n``), and a move adds
one point, ``2 n + 12`` cycles. A local fit adds 17 cycles for the vertex,
the divide and the coefficients. The scan evaluates 32 points in 11 groups.
The powers of the path list are read from a register file one a cycle, so
a pass for the strongest path takes one cycle more than the number of paths
held. There is one such pass after each new path with paths already held,
and one before the selection.

.. list-table:: Worst case of the fit
   :header-rows: 1

   * - Term
     - Cycles
   * - Five extractions (scan, local fit with up to 4 moves, strongest path)
       with 0 to 4 paths held
     - 2,000
   * - 80 re-estimations with 5 paths held and one move each
       (``1 + (6 x 4 + 3 + 11) + (2 x 4 + 12) + 17``)
     - 6,080
   * - Selection
     - 20
   * - Register-file reads of the five passes for the strongest path
     - 5
   * - Fit
     - 8,105

At 160 MHz with four chains the rest of the measurement, from the first
tone beat to the start of the fit and from its end to the arrival time, is
about 29,300 cycles (8,000 for the tones, 2,100 to drain the last chain,
18,500 for the zoom and about 700 for the search, the calibration and the
result). The bound is therefore about 37,400 cycles against the target of
40,000 and the plan of 38,000. ``make test-top_perf`` measures four channels
at 160 MHz, one of which (seed 7008) reaches the cap of 80 re-estimations
with five paths held, and checks each against 40,000 cycles. It measured
29,966 to 34,790 cycles on commit 068175d, the largest on seed 7008.

The bound includes the four cycles of the ingest's input delay, which the
first beat of every measurement spends ahead of its admission.

Measured accuracy
~~~~~~~~~~~~~~~~~

Two accuracy runs are in ``dv/accuracy``. ``test_accuracy_top`` sends each
channel of the set through a top as one responder exchange, with
the tone map and detector values of the study and zero calibration. The
testbench checks every exchange record against the model bit for bit, and
the error is the arrival time minus the true direct-path time.
``test_accuracy`` drives this unit alone with zoom blocks and crossings
formed in NumPy (a floating-point IFFT and detector), so it measures the fit
in RTL but not the rest of the path.

.. list-table:: Accuracy on the 60 channels of the earlier set
   :header-rows: 1

   * - Run
     - RMS (ns)
     - 95th percentile (ns)
     - Invalid
   * - AP-full top, 4 chains (``make accuracy``)
     - 0.218
     - 0.303
     - 0
   * - AP-lite top, 2 chains (``make accuracy``)
     - 0.108
     - 0.215
     - 0
   * - Refinement alone, 4 chains, before the fit's cap
     - 0.118
     - 0.255
     - 0
   * - Refinement alone, 2 chains, before the fit's cap
     - 0.117
     - 0.255
     - 0

These figures were taken on an earlier set of channels, whose echoes lay
12 dB below to 6 dB above the direct path, so the direct path was usually
the strongest. The current set spans the whole channel class of the target,
and its figures and the miss are given in the verification guide. The
top-level figures are those of the fit as specified here, with the
ingest's 9-bit window weight (0.216 and 0.302 ns with four chains, 0.106 and
0.214 ns with two, before it). The runs of
the refinement alone were made before the cap on the fit's work and the
64-value pulse tables, and have not been repeated. Each top-level run takes
15 to 20 minutes of simulation, so neither is in the unit test suite.

Model study
~~~~~~~~~~~

The fit was chosen by a NumPy study on development seeds 0 to 199 of the
accuracy set, with four chains unless stated. The study script is in
``model/study``. Its fixed-point model follows this section bit for bit.

.. list-table:: Study figures on development seeds 0 to 199 (error of the first path)
   :header-rows: 1

   * - Variant
     - RMS of valid results (ns)
     - 95th percentile (ns)
     - Invalid
   * - Parabolic vertex on the first path's lobe of the fine response
     - 1.199
     - no bound
     - 12
   * - The same without the ``fit_tol`` check
     - 5.286
     - 12.135
     - 0
   * - Greedy extraction of 4 paths, 12 re-estimation rounds at the end, no taper
     - 0.516
     - 1.049
     - 3
   * - Re-estimation after each new path, 5 paths, 8 rounds, floating point
     - 0.305
     - 0.381
     - 1
   * - Fixed point, 12 rounds, settle step 8, 4 chains
     - 0.244
     - 0.395
     - 1
   * - Fixed point, 12 rounds, settle step 8, 2 chains
     - 0.348
     - 0.274
     - 0
   * - Fixed point, settle step 16, 8 moves, no cap, 4 chains
     - 0.251
     - 0.417
     - 1
   * - Fixed point, settle step 16, 8 moves, no cap, 2 chains
     - 0.420
     - 0.269
     - 0
   * - Fixed point, 4 paths and no cap, 4 chains
     - 0.682
     - 1.019
     - 1
   * - Fixed point, 5 paths, 20 rounds in all, 1 move in a re-estimation,
       4 chains
     - 0.257
     - 0.417
     - 1
   * - Fixed point, 5 paths, 16 rounds in all, 4 chains
     - 0.304
     - 0.639
     - 1
   * - Fixed point, no move in a re-estimation, 4 chains
     - 0.525
     - 1.131
     - 1
   * - Fixed point as specified (4 and 1 moves, 80 re-estimations), 4 chains
     - 0.265
     - 0.417
     - 1
   * - Fixed point as specified, 2 chains (AP-lite)
     - 0.421
     - 0.376
     - 0

The 95th percentile counts an invalid result as an error larger than any
bound. With four chains the fixed-point fit meets both figures on the valid
results, but one channel of 200 is rejected by the ``fit_tol`` check. With
two chains the RMS misses the target, because of two channels whose direct
path and a stronger echo are less than a sample apart. The settle step of 16
was kept over 8 because it cuts the fit time by about a quarter. The target
seeds were not used in the study.

The cap on the fit's work was chosen by the same study. Fewer than five
paths, or a cap on rounds that stops the re-estimation of channels whose
paths keep moving, costs far more accuracy than the moves do, and a local
fit without a move in a re-estimation loses its lock on paths that move by
more than half a point. One move in a re-estimation and four for a new path
changed no figure on the development seeds. About one channel in ten
reaches the cap of 80 re-estimations, and the cap raised the RMS with four
chains from 0.251 to 0.265 ns. Storing
64 pulse values instead of 65 (``P[64] = 0``) changed no result.

A greedy extraction that takes the strongest residual point and corrects
the list only at the end leaves a phantom path beside two paths less than
a sample apart, and the earliest credible path is then often that phantom.
Re-estimating every path after each new one removes it. Edge tapers of 0,
32, 64, 96, 128, 160, 192, 250 and 497 tones were tried. Short tapers leave
sidelobes that leak from echoes outside the window, and long ones widen the
main lobe, so 160 tones was kept. Truncating the pulse to 4 samples left
uncancelled tails that became false early paths, so the table spans 8
samples. Updating only the paths near the first path, a residual kept in
RAM, and a finer scan than every fourth point gave no better figures for
more work. The RMS is set by a few channels with a direct path and a
stronger echo less than a sample apart and nearly in phase.

The detector's crossing was compared with the fitted first path at peak
factors from -20 dB to -8 dB. At -20 dB the crossing often lands on a
sidelobe of a strong echo, and the local peak on a merged lobe, so a check
against either with ``fit_tol = 8`` rejected 10 to 15 percent of channels.
At -9 dB the crossing lies within a sample of the fitted path in all but
one of 200 channels, which is why the check uses the crossing.

The values fixed by the study are:

.. list-table:: Values fixed by the study
   :header-rows: 1

   * - Item
     - Value
   * - Tone-map taper ``L`` (80 MHz, 994 tones)
     - 160
   * - Detector ``peak_f``, ``noise_k``, ``window``, ``precursor``
     - 8231 (-9 dB), 4096 (12 dB), 64, 64
   * - Window
     - 16 samples from 4 before the crossing, 128 fine points
   * - Paths, rounds after a new path, re-estimations in all, settle step
     - 5, 12, 80, 16/1024 sample
   * - Moves of a local fit
     - 4 for a new path, 1 in a re-estimation
   * - Scan
     - every fourth fine point from 2
   * - Pulse table
     - 64 values at 1/8 sample over 8 samples, ``P[64] = 0``, linear
       interpolation
   * - New-path floor, credible path
     - -30 dB, -15 dB (``path_thresh = 2072``) of the strongest path
   * - ``fit_tol``
     - 8
