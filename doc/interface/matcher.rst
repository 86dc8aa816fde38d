MAC event matcher
~~~~~~~~~~~~~~~~~

The matcher (``swr_matcher``) pairs the scheduler's opens with the MAC's
TX-done and RX events, claims the frames those events name in the time
base's frame table, and turns every exchange into exactly one 256-bit
record. It keeps the rows of 16 exchange slots and of up to eight initiator
bursts in a 32x46 register file that only its pipeline reads and writes,
their one-bit flags in flops, their stamps and exchange data in a 64x64
register file, queued opens in a 32x46 register file, and a per-session
table in a RAM used through one port. Each table entry names the slots its
session uses, so
every event is matched by a direct index into the slots, with no search.

Ports
^^^^^

.. list-table:: ``swr_matcher``
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``NUM_SESSIONS``
     - parameter
     - sessions (256 in AP-full, 64 in AP-lite)
   * - ``HAS_INITIATOR``
     - parameter
     - 1 builds the initiator role and the averaging port
   * - ``SLOTS``
     - parameter
     - slots that opens may take (16, the default, in both builds; fewer
       only in proofs)
   * - ``clk``, ``rst_n``
     - logic
     - clock, synchronous reset (active low)
   * - ``cfg``
     - ``xchg_cfg_t``
     - ``xchg_timeout`` and ``report_timeout`` in cycles
   * - ``txdone``
     - ``swr_vr_if.dst``, ``mac_txdone_t``
     - TX-done events from the MAC
   * - ``rx``
     - ``swr_vr_if.dst``, ``mac_rx_t``
     - RX events from the MAC
   * - ``xchg``
     - ``swr_xchg_if.matcher``
     - opens, outcomes, closes, aborts and credits with the scheduler
   * - ``ftab``
     - ``swr_ftab_join_if.matcher``
     - claims and cancels in the frame table, join answers
   * - ``rec``
     - ``swr_vr_if.src``, ``logic [255:0]``
     - exchange records (``xchg_rec_t``) to the host
   * - ``rec_accepted``
     - logic
     - one-cycle pulse from the host for every exchange record it has
       accepted, in the order the records left ``rec`` (the host's
       ``xrec_done_valid``)
   * - ``avg``
     - ``swr_vr_if.src``, ``avg_xchg_t``
     - ended initiator exchanges to the averaging unit
   * - ``avg_floor_valid``, ``avg_floor_flag``
     - logic
     - the averaging unit's answer to each averaging transfer, a one-cycle
       pulse with the RTT floor flag (tied low in AP-lite)
   * - ``cnt_event``
     - ``mtch_cnt_evt_t``
     - discard and error events, one-cycle pulses
   * - ``sweep_busy``
     - logic
     - high from reset until the session table is cleared

Each field of ``cnt_event`` pulses in the cycle after its event, and reset
lowers them. The host interface counts the pulses in counters 13 to 18, which
saturate at 65,535 (Counters in the host interface section).

.. list-table:: Counter events (``mtch_cnt_evt_t``)
   :header-rows: 1

   * - Field
     - Event
   * - ``duplicate``
     - events and follow-ups whose token equals the session's last ended token
   * - ``stale``
     - events and follow-ups with an older token (see Classification)
   * - ``out_of_order``
     - events and follow-ups with a newer token that matches no live exchange
   * - ``no_burst``
     - peer frames with no live burst, after the close, or beyond the burst's
       exchange count, and a frame that waits for its lane when its session
       is aborted
   * - ``join_unmatched``
     - join answers that match no open claim of the slot they name
   * - ``protocol``
     - opens with no free slot, retries with no slot waiting, opens of a
       session already in flight, TX-done events with a status the kind does
       not allow, and TX-done events of kind 1 in a build without the
       initiator role (RX events of kind 1 and 2 count as ``no_burst``
       there)

Slots and the session table
^^^^^^^^^^^^^^^^^^^^^^^^^^^

A responder exchange takes one slot. An initiator burst takes two slots, a
primary and a secondary, for its whole life. The primary holds the burst
(live, closed, exchange count and limit, averaging slot) and first carries
the burst request. Both slots then serve as the burst's two exchange lanes.
The burst's own state (with its ``burst_seq``) sits in a burst table of
eight entries, one for every two slots, which the table word and both slots
name. A build without the initiator role has no burst table. Each slot has
one of five states.

.. list-table:: Slot states
   :header-rows: 1

   * - State
     - Meaning
   * - free
     - no exchange (a burst lane may be free while its burst lives)
   * - wait
     - collecting TX-done, RX event and the two joins
   * - retry
     - the frame was not acknowledged and the scheduler will re-send it
   * - report
     - initiator exchange joined locally, waiting for the peer's follow-up
   * - end
     - status decided, record and outcome not yet delivered

