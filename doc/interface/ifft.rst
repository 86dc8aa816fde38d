IFFT
----

The IFFT (``swr_ifft``) turns each block of frequency-domain samples into a
channel impulse response. It is one radix-2^2 single-path delay-feedback
pipeline with decimation in frequency. The transform size is set per block
by ``info.log2n`` from 6 to 11 (64 to 2048 points), so the chains of a
measurement and the zoom passes can follow each other without a gap. Data
use block floating point, and the block exponent travels with the block.

In this section ``L = info.log2n`` and ``N = 2^L`` for the block at hand,
``LMAX = 11`` is the parameter ``LOG2N_MAX`` (``swr_pkg::MAX_LOG2N``), and
stage ``k`` is the butterfly stage whose delay line holds ``2^k`` samples.
All values are two's complement integers.

Ports
~~~~~

.. list-table:: ``swr_ifft``
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - logic
     - clock, synchronous reset (active low)
   * - ``abort``
     - logic
     - one-cycle pulse that drops every block held
   * - ``in``
     - ``swr_cplx_if.dst``, ``W = 16``
     - frequency-domain samples, one per beat
   * - ``out``
     - ``swr_cplx_if.src``, ``W = 18``
     - time-domain samples, one per beat
   * - ``busy``
     - logic
     - high while any block is inside

Input blocks
~~~~~~~~~~~~

A block is exactly ``N`` beats in subcarrier order. Beat ``j`` carries bin
``j - N/2``, so bin ``-N/2`` comes first and bin ``N/2 - 1`` last.
``in.idx`` is ``j`` and ``in.last`` marks beat ``N - 1``. ``in.info`` is the
same on every beat of the block, except ``info.peak``, which is valid on the
last beat only. It must be the largest of ``|re|`` and ``|im|`` over the
block. Blocks may follow each other in the next cycle, with any change of
size.

Output blocks
~~~~~~~~~~~~~

Every input block gives exactly ``N`` output beats, one for every time index
``n`` from 0 to N-1, carried in ``out.idx``. The beats leave in bit-reversed
order: output beat ``p`` of a block carries ``n = bitrev_L(p)``, the ``L``-bit
reversal of ``p``. ``out.last`` is set on beat ``N - 1``. The value is

.. math::

   y[n] \approx 2^{-bexp} \sum_{m=0}^{N-1} X[m] \, e^{+j 2 \pi m n / N}

where ``X[m]`` is bin ``m`` taken modulo ``N`` (bin ``-1`` is ``X[N-1]``). The
exact integer result is given below. ``out.info`` is the block's input info
with ``peak`` as it came on the last input beat, and with ``bexp`` and
``ovf`` set by the IFFT. ``bexp`` is the same on every beat. ``ovf`` is the
overflow flag of the block as far as it is known when the beat leaves, so
it only rises within a block, and its value on the last beat is the flag of
the whole block.

The first output beat of a block leaves only after the block's last input
beat was taken, because output ``n = 0`` depends on every input.

Arithmetic
~~~~~~~~~~

The definitions below give the output bit for bit. ``rnd(v, s)`` is ``v /
2^s`` rounded to the nearest integer with ties to even, and ``rnd(v, 0) =
v``. ``sat_W(v)`` clips ``v`` to ``[-2^(W-1), 2^(W-1) - 1]``. Every
``sat`` that changes its argument sets the block's overflow flag. Both rules
apply to the real and imaginary parts separately.

**Stages.** A block of size ``N`` uses stages ``k = L - 1`` down to 0 in that
order, and passes the stages above ``L - 1`` unchanged. Let ``v`` be the
sequence of ``N`` complex values entering stage ``k``, with ``v`` equal to
the input beats (in subcarrier order) at the first stage. Stage ``k`` splits
``v`` into groups of ``2^(k+1)`` consecutive values. For every group base
``g`` and every ``i`` in ``0 .. 2^k - 1`` it takes

* ``a = v[g + i]`` and ``b = v[g + i + 2^k]``,
* if ``k`` is even, ``k <= L - 2`` and bit ``k + 1`` of ``g`` is set,
  ``b`` is replaced by ``j b`` (real part ``-im(b)``, imaginary part
  ``re(b)``),
* ``sum = a + b``, and ``diff = b - a`` at the first stage (``k = L - 1``)
  or ``diff = a - b`` at every other stage,
* ``v'[g + i] = sat_W(rnd(sum, s_k))`` and
  ``v'[g + i + 2^k] = sat_W(rnd(diff, s_k))``.

The operand order at the first stage takes the subcarrier order in: it
cancels the factor ``(-1)^n`` that this order would leave on the output, so
no sign change is made later. ``W`` is the word width after stage ``k`` and
``s_k`` its shift, from the table below. A stage either halves (``h``) or
keeps the growth bit (``g``). The first stage of every block shifts one bit
more than its table entry. The magnitude of every word then stays near or
below ``2^(W-1) / sqrt(2)`` for any 16-bit input, so no stage can overflow,
and in practice the flag comes from the output stage only.

.. list-table:: Stage scaling (``LMAX = 11``)
   :header-rows: 1

   * - Stage ``k``
     - 10
     - 9
     - 8
     - 7
     - 6
     - 5
     - 4
     - 3
     - 2
     - 1
     - 0
   * - Scaling
     - h
     - h
     - h
     - h
     - g
     - h
     - g
     - h
     - g
     - h
     - g
   * - ``s_k`` (not first)
     - 1
     - 1
     - 1
     - 1
     - 0
     - 1
     - 0
     - 1
     - 0
     - 1
     - 0
   * - ``W`` after the stage
     - 16
     - 16
     - 16
     - 16
     - 17
     - 17
     - 18
     - 18
     - 19
     - 19
     - 20

