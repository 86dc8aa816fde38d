Channel-estimate ingest
-----------------------

The ingest (``swr_ingest``) takes the PHY's tones, decides whether a
measurement may enter the measurement path, and turns each chain into exactly
``N`` frequency-domain samples for the IFFT. It maps the tones through a
firmware-loaded tone map, applies the window and removes the PHY's timing
offset in one complex multiply per tone, keeps the current chain and the best
chain so far in two record buffers, and replays the best chain for the
refinement's zoom. Only one measurement is in the path at a time.

In this section ``N = 2^log2n`` is the transform size of the tone map, ``T``
its tone count and ``L`` its taper length. ``floor`` rounds toward minus
infinity, ``>>`` on a signed value is an arithmetic shift (a floor), and
``clip(v, a)`` limits ``v`` to the range ``-a`` to ``a``.

Ports
~~~~~

.. list-table:: ``swr_ingest``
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
     - ``ingest_cfg_t``
     - enable and gap limit
   * - ``tone_valid``, ``tone_data``, ``tone_user``, ``tone_last``
     - in
     - 1, 32, ``tone_user_t``, 1
     - the PHY tone stream (I in [15:0], Q in [31:16])
   * - ``ftab``
     - 
     - ``swr_ftab_meas_if.client``
     - admission lookup, parameter reads and status marks
   * - ``map_rd``
     - 
     - ``swr_tbl_rd_if.client``
     - descriptor reads from the host's table, one per first beat
   * - ``win``
     - 
     - ``swr_win_if.unit``, ``AW = 16``, ``DW = 32``
     - host window on the tone-map codes
   * - ``out``
     - 
     - ``swr_cplx_if.src``, ``W = 16``
     - samples to the IFFT
   * - ``replay``
     - 
     - ``swr_replay_if.ingest``
     - best chain and zoom passes for the refinement
   * - ``cmul``
     - 
     - ``swr_cmul_if.owner``, 18, 18, 37
     - the complex multiplier, lent to the refinement's fit
   * - ``path_release``
     - in
     - logic
     - the measurement's result was accepted, the path becomes idle
   * - ``abort``
     - out
     - logic
     - one-cycle pulse, the measurement in the path is abandoned
   * - ``busy``
     - out
     - logic
     - a measurement is in the path
   * - ``cnt_event``
     - out
     - ``ingest_cnt_evt_t``
     - counter events, one-cycle pulses, see below
   * - ``backlog_level``, ``backlog_high``
     - out
     - 10, 10
     - beats in the backlog now, and the most since reset
   * - ``chain_valid``
     - out
     - logic
     - one-cycle pulse at the end of every chain with the fields below
   * - ``chain_index``, ``chain_energy``, ``chain_peak``, ``chain_sat``
     - out
     - 2, 36, 16, 1
     - chain, energy, input peak and saturation of the chain just ended

The parameters are ``NUM_CHAINS`` (4), ``LOG2N_MAX`` (11) and ``BW_MAX``
(3), the limits of the build. AP-lite uses 2, 10 and 2.

The counter events are pulses on the fields of ``cnt_event``, each high in
the cycle after its event, and the host interface counts them (Counters in
the host interface section). Bit ``c`` of ``drop`` pulses for a measurement
dropped with cause ``c`` (bit 0 for ``BUSY``, then ``NOEVT``, ``MAP``,
``SIZE``, ``OVFL``, ``COUNT`` and ``INCMP``, counters 0 to 6). Each of the
two ``mark_lost`` bits pulses for one status mark lost to a full mark queue
(counter 12), so up to two marks can be lost in one cycle.

Tone maps
~~~~~~~~~

There are eight tone maps. Map ``m`` is described by entry
``TBL_MAP_BASE + m`` of the host's calibration and tone-map table
(``tone_map_cfg_t`` in its low bits): a valid bit, ``log2n``, the code address ``base`` of
its first bin, the tone count ``T`` and the taper length ``L``. The low four
bits of ``base`` are ignored, so a map starts on a word. Code ``j`` of the
map (``j`` from 0 to N-1) belongs to subcarrier ``j - N/2`` and is stored at
code address ``base + j``.

