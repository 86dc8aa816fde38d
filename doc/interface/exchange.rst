Exchange control
----------------

Two units run the ranging exchanges. The scheduler (``swr_sched``) keeps the
session contexts, decides when each session sends its next frame and issues
the send requests to the MAC. The matcher (``swr_matcher``) pairs each
request with the MAC's TX-done and RX events and the frame table's stamps,
and writes one record per exchange. They talk over ``swr_xchg_if``.

Session scheduler
~~~~~~~~~~~~~~~~~

Every session has a context in one row of a one-port RAM (see Session
row), and every waiting session sits on a timing wheel. The wheel has
``WHEEL_SLOTS`` slots (256), each the head and tail of a doubly linked list
of sessions. A session is appended at the tail, so sessions due in one
tick are handled in the order they were placed. Time is counted in ticks of
``tick_cycles`` clock cycles. The wheel position ``now`` is a 16-bit tick
count, and slot ``now mod WHEEL_SLOTS`` is walked once per tick. A session
placed ``d`` ticks ahead (1 to 65,535) is linked into slot
``(now + d) mod WHEEL_SLOTS`` with its due tick ``now + d``. The walk visits
the list one session per cycle and leaves every session whose due tick is
not ``now`` where it is, so a session due more than one revolution ahead is
passed over without being touched. A session that is due is unlinked and
handled as described under Dispatch.

Ports
^^^^^

.. list-table:: ``swr_sched``
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``NUM_SESSIONS``
     - parameter
     - sessions (256 in AP-full, 64 in AP-lite)
   * - ``WHEEL_SLOTS``
     - parameter
     - wheel slots, a power of two from 4 to 256 (256 in both builds)
   * - ``HAS_INITIATOR``
     - parameter
     - 1 builds the initiator role and the averaging-slot port
   * - ``clk``, ``rst_n``
     - logic
     - clock, synchronous reset (active low)
   * - ``cfg``
     - ``xchg_cfg_t``
     - ``enable`` and ``tick_cycles``
   * - ``mac_req``
     - ``swr_vr_if.src``, ``mac_req_t``
     - send requests to the MAC
   * - ``xchg``
     - ``swr_xchg_if.sched``
     - opens, outcomes, closes, aborts and credits with the matcher
   * - ``credit``
     - ``swr_credit_if.user``
     - result space reservation with the host unit
   * - ``win``
     - ``swr_win_if.unit``, 32-bit data
     - the host's session window
   * - ``avg_claim_valid``, ``avg_claim_ready``, ``avg_claim_slot``
     - out, in, in (3 bits)
     - claim of an averaging slot at an initiator burst start
   * - ``avg_free_valid``, ``avg_free_slot``
     - out, out (3 bits)
     - return of a claimed averaging slot whose burst never opened
   * - ``sweep_busy``
     - logic
     - high from reset until the context and wheel sweep ends

Sessions
^^^^^^^^

You configure a session through two configuration words and then start it.
Periods are in ticks.

.. list-table:: Configuration words (read and write)
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 15:0
     - ``burst_period``
     - ticks from one burst start to the next (0 acts as 1)
   * - 0
     - 27:16
     - ``burst_duration``
     - longest burst in ticks, 0 for no limit
   * - 0
     - 31:28
     - ``retry_limit``
     - re-sends of one frame after a missing acknowledgment
   * - 1
     - 7:0
     - ``min_spacing``
     - ticks between the end of one exchange and the next request (0 acts
       as 1)
   * - 1
     - 13:8
     - ``exchanges``
     - exchanges per burst, 1 to 32
   * - 1
     - 14
     - ``role``
     - 0 responder, 1 initiator (AP-full only)
   * - 1
     - 15
     - ``asap``
     - 1 starts the first burst on the next tick, 0 one period after the
       start
   * - 1
     - 23:16
     - ``num_bursts``
     - bursts to run, 0 for no end
   * - 1
     - 31:24
     - ``format``
     - frame format field, passed to the MAC in every request

