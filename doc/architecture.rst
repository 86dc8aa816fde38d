Architecture
============

The engine runs on one clock and one synchronous reset. It is built from one
parameterized core, ``swr_core``, with two thin tops that give it flat ports:
``swr_ftm_full`` (AP-full) and ``swr_ftm_lite`` (AP-lite). Units talk through
SystemVerilog interfaces with modports (``rtl/if``), and the widths, records
and enumerations they share are in ``rtl/pkg``.

.. code-block:: text

    PHY timing events, CFO --> time base, frame table <----------- arrival time
    PHY tones --> ingest --> IFFT --> CIR power --> first-path detector --> refinement
                    ^  record buffers, replay for the zoom --> IFFT ----------^
    MAC TX-done, RX events --> matcher <--> frame table
    scheduler --> MAC send requests;  matcher --> scheduler (outcomes, follow-up stamps)
    matcher --> RTT and averaging (AP-full) --> host records <-- matcher
    host AXI4-Lite <--> registers, session, tone-map and pulse-table windows
    host --> result FIFO (AP-lite) or AXI4 ring writer (AP-full), irq

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Time base
     - ``swr_timebase``
     - picosecond counter with trims, event capture, frame table, ToD and ToA
   * - Ingest
     - ``swr_ingest``
     - admission, backlog FIFO, tone maps, window and phase-slope removal,
       record buffers, replay for the zoom
   * - IFFT
     - ``swr_ifft``
     - radix-2^2 single-path delay-feedback pipeline, 64 to 2048 points
   * - CIR power
     - ``swr_cir_power``
     - power RAM, peak, noise floor, block maxima
   * - First-path detector
     - ``swr_fp_detect``
     - threshold, earliest crossing, SNR and line-of-sight metric, chain
       combining
   * - Refinement
     - ``swr_refine``
     - zoom of the best chain and local multipath fit
   * - Scheduler
     - ``swr_sched``
     - session table, timing wheel, bursts, retries, abort, send requests
   * - Matcher
     - ``swr_matcher``
     - exchange slots, joins through the frame table, token classification,
       exchange records
   * - RTT and averaging
     - ``swr_rtt_avg``
     - RTT with clock-ratio correction, burst statistics (AP-full)
   * - Host interface
     - ``swr_host``
     - AXI4-Lite registers and windows, result delivery, interrupts

Shared blocks are in ``rtl/common``: the one-port and one-read one-write RAM
wrappers, a flop FIFO, a RAM-backed FIFO on a one-port RAM, a sequential
divider and a sequential multiplier. The divider serves the averaging unit
alone, because the refinement forms its vertex division with a short
division of its own and so never waits for the averaging.

Memories
--------

Arrays of 4,096 bits or less are built from flops. The refinement's path
list is split. Its coefficients and powers (three 36-bit words a path) sit
in a 32x46 register file, placed with ``MACRO``, because the fit reads one
word a cycle. The five 14-bit positions stay in flops, because the residual
engine reads one path's position in the cycle that it reads another path's
coefficient. The refinement's pulse tables take 8 kbit of macros.
Larger arrays go through
``swr_ram_sp`` or ``swr_ram_1r1w``, which tile them onto the ASAP7 fakeram
and fakeregfile macros. The one-port wrapper picks the macro shape that
instantiates the fewest bits, and then the fewest macros. The register-file
wrapper picks the fewest bits among the 32x46, 64x64 and 128x64 register
files, and a table of 4,096 bits or less asks for one with ``MACRO`` where
flops would cost more cells than the macro saves. The macro models
in ``rtl/ram`` are for simulation only. Their read data changes only on a
read and holds between reads.

A register-file read of the word that is written in the same cycle returns
an unknown word in the macro models, because the fakeregfile macros do not
define it. The IFFT's short delay lines and the CIR power unit's
block-maxima table issue such reads but never use the word. The IFFT reads
its head again before a pop takes it, and the CIR power unit takes the word
written in the cycle before from its bypass register. A unit that used such
a word would show unknown results in its tests. A table that the wrapper
builds from flops returns the old word.