.. list-table:: Tone-map codes
   :header-rows: 1

   * - Code
     - Beat
     - Output sample
   * - 0
     - none
     - zero
   * - 1
     - takes the next beat
     - the beat times its coefficient
   * - 2
     - takes the next beat
     - zero (a null tone the PHY delivers)
   * - 3
     - none
     - zero, reserved and treated like code 0

The tone count must equal the number of codes 1 and 2 in the map. When it
does not, the walk still emits exactly ``N`` samples per chain and takes
exactly ``T`` beats: a code 1 or 2 after ``T`` beats were taken gives a zero
sample without a beat, and beats still left after the last bin are taken and
discarded. The codes live in one RAM of 8,192 codes, which you reach through
``win`` as 512 words. Word ``a`` holds code addresses ``16a`` to ``16a+15``,
with code ``16a + i`` in bits ``[2i+1:2i]``.

.. list-table:: Window accesses
   :header-rows: 1

   * - Request
     - Outcome
   * - ``WIN_READ``, address below 512
     - ``rdata`` is the word, ``err`` low
   * - ``WIN_WRITE``, address below 512
     - the word is written, ``err`` low
   * - ``WIN_ACTION``, or an address of 512 or more
     - nothing is accessed, ``err`` high

A request is served in a cycle in which the walk does not read the RAM and
no acknowledgment is being given. ``ack`` is a one-cycle pulse in the next
cycle, with ``rdata`` and ``err``, and the request is complete in that
cycle. The walk reads the RAM at most once in 16 cycles after the first two
reads of a chain, so a window access always completes. The host must not
write a map's codes or descriptor while a measurement uses that map.

Admission
~~~~~~~~~

A measurement is the chains of one received frame, chain 0 first, each
ending with ``tone_last``. Every beat passes through an input delay of
four cycles before the admission sees it, so that the entry's RX parameters
and the tone map's descriptor can be read while the beat waits. The delay
is never stalled, and it keeps the beats, the gaps between them and their
order. A beat is written into a register file of eight words in the cycle
it is presented and read back four cycles later, so that it reaches the
read data at step 4. Only the valid bits, the gap marker and the tags that
the parameter reads need travel through the steps in flops.

.. list-table:: Input delay of a beat presented in cycle n
   :header-rows: 1

   * - Step
     - Cycle
     - Action
   * - 0
     - n+1
     - the beat is registered, the entry's parameters are read
       (``param_req``) when the beat's tag differs from the beat before it,
       when it is the first beat since reset, or when a gap of
       ``gap_limit`` cycles came before it
   * - 1
     - n+2
     - a read that the frame table did not grant at step 0 is asked again,
       ahead of the read of a newer beat
   * - 3
     - n+4
     - the descriptor of the entry's tone map is asked for on ``map_rd``,
       for a beat read at step 0 or 1 and for the beat after every
       ``tone_last``, when the read found a live RX entry of the beat's tag
   * - 4
     - n+5
     - the descriptor arrives, and the admission decides as below

A beat whose parameters were not read takes those of the beat before it,
which has the same tag. A beat starts a new measurement when no
measurement is open or when its tag differs from the open one. On that
first beat the ingest looks the tag up in the frame table at step 4 and
decides, in this order of priority:

.. list-table:: Admission
   :header-rows: 1

   * - Condition on the first beat
     - Status
   * - ``cfg.enable`` low
     - the measurement is ignored, with no mark and no count, and stays
       open by the rule for dropped measurements
   * - ``lookup_hit`` low, or ``param_live`` was low when the parameters
       were read
     - ``MEAS_DROP_NOEVT`` (counted, no mark because there is no entry)
   * - a measurement is in the path, the parameters could not be read at
       step 0 or 1, or no descriptor arrived
     - ``MEAS_DROP_BUSY``
   * - map not valid, ``log2n`` outside 6 to 11, ``T`` of 0 or above ``N``,
       ``2L > T``, or ``base + N`` above 8,192
     - ``MEAS_DROP_MAP``
   * - ``log2n > LOG2N_MAX``, chain count above ``NUM_CHAINS``, or
       ``bw > BW_MAX``
     - ``MEAS_DROP_SIZE``
   * - the beat is not of chain 0
     - ``MEAS_DROP_COUNT``
   * - otherwise
     - admitted, ``MEAS_PENDING``