.. list-table:: State and follow-up words (read only)
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 2
     - 2:0
     - ``state``
     - see Session states
   * - 2
     - 6:3
     - ``gen``
     - generation, incremented by every abort and delete
   * - 2
     - 7
     - ``queued``
     - the dispatch queue holds an entry of the session, live or stale
   * - 2
     - 15:8
     - ``token``
     - last token sent (0 before the first)
   * - 2
     - 21:16
     - ``count``
     - exchanges of the current burst that have ended (for an initiator,
       by their local outcome)
   * - 2
     - 25:22
     - ``retries_left``
     - re-sends left for the current frame
   * - 2
     - 26
     - ``retry``
     - the next request re-sends a frame
   * - 2
     - 29:27
     - ``avg_slot``
     - averaging slot of the current initiator burst
   * - 2
     - 30
     - ``linked``
     - the session is on the wheel
   * - 3
     - 15:0
     - ``burst_seq``
     - bursts started since the session was started
   * - 3
     - 31:16
     - ``burst_start``
     - tick of the current burst's first request
   * - 4
     - 7:0, 8
     - ``fu_token``, ``fu_valid``
     - follow-up stamps held for the next request. ``fu_valid`` is 1
       exactly when ``fu_token`` is not 0, and with ``fu_valid = 0`` words
       4 to 7 read 0
   * - 5
     - 31:0
     - ``fu_t1[31:0]``
     -
   * - 6
     - 15:0, 31:16
     - ``fu_t1[47:32]``, ``fu_t4[15:0]``
     -
   * - 7
     - 31:0
     - ``fu_t4[47:16]``
     -

.. list-table:: Session states
   :header-rows: 1

   * - Code
     - State
     - Meaning
   * - 0
     - free
     - not configured (after reset and after a delete)
   * - 1
     - idle
     - configured, not running (also after its last burst)
   * - 2
     - wait
     - on the wheel until its next request, retry or burst start
   * - 3
     - queued
     - in the dispatch queue
   * - 4
     - flight
     - request sent, waiting for the matcher's outcome
   * - 5
     - live
     - initiator burst live, on the wheel until its duration ends
   * - 6
     - close
     - initiator burst closed, waiting for ``OUT_BURST_END``

Session row
^^^^^^^^^^^

The context is kept in the row below. Three fields of the window are not
stored but formed when the row is read:

* ``linked`` is 1 in the wait state, and in the live state when
  ``burst_duration`` is not 0.
* ``fu_valid`` is 1 when ``fu_token`` is not 0. Tokens are never 0, so a
  held follow-up always has a token other than 0.
* ``fu_t4`` is ``(fu_t1 + fu_delta) mod 2^48``.

The row also holds the session's wheel and queue links. A link is a valid
bit and a session number, 8 bits in AP-full and 6 in AP-lite, so the row
is 256 bits in AP-full and 250 bits in AP-lite. The table gives the AP-full
bit positions.

.. list-table:: Session row (AP-full)
   :header-rows: 1

   * - Bits
     - Width
     - Field
     - Meaning
   * - 255:192
     - 64
     - configuration
     - word 1 of the window in 255:224, word 0 in 223:192
   * - 191:176
     - 16
     - ``burst_start``
     - as in word 3
   * - 175:160
     - 16
     - ``burst_seq``
     - as in word 3
   * - 159:157
     - 3
     - ``avg_slot``
     - as in word 2
   * - 156
     - 1
     - ``retry``
     - as in word 2
   * - 155:152
     - 4
     - ``retries_left``
     - as in word 2
   * - 151:146
     - 6
     - ``count``
     - as in word 2
   * - 145:138
     - 8
     - ``token``
     - as in word 2
   * - 137
     - 1
     - ``queued``
     - as in word 2
   * - 136:133
     - 4
     - ``gen``
     - as in word 2
   * - 132:130
     - 3
     - ``state``
     - as in word 2
   * - 129:114
     - 16
     - ``due``
     - due tick of a session on the wheel
   * - 113:105
     - 9
     - ``prev``
     - valid bit (113) and session before this one in its wheel slot
   * - 104:96
     - 9
     - ``next``
     - valid bit (104) and session after this one in its wheel slot
   * - 95:88
     - 8
     - ``qnext``
     - session after this one in the dispatch queue
   * - 87:80
     - 8
     - ``fu_token``
     - token of the exchange the stamps belong to, 0 for none
   * - 79:32
     - 48
     - ``fu_t1``
     - t1 of that exchange
   * - 31:0
     - 32
     - ``fu_delta``
     - ``(t4 - t1) mod 2^48`` of that exchange, which is below 2^32