The CIR power unit keeps its 64 block maxima in a 64x64 register file,
placed as a macro although the table holds only 1,536 bits, and the eight
super-block maxima above them in flops, because the detector compares all
eight with its threshold in one cycle.

The host interface keeps its configuration in flops, because the units read
every field at once. The RX half of the calibration table (16 entries of
16 bits) and the eight tone-map descriptors (41 bits each) are read one
entry at a time, so they share a 32x46 register file in the host interface.
Each reader has its own read port (``swr_tbl_rd_if``), and one fixed-priority
arbiter serves the ingest's admission first, in the cycle it asks, then the
arrival time, the detector, the refinement and the host's own register
accesses. The host clears the 24 entries after reset, so every map reads as
invalid until it is written. The register file adds 1,472 macro bits, which
the packed session row of the scheduler pays for. The ingest's admission
reads the one descriptor it needs during its input delay and keeps it for
the measurement.

The ingest holds the beats of its four-cycle input delay in a 32x46
register file (eight words, written at the port and read four cycles
later), and its output queue to the IFFT in another, whose read data holds
the head. Only the valid bits, the gap marker and two tags of the delay stay
in flops.

The TX half of the calibration table sits in the fourth word of the frame
table's 64x64 register file, which the frame table leaves unused, so it
adds no macro bits. Its only reader is the time base, which reads a TX
event's entry in the event's own cycle ahead of every other read, and the
host reaches it through a request and acknowledge port.

The records that the ring writer holds
until their write responses sit in a 32x46 register file, six words a record,
and the last word of a beat is sent straight from the register file's read
port.

The 30 statistics counters sit in a third 32x46 register file in the host
interface, one row a counter. The units send one-cycle event pulses instead
of keeping counts, each row collects its pulses in a pending count of 7 or 8
bits, and one read-modify-write pipeline with a single adder walks the rows
and adds the pending counts in. A register read of a counter takes the same
read port. The host's own counters are fed the same way, so no counter is
kept in flops and no counter value crosses a unit boundary.

The scheduler keeps a session in one 256-bit row of a 256x256 macro, with
its configuration, state, wheel and dispatch links and follow-up stamps.
The row keeps t4 as its 32-bit difference from t1, and the follow-up valid
bit and the wheel's linked bit are formed when the row is read, so a
session needs 256 bits instead of 274. A responder exchange whose
turnaround reaches 2^32 ps (about 4.29 ms) leaves no follow-up. The wheel
slots take four 64x20 macros, so AP-full uses 69 kbit. The 64 sessions of
AP-lite sit in 64x64 register files, which hold 64 words and instantiate a
quarter of the bits of a 256-word macro.

The matcher keeps the stamps and exchange data of its 16 slots in a 64x64
register file, four words a slot, with each slot's ``burst_seq`` and, for a
burst, its averaging slot in the first word. A 32x46 register file, the slot
store, holds a 46-bit row per slot (rows 0 to 15) and two rows per burst
entry (rows 16 to 31). A slot's row holds every field wider than two bits
(token, session, generation, state, status, retry count, burst entry,
partner and timeout stamp), and a burst's rows hold its exchange count and
limit, its request token, its newest frame, its secondary slot and the two
acknowledgments kept ahead of their frames. Only the pipeline reads and
writes the store, one row a cycle. Every change and every reader of a row is
a pass of the pipeline: MAC events, opens, aborts and closes, and also slot
checks, sweep checks, retirements, records and outcomes. A pass reads its
session row and store rows in stage 1 and acts on them in one cycle of
stage 2, and only one pass is in stages 1 and 2 at a time. A record pass
hands the emitter the record's fields, and the emitter reads the data words
itself.

The one- and two-bit fields of a slot are flags in flops (busy, exchange
present, ended, the role and request bits, the seen bits, the delivery
pendings and the claim states), each with its own set and clear, and the
ports choose slots from these alone. The claim tags and the epoch of a
slot's first join stay in flops, because the join request and answer ports
read them in the same cycle as stage 2 may write them. A peer frame that
finds no free lane waits in a frame register outside the pipeline, so no
pass ever waits in stages 1 and 2. Opens are queued in a 32x46 register file
(16 entries of 44 bits), because the scheduler's opens have no ready and
stage 2 allocates the slot. AP-lite's 64-entry session table is one 64x64
register file.