The session table has one 31-bit word per session. With 256 sessions it is a
one-port macro (``swr_ram_sp``). A table of 513 to 4,096 bits, such as
AP-lite's 64 words, would be flops in that wrapper, so it is placed in one
64x64 register file instead (``swr_ram_1r1w``, ``MACRO=1``, the word padded
so that the wrapper takes one 64x64 macro rather than two 32x46) and
addressed through one port. Smaller tables (the testbench's 16 sessions,
the proofs' 2) stay in flops.

.. list-table:: Session table word
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0, 4:1
     - ``xv``, ``xslot``
     - the responder exchange, or the burst request, of the session
   * - 5, 9:6
     - ``rv0``, ``rslot0``
     - the older open initiator exchange
   * - 10, 14:11
     - ``rv1``, ``rslot1``
     - the newer open initiator exchange
   * - 15, 19:16
     - ``bv``, ``bslot``
     - the primary slot of the live burst
   * - 27:20
     - ``last``
     - token of the last exchange of the session that ended (0 after reset)
   * - 30:28
     - ``bidx``
     - the burst table entry of the live burst

A table reference is removed in the same step that moves its slot to the end
state, so a table word never names a slot that another session can take.

Slot store
^^^^^^^^^^

A slot's fields of more than two bits sit in one 46-bit row of the slot
store, a 32x46 register file (``swr_ram_1r1w``, ``MACRO=1``). Rows 0 to 15
hold the slots and rows 16 to 31 the burst table, two rows a burst. Only the
pipeline reads and writes the store, one row a cycle, so no port chooses a
slot by a multi-bit field.

.. list-table:: Slot row (row ``slot``)
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - token
   * - 15:8
     - session
   * - 19:16
     - generation
   * - 22:20
     - state
   * - 26:23
     - status
   * - 30:27
     - retry count
   * - 33:31
     - burst entry
   * - 37:34
     - partner slot
   * - 45:38
     - timeout stamp

.. list-table:: Burst rows (rows ``16 + 2 x burst`` and ``17 + 2 x burst``)
   :header-rows: 1

   * - Row
     - Bits
     - Field
   * - 0
     - 5:0, 11:6
     - exchange count, exchange limit
   * - 0
     - 19:12, 27:20
     - token of the newest frame, burst request token
   * - 0
     - 31:28
     - secondary slot
   * - 1
     - 15:0
     - tokens of the two kept acknowledgments
   * - 1
     - 31:16
     - tags of the two kept acknowledgments

The one-bit fields of a slot are flag vectors in flops, written by stage 2
alone: role, request, primary, member, finish, retry budget left, TX-seen,
RX-seen, report-seen, local outcome given, ended (the state is end) and
complete (a responder slot that ended ``COMPLETE``, whose outcome carries t1
and t4). Stage 2 sets ended and complete, and the exchange-present flag,
from the state and status of every row it writes.
Each burst keeps its used, live, closed and aborted bits and the two
acknowledgment valid bits as flags too. The ports set and clear the other
flags directly: busy, exchange present, check pending, the record,
record-accepted, averaging and outcome pendings, the averaged and
floor-answered bits, per claim the two-bit claim state, the early bit, the
joined and valid bits, the held bit of the RX claim, and the epoch-step bit.
A set wins over a clear in the same cycle, except that a stage-2 step that
restarts a join clears the joined and valid bits even if an answer sets them
in that cycle.

The claim tags (TX, RX and the RX tag held behind a cancel) and the epoch of
a slot's first join are kept in flops beside the flags, 448 bits in all.
The join request port reads the tag of the claim it presents and the answer
port the tags of the slot an answer names, in the cycle that stage 2 may
write them, which is more accesses than a register file has ports.

A slot reads as free when its exchange-present flag is clear, whatever its
row holds. Retirement therefore changes only flags, and the pass that takes
the slot writes its whole row. Stage 2 always writes a whole row, the row it
read with its changes or a new one. The store's write port is registered,
because the macro's inputs need most of the cycle, so a row reaches the
register file in the cycle after stage 2 writes it. A read presented in that
cycle to the same row takes the row from the write register instead. The
slot store and the burst rows are not reset.

Slot data
^^^^^^^^^

A slot's stamps and exchange data are in four words of the register file
(``swr_ram_1r1w``, 64 x 64, ``MACRO=1``), written when an open pass takes
the slot, when a join answer or a follow-up arrives, and read when the
record is built.

.. list-table:: Slot data words (word ``4 x slot + n``)
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Written by
   * - 0
     - 47:0
     - TX answer stamp
     - the TX answer
   * - 0
     - 63:52
     - low 12 bits of ``burst_seq``
     - the open
   * - 0
     - 50:48
     - ``avg_slot`` of a burst's two slots
     - the open
   * - 1
     - 47:0, 55:48, 63:56
     - RX answer stamp, SNR, line-of-sight metric
     - the RX answer, first cycle
   * - 2
     - 47:0, 63:48
     - ``fu_ta``, ``fu_tb[15:0]``
     - the follow-up, first cycle
   * - 3
     - 31:0
     - ``fu_tb[47:16]``
     - the follow-up, second cycle
   * - 3
     - 55:32, 57:56, 60:58
     - CFO, chain, causes 1 to 3 (``integrity[2:0]``)
     - the RX answer, second cycle

Words 0 and 3 are written under a write mask by both of their writers.
Bit 51 of word 0 and bits 63:61 of word 3 are not used. The epochs are not stored. The slot keeps
the epoch of its first join and a flag that the second join's epoch differs,
which is all the status needs.

Opens
^^^^^

The matcher accepts every open (there is no ready). An open is written to a
queue of 16 entries in a 32x46 register file, with its session, generation,
role, token, retry flag, whether ``open_retries_left`` is above 0, the low
12 bits of ``open_burst_seq``, ``open_exchanges`` and ``open_avg_slot``. The
queue cannot overflow while the scheduler keeps to its credits, because
every queued open maps to a distinct slot: a new open to a free slot that
its credit reserves, and a retry open to a slot in the retry state. The
head of the queue enters the pipeline as an open command, and it leaves the
queue when its last pass has acted, so at most one open is in the
pipeline at a time. An open given while the queue and the pipeline hold no
open can issue in the next cycle.

In stage 2 an open is applied as follows.

* A responder open takes the lowest free slot, as the free slots stood in
  its act cycle. It writes the slot row, sets busy and exchange
  present, stamps the timeout, writes the session's table word and writes
  ``burst_seq`` into the slot's first data word.
* An initiator open takes the two lowest free slots (the lower is the
  primary) and the lowest free burst table entry, chosen in the same way,
  and takes two passes. The first writes the primary's row, both burst rows
  and the table word, and sets busy on both slots. The second writes the
  secondary's row. Each writes ``burst_seq`` and ``avg_slot`` into its
  slot's first data word.
* An open with ``open_retry = 1`` allocates nothing. It takes the slot that
  the session's table word names in ``xslot`` (the responder exchange or the
  burst request) if that slot is in the retry state, and writes the new
  token, retry budget and count, clears the slot's joins and stamps the
  timeout. A burst request also writes the new token into burst row 0.

An open that finds no free slot, fewer than two or no free burst entry, or
a retry open whose session names no slot in the retry state, is dropped and
counted as ``protocol``. A new open of a session whose word already names
an exchange is counted as ``protocol`` too, and it still takes its slot and
replaces that reference. The scheduler's credits guarantee a free slot.

Because a slot is allocated in stage 2 rather than in the cycle of the open,
a MAC event for a new token is matched only if it enters the pipeline after
its open. A MAC event is not taken while an open waits in the queue, so this
holds for every event that arrives in a later cycle than its open.

Responder exchange
^^^^^^^^^^^^^^^^^^

The slot waits for the TX-done of kind 0 and the RX event of kind 0 with the
slot's token, in either order. An acknowledged TX-done claims the TX tag
(t1) and the response claims the RX tag (t4). A TX-done with no
acknowledgment or a failure cancels any RX claim. The slot then enters the
retry state with outcome ``OUT_RETRY`` when ``retries_left`` is above 0, and
otherwise ends ``FAILED`` with ``OUT_NEXT``. When both joins have answered,
the slot ends with the status below and outcome ``OUT_NEXT``.

.. list-table:: Status at the end of the joins
   :header-rows: 1

   * - Condition, first that holds
     - Status
   * - the TX answer is not ``MEAS_TX``, or the RX answer is not ``MEAS_DONE``
     - ``XST_INVALID``
   * - the two epochs differ
     - ``XST_TB_STEP``
   * - otherwise
     - ``XST_COMPLETE``