Session window
^^^^^^^^^^^^^^

The host reaches the contexts through ``win``. Bits 2:0 of the address
select the word and the bits above them the session. The request is held
until ``ack``, which is a one-cycle pulse, with ``err`` beside it. The
scheduler serves its own traffic first, so a request can wait while a wheel
slot is walked.

.. list-table:: Window operations
   :header-rows: 1

   * - Operation
     - Result
   * - ``WIN_READ``, any word
     - ``rdata`` holds the word
   * - ``WIN_WRITE``, words 0 and 1
     - written if the session is free or idle, and the session becomes
       idle. Refused with ``err`` in any other state
   * - ``WIN_WRITE``, words 2 to 7
     - refused with ``err``
   * - ``WIN_ACTION``, ``wdata[1:0] = 1`` (start)
     - an idle session is started. ``burst_seq`` and ``count`` are cleared,
       and the session is placed 1 tick ahead with ``asap`` or
       ``burst_period`` ticks ahead without it. Refused with ``err`` in any
       other state
   * - ``WIN_ACTION``, ``wdata[1:0] = 2`` (abort)
     - the session stops and becomes idle, see Abort and delete. An abort
       of a free session leaves it free
   * - ``WIN_ACTION``, ``wdata[1:0] = 3`` (delete)
     - as abort, and the session becomes free
   * - any operation on a session at or above ``NUM_SESSIONS``, an action
       code of 0, an initiator session started without ``HAS_INITIATOR``, or
       a start of a session whose ``exchanges`` is 0 or above 32
     - refused with ``err``

A write does not change a configuration that a running session uses, so
you abort the session, write and start it again.

Dispatch
^^^^^^^^

When the walk finds a due session in the wait state, it checks the
session's own conditions. The session must have no entry in the dispatch
queue, live or stale (``queued = 0``), and an initiator burst start must
claim an averaging slot (``avg_claim_valid`` and ``avg_claim_ready`` high
in the same cycle, the slot taken from ``avg_claim_slot``). If they hold,
the session enters the dispatch queue with its generation and becomes
queued. Otherwise it is placed 1 tick ahead and tried again then. Note that
``avg_claim_valid`` may fall without a transfer, because the claim is only
tried in the cycle the walk looks at the session.

A due initiator session in the live state has reached its burst duration,
so its burst is closed (see Initiator bursts).

The dispatch queue is first in, first out, and is linked through the
session contexts, so it has room for every session and never fills. A
session is never queued twice. The head waits only for global credits,
which come back without the queue moving.

.. list-table:: Credits needed at the queue head
   :header-rows: 1

   * - Request
     - Matcher slots
     - Records reserved
   * - responder exchange
     - 1
     - 1
   * - initiator burst request
     - 2
     - ``exchanges + 1``
   * - re-send after ``OUT_RETRY``
     - 0
     - 0

While ``enable`` is low, ticks are not counted and the queue head is not
loaded, so no request is made. The scheduler starts with 16 matcher slot
credits and adds ``credit_count`` on every ``credit_valid``. It reserves records with ``reserve_valid`` and
``reserve_count`` in the cycle it raises ``mac_req.valid``, and expects
``credit.space`` to show the reservation from the next cycle. A head entry
whose generation is not the session's generation, or whose session is no
longer queued, is dropped, and the session's ``queued`` bit is cleared.

The request holds the session, the next token, the role and ``format``.
A responder request also carries the session's follow-up stamps, if it has
them, with ``fu_t4 = (fu_t1 + fu_delta) mod 2^48``. A request with
``fu_valid = 0`` carries ``fu_token``, ``fu_t1`` and ``fu_t4`` at 0, and an
initiator request always does. Tokens are per-session 8-bit counters that
skip 0. They are cleared only by the reset sweep, never by an abort, delete
or start. In the cycle the MAC takes the request, ``open_valid`` pulses with
the fields below, and the session moves to the flight state.