The map, bandwidth, chain count and timing offset come from the parameter
read, and the descriptor from the host's table. The table grants the
admission in the cycle it asks and gives the word in the next
(``TBL_RD_LATENCY`` of 1), so it arrives exactly at step 4. Reset clears
every descriptor, so a measurement that names a map the host has not
written since reset is dropped with ``MEAS_DROP_MAP``.
The walk keeps the descriptor, the parameters and the tag for the admitted
measurement only. The RX event must arrive at least one cycle before the
first tone, so that its info word is written before step 0. A TX event in
the cycle of step 0 takes the read port, and the read then comes at step 1.
A read misses both steps only when first beats of two measurements enter
the delay in consecutive cycles around a TX event. Such a measurement is
dropped with ``MEAS_DROP_BUSY`` and its chain count is not known.

Every beat of a dropped measurement is consumed and discarded, its entry is
marked with the status, and the counter of the cause increments. A dropped
measurement stays open until a beat with another tag, the ``tone_last`` of
its last chain (when the chain count is known), or ``gap_limit`` cycles
without a beat. The gap is counted where beats enter the delay, and its
end travels down the delay with the beats.

The path is busy from the admitted first beat until ``path_release`` or an
abandonment. The input delay adds four cycles to the latency of every
measurement, from the first beat at the port to the arrival time, and the
path's latency bound grows by the same four cycles. An admitted measurement is abandoned whole in these cases:

.. list-table:: Abandonment
   :header-rows: 1

   * - Case
     - Status
   * - a beat with another tag before the last chain ended
     - ``MEAS_DROP_INCMP``
   * - ``gap_limit`` cycles in a row without a beat before the last chain
       ended (``gap_limit`` 0 disables this)
     - ``MEAS_DROP_INCMP``
   * - a beat of an unexpected chain, more than ``T`` beats in a chain, or
       ``tone_last`` after fewer than ``T``
     - ``MEAS_DROP_COUNT``
   * - a beat that finds the backlog full
     - ``MEAS_DROP_OVFL``

On abandonment the entry is marked, the cause is counted, the backlog and
the walk are cleared, and ``abort`` pulses once. No beat is sent on ``out``
in the abort cycle. The IFFT, the back end and the refinement drop whatever
they hold of the measurement on that pulse, and the path is idle from the
next cycle. An abandoned measurement then stays open by the rule for
dropped measurements. The beat that reveals another tag is the first beat of the next
measurement, and because the path was still busy there, that measurement is
dropped with ``MEAS_DROP_BUSY``. ``path_release`` also empties the path,
without a pulse or a mark. Beats of a released measurement that still arrive
are then taken as a new measurement and miss the lookup.

Marks leave through a queue of two entries, one per cycle on ``ftab``. Two
marks are produced in one cycle only on an abandonment by tag change, and
the beat after it produces at most one, so two entries keep every mark of
measurements of two beats or more. A long run of one-beat measurements with
changing tags can fill the queue, and a mark that finds it full is lost and
signalled on a ``mark_lost`` bit of ``cnt_event``.

Backlog
~~~~~~~

Admitted beats enter a backlog FIFO of 517 beats, so the path behind it may
stall. The walk takes beats from it as the codes require. The FIFO keeps
pairs of beats in a 256 x 64 one-port RAM, so the port serves one push and
one pop per cycle. Three beats wait in flops for their pair to be written,
and the RAM's read data, which holds between reads, is the head pair. A
beat that finds the FIFO empty goes straight from the write entries to the
walk. Such a beat is withdrawn for two cycles when the walk leaves it until
two more beats wait behind it, because it then goes to the RAM with its
pair. The FIFO is the held-head form of the shared ``swr_fifo_ram``.