Only a ``COMPLETE`` responder outcome carries ``out_fu_valid = 1`` with t1
and t4.

Initiator burst
^^^^^^^^^^^^^^^

The burst request uses the responder rules for its TX-done of kind 0. When it
is acknowledged the burst is live, the primary's lane becomes free, and the
request leaves no record and no outcome. An acknowledged burst request
claims no TX tag, so its entry counts in ``FTAB_EVICT`` when its index is
reused. When it fails with no retries left or times out, it ends with a ``FAILED`` or ``TIMEOUT`` record and the burst
is closed. Note that such a burst then gives ``OUT_BURST_END``, not
``OUT_NEXT``.

An RX event of kind 1 or 2 for the session is handled in two steps.

1. If ``fu_valid`` is set, the follow-up goes to the open initiator exchange
   (``rslot0`` or ``rslot1``) whose token equals ``fu_token``. It stores
   ``t1 = fu_ta`` and ``t4 = fu_tb``. An exchange in the report state ends
   ``COMPLETE`` at once. One still in the wait state ends when its joins
   answer. A follow-up that matches neither is classified and counted.
2. For kind 1 only, the frame opens an exchange if the burst is live, not
   closed and has opened fewer than ``open_exchanges`` exchanges, and its
   token is not a duplicate of the burst's newest frame or of an open
   exchange (counted as ``duplicate``). Otherwise it is counted as
   ``no_burst``. If two exchanges are still open, the older ends
   ``NO_REPORT`` first, unless its follow-up has arrived. The new exchange
   takes a lane that holds no open exchange and claims the frame's RX tag
   (t2).

An exchange whose follow-up has arrived is never ended ``NO_REPORT``. If it
is the older of two open exchanges when a frame opens a third, it ends by
its own rules: when its joins answer, with the status of the table above
(``COMPLETE`` with all four stamps when both answers are good), or with
``TIMEOUT`` when its exchange timeout runs out first, with t1 and t4 from
the follow-up and t2 and t3 as far as their answers arrived. The frame waits
until one of the two open exchanges has ended and its lane is free, and then
takes that lane.

The lane of an exchange that has ended stays taken until its record and
averaging transfer are delivered. A frame takes a lane that holds no open
exchange and whose last exchange has been delivered, the primary when both
qualify. When no lane qualifies, the frame waits for the first that does
(see Pipeline), so a frame never waits for the primary while the secondary
is free.

The TX-done of kind 1 with status 3 for an open exchange's token claims the
TX tag (t3). Any other status ends that exchange ``FAILED``. When both joins
have answered, a status other than ``COMPLETE`` from the table above ends
the exchange at once. A ``COMPLETE`` exchange gives ``OUT_NEXT`` (the local
outcome) and moves to the report state, or ends ``COMPLETE`` if its
follow-up has already arrived. An exchange that ends before its local
outcome, for any cause but an abort, gives ``OUT_NEXT`` when it ends. The
frame-table entries are released by their join answers, so an exchange in
the report state holds no claim.

The two MAC ports are not ordered against each other, so the TX-done of our
acknowledgment can arrive before the frame's RX event. A TX-done of kind 1
with status 3 that matches no open exchange is kept in the burst when the
burst is live and not closed and its token is newer than the burst's newest
frame (any token before the first frame). The burst keeps the two newest
such acknowledgments, one for each of its lanes, and a third pushes out the
oldest. A frame that opens an exchange claims the TX tag of the kept
acknowledgment with its own token as t3. It then drops every kept
acknowledgment whose token is not newer than its own, so an acknowledgment
of a later frame stays kept for that frame. The exchange of a frame whose
acknowledgment was pushed out or never came waits for a TX-done of its
token as usual. Without one it ends ``TIMEOUT``, or ``NO_REPORT`` if it is
the older of two open exchanges when the next frame opens.

The scheduler closes the burst with ``close_valid``. The matcher then opens
no more exchanges for it, except for a peer frame taken before the close
that still waits for its lane (see Pipeline). That frame opens its exchange
when a lane frees, and an acknowledgment that overtakes it is still kept.
When the burst is closed, both lanes are free and no frame of the burst
waits, the matcher gives ``OUT_BURST_END`` and then returns the two
credits.

Classification
^^^^^^^^^^^^^^

An event whose token ``t`` matches no open exchange of its session is
compared with a reference token ``R`` on the raw 8-bit values. It is a
duplicate when ``t = R``, stale when ``(R - t) mod 256`` lies in 1 to 127,
and out of order otherwise. It is discarded and counts once. For TX-done
and RX events of kind 0, ``R`` is the token of the slot in ``xslot`` when
the session has one (so a second TX-done for the frame in flight is a
duplicate, and an event for a token replaced by a retry is stale), and the
table's ``last`` token otherwise. For initiator events and follow-ups,
``R`` is ``last``. A follow-up that matches nothing is classified by its
``fu_token``. Late events for an exchange that ended or was aborted are
discarded this way. An aborted exchange does not change ``last``.

A TX-done of kind 0 with status 3 for the exchange in flight is classified
by its token first, so such an event after the exchange's own TX-done
counts as ``duplicate``, and one before it counts as ``protocol`` while the
exchange goes on.

Timeouts
^^^^^^^^

A free-running 25-bit cycle counter gives each timeout its own coarse tick,
the counter shifted right by ``G`` bits, where ``G`` is the smallest shift of
at least 2 that brings the timeout below 128 (2 for timeouts up to 511). The
counter is one bit wider than the timeouts, so the tick has 8 bits and wraps
at 256 even at the largest shift (17). A slot keeps an 8-bit start stamp in
its row, in ticks of the timeout of its state, taken when it is opened,
re-targeted or moved by an event, and when it enters the report state. A
follow-up that reaches an exchange still in the wait state does not restart
its timeout.

A sweeping pointer visits the slots in turn. It passes a slot whose busy flag
is clear in one cycle. At a busy slot it asks for a sweep check and moves on
once the check has issued. The sweep check is a pass of its own (see
Pipeline): it reads the slot's row and, if the slot waits in the wait or
report state and its age in ticks has reached the limit of that state, ends
it with ``TIMEOUT`` (and ``OUT_NEXT``) or ``NO_REPORT`` in its act cycle.
The limit is ``(timeout >> G) + 2`` ticks, at most 129. The retry state has
no timeout because the scheduler's spacing bounds it.