.. list-table:: Open fields
   :header-rows: 1

   * - Field
     - Value
   * - ``open_session``, ``open_gen``, ``open_token``, ``open_role``
     - as in the request, with the session's generation
   * - ``open_retry``
     - 1 for a re-send after ``OUT_RETRY``
   * - ``open_retries_left``
     - re-sends left after this one
   * - ``open_burst_seq``
     - ``burst_seq`` of the burst (it counts from 1)
   * - ``open_exchanges``
     - ``exchanges`` (initiator), 0 for a responder
   * - ``open_avg_slot``
     - the claimed averaging slot (initiator), 0 for a responder

The first request of a burst (``count = 0`` and no re-send) starts the
burst. ``burst_seq`` is incremented and ``burst_start`` takes ``now``.

Outcomes
^^^^^^^^

``out_ready`` is a one-cycle pulse for every outcome. An outcome whose
generation is not the session's, or that arrives in a state that does not
expect it, is taken and dropped. The scheduler takes outcomes ahead of host
requests and dispatch, so an outcome waiting on ``out_valid`` is always
taken before the next abort of its session is carried out.

.. list-table:: Responder outcomes (flight state)
   :header-rows: 1

   * - Outcome
     - Action
   * - ``OUT_RETRY``
     - ``retries_left`` drops by 1, the next request is a re-send, and the
       session is placed ``min_spacing`` ticks ahead
   * - ``OUT_NEXT``
     - the follow-up stamps are replaced as described below, and ``count``
       rises by 1. If the
       burst has reached ``exchanges``, or ``burst_duration`` is not 0 and
       ``now - burst_start`` has reached it, the burst ends. Otherwise the
       session is placed ``min_spacing`` ticks ahead and ``retries_left``
       is reloaded
   * - ``OUT_BURST_END``
     - dropped

On ``OUT_NEXT`` the session takes t1 = ``out_fu_t1`` and t4 =
``out_fu_t4`` and forms d = (t4 - t1) mod 2^48. If ``out_fu_valid`` is 1
and d is below 2^32 ps, it keeps ``out_token``, t1 and d, and its next
request carries ``fu_valid = 1``, ``fu_token = out_token``, ``fu_t1`` = t1
and ``fu_t4`` = (t1 + d) mod 2^48, which equals t4. Otherwise, with no
stamps or with a turnaround of 2^32 ps (about 4.29 ms) or more, it keeps no
follow-up, and its next request carries ``fu_valid = 0`` with ``fu_token``,
``fu_t1`` and ``fu_t4`` at 0.

.. list-table:: Follow-up kept after ``OUT_NEXT`` (examples)
   :header-rows: 1

   * - ``out_fu_t1``
     - ``out_fu_t4``
     - d
     - Next request
   * - 0x0000_1234_5678
     - 0x0001_1234_5677
     - 2^32 - 1
     - ``fu_valid = 1``, ``fu_t1`` and ``fu_t4`` as given
   * - 0x0000_1234_5678
     - 0x0001_1234_5678
     - 2^32
     - ``fu_valid = 0``, zeros
   * - 0xFFFF_FFFF_FC18
     - 0x0000_0000_0FA0
     - 5,000
     - ``fu_valid = 1``, ``fu_t1`` and ``fu_t4`` as given
   * - 0x0000_0000_0100
     - 0x0000_0000_00FB
     - 2^48 - 5
     - ``fu_valid = 0``, zeros

The follow-up stamps stay with the session until the next ``OUT_NEXT``, so
a re-send carries the same stamps as the request it repeats, and the stamps
of a burst's last exchange go out with the next burst's first request.

When a burst ends, ``count`` is cleared and ``retries_left`` is reloaded.
If ``num_bursts`` is not 0 and ``burst_seq`` has reached it, the session
becomes idle. Otherwise it is placed at ``burst_start + burst_period``, or 1
tick ahead if that tick has passed.

Initiator bursts
^^^^^^^^^^^^^^^^

An initiator burst starts with one burst request. ``OUT_RETRY`` re-sends it
as for a responder. The acknowledged request gives no outcome, so the
session stays in the flight state until the first exchange's ``OUT_NEXT``.