Walk and coefficients
~~~~~~~~~~~~~~~~~~~~~

For every chain the walk visits bins ``j = 0`` to ``N - 1`` and emits one
sample per bin. Beats taken by codes 1 and 2 are numbered ``r = 0`` to
``T - 1`` in order. A tone ``x`` (16-bit I and Q) taken by code 1 at bin
``j`` with number ``r`` becomes ``y = round16(x, c)`` with the coefficient
``c = coef(w(r), psi_j)`` as follows.

**Sine table.** ``Q[i] = round(65536 x sin(pi x i / 512))`` for ``i`` from
0 to 256, rounded to the nearest integer (17-bit unsigned,
``Q[256] = 65536``).

**Sine and cosine of a 24-bit phase** ``p`` (a full turn is 2^24): let
``q = p[23:22]``, ``k = p[21:14]``, ``f = p[13:0]``,
``s0 = Q[k]``, ``c0 = Q[256 - k]``, ``h = f >> 5``,
``g = 3h + (h >> 3) + (h >> 6)``,
``sa = min(65536, s0 + (((c0 >> 8) x g) >> 10))`` and
``ca = max(0, c0 - (((s0 >> 8) x g) >> 10))``. Then ``(cos p, sin p)`` is
``(ca, sa)``, ``(-sa, ca)``, ``(-ca, -sa)`` or ``(sa, -ca)`` for ``q`` of 0,
1, 2 or 3. The error against the true values is below 5 in 65536.

**Window.** The weight ``w`` is a 9-bit value from 0 to 256, where 256 is
unity. With ``L = 0`` it is ``w = 256`` for every tone. Otherwise the
ingest forms ``step = floor(2^22 / L)`` once per measurement (by shifts and
subtracts) and uses

* ``w = 256`` for ``L <= r < T - L``,
* ``w = (65536 + 256 - cq(((2r + 1) x step) mod 2^24)) >> 9`` for ``r < L``,
* the same with ``r`` replaced by ``T - 1 - r`` for ``r >= T - L``,

where ``cq(p)`` is the coarse cosine: ``Q[256 - k]``, ``-Q[k]``,
``-Q[256 - k]`` or ``Q[k]`` for ``q`` of 0 to 3 (no fine part). This is a
raised-cosine taper, ``w / 256 = sin^2(pi (r + 0.5) / (2L))`` at each
band edge, rounded to the nearest 1/256.

**Phase slope.** The timing offset ``toff`` (signed, 1/1024 sample) from the
RX event is the delay that the PHY's own timing left in the estimate. The
ingest removes it with ``psi_j = ((j - N/2) x toff x 2^(14 - log2n)) mod
2^24``, which moves the impulse response ``toff / 1024`` samples earlier.

**Coefficient.** ``cr = (w x cos psi + 2^7) >> 8`` and
``ci = (w x sin psi + 2^7) >> 8``, both in the range -65536 to 65536.

**Product.** ``pr = xr x cr - xi x ci`` and ``pi = xr x ci + xi x cr``
exactly, then ``yr = clip((pr + 2^15) >> 16, 32767)`` and the same for
``yi``. The output sample is ``(yr, yi)``. A clip sets the chain's
saturation flag.

**Record.** The sample is also written to the current record buffer at
address ``j`` as ``rr = clip((yr + 8) >> 4, 2047)`` and ``ri`` likewise.
Zero samples are recorded as zero.

Chain results and the best chain
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For every chain the ingest forms:

* the energy, the sum of ``rr^2 + ri^2`` over the ``N`` recorded samples,
* the input peak, the largest ``|I|`` or ``|Q|`` of the beats taken by code 1,
* the saturation flag, set when any beat of the chain had ``tone_user.sat``
  or any output sample was clipped,
* the output peak, the largest ``|yr|`` or ``|yi|`` of its ``N`` samples.