A waiting sweep check issues before any other command whenever the command
issued last was not a sweep check, so at most one other command runs between
two checks. The longest command is a peer frame with its report, drop and
lane passes (6, 3 and 5 cycles, 14 in all), and an abort takes 12 (four
passes of 3). A check pass takes 3 cycles, so a busy slot is checked again
within 16 x 17 + 16 = 288 cycles, whatever the MAC traffic and however long
the host holds records, because no pass waits in stages 1 and 2 for a port
and a frame that waits for its lane waits outside the pipeline. The bound
that the specification guarantees, and that the checker asserts, leaves
margin over this: a busy slot is checked again within 336 cycles, and a
slot ends no sooner than ``xchg_timeout`` + 1 (or ``report_timeout`` + 1)
cycles after its stamp and at most 3 x 2^G + 340 cycles after the timeout.

The age can never wrap before the check that ends the slot. A tick is at
least 4 cycles, so 336 cycles are at most 85 ticks, and a check reads an age
of at most 129 + 85 = 214 ticks, below the 256 at which the 8-bit age wraps.
This is why ``G`` is at least 2: with one-cycle ticks, a check every 256
cycles would read the same age each time and never end the slot. A change of
either timeout while slots are waiting shifts their expiry, early or late,
by up to the new timeout.

Abort
^^^^^

``abort_valid`` is held until ``abort_ready``, which is a one-cycle pulse.
The matcher ends every slot its table word names with ``ABORTED`` (slots
already in the end state keep their status), cancels their open claims with
``JOIN_CANCEL``, closes the session's burst, and clears the word except
``last`` and the burst reference (``bv``, ``bslot``, ``bidx``), which the
burst's primary drops when the burst ends. An abort takes four pipeline
passes, one for each slot the word can name (``xslot``, ``rslot0``,
``rslot1``) and one for the burst, and ``abort_ready`` comes with the last.
Aborted exchanges give no outcome, and an aborted burst gives no
``OUT_BURST_END``, so only its credits and its unused records come back.
An outcome already presented on ``out_valid`` when the abort ends its slot
is still delivered as it was presented (for example ``OUT_RETRY``), with
the old generation.
Opens reach the table before an abort, so an open given in the same cycle as
``abort_valid``, or earlier, is aborted too (a retry open in that cycle
re-targets its slot first). The scheduler must not open the session again
before ``abort_ready``. ``close_valid`` and ``close_ready`` follow the same
rule.

An abort or a close never waits for a peer frame in the frame register, or
for the host to accept a record, so it is answered within the passes above
even while the ring is stopped. A frame that waits for its lane when its own
session is aborted is discarded in the abort's last pass and counted as
``no_burst``. It claims nothing and gives no record, and a burst that the
scheduler opens for the session after ``abort_ready`` never takes it.

The scheduler may open the session again once ``abort_ready`` has come,
while the aborted slots still wait for their records and their acceptance.
The new open replaces the burst reference in the word, so the aborted burst
is then found only through its slots. Every slot keeps its burst entry in
its row, and a check or sweep check reads the rows and flags of that entry,
never the entry the word names. The aborted burst therefore returns its two
credits once, after its last record is accepted, and gives no
``OUT_BURST_END``, whatever the new burst of the session does meanwhile.

Records, outcomes and credits
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A slot in the end state cancels any claim that has not been answered, and
its record goes out on ``rec``. A slot that has nothing for the averaging
unit retires when its record and its outcome are delivered and its claims
are settled. A retired responder slot returns one credit (``credit_valid``
with ``credit_count = 1``). At most one slot retires per cycle. Between
slots, records, outcomes and join requests leave lowest slot first, so their
order across slots is free.

An ended initiator exchange (any initiator slot but a burst request) goes
to ``avg`` before its record, because the RTT is known only in the
averaging unit. The averaging unit answers every transfer, in transfer
order, with one ``avg_floor_valid`` pulse no earlier than the cycle after
the transfer. The matcher keeps ``avg_floor_flag`` with the slot, puts it
into bit 3 of the record's causes and only then offers the record. The
slot retires when its outcome is delivered, its claims are settled and the
``rec_accepted`` pulse of its record has come. A retired burst lane only
becomes free, and the burst's last retirement returns two credits, so
``OUT_BURST_END``, and with it the burst's summary, follows every record of
the burst and its acceptance. The averaging unit must answer a transfer
that names no known burst too, because the record waits for the answer.

With the two credits the matcher gives ``credit_records``, the number of
the burst's ``exchanges + 1`` reserved records that will never be written.
It is 0 with every other ``credit_valid`` pulse. A burst writes a record
for every exchange it opened, and one for a burst request that was never
acknowledged (``FAILED``, ``TIMEOUT`` or ``ABORTED``). The averaging unit
writes a summary for a burst that has had an exchange or has been aborted,
and that summary comes only after the credits. With n exchanges opened this
gives the values below.

.. list-table:: Unused records returned with a burst's credits
   :header-rows: 1

   * - Burst
     - ``credit_records``
   * - request acknowledged, ended or aborted with n of 1 or more
     - ``exchanges - n``
   * - request acknowledged, aborted with no exchange
     - ``exchanges``
   * - request acknowledged, closed with no exchange
     - ``exchanges + 1``
   * - request failed or timed out
     - ``exchanges``
   * - aborted before its request was acknowledged, in flight or waiting
       for its re-send
     - ``exchanges - 1``

Records and averaging transfers read the slot's four data words through the
register file's read port, one transfer at a time, and a waiting averaging
transfer goes ahead of the next record. Other transfers can go while an
exchange waits for its floor answer, and its record then reads the words
again unless they are still staged. The first word is read in the cycle
the slot is chosen and the fourth is used straight from the register file's
output, so a transfer is presented four cycles after its choice. An
averaging transfer of the slot whose words are still staged reads nothing
and is presented in the next cycle. No transfer is chosen while follow-up
words are being written or in the cycle after any write. A ``COMPLETE``
responder outcome takes t1 and t4 from the staged words, so it is presented
only while its slot is staged, and the words stay staged until that outcome
has left too. At most 31 records may wait for ``rec_accepted``, and no
further record is chosen until one is accepted.

Floor answers and acceptances are matched to their slots by count. Each
averaged slot keeps a five-bit place, the number of its averaging transfer
until the floor answer comes and then the number of its record until the
host accepts it. Because both arrive in order, a floor answer goes to the
slot waiting for one whose place equals the count of answers so far, and an
acceptance releases the averaged slot whose place equals the number of the
accepted record.