.. list-table:: Initiator outcomes
   :header-rows: 1

   * - State, outcome
     - Action
   * - flight, ``OUT_RETRY``
     - as for a responder
   * - flight or live, ``OUT_NEXT``
     - ``count`` rises by 1. At ``exchanges``, or once a ``burst_duration``
       other than 0 has passed since ``burst_start``, the burst is closed.
       Otherwise the session is live, and with a duration other than 0 it
       is placed on the wheel at ``burst_start + burst_duration``
   * - close, ``OUT_NEXT``
     - ``count`` rises by 1, saturating at 63
   * - flight, live or close, ``OUT_BURST_END``
     - the burst ends as for a responder

To close a burst, the session is unlinked from the wheel if it is on it and
becomes closed, and its number is put in a close queue of 8 entries that
drives ``close_valid`` and ``close_session`` until ``close_ready``. The
queue never fills, because every entry holds a live burst and a burst holds
two of the 16 matcher slots.

The ``exchanges + 1`` records reserved for a burst cover its exchange
records and one more, the burst's summary or the record of a failed burst
request. Only the matcher knows how many of them a burst writes, so it
returns the rest as ``credit_records`` with the burst's two credits,
whether the burst ended or was aborted (see the matcher's Records, outcomes
and credits). In the next cycle the scheduler gives them back with
``unreserve_valid`` and ``unreserve_count``, if there are any. It gives back
records in no other case.

Abort and delete
^^^^^^^^^^^^^^^^

An abort or delete takes effect at once in the scheduler. The generation
rises by 1 (modulo 16), the session leaves the wheel if it is on it, the
follow-up stamps are cleared, and the session becomes idle (abort) or free
(delete). An abort of a free session leaves it free. A queued session keeps ``queued = 1``, and its entry is dropped
at the queue head. An entry that is already loaded at the head and waits
for credits is dropped at once, and ``queued`` is cleared. If the dropped
entry had claimed an averaging slot, that slot is returned at once with a
one-cycle ``avg_free_valid`` pulse. Then ``abort_valid`` is raised with
the session and held until ``abort_ready``, and only then is
``ack`` given. The next window request therefore never finds an abort of
the matcher in progress, and a re-created session can open an exchange
only after the matcher has ended every slot of its old generation. The
abort itself gives back no records. An aborted initiator burst returns its
unused records through the matcher once its last record is accepted, as
any burst does, and an entry dropped at the queue head has reserved none.

A host action on the session whose request is being offered to the MAC
waits until the MAC takes it, and every host action waits while the close
queue is not empty. A request is offered from the cycle in which its
credits are reserved, and an action that waits for the session keeps the
head from reserving, so a loaded entry whose credits have not been
reserved never holds the action up. The matcher therefore sees the open and
any close of the old generation before the abort, and never a close after a
re-created session has opened its burst.

Reset
^^^^^

Reset clears the control state, the dispatch and close queues and the
credit counts, so exchanges in flight are forgotten. The RAM contents are
not reset. The scheduler therefore writes every row to 0 (the free state
with token 0, generation 0 and no follow-up), and every wheel slot to empty,
one session and one slot per cycle, for ``max(NUM_SESSIONS, WHEEL_SLOTS)``
cycles.
During the sweep ``sweep_busy`` is high, ``mac_req.valid``, ``ack``,
``out_ready``, ``avg_claim_valid`` and ``reserve_valid`` stay low, and
ticks are not counted. The first window request after the sweep is served
normally.

Throughput
^^^^^^^^^^

The session RAM has one port, so the scheduler does one thing at a time,
in this priority: committing the request the MAC has taken, an outcome, a
host request, loading the queue head, and the walk of a wheel slot. A walk
runs to its end once started. It takes 1 cycle per session that is not due
and up to 12 cycles per due session, because taking a session out of a list
and putting it into another read and write the neighbours' contexts. Each
slot adds 2 cycles. Ticks that come while a walk runs are counted (up to
255) and walked in turn, so ``tick_cycles`` must exceed the longest walk on
average. With all 256 sessions due in one tick and queued, the walk takes
about 2,300 cycles. A commit takes 1 cycle, and an outcome or a host
request 2 to 16 cycles.

The session rows take one 256x256 macro in AP-full and four 64x64 register
files in AP-lite. A wheel slot (head and tail, 18 bits in AP-full and 14 in
AP-lite) is padded to 20 bits, so the slots take four 64x20 macros in both
builds. The scheduler's macros hold 69 kbit in AP-full.