At the end of the chain, ``chain_valid`` pulses with the first three, and
the chain becomes the best chain if there is none yet, if it is unsaturated
and the best is saturated, or if both have the same saturation flag and its
energy is strictly larger. A tie keeps the earlier chain. A new best chain
only swaps the roles of the two record buffers. A chain is always written
into the buffer that does not hold the best chain, and a replay reads only
the best chain's buffer, so the two never meet on one RAM.
``replay.best_valid`` is
high from the end of chain 0 until the path is idle, with the best chain's
index, ``log2n`` and tone map.

Samples to the IFFT
~~~~~~~~~~~~~~~~~~~

Each chain is one block of ``N`` beats on ``out`` with ``idx = j`` in order
from 0 and ``last`` on ``j = N - 1``. ``info`` carries the tag, bandwidth,
tone map, ``log2n`` and chain, ``zoom = 0``, ``zoom_pass = 0``,
``last_chain`` on the last chain, ``ovf = 0`` and ``bexp = 0``. ``sat`` and
``peak`` (the output peak) are given on the last beat of the block and are
zero on the other beats, so a beat held by the IFFT never changes.

Replay for the zoom
~~~~~~~~~~~~~~~~~~~

After the last chain's block has been sent, ``replay.req_ready`` is high
while no pass runs. A request for pass ``m`` (0 to 7) sends the best chain
again as one block of ``N`` beats. Bin ``j`` is ``x = (rr x 16, ri x 16)``
from the best record buffer, with ``w = 256`` and
``psi_j = ((N/2 - j) x m x 2^(21 - log2n)) mod 2^24``, which delays the
response by ``m / 8`` sample. Pass 0 returns the recorded samples times 16
unchanged. ``info`` is as above with the best chain's index, ``zoom = 1``,
``zoom_pass = m``, ``last_chain = 1``, ``sat`` the best chain's flag (or a
clip in this pass) and ``peak`` the pass's output peak. ``req_center`` is
not used, because the refinement keeps the window it wants from the IFFT
output. ``pass_done`` pulses in the cycle after the pass's last beat is
taken. Passes may come in any order.

Lending the multiplier
~~~~~~~~~~~~~~~~~~~~~~

After pass 7 is done the path is in its fit phase, ``replay.req_ready``
stays low, and ``cmul.grant`` is high until the path is idle. While
``grant`` is high, operands presented with ``in_valid`` in cycle n give
``out_valid`` with ``p_re = a_re x b_re - a_im x b_im`` and
``p_im = a_re x b_im + a_im x b_re`` (exact, 37 bits) in cycle n+3.
``in_valid`` is ignored while ``grant`` is low, and products still in the
pipeline when the path empties are dropped.

Throughput
~~~~~~~~~~

The walk emits one sample per cycle while the backlog has the beats it
needs and the IFFT takes them. Between chains it waits until the previous
chain has left the datapath and the best chain is chosen, about 16 cycles.
At line rate the backlog grows by the zero-filled bins of each chain and by
these gaps.

Samples reach ``out`` through a queue of eight entries in a register file,
whose read data holds the head until it is taken. A bin spends seven cycles
between its issue by the walk and the queue's output (two coefficient
stages, three multiplier stages, the rounding as it enters the queue, and
the queue's read), and the walk issues a bin only while fewer than eight are
in flight. Eight entries are therefore the fewest that keep one sample per
cycle moving, and they hold every sample in flight when the IFFT stalls. The
last beat of a block is shown only once its chain's saturation flag is in,
and its own sample entered the queue at least two cycles before, so ``sat``
and ``peak`` include it.

The record buffer, the output peak and the energy sum take each sample in
the cycle after the multiplier gives it, six cycles after its issue. A
chain's choice is made, and ``chain_valid`` pulses, ten cycles after the
cycle in which the walk issues the chain's last bin, or later when the
chain's saturation flag comes later.

Reset
~~~~~

Reset empties the input delay, the backlog, the mark queue and the
datapath, lowers the counter events, clears the best chain and the high-water mark, and
leaves the path idle with ``grant`` low. Beats presented during reset are
ignored, and a beat in the first cycle after reset is the first beat of a
measurement. The tone-map codes and the record buffers are RAMs and keep
their contents.