In general a stage halves when ``k`` is odd or ``k >= LMAX - 3``, and ``W``
after stage ``k`` is 16 plus the number of growth stages from ``LMAX - 1``
down to ``k``. A stage that a block does not use widens the word by sign
extension only.

**Twiddles.** After every even stage ``k >= 2`` that the block uses, the
value at position ``p`` (0 to N-1, counted from the start of the block) is
rotated by the angle index ``A`` (``LMAX`` bits):

* if ``k = L - 1`` (the block starts with this stage), ``A = (p mod 2^k) x
  2^(LMAX-1-k)`` when bit ``k`` of ``p`` is set and ``A = 0`` otherwise,
* if ``k < L - 1``, ``A = (p mod 2^k) x f x 2^(LMAX-2-k)`` with ``f = 2 x
  bit_k(p) + bit_(k+1)(p)``.

With ``(c, s)`` the twiddle of ``A`` from the ROM, the rotated value is

* ``re' = sat_W(rnd(c x re - s x im, 15))``,
* ``im' = sat_W(rnd(s x re + c x im, 15))``,

at the word width ``W`` of the stage before. A value whose angle index is
``A = 0`` is not multiplied at all and passes unchanged. Note that the
formula would scale it by 32767/32768 instead, because ``T[0]`` is limited
to 32767. The hardware forms the products in the three-multiplier form
``k1 = c (re + im)``, ``k2 = re (s - c)``, ``k3 = im (c + s)``, ``re' = k1 -
k3``, ``im' = k1 + k2``, with every sum and product kept at full width
(``W + 17`` bits for the products), so the result is exactly the one above.
After stage 2 every angle is a multiple of a sixteenth turn, and the
products there are formed by shifts and adds of the same table values, with
the same exact result.

**Twiddle ROM.** The twiddles are those of a quarter wave of ``Q =
2^(LMAX-2) = 512`` entries of 16 bits,

``T[r] = min(32767, floor(32768 cos(2 pi r / 2^LMAX) + 0.5))`` for ``r = 0
.. Q - 1``.

For ``A = q Q + r`` (quadrant ``q`` from 0 to 3), with ``S = T[Q - r]`` for
``r > 0`` and ``S = 0`` for ``r = 0``:

.. list-table::
   :header-rows: 1

   * - ``q``
     - 0
     - 1
     - 2
     - 3
   * - ``c``
     - ``T[r]``
     - ``-S``
     - ``-T[r]``
     - ``S``
   * - ``s``
     - ``S``
     - ``T[r]``
     - ``-S``
     - ``-T[r]``

This is ``c = round(32768 cos theta)`` and ``s = round(32768 sin theta)``
with ``theta = 2 pi A / 2^LMAX``, limited to 32767. No table value falls on
a rounding tie.

**Output stage.** After stage 0 the block has been shifted right by
``H_L``, the sum of ``s_k`` over the stages it used plus one for the
first-stage bit. The output stage shifts by a further ``e`` chosen from the
block's ``info.peak`` (value ``P``). Let ``m`` be the smallest integer with
``P < 2^(16.5 + m)``, so that the bound ``sqrt(2) x P x N`` on any output
magnitude fits in 18 bits after a shift of ``L + m``. Then ``e = max(0, L +
m - H_L)``, ``bexp = H_L + e``, and every output is ``sat_18(rnd(v, e))``.

.. list-table:: Shifts per size (``LMAX = 11``)
   :header-rows: 1

   * - ``L``
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
   * - ``H_L``
     - 4
     - 4
     - 5
     - 6
     - 7
     - 8
   * - ``e`` for ``P`` from 46341
     - 2
     - 3
     - 3
     - 3
     - 3
     - 3
   * - ``e`` for ``P`` from 23171 to 46340
     - 1
     - 2
     - 2
     - 2
     - 2
     - 2
   * - ``e`` for ``P`` from 11586 to 23170
     - 0
     - 1
     - 1
     - 1
     - 1
     - 1
   * - ``e`` for ``P`` up to 11585
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0

A correct ``info.peak`` up to 32768 never takes the row from 46341. The
output saturates only if ``info.peak`` is below the true input peak, and
then ``ovf`` is set.

Flow control
~~~~~~~~~~~~

``in.ready`` and ``out.valid`` never depend on the same cycle's ``in.valid``
or ``out.ready``. The pipeline moves only in cycles in which its output
register can be emptied, so a stalled ``out`` holds the whole pipeline and
a gap on ``in`` leaves a hole that travels down it. Data already inside are
pushed out without further input, so the last block leaves without waiting
for another.

Blocks of one size stream at one beat per cycle. A block that is smaller
than the block accepted before it waits at its first beat until the IFFT is
empty. This only costs time when the size falls, which in the engine happens
between measurements, when the path is idle anyway. At most four blocks are
inside at once, and a fifth waits at its first beat. Blocks of one size never
reach that limit, because a block has left before the third block after it
starts. When neither side stalls, the last output beat of a block leaves
``N + 22`` cycles after its last input beat (86 cycles at 64 points, 2070 at
2048 points).

Abort and reset
~~~~~~~~~~~~~~~

In the cycle ``abort`` is high, ``in.ready`` and ``out.valid`` are low. From
the next cycle the IFFT is empty, ``busy`` is low, and the first beat that
arrives starts a new block of any size. Reset has the same effect and holds
``in.ready`` low for as long as ``rst_n`` is low. The delay lines keep
their contents, which are never read before they are written again.

``busy`` is high from the cycle after the first beat of a block is taken
until the cycle after the last beat of the last block inside leaves.