Formal proofs
^^^^^^^^^^^^^

The proof harness ``formal/sched/swr_sched_formal.sv`` wraps the scheduler
with the initiator role built in (``HAS_INITIATOR = 1``), so every session
can be configured as a responder or an initiator. It lets the host issue
any window request (held until ``ack``) and lets the MAC stall at will. The
matcher answers only an exchange or burst in flight, with its own
generation, holds each outcome until ``out_ready``, waits for the re-send
after ``OUT_RETRY``, pulses ``abort_ready`` only while ``abort_valid`` is
high, and gives slot credits back at any time but never past its 16 slots,
with any count of unused records.
A responder exchange ends with ``OUT_NEXT`` or ``OUT_RETRY``. An initiator
burst request can be answered with ``OUT_RETRY`` only before the burst's
first local outcome, after which the matcher gives any number of
``OUT_NEXT`` and then ``OUT_BURST_END``, whether or not it has taken a close.
``close_ready`` takes any value. The averaging unit grants or refuses each
claim at will and names any slot. Result space takes any value. The token
and stamps of an outcome are tied to zero, because no control decision of
the scheduler depends on them. The follow-up rule is covered by the unit
tests instead.

Configuration writes keep ``exchanges`` within its specified range of 32 or
less. The dispatch bound needs this, because an initiator burst request
reserves ``exchanges + 1`` records and the bound's condition leaves 33
free. Each assumption is commented in the harness with its reason.

.. list-table:: Harness parameters
   :header-rows: 1

   * - Parameter
     - Effect
   * - ``NUM_SESSIONS``, ``WHEEL_SLOTS``
     - size of the scheduler. The sweep after reset takes as many cycles as
       the larger of the two.
   * - ``TICK_CYCLES``
     - cycles per wheel tick. With 0, the length is any value taken in
       reset and then held, so a proof covers every length.
   * - ``INITIATOR``
     - ``HAS_INITIATOR`` of the scheduler (1 by default). With 0 the
       scheduler is built as in AP-lite and refuses to start an initiator
       session.
   * - ``SHORT_CONFIG``
     - limits configuration writes to a burst period of at most 3 ticks, a
       retry limit of 0 or 1, a minimum spacing of 0 or 1 tick, 0 to 3
       exchanges per burst, ASAP start and endless bursts, and window
       requests to the sessions of the build
   * - ``SHORT_ROLE``
     - the role that ``SHORT_CONFIG`` allows, 0 for the responder with no
       burst duration and 1 for the initiator with a burst duration of 0 to
       3 ticks
   * - ``DEEP_COVER``
     - 1 (the default) keeps ``c_duration_close``, the deepest cover point
   * - ``GUIDE``
     - keeps the MAC ready and result space free, gives no credits back and
       lets the host only write configuration words and start sessions.
       Only the cover tasks set it, to find their traces sooner, and every
       trace found with it is also a trace without it.

.. list-table:: Properties
   :header-rows: 1

   * - Property
     - Rule
   * - ``p_no_double_issue``
     - a request that is not a re-send never names a session whose last
       request has not ended. A responder exchange ends with ``OUT_NEXT``,
       an initiator burst with ``OUT_BURST_END``, and either with a
       completed abort
   * - ``p_retry_in_flight``
     - a re-send names only a session whose request has not ended
   * - ``p_dispatch_bound``
     - while the dispatch queue holds an entry, no outcome or window request
       waits, the MAC is ready, two matcher credits are free and result
       space holds 33 records, an entry is issued or dropped within ``12 x
       NUM_SESSIONS + 8`` cycles

Each property is one expression in the harness, and the same rules are
concurrent assertions in the bound checker (``swr_sched_chk``), which every
scheduler test runs. A due session whose own conditions hold enters the
queue in the walk of its own tick, so the bound also covers such a session
from its tick to its request. An initiator session whose claim is refused
goes back on the wheel instead of waiting in the queue, so it never holds
up the sessions behind it.