IFFT
----

The IFFT is one pipeline of eleven butterfly stages, from the stage with
the 1,024-sample delay line down to the stage with one sample, with a
rotator after every even stage from 2 and the output normalizer at the end.
Every stage keeps its own input and output position counters and its own
block sequence numbers. It looks up the size of the block in a four-entry
table written at the block's first beat, so a sample travels with nothing
but its two parts and a valid bit. The rest of the block's information, its
output shift and its overflow flag wait in tables of the same four entries
and are attached at the output.

A stage forms its sum or difference, rounds and clips it in one step, with
one register behind it. The first half of each group goes into the delay
line, the differences follow, and the output side drains them on its own,
so a stage needs no input to push out the end of a block. The lines are
placed as follows.

.. list-table::
   :header-rows: 1

   * - Line
     - Storage
     - Reason
   * - 1,024 and 512 samples
     - one-port RAM of 64-bit words, two and one 256x64 macros
     - A word holds two samples, so one write and one read every other
       cycle fit one port. A spare sample beside the read word lets a read
       wait a cycle for a write.
   * - 256 samples
     - one-port RAM, one 128x64 macro
     - The same as above.
   * - 128 samples
     - 64x64 register file, two samples a word
     - The same as above. The RAM wrapper would build these 4,096 bits from
       flops, so the line asks for the register file itself.
   * - 64 to 16 samples
     - register files, two 32x46 for 64 samples and one 32x46 for each of
       32 and 16
     - They give one read and one write a cycle. The read runs one step
       ahead at the entry after any pop, and an entry leaves at least 16
       steps after it was written, so an unknown word read in the cycle of
       its write is read again before it is used.
   * - 8 and 4 samples
     - flops, 288 and 152 bits (36 and 38 bits a sample)
     - A register file of 1,472 bits would be mostly empty. The entries are
       written in turn and the head is read through one multiplexer. In
       synthesis of AP-full this took about 430 fewer cells than entries
       that shift, and the path through the multiplexer and the butterfly
       kept over 600 ps of slack before layout.
   * - 2 and 1 samples
     - flops
     - Three entries of 38 to 40 bits. The entries shift towards the head,
       so the lines need no read multiplexer.

The IFFT's macros hold 65.8 kbit at 2,048 points, within its allocation of
71 kbit.

The rotators after stages 4, 6, 8 and 10 use the three-multiplier form
``k1 = c (re + im)``, ``k2 = re (s - c)`` and ``k3 = im (c + s)``. Each
rotator reads one table, the first octant of the quarter wave (entries 0
to ``Q/2``, each giving ``T[u]`` as the cosine and ``T[Q - u]`` as the
sine), generated by ``rtl/ifft/gen_twiddle_rom.py``. Past the octant it
reads the mirrored entry ``Q - r`` with cosine and sine exchanged, so the
values are exactly those of the quarter-wave table. The rotator computes
the angle of the position that its stage will form next and registers the
folded table address every cycle, as the stage registers the position
itself. In the step that forms the sample it reads the table and forms the
three coefficients with their signs, folding each negation into the add of
``c`` and ``s``. The stage ahead of the rotator registers ``re + im``
beside its output, as a signed upper half and the lower ten bits with their
carry, added separately. In the next step the partial products are
registered. A full 20 by 18 bit product does not fit
the clock, so each coefficient is split into a low 9-bit part and a signed
high part, and a data operand of 19 bits or more into a low 10-bit part and
a signed high part. The ``k1`` multiplier always takes the two halves of
``re + im`` as products of their own, the low half with its carry, because
one product with the shifted add of both halves misses the clock. The
third step joins all partial products and the rounding offset in one sum,
and clipping of the result follows its register, ahead of the next stage.