.. list-table:: Exchange record fields (``xchg_rec_t``)
   :header-rows: 1

   * - Field
     - Responder
     - Initiator
   * - ``rtype``, ``status``
     - ``REC_EXCHANGE``, the slot's status
     - same
   * - ``session``, ``token``, ``role``
     - from the open, the last token sent
     - the peer frame's token, role 1
   * - ``t1``
     - TX answer stamp
     - ``fu_ta``
   * - ``t2``
     - 0
     - RX answer stamp
   * - ``t3``
     - 0
     - TX answer stamp
   * - ``t4``
     - RX answer stamp
     - ``fu_tb``
   * - ``toa_valid``
     - 1 when the RX answer is ``MEAS_DONE``
     - same
   * - ``toa_chain``, ``snr``, ``los_ratio``
     - from the RX answer, 0 without one
     - same
   * - ``retries``
     - number of re-sends
     - 0, or the re-sends of a burst request
   * - ``burst_seq``
     - low 12 bits of the open's
     - low 12 bits of the burst's open
   * - ``integrity``, bits 2:0
     - causes 1 to 3 of the RX answer when ``toa_valid`` is 1, else 0
     - same (the RX answer is the peer frame's, t2)
   * - ``integrity``, bit 3
     - 0
     - the floor flag of the exchange's averaging transfer, 0 for a burst
       request

A stamp field is 0 when its answer has not arrived or did not carry a valid
stamp (a TX answer other than ``MEAS_TX`` or an RX answer other than
``MEAS_DONE``), and the follow-up stamps are 0 without a follow-up. A failed
burst request gives a record with role 1 and the request's token.

Every ended initiator exchange goes to ``avg`` with ``session``,
``avg_slot`` of its burst, t1 to t4 as in the record, the CFO of the RX
answer, causes 1 to 3 as in the record with bit 3 clear, and
``stamps_valid = 1`` only for ``COMPLETE``.

.. list-table:: Outcomes
   :header-rows: 1

   * - Kind
     - Given when
   * - ``OUT_RETRY``
     - a frame or burst request was not acknowledged and ``retries_left`` is
       above 0, with the failed token
   * - ``OUT_NEXT``
     - a responder exchange ends, or an initiator exchange has its local
       outcome, for any cause but an abort
   * - ``OUT_BURST_END``
     - a closed burst has no open exchange left, with the burst request's
       token

Outcomes carry the generation of the open.

Frame-table joins
^^^^^^^^^^^^^^^^^

Each slot has one TX and one RX claim. A claim is requested when its MAC
event is matched and leaves on ``ftab`` as ``JOIN_CLAIM_TX`` or
``JOIN_CLAIM_RX`` with the tag and the slot. The slot is chosen from the
claims as they stood one cycle earlier and is taken only if its claim still
waits, which costs one cycle before the request is presented.

The register file has one write port, so ``rsp_ready`` is low while the two
follow-up words are written and in the stage-2 cycle of a responder open
(not a retry), and an RX answer that joins its claim is held
for one cycle: the first cycle writes the stamp, SNR and line-of-sight
metric, and the answer is taken in the second, which writes the CFO and the
chain. A TX answer is taken in one cycle, and so is an answer that joins
nothing. ``rsp_ready`` is also low during reset. An answer is taken as the TX answer when the
slot's TX claim is out with the same tag, else as the RX answer on the same
test, else it is discarded and counted as ``join_unmatched``. A claim counts
as out for an answer only if the time base took the claim before the answer
was presented, because the time base cannot answer a claim it has not yet
received.

A claim that must be dropped before its answer leaves as ``JOIN_CANCEL``
with its tag. A cancel that has not yet left is void if the answer arrives
first, because the answer releases the entry. A claim not yet sent is simply
forgotten. A cancel that waits always leaves before the next claim of the
same slot and direction. This matters for a responder re-send, whose
response can ask for an RX claim while the cancel of the previous attempt's
RX claim still waits for the request port. The new claim is then held
behind the cancel with its own tag, and it is requested once the cancel has
left or an answer has voided it.

The time base can still present the answer of a claim after it has accepted
that claim's cancel, if the answer was already being fetched or loaded.
Such a late answer comes before the answer of any claim accepted after the
cancel. The matcher discards it and counts it as ``join_unmatched``, also
when the slot has claimed the same tag again. That second claim is taken
only after the late answer has been presented, because a tag comes back
only after its entry has been allocated again, and an allocation ends a
fetch that has not reached its load step.

Pipeline
^^^^^^^^

Every change to a session row, a slot row or a burst entry goes through the
pipeline as a command. A command takes one or more passes, and a pass names
the slots it reads. Stage 0 issues the pass and presents its first read.
Stage 1 reads the session row, the slot rows and the burst rows that the
pass needs, one store row a cycle, in the order given below. Stage 2 then
acts in one cycle: it decides, writes at most one slot row, the session row,
the burst entry and the flags of the slot it acts on, and hands fields to
the emitter or the join request port.

A read presented in one cycle gives its data in the next. Stage 2 writes
the slot row and the session row in its act cycle (``S``), the first burst
row in ``S + 1`` and the second in ``S + 2``. The next pass issues no
earlier than ``S + 1``. Every pass reads a slot row before any burst row and
burst row 0 before row 1, and its first store read comes no earlier than its
issue cycle. A row therefore reaches the register file no later than the
cycle in which the next pass reads it, and in that cycle the read takes the
row from the store's write register (see Slot store). Only one pass is in
stages 1 and 2 at a time, so a burst entry or a session row shared by
several slots is never read between a stage-2 decision and its write (C1 in
the design review). A pass that writes a store row acts at least three
cycles after the act before it, so the write port is never asked twice in a
cycle. Retirement, record and outcome passes act two cycles after the act
before them, and they write no row.

.. list-table:: Reads of a pass (cycle of the address, issue cycle ``I``)
   :header-rows: 1

   * - Pass
     - Session row
     - Store rows
     - Act
   * - open, new exchange or burst
     - ``I``
     - none
     - ``I + 2``
   * - open, re-send
     - ``I``
     - ``xslot`` at ``I + 1``, burst row 0 at ``I + 2``
     - ``I + 3``
   * - TX-done or RX event of kind 0
     - ``I``
     - ``xslot`` at ``I + 1``
     - ``I + 2``
   * - report pass: TX-done of kind 1, RX event of kind 1 or 2
     - ``I``
     - ``rslot0`` at ``I + 1``, ``rslot1`` at ``I + 2``, burst rows 0 and 1
       at ``I + 3`` and ``I + 4``
     - ``I + 5``
   * - drop pass of a peer frame
     - ``I``
     - ``rslot0`` at ``I + 1``
     - ``I + 2``
   * - lane pass of a peer frame
     - ``I``
     - the lane at ``I + 1``, burst rows 0 and 1 at ``I + 2`` and ``I + 3``
     - ``I + 4``
   * - abort (four passes)
     - ``I``
     - the slot of the pass at ``I + 1``
     - ``I + 2``
   * - close
     - ``I``
     - none
     - ``I + 2``
   * - check, sweep check
     - ``I + 1``, from the slot row
     - the slot at ``I``, burst row 0 of the slot's own burst entry at
       ``I + 1``
     - ``I + 2``
   * - retirement, record, outcome
     - none
     - the slot at ``I``
     - ``I + 1``

A pass for a slot that the session row does not name (``rv1`` clear, for
example) reads nothing for it and treats it as absent, and its act cycle
stays where the table puts it. A responder slot's burst reads return rows it
ignores.

Commands issue in this order, the first that waits winning.

.. list-table:: Pipeline commands
   :header-rows: 1

   * - Command
     - Waits while
     - Passes
   * - sweep check
     - the pointer's slot is busy and the command issued last was not a
       sweep check
     - one, the pointer's slot
   * - open
     - the open queue's head is loaded
     - one, two for a new burst (primary, then secondary)
   * - abort, close
     - ``abort_valid`` or ``close_valid``, and no open waits in the queue or
       is given
     - four for an abort (``xslot``, ``rslot0``, ``rslot1``, burst), one for
       a close
   * - retirement
     - a slot has ended, delivered its record and outcome and settled its
       claims (lowest slot first), except a burst's primary whose end
       outcome was taken, which retires without a pass (see below)
     - one
   * - check
     - a slot's check-pending flag is set (lowest first)
     - one
   * - record
     - a slot has a record or averaging transfer pending and the emitter's
       record side is idle (lowest first)
     - one
   * - outcome
     - a slot has an outcome pending and the outcome register is empty
       (lowest first)
     - one
   * - lane pass of a waiting frame, RX event, TX-done
     - the frame register (in the RX port's place) and the MAC ports,
       alternately when both wait, and nothing above waits
     - one for kind 0, up to three for a peer frame (report, drop, lane)

The passes of one command issue back to back, each in the cycle after the
act of the one before, and nothing issues between them. A slot is chosen
from flag vectors alone (busy, ended, check pending, record, averaging and
outcome pendings, claim states), never by a compare of a multi-bit field
across slots.

A report pass reads both report-awaiting slots that the session row names,
``rslot0`` and then ``rslot1``, and acts on the one whose token equals the
follow-up token (RX event) or the event's token (TX-done). Neither is
preferred, because at most one can match, so a report for the newer exchange
is taken while the older still waits (C2 in the design review). The pass
also reads the burst's two rows, which give the newest frame, the count and
limit, the kept acknowledgments and the secondary slot. The report pass
also decides whether the frame opens an exchange (burst live, not closed,
count below the limit, not a duplicate), and the counts of that decision
pulse a cycle after those of the follow-up, as events of their own. A peer
frame that opens an exchange then takes a drop pass only if two exchanges
are open and the older has no follow-up (the older ends ``NO_REPORT``), and
a lane pass. The lane pass takes the primary (``bslot``) or the secondary
from burst row 0, whichever holds no open exchange and has its
exchange-present flag clear, the primary when both do. It chooses between
them from the flags in the cycle that the session row arrives and reads the
chosen lane's row, whose session, generation, burst entry and partner the new
exchange keeps.

A lane whose last exchange has not yet delivered its record is not free. A
peer frame that finds no free lane waits in the frame register with
``rx.ready`` low, so the pipeline goes on with other commands. It stops
after its report pass when neither lane's exchange-present flag is clear,
and always after a drop pass, because both lanes still hold an exchange
then. The frame register keeps the frame's session, token and RX tag, the
secondary slot, and the two lanes as a one-hot vector. Its lane pass issues
as a command of its own, in the place of an RX event, once one of the two
lanes has its exchange-present flag clear. A frame that waits behind two
open exchanges, the older with its follow-up, waits the same way until one
of them ends and is delivered.

The sweep check, a check and an abort pass all end a slot in stage 2 from its
row, so a slot's end is decided in one place. Stage 2 removes the table
reference in the pass that moves a slot to the end state. A record pass hands
the emitter the slot index, session, token, status, retry count and role
with the slot's request, join and report flags, and an outcome pass hands
the outcome register the session, generation, token and kind. The check
that ends a burst writes the burst request token from burst row 0 into the
primary's row, so the outcome pass of ``OUT_BURST_END`` reads it there. It
also writes the burst's unused records into the primary's stamp field,
which no check reads in the end state. The emitter reads the data words
itself, after the record pass, and holds off
each read while a write to the data register file is on its way. A
retirement pass reads the partner and burst entry from the row, clears the
slot's busy or exchange-present flag, returns credits, frees the burst entry
after the burst's last slot, and sets the check-pending flag of the primary
when a lane retires. The outcome pass of ``OUT_BURST_END`` also loads the
primary's partner and burst entry into the outcome register, and the primary
retires from there in the cycle after the outcome is taken, so the burst's
two credits follow its end outcome at once. The outcome register names
that burst only until it retires, because an aborted burst, which gives no
end outcome, can end later in the same slot. It retires by a pass, which
reads its unused records from the row.

A command waits in stage 0, and its port's ready stays low, in these cases.

* A pass has issued and has not yet reached ``S + 1`` of its act.
* An abort or a close waits while an open is queued or given.
* An RX event that carries a follow-up waits while the previous follow-up's
  stamps are still being written.
* An RX event waits while a peer frame waits in the frame register. TX-done
  events, aborts, closes and every other command go on meanwhile, so an
  acknowledgment that the older exchange still needs is taken.
* The reset sweep of the session table runs.

A frame waits in the frame register until an exchange of its burst ends and
that lane's record is accepted, or until its session is aborted. The wait,
and that of every RX event behind it, lasts at most the exchange timeout and
its lateness bound plus the time the host takes to accept the record. No
command of the scheduler waits for it. Because TX-done events go on meanwhile,
more than two acknowledgments of one burst can overtake their frames, and
the oldest is then pushed out (see Initiator burst).

MAC events therefore take at least three cycles each, six for a report, and a
peer frame takes up to fourteen (report, drop and lane passes).

The register file of the data words keeps its own rules (see Records,
outcomes and credits, and Frame-table joins). An open writes ``burst_seq``
into word 0 of every slot it takes in its act cycle, and ``rsp_ready`` is
low in that cycle.

Pipeline model
^^^^^^^^^^^^^^

The Murphi model ``model/murphi/matcher_pipe.m`` checks the pipeline above
cycle by cycle. ``make model`` runs it with the message-level exchange model,
and ``model/murphi/run.sh MODEL BUILD_DIR`` runs one model. It holds one
initiator session with one burst in its two slots, which is the smallest
case in which two slots share a session row and a burst entry. The model
contains the session row, the two slot rows and the two burst rows of the
slot store, and the flags. One pass at a time runs through stages 0 to 2.
Each pass reads its rows at the cycles of the table Reads of a pass and acts
in its act cycle ``S``. The slot row and the session row are written in
``S``, burst row 0 in ``S + 1`` and burst row 1 in ``S + 2``, and a read
returns what was written before the cycle in which it is presented.
Commands issue in the order of the table Pipeline commands: sweep checks,
the two passes of the open, the close, retirements, checks, record and
outcome passes, and then the MAC ports in turn, where the lane pass of a
waiting frame takes the place of the RX event. A peer frame takes its report
pass, a drop pass when two exchanges are open and the older has no
follow-up, and a lane pass. The lane pass takes the lane that holds no open
exchange and has its exchange-present flag clear, the primary when both do.
While no lane qualifies the frame waits in the frame register, and TX-done
events and the close go on meanwhile. The model also holds the join request
port, the join answers, the emitter's averaging transfers and records with
their floor answers, the host's acceptance and the outcome register.

The model's pass timings are those of an earlier form of the table Reads of
a pass, in which every pass read the two burst rows of its slot and acted a
cycle after its last read. The RTL's passes read fewer rows and act sooner,
and a row written in the cycle before its read comes from the store's write
register. The model therefore checks the order of the passes and their
rules, and the unit tests check the RTL's cycle timing.

Stand-ins play the scheduler, the MAC, the frame table, the averaging unit
and the host. The scheduler opens the burst and may close it at any time
while it is live. The MAC acknowledges the burst request and reports three
peer frames, each with or without the follow-up of the one before, our
acknowledgments in order, and the report of the newest frame after the
close or never. The frame table answers claims in any order and after any
delay, so a follow-up can arrive before the answers of its exchange. The
averaging unit answers transfers in order with either flag, and the host
holds a presented record as long as it likes and accepts records in order.
The report timeout of an exchange that waits for its report may run out in
any cycle. The exchange timeout of an exchange whose follow-up has arrived
and that still waits for its answers may run out in any cycle in which a
frame waits for its lane.

The model checks the following.

* Every row that a pass reads still holds the value last decided for it when
  the pass acts, so no session row, slot row or burst row is read between a
  decision and its write.
* A join answer, a follow-up and a floor answer are applied only to the
  exchange they belong to.
* Every exchange that opens gets exactly one averaging transfer, floor answer
  and record, in that order, and one local outcome.
* A report that the matcher takes is matched to its exchange while that
  exchange is open, and an exchange whose follow-up has arrived never ends
  ``NO_REPORT``.
* A frame waits in the frame register only while no lane qualifies. Once a
  lane qualifies, its lane pass issues as soon as no command ahead of it
  waits (or after one TX-done, in turn), and it never passes over a
  qualifying primary.
* ``OUT_BURST_END`` comes once, after every record of the burst has been
  accepted and while no frame of the burst waits for its lane. The credits
  come back once, and a retirement takes only a slot that has ended and
  delivered its record and outcome.
* No claim reaches the frame table before the cancel of the last claim of
  its slot and direction, and the session row names only open exchanges,
  each once.
* A frame that the matcher takes while the burst is live and not closed
  opens its exchange (``FRAME_ORDER``).

It runs with stuttering deadlock detection, so a state in which no input can
arrive and the clock changes nothing is reported. Its cover statements show
that the run reaches a follow-up that completes the newer of two open
exchanges, a follow-up that arrives before its exchange's answers, a drop
pass, a frame that waits behind an older exchange with its follow-up, a
frame that waits while both lanes hold ended exchanges, such an exchange
ending ``COMPLETE`` at its joins and ending ``TIMEOUT`` while the frame
waits, a waiting frame that takes its lane and one that takes the
secondary, a frame that takes the secondary while the primary holds an
ended exchange, both lanes retiring in consecutive passes, a close taken
while a frame waits, and a sweep check that ends an exchange. ``run.sh``
fails a run in which a cover statement is never reached.

The model leaves out the responder role, other sessions and slots (one pass
runs at a time, so another session's pass only delays this one), aborts, the
reset sweep, the open queue, re-sends, a burst request that is not
acknowledged, the exchange timeout of an exchange without its follow-up, the
timer and stamps (a timeout is a choice of the model), the classification
counters, the holds of the join answer port, the data word writes (the
emitter takes two cycles), the second kept acknowledgment (one is kept),
backpressure on the outcome and averaging ports, tags, epochs and answer
statuses. As shipped, our acknowledgments are reported after their frames
(``ACK_FIRST`` false), because with acknowledgments ahead of their frames
the run took longer than five minutes even before the exchange timeout was
added. For the same reason the exchange timeout runs out only while a frame
waits (``WAIT_TIMEOUT_ANYTIME`` false). That setting was run once, as the
table shows. The unit tests cover what the model leaves out.

.. list-table:: Model runs
   :header-rows: 1

   * - Settings
     - Threads
     - States
     - Time
     - Result
   * - as shipped
     - 2
     - 40,328,829
     - 263 s
     - no error
   * - ``END_WAITS_FRAME`` false
     - 2
     - about 21,660,000
     - 137 s
     - burst end before an exchange ended
   * - ``LANE_RECHECK`` true
     - 2
     - about 28,290,000
     - 189 s
     - burst end before an exchange ended
   * - ``CLOSE_WAITS_FRAME`` and ``LANE_RECHECK`` true, without
       ``END_WAITS_FRAME``
     - 2
     - 22,001,009
     - 200 s
     - no error
   * - ``WAIT_TIMEOUT_ANYTIME`` true
     - 2
     - 63,100,359
     - 563 s
     - no error
   * - ``DROP_FOLLOWED`` true
     - 2
     - about 47,000
     - 1 s
     - exchange with its follow-up ended ``NO_REPORT``
   * - ``LANE_BY_TABLE`` true
     - 2
     - about 130,000
     - 1 s
     - frame waits while a lane qualifies
   * - ``EARLY_ISSUE`` true
     - 2
     - 14
     - under 1 s
     - stale session row read
   * - ``ONE_CANDIDATE`` true
     - 2
     - about 928,000
     - 7 s
     - report taken but never matched to its exchange
   * - ``CLOSE_WAITS_FRAME`` false and ``LANE_RECHECK`` true, without
       ``END_WAITS_FRAME``
     - 2
     - about 18,600,000
     - 170 s
     - burst end before an exchange ended
   * - ``TXD_WHILE_WAIT`` and ``WAIT_TIMEOUTS`` false
     - 2
     - about 225,000
     - 2 s
     - deadlock
   * - ``ACK_FIRST`` true, before the drop and lane rules changed
     - 2
     - 31,640,712
     - 314 s
     - no error
   * - ``CLOSE_WAITS_FRAME`` and ``FRAME_ORDER`` false, before the drop
       and lane rules changed
     - 2
     - 10,234,826
     - 78 s
     - no error

The runs were made on a machine shared with other jobs, and each time is the
check alone. Generating and compiling a verifier takes another 15 to 60
seconds. The first three rows were run on the current model. The rows from
the fourth on were run on an earlier model, which had no
``END_WAITS_FRAME`` and shipped with the close waiting for a waiting frame
(the fourth row), and have not been run since. The last two rows were run
on a model before the exchange timeout, the kept followed exchange and the
lane choice were added. The other runs were made with the constants changed in a copy of the
model. A run that stops at an error explores a slightly different number of
states on each run with two threads. ``MODEL_THREADS=2 make model`` took 3
minutes 55 seconds in all, the exchange model included, when the model
still let the close wait, and has not been timed since.

.. list-table:: Model findings
   :header-rows: 1

   * - Case
     - Decision
     - Test
   * - The scheduler's close is taken while a peer frame, taken before it,
       waits in the frame register for a lane. When the lanes retire, the
       last retirement sets the primary's check, and the check pass goes
       ahead of the frame's lane pass, finds the burst closed and both lanes
       free, and gives ``OUT_BURST_END`` while the frame still waits
       (``END_WAITS_FRAME`` false). If the lane pass then checks the close
       again (``LANE_RECHECK``), a frame that the matcher took before the
       close is dropped. If it does not, the frame opens an exchange in a
       burst that has ended and whose credits have gone back.
     - The close is taken at once, and the check that ends the burst leaves
       it alone while a frame of the burst waits in the frame register. The
       frame's lane pass does not check the close, so a frame taken before
       the close opens its exchange and the burst ends after it. A close or
       an abort that waited for the frame instead (``CLOSE_WAITS_FRAME``)
       would wait for the host to accept a record, which hangs the host port
       while the ring is stopped. An abort of the frame's session discards
       the frame (the model holds no aborts).
     - ``test_close_while_frame_waits``,
       ``test_close_while_frame_waits_held``,
       ``test_abort_while_frame_waits``,
       ``test_abort_own_session_while_frame_waits_held``,
       ``test_abort_other_session_while_frame_waits``
   * - A pass that issues in the act cycle of the pass before it reads the
       session row before that act's write (``EARLY_ISSUE`` true). This is
       finding C1 of the design review, and the same holds for the burst
       rows, which are written one and two cycles after the act.
     - The next pass issues no earlier than ``S + 1``, and every pass reads a
       slot row before any burst row and burst row 0 before row 1.
     - ``test_lanes_retire_back_to_back``, ``test_eval_beside_lane_retire``,
       ``test_eval_beside_retire``, ``test_retire_beside_open``
   * - A report pass that reads only ``rslot0`` (``ONE_CANDIDATE`` true) misses
       the acknowledgment and the follow-up of the newer exchange. The newer
       exchange never gets its t3, or it ends ``NO_REPORT`` at its report
       timeout although its follow-up was taken (the run's error). This is
       finding C2 of the design review, and it applies to TX-done events of
       kind 1 as well as to follow-ups.
     - The report pass reads both candidates and acts on the one whose token
       matches.
     - ``test_report_names_newer_candidate``,
       ``test_ack_names_newer_candidate``, ``test_reports_late_one_missing``
   * - A follow-up arrives for an exchange that still waits for its own
       answers, and the next frame then finds two exchanges open. Its drop
       pass ends the older exchange ``NO_REPORT`` although its follow-up has
       arrived (``DROP_FOLLOWED`` true). The trace: the burst request is
       acknowledged, frame 1 opens an exchange on the primary and is neither
       acknowledged nor answered, frame 2 carries the follow-up of 1 and
       opens an exchange on the secondary, and frame 3 comes with no
       follow-up.
     - The drop pass is taken only when the older exchange has no
       follow-up. Otherwise frame 3 waits in the frame register with
       ``rx.ready`` low while TX-done events go on. Exchange 1 ends
       ``COMPLETE`` with all four stamps once our acknowledgment of frame 1
       and both answers arrive, or ``TIMEOUT`` with t1 and t4 from the
       follow-up and t2 and t3 as far as they were answered when its
       exchange timeout runs out first. Frame 3 takes lane 0 once exchange
       1 has delivered its record, and exchange 2 stays open.
     - ``test_drop_keeps_followed_exchange``,
       ``test_frame_waits_followed_exchange_timeout``
   * - With no exchange open, a peer frame's lane pass takes the primary, so
       a frame waits for the primary's ended exchange even while the
       secondary is free (``LANE_BY_TABLE`` true). The trace: frame 1 opens
       an exchange on the primary, our acknowledgment and both answers
       arrive, and frame 2 carries the follow-up of 1, which ends exchange 1
       ``COMPLETE`` while its record has not yet been delivered.
     - The lane pass takes the lane that holds no open exchange and has its
       exchange-present flag clear, the primary when both do. Frame 2 takes
       the secondary at once, with no wait for the record of exchange 1.
       When both lanes hold ended exchanges that have not been delivered,
       the frame waits and takes the first lane whose record is delivered,
       the secondary if its record goes first.
     - ``test_lane_takes_free_secondary``,
       ``test_frame_waits_both_lanes_undelivered``
   * - A peer frame that waits behind an older exchange with its follow-up
       also holds TX-done events (``TXD_WHILE_WAIT`` and ``WAIT_TIMEOUTS``
       false). The trace: frame 1 opens on the primary, frame 2 carries the
       follow-up of 1 and opens on the secondary, frame 3 waits, and our
       acknowledgment of frame 1 then waits at the TX-done port while both
       RX answers arrive. Exchange 1 cannot get its t3, so without its
       exchange timeout nothing moves, and with it exchange 1 ends
       ``TIMEOUT`` although its acknowledgment was offered.
     - Only ``rx.ready`` is low while a frame waits. TX-done events go on,
       and the lane pass takes the place of an RX event in the turn of the
       two MAC ports.
     - ``test_ack_taken_while_frame_waits``

Reset
^^^^^

Reset clears the flags of the slots, the used, live, closed, aborted and
acknowledgment bits of the burst table, the open queue's pointers, the
pipeline and the counters. The slot words, the epochs and a burst's counts,
tokens and values are not reset, because a slot reads as free until stage 2
writes its word, and the open, the new lane or the join answer that makes
each field valid writes it before anything reads it.
While ``rst_n`` is low every ready and valid output of the matcher is low,
from the first cycle of reset on.
Records, outcomes and credits of exchanges in flight are lost. The RAM is not
reset, so the matcher then writes a cleared word to every session, one per
cycle, with ``sweep_busy`` high. ``txdone.ready``, ``rx.ready``,
``abort_ready`` and ``close_ready`` stay low until the sweep ends. Opens
during the sweep are queued and applied after it. Reset empties the open
queue.