The properties are proved unbounded by k-induction. The harness reads the
scheduler's tables and registers by hierarchical names and adds the lemmas
below as assertions, which make the properties inductive. It reads each
session row with the layout of Session row, at the harness's link width,
and forms ``linked`` as the scheduler does. A decision writes its session's
row at once, so a session's state is always read from the table. A session
that is linked again gets its new links in a last write, after its row is
read once more. The list lemmas hold between list changes only, so the
induction must look back over the longest change (an unlink and a relink,
11 cycles) and the steps before it. At 2 sessions and 2 wheel slots it
passes with a depth of 13 and fails with 12, one more than the responder
role alone needed, and the proof tasks use 14. The hierarchical names reach
the tables through the RAM wrapper's flop branch, which it uses for tables
of 4,096 bits or less, so the harness builds only at such sizes.

.. list-table:: Induction lemmas
   :header-rows: 1

   * - Lemmas
     - Rule
   * - ``l_sweep_*``
     - during the sweep, the words below the sweep index are cleared and
       nothing is in flight, queued, aborting or counted
   * - ``l_head_*``, ``l_abort_*``
     - the queue head and the abort name a session of the build, the
       offered and committed phases of the head exclude each other, and the
       abort wait flag equals ``abort_valid``
   * - ``l_retry_outstanding``, ``l_live_seen``, ``l_role``, ``l_aborting``,
       ``l_idle``, ``l_resend``, ``l_flight``, ``l_held``
     - each session's state, re-send flag, role and generation agree with
       the request the harness saw go out: free, idle, waiting or queued
       with nothing in flight, waiting or queued for a re-send, in flight
       (or committing at the head) with its generation, live or closed once
       its initiator burst has had a local outcome, or idle or free while
       its abort is pending. A loaded request has the role of its session
       and needs the credits of the table Credits needed at the queue head
   * - ``l_exchanges``
     - every session row holds 32 exchanges per burst or less
   * - ``l_linked_states``, ``l_prev``, ``l_next``, ``l_slot_*``
     - a session is on the wheel only while it waits or its initiator burst
       is live, each wheel slot holds a doubly linked list of the sessions
       due in it, and each list ends within ``NUM_SESSIONS`` links
   * - ``l_walk_*``
     - the session being walked and the next one lie on the list of the
       slot being walked
   * - ``l_offer_wait``, ``l_wait_left``
     - the count of ``p_dispatch_bound`` plus the cycles left until the
       queue head is read (12 for each session left on the walked list,
       the rest of a list change, a commit and the load) stays below the
       bound, and while a loaded request waits to be taken, the count is at
       most 2 and the request needs two matcher slots and 33 records at
       most

.. list-table:: Cover points
   :header-rows: 1

   * - Cover point
     - Reached when
   * - ``c_issue``
     - a request is taken by the MAC
   * - ``c_resend``
     - a re-send is taken by the MAC
   * - ``c_second_issue``
     - a session's second request that is not a re-send is taken
   * - ``c_claim_refused``
     - a due initiator session finds no averaging slot and goes back on
       the wheel
   * - ``c_burst_request``
     - an initiator burst request is taken by the MAC
   * - ``c_second_exchange``
     - a live initiator burst takes the local outcome of its second
       exchange
   * - ``c_duration_close``
     - the walk closes a live burst whose duration has passed
   * - ``c_close``
     - the matcher takes a close
   * - ``c_burst_end``
     - a burst whose close was taken ends with ``OUT_BURST_END``

``make formal`` runs the default tasks below side by side. The cover tasks
show that the proofs' setting allows each of these behaviors, because every
trace they find (a tick of 1 cycle, short configurations and ``GUIDE``) is
also a trace of the proof tasks. A cover task may skip the steps before a
stated first step to save time, and it then reports each point at that step
or later.

.. list-table:: Proof tasks
   :header-rows: 1

   * - Task
     - Size and setting
     - Method
   * - ``prove``
     - 4 sessions, 8 wheel slots, either role, any tick length, any
       configuration
     - unbounded, k-induction of depth 14 by bitwuzla through smtbmc, with
       the RAMs mapped to flops
   * - ``provelite``
     - 4 sessions, 8 wheel slots, built without the initiator role
       (``INITIATOR = 0``)
     - as ``prove``
   * - ``prove2``
     - 2 sessions, 2 wheel slots, as ``prove``
     - as ``prove``
   * - ``prove2lite``
     - 2 sessions, 2 wheel slots, as ``provelite``
     - as ``prove``
   * - ``cover``
     - 2 sessions, 2 wheel slots, a tick of 1 cycle, ``SHORT_CONFIG`` with
       the responder role, ``GUIDE``
     - cover points from step 45 to 47, by yices through smtbmc with the
       RAMs mapped to flops
   * - ``cover4``
     - 4 sessions, 8 wheel slots, as ``cover``
     - cover points from step 49 to 55, as ``cover``
   * - ``coverinit``
     - 2 sessions, 2 wheel slots, a tick of 1 cycle, ``SHORT_CONFIG`` with
       the initiator role, ``GUIDE``, without ``c_duration_close``
       (``DEEP_COVER = 0``)
     - cover points from step 28 to 31, as ``cover``