The rotator after stage 2 sees only multiples of a sixteenth turn (``A``
is ``2^(LMAX-4)`` times 0, 1, 2, 3, 4, 6 or 9), so it has no table and no
multiplier. A turn past a quarter first turns the sample by a quarter or a
half, which only exchanges and negates its parts, and what remains is a
turn by 0, 1/16 or 1/8 (or a quarter, at ``T[0] = 32767``). In the step that takes the sample
the rotator adds the signed-digit rows of ``T[Q/4] = 30274``,
``T[Q/2] = 23170``, ``T[3Q/4] = 12540`` or 32767 as offset-binary operands
with one constant row, and reduces them to a sum and a carry with the
fraction resolved. It adds the two in the second step and registers the
quotient as the other rotators do. Its products equal those of the general rotator bit for bit.

Every rotator takes two steps from its stage's output to its own output
register. The partial products, the short lines and the rotators' operand
and quotient registers are the IFFT's largest flop arrays.

Measurement path
----------------

A measurement is the set of chains of one received frame, delivered chain
after chain. The ingest admits it on its first beat only if the path is idle
and the frame table holds the frame's RX event. From then on the path is
busy until the refinement's result has been written to the frame table, so
exactly one measurement is in the path at a time. A measurement that fails
at any point is abandoned whole and marked in the frame table with its cause,
so no partial result leaves the block.

Exchange path
-------------

The scheduler starts every exchange or initiator burst with a send request.
The matcher joins the MAC's TX-done and RX events with the frame table's
departure and arrival times, in either order, and ends every exchange with
exactly one record. Records go to the host in the order the host accepts
them, and a burst summary follows every exchange record of its burst.

Frame table
-----------

The time base keeps a frame table of 16 entries, one per low four bits of
the frame tag, so that PHY results and MAC events about one frame can meet
in either order. The wide fields of an entry (event time or ToD, coarse
index, epoch, the RX event's bandwidth, tone map, chain count and timing
offset, ToA and the result's quality fields) are in a 64x64 register file,
four words an entry, and the fourth word holds the TX calibration table. Tags, valid bits, join state and the
measurement status are in flops (only the tag bits above the entry index,
because the index is the tag's low four bits), because the marks and the claims
can change an entry in the cycle in which a timing event writes the
register file. A CFO value can arrive in that cycle too, so the CFO values
take a 32x46 register file of their own (1,472 macro bits), with a written
flag per entry in flops. The ingest does not need the RX event's fields in the cycle
of a measurement's first beat: the beats wait in a four-cycle input delay
while the ingest reads the entry's info word and then the tone map's
descriptor, and the admission is decided at the end of the delay. An
answer to the matcher is due when the entry's next state has a claimant and
a final status, so a claim and a result at one edge are answered once.

The PHY cannot be stalled, so its writes come first on the register file's
one write port. A timing event writes its epoch and RX fields in the next
cycle and its time word in the cycle after, and these two pending words are
the PHY's write buffer. Timing events must therefore be at least two cycles apart.
The result's two writes take the free cycles, and a calibration write from
the host takes what they leave. A read waits while a buffered write to its
entry has not retired, so the matcher is answered only from written words.
A TX event reads its calibration word in its own cycle, ahead of the
admission's parameter read, which is next, and of the answer and
arrival-time reads, which wait or read again.

Ranging integrity
-----------------

Four checks flag a result whose first path may have been made to look
early, and leave the decision to the host. The detector forms checks 1 to 3
while each chain's power is in the power RAM. The lead compares the
crossing's position with the end of the search window, where the peak sits.
The pre-path check reads at most 8 block maxima behind a guard, with the
span and guard rounded outward to whole blocks, so it never walks the block
table and never sees the first path's own block. Its threshold is a third
product on the detector's sequential multiplier. The chain spread keeps the
runner-up's calibrated time beside the best chain's. The three cause bits
travel with the measurement result into the frame table entry and back to
the matcher in the RX answer, which stores them in the slot's data words.

The RTT is known only in the averaging unit, so check 4 changes the order
of an initiator exchange's transfers. The matcher sends the exchange to the
averaging unit first, the averaging unit answers every transfer in order
with the floor flag as soon as the RTT is formed, and only then does the
matcher offer the record with all four causes. A flagged exchange is not
stored in its burst slot, and the summary counts it. The burst's close
still follows every record, so the summary still follows them. The host
counts every cause of every exchange record it accepts and raises
``INTEGRITY`` for each flagged record, outside the coalescing.