One further task, ``coverdur``, runs with ``FORMAL_ALL=1`` only, because it
takes longer. It is ``coverinit`` with ``c_duration_close``, which is reached
8 steps after the other points, with cover points from step 36 to 39.

Every task reads the sources with the reader's own process lowering turned
off and lowers them without ROMs, because an induction treats a ROM's words
as free state. The cover tasks drop the assertions, which the proof tasks
check, to find their traces sooner.

Every task passes. The steps at which the cover points were reached and
the time of each task are given for the last run in the verification guide,
under Formal proofs.

The lemmas were checked against four faults planted in copies of the RTL
and run with ``prove2``. Loading a queue entry whose session is in flight
fails ``l_flight`` and ``l_held``, and letting the walk go ahead of the
queue head fails ``l_wait_left``. An initiator burst that becomes idle when
it reaches its exchanges, instead of closing, fails ``l_flight``, and a
burst request that asks for three matcher slots fails ``l_held`` and
``l_offer_wait``. Each run ends with a failed induction, not with a trace
of the fault from reset. For the idle burst, a bounded check from reset in
the setting of ``coverinit`` also found a trace at step 29, in which the
session is idle while the matcher still holds its burst.

Protocol model
^^^^^^^^^^^^^^

The responder exchange protocol was model-checked with Rumur before the
scheduler was written. ``make model`` runs ``model/murphi/run.sh``, which
checks every model in ``model/murphi`` and fails when Rumur or the C
compiler is missing. The model ``exchange.m`` has two sessions, one matcher
slot (so the sessions compete for its credit), 2-bit tokens, two
generations and two frame-table entries with one frame tag each. It holds
the scheduler, the matcher's slot, the frame table, the MAC (send request,
PHY TX and RX events, ToA or drop, TX-done with and without an
acknowledgment, RX response, in any order the ports allow), the sweep
timeout, host abort, delete and re-create, and the outcome queue. Each
exchange may be re-sent once. It checks that a session owns at most one
slot and one exchange in flight, that every opened exchange gets exactly
one record and gives its credit back once, that a complete record and its
follow-up carry the stamps of that exchange's own frames, that every
outcome the scheduler accepts names the exchange in flight, and that every
state can still reach one with every record written. It explores about 3.7
million states in one to two minutes on eight threads. It leaves out the
initiator role, the averaging unit, the wheel (a waiting session may be
dispatched at any time), the result space and MAC events that overtake a
later request of their session.

The model showed three things that the design relies on.

* A frame tag can alias. Once an entry is reused and its tag has wrapped, a
  TX-done can find an entry with its own tag that holds another frame. The
  join checks the entry's kind (a TX claim takes only a TX entry), and the
  MAC must report every frame before its tag comes round again, which the
  matcher's timeout guarantees in practice. This concerns the matcher and
  the frame table and has no scheduler test.
* A retry-wait slot must not time out. When it does, the scheduler gets
  ``OUT_RETRY`` and then ``OUT_NEXT`` for one exchange (constant
  ``TIMEOUT_IN_RETRY``). The scheduler drops an outcome that finds the
  session waiting, which ``test_model_counterexamples`` checks.
* An old outcome must not meet a reused generation. With two generations
  and host actions allowed ahead of waiting outcomes (constant
  ``OUTCOME_FIRST``), an outcome of an aborted exchange was taken for the
  new one. The scheduler therefore takes waiting outcomes before host
  actions, and ``test_model_counterexamples`` delivers an old outcome after
  a re-create.

.. include:: matcher.rst
